// One-bin arithmetic coder of ITU-T H.264 clause 9.3.4, shared by the proofs and the unit testbench
package bae_ref_pkg;

  import akb_pkg::*;
  import akb_cabac_bae_pkg::*;

  // rangeTabLPS, ITU-T H.264 table 9-44
  localparam logic [7:0] RangeTabLps[64][4] = '{
      '{128, 176, 208, 240},
      '{128, 167, 197, 227},
      '{128, 158, 187, 216},
      '{123, 150, 178, 205},
      '{116, 142, 169, 195},
      '{111, 135, 160, 185},
      '{105, 128, 152, 175},
      '{100, 122, 144, 166},
      '{95, 116, 137, 158},
      '{90, 110, 130, 150},
      '{85, 104, 123, 142},
      '{81, 99, 117, 135},
      '{77, 94, 111, 128},
      '{73, 89, 105, 122},
      '{69, 85, 100, 116},
      '{66, 80, 95, 110},
      '{62, 76, 90, 104},
      '{59, 72, 86, 99},
      '{56, 69, 81, 94},
      '{53, 65, 77, 89},
      '{51, 62, 73, 85},
      '{48, 59, 69, 80},
      '{46, 56, 66, 76},
      '{43, 53, 63, 72},
      '{41, 50, 59, 69},
      '{39, 48, 56, 65},
      '{37, 45, 54, 62},
      '{35, 43, 51, 59},
      '{33, 41, 48, 56},
      '{32, 39, 46, 53},
      '{30, 37, 43, 50},
      '{29, 35, 41, 48},
      '{27, 33, 39, 45},
      '{26, 31, 37, 43},
      '{24, 30, 35, 41},
      '{23, 28, 33, 39},
      '{22, 27, 32, 37},
      '{21, 26, 30, 35},
      '{20, 24, 29, 33},
      '{19, 23, 27, 31},
      '{18, 22, 26, 30},
      '{17, 21, 25, 28},
      '{16, 20, 23, 27},
      '{15, 19, 22, 25},
      '{14, 18, 21, 24},
      '{14, 17, 20, 23},
      '{13, 16, 19, 22},
      '{12, 15, 18, 21},
      '{12, 14, 17, 20},
      '{11, 14, 16, 19},
      '{11, 13, 15, 18},
      '{10, 12, 15, 17},
      '{10, 12, 14, 16},
      '{9, 11, 13, 15},
      '{9, 11, 12, 14},
      '{8, 10, 12, 14},
      '{8, 9, 11, 13},
      '{7, 9, 11, 12},
      '{7, 9, 10, 12},
      '{7, 8, 10, 11},
      '{6, 8, 9, 11},
      '{6, 7, 9, 10},
      '{6, 7, 8, 9},
      '{2, 2, 2, 2}
  };

  // renormalization steps of one word: two bins of up to seven, or a flush of ten
  localparam int unsigned MaxSteps = 14;

  // bits of one word: a written bit and every outstanding bit at each step
  localparam int unsigned WordLenW = OutCountW + 3;

  typedef struct packed {
    logic [10:0] low;
    logic [8:0]  range;
  } ref_coder_t;

  // Each step is a PutBit (put set) or a new outstanding bit. The flush
  // writes its last two bits as PutBit calls too, which gives the same bits
  // because no bit is outstanding after the first of its three.
  typedef struct packed {
    logic [MaxSteps-1:0] put;
    logic [MaxSteps-1:0] bit_value;
    logic [3:0]          count;
  } ref_steps_t;

  typedef struct packed {
    ref_coder_t coder;
    ref_steps_t steps;
  } ref_state_t;

  // PutBit state: the first bit of a slice or of an I_PCM restart is not written
  typedef struct packed {
    logic                 first;
    logic [OutCountW-1:0] outstanding;
  } ref_put_t;

  localparam ref_coder_t RefInit = '{low: '0, range: 9'd510};
  localparam ref_put_t RefPutInit = '{first: 1'b1, outstanding: '0};

  function automatic ref_state_t log_step(ref_state_t s, logic put, logic b);
    log_step = s;
    log_step.steps.put[s.steps.count] = put;
    log_step.steps.bit_value[s.steps.count] = b;
    log_step.steps.count = s.steps.count + 1'b1;
  endfunction

  // RenormE; a range of 2 takes seven steps, so eight are enough
  function automatic ref_state_t renorm(ref_state_t s);
    renorm = s;
    for (int i = 0; i < 8; i++) begin
      if (renorm.coder.range < 9'd256) begin
        if (renorm.coder.low < 11'd256) begin
          renorm = log_step(renorm, 1'b1, 1'b0);
        end else if (renorm.coder.low >= 11'd512) begin
          renorm.coder.low = renorm.coder.low - 11'd512;
          renorm = log_step(renorm, 1'b1, 1'b1);
        end else begin
          renorm.coder.low = renorm.coder.low - 11'd256;
          renorm = log_step(renorm, 1'b0, 1'b0);
        end
        renorm.coder.range = renorm.coder.range << 1;
        renorm.coder.low   = renorm.coder.low << 1;
      end
    end
  endfunction

  function automatic ref_state_t encode_bin(ref_state_t s, coded_bin_t bin);
    logic [8:0] lps;
    encode_bin = s;
    lps = {1'b0, bin.range_lps[s.coder.range[7:6]]};
    case (bin.kind)
      BIN_BYPASS: begin
        // EncodeBypass
        encode_bin.coder.low = {s.coder.low[9:0], 1'b0} + (bin.value ? {2'b00, s.coder.range} : '0);
        if (encode_bin.coder.low >= 11'd1024) begin
          encode_bin.coder.low = encode_bin.coder.low - 11'd1024;
          encode_bin = log_step(encode_bin, 1'b1, 1'b1);
        end else if (encode_bin.coder.low < 11'd512) begin
          encode_bin = log_step(encode_bin, 1'b1, 1'b0);
        end else begin
          encode_bin.coder.low = encode_bin.coder.low - 11'd512;
          encode_bin = log_step(encode_bin, 1'b0, 1'b0);
        end
      end
      BIN_TERM: begin
        // EncodeTerminate, then EncodeFlush for a bin of value 1
        encode_bin.coder.range = s.coder.range - 9'd2;
        if (bin.value) begin
          encode_bin.coder.low = s.coder.low + {2'b00, encode_bin.coder.range};
          encode_bin.coder.range = 9'd2;
          encode_bin = renorm(encode_bin);
          encode_bin = log_step(encode_bin, 1'b1, encode_bin.coder.low[9]);
          encode_bin = log_step(encode_bin, 1'b1, encode_bin.coder.low[8]);
          encode_bin = log_step(encode_bin, 1'b1, 1'b1);
        end else begin
          encode_bin = renorm(encode_bin);
        end
      end
      default: begin
        // EncodeDecision
        encode_bin.coder.range = s.coder.range - lps;
        if (bin.value != bin.mps) begin
          encode_bin.coder.low   = s.coder.low + {2'b00, encode_bin.coder.range};
          encode_bin.coder.range = lps;
        end
        encode_bin = renorm(encode_bin);
      end
    endcase
  endfunction

  // one word: its bins, or the initialization that a slice start, I_PCM or slice end implies
  function automatic ref_state_t encode_word(ref_coder_t coder, bae_word_t word);
    encode_word = '0;
    encode_word.coder = coder;
    case (word.kind)
      BW_BINS: begin
        encode_word = encode_bin(encode_word, word.lane[0]);
        if (word.count == 2'd2) encode_word = encode_bin(encode_word, word.lane[1]);
      end
      BW_MB_END: begin
      end
      default: encode_word.coder = RefInit;
    endcase
  endfunction

  // PutBit state after the steps of one word
  function automatic ref_put_t put_steps(ref_put_t s, ref_steps_t steps);
    put_steps = s;
    for (int i = 0; i < int'(MaxSteps); i++) begin
      if (4'(i) < steps.count) begin
        if (steps.put[i]) begin
          put_steps.first = 1'b0;
          put_steps.outstanding = '0;
        end else begin
          put_steps.outstanding = put_steps.outstanding + 1'b1;
        end
      end
    end
  endfunction

  // Bits that PutBit writes over the steps of one word. Each PutBit writes
  // its bit, unless it is the first of a slice, then every outstanding bit as
  // the complement. We keep the first PutBit of the word apart (head and run),
  // because its run carries the bits left outstanding by earlier words; every
  // later one writes at most 13 bits, which go to the tail (oldest first).
  typedef struct packed {
    logic                head;
    logic                head_bit;
    logic [WordLenW-1:0] run_len;
    logic [MaxSteps-1:0] tail;
    logic [3:0]          tail_len;
  } ref_bits_t;

  function automatic ref_bits_t word_bits(ref_put_t s, ref_steps_t steps);
    logic [WordLenW-1:0] run;
    logic seen;
    word_bits = '0;
    run = WordLenW'(s.outstanding);
    seen = 1'b0;
    for (int i = 0; i < int'(MaxSteps); i++) begin
      if (4'(i) < steps.count) begin
        if (steps.put[i] && !seen) begin
          word_bits.head = !s.first;
          word_bits.head_bit = steps.bit_value[i];
          word_bits.run_len = run;
          seen = 1'b1;
          run = '0;
        end else if (steps.put[i]) begin
          word_bits.tail = {word_bits.tail[MaxSteps-2:0], steps.bit_value[i]};
          for (int j = 0; j < int'(MaxSteps); j++) begin
            if (WordLenW'(j) < run)
              word_bits.tail = {word_bits.tail[MaxSteps-2:0], !steps.bit_value[i]};
          end
          word_bits.tail_len = word_bits.tail_len + 4'd1 + 4'(run);
          run = '0;
        end else begin
          run = run + 1'b1;
        end
      end
    end
  endfunction

  function automatic logic [WordLenW-1:0] bits_len(ref_bits_t bits);
    bits_len = WordLenW'(bits.head) + bits.run_len + WordLenW'(bits.tail_len);
  endfunction

endpackage
