// Arithmetic coder core against the one-bin coder, bound into akb_cabac_bae_core
//
// The one-bin coder holds its state after the words that have left the low
// stage and runs the word in the range stage on from there, so range, low and
// the renormalization steps are each compared with the reference at their own
// word. The resolve stage is compared with PutBit over those steps: each
// item's head bit, run and tail are the bits PutBit writes for its word. The
// comparisons are the invariants of the induction. The proof runs them as three tasks
// (BAE_CORE_STAGES, BAE_CORE_ITEMS, BAE_CORE_BITS), and each later one
// assumes what an earlier one proves.
module bae_core_check
  import akb_pkg::*;
  import akb_cabac_bae_pkg::*;
  import bae_ref_pkg::*;
#(
    parameter int unsigned OutW = OutCountW
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        advance_i,
    input logic                        word_valid_i,
    input bae_word_t                   word_i,
    input logic                        item_valid_o,
    input bae_item_t                   item_o,
    input logic                        pre_valid_q,
    input word_info_t                  pre_info_q,
    input pre_lane_t  [           1:0] pre_lane_q,
    input logic       [    RangeW-1:0] range_q,
    input logic                        rng_valid_q,
    input word_info_t                  rng_info_q,
    input logic       [      LowW-1:0] low_d,
    input logic       [    MaxPos-1:0] low_put,
    input logic       [    MaxPos-1:0] low_bit,
    input logic       [ PosCountW-1:0] low_count,
    input logic       [      LowW-1:0] low_q,
    input logic                        pos_valid_q,
    input word_info_t                  pos_info_q,
    input logic       [    MaxPos-1:0] pos_put_q,
    input logic       [    MaxPos-1:0] pos_bit_q,
    input logic       [ PosCountW-1:0] pos_count_q,
    input logic                        first_q,
    input logic       [      OutW-1:0] out_q,
    input logic       [  ResBitsW-1:0] mb_bits_q,
    input logic       [SliceBinsW-1:0] bins_q
);

  `include "akb_fv.svh"

  // ---------------------------------------------------------------------------
  // Legal words
  // ---------------------------------------------------------------------------
  function automatic logic lane_ok(coded_bin_t bin, logic alone);
    case (bin.kind)
      BIN_REGULAR: begin
        lane_ok = bin.state <= 6'd62;
        for (int q = 0; q < 4; q++) begin
          if (bin.range_lps[q] != RangeTabLps[bin.state][q]) lane_ok = 1'b0;
        end
      end
      BIN_BYPASS: lane_ok = 1'b1;
      BIN_TERM: lane_ok = !bin.value || alone;
      default: lane_ok = 1'b0;
    endcase
  endfunction

  function automatic logic word_ok(bae_word_t word);
    case (word.kind)
      BW_BINS: begin
        word_ok = (word.count == 2'd1 || word.count == 2'd2) &&
            lane_ok(word.lane[0], word.count == 2'd1) &&
            (word.count == 2'd1 || lane_ok(word.lane[1], 1'b0));
      end
      BW_SLICE_START, BW_MB_END, BW_PCM, BW_SLICE_END: word_ok = 1'b1;
      default: word_ok = 1'b0;
    endcase
  endfunction

  function automatic word_info_t info(bae_word_t word);
    info = '{
        kind: word.kind,
        count: word.count,
        ctx: word.ctx,
        aborted: word.abort,
        mb_addr: word.mb_addr
    };
  endfunction

  // an LPS range renormalized: shifted left until bit 8 is set
  function automatic logic lane_matches(pre_lane_t lane, coded_bin_t bin);
    lane_matches = lane.kind == bin.kind && lane.value == bin.value;
    if (bin.kind == BIN_REGULAR) begin
      lane_matches &= lane.lps == (bin.value != bin.mps) && lane.range_lps == bin.range_lps;
      for (int q = 0; q < 4; q++) begin
        lane_matches &= lane.norm_shift[q] != '0 && lane.range_norm[q][RangeW-1]
            && 16'(lane.range_norm[q]) == 16'(bin.range_lps[q]) << lane.norm_shift[q];
      end
    end
  endfunction

  function automatic logic coder_ok(ref_coder_t coder);
    coder_ok = 12'(coder.low) + 12'(coder.range) <= 12'd1024 && coder.range >= 9'd256
        && coder.range <= 9'd510;
  endfunction

  // ---------------------------------------------------------------------------
  // Words in flight
  // ---------------------------------------------------------------------------
  logic      [2:0] valid_q;
  bae_word_t       pre_word_q;
  bae_word_t       rng_word_q;
  bae_word_t       pos_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (advance_i) valid_q <= {valid_q[1:0], word_valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      if (word_valid_i) pre_word_q <= word_i;
      rng_word_q <= pre_word_q;
      pos_word_q <= rng_word_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Range and low stages against the one-bin coder
  // ---------------------------------------------------------------------------
  ref_coder_t coder_q;
  ref_steps_t pos_steps_q;
  ref_state_t rng_ref;

  always_comb begin
    rng_ref = '0;
    rng_ref.coder = coder_q;
    if (valid_q[1]) rng_ref = encode_word(coder_q, rng_word_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coder_q <= RefInit;
      pos_steps_q <= '0;
    end else if (advance_i && valid_q[1]) begin
      coder_q <= rng_ref.coder;
      pos_steps_q <= rng_ref.steps;
    end
  end

  // ---------------------------------------------------------------------------
  // Resolve stage against PutBit over the low stage's steps
  // ---------------------------------------------------------------------------
  localparam int unsigned LenW = WordLenW;

  ref_steps_t                  steps;
  ref_put_t                    put_q;
  ref_put_t                    put_next;
  logic       [  ResBitsW-1:0] mb_q;
  logic       [SliceBinsW-1:0] slice_bins_q;
  logic       [      LenW-1:0] pos_len;

  always_comb begin
    steps = '0;
    if (pos_word_q.kind == BW_BINS) begin
      steps.put = pos_put_q;
      steps.bit_value = pos_bit_q & pos_put_q;
      steps.count = pos_count_q;
    end
    put_next = put_steps(put_q, steps);
    pos_len  = bits_len(word_bits(put_q, steps));
  end

  // item register: the word, the PutBit state before it and its steps
  logic                        item_expected_q;
  bae_word_t                   item_word_q;
  ref_put_t                    item_put_q;
  ref_steps_t                  item_steps_q;
  logic       [  ResBitsW-1:0] item_mb_q;
  logic       [SliceBinsW-1:0] item_bins_q;
  logic                        hold_q;
  logic                        hold_valid_q;
  bae_item_t                   hold_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      put_q <= RefPutInit;
      mb_q <= '0;
      slice_bins_q <= '0;
      item_expected_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      hold_q <= !advance_i;
      if (advance_i) begin
        item_expected_q <= valid_q[2] && (pos_word_q.kind == BW_BINS ? steps.put != '0
                                     : pos_word_q.kind != BW_SLICE_START);
        if (valid_q[2]) begin
          case (pos_word_q.kind)
            BW_BINS: begin
              put_q <= put_next;
              mb_q <= mb_q + ResBitsW'(pos_len) + ResBitsW'(put_next.outstanding)
             - ResBitsW'(put_q.outstanding);
              slice_bins_q <= slice_bins_q + SliceBinsW'(pos_word_q.count);
            end
            BW_MB_END: mb_q <= '0;
            BW_PCM: begin
              put_q <= RefPutInit;
              mb_q  <= '0;
            end
            default: begin
              put_q <= RefPutInit;
              mb_q <= '0;
              slice_bins_q <= '0;
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hold_valid_q <= item_valid_o;
    hold_item_q  <= item_o;
    if (advance_i) begin
      item_word_q  <= pos_word_q;
      item_put_q   <= put_q;
      item_steps_q <= steps;
      item_mb_q    <= mb_q;
      item_bins_q  <= slice_bins_q;
    end
  end

  // the item's head bit, run and tail against the bits PutBit writes
  ref_bits_t              ref_bits;
  logic      [  RunW+1:0] item_len;
  logic      [MaxPos-1:0] tail_expected;
  logic                   item_bits_ok;

  always_comb begin
    ref_bits = word_bits(item_put_q, item_steps_q);
    item_len = (RunW+2)'(item_o.head) + (RunW+2)'(item_o.run_len) + (RunW+2)'(item_o.tail_len);
    tail_expected = ref_bits.tail << (MaxPos - 32'(ref_bits.tail_len));
    item_bits_ok = item_o.head == ref_bits.head && (!item_o.head || item_o.head_bit == ref_bits.head_bit)
        && RunW'(item_o.run_len) == RunW'(ref_bits.run_len)
        && (item_o.run_len == '0 || item_o.run_bit == !ref_bits.head_bit)
        && item_o.tail_len == ref_bits.tail_len && item_o.tail == tail_expected;
  end

  logic [MaxPos-1:0] tail_mask;
  logic              bins_item;
  logic              marker_item;

  assign tail_mask   = ~({MaxPos{1'b1}} >> item_o.tail_len);
  assign bins_item   = item_valid_o && item_word_q.kind == BW_BINS;
  assign marker_item = item_valid_o && item_word_q.kind != BW_BINS;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef BAE_CORE_BITS
  `define BAE_CORE_RESOLVE
`endif
`ifdef BAE_CORE_ITEMS
  `define BAE_CORE_RESOLVE
`endif

`ifdef BAE_CORE_RESOLVE
  `define BAE_PIPE(name, en, prop) `AKB_FV_ASSUME(name, en, prop, clk_i, rst_ni)
`else
  `define BAE_PIPE(name, en, prop) `AKB_FV_ASSERT(name, en, prop, clk_i, rst_ni)
`endif

  // the item bits are a task of their own, which assumes the other item properties
`ifdef BAE_CORE_BITS
  `define BAE_ITEM(name, en, prop) `AKB_FV_ASSUME(name, en, prop, clk_i, rst_ni)
`else
  `define BAE_ITEM(name, en, prop) `AKB_FV_ASSERT(name, en, prop, clk_i, rst_ni)
`endif

  // the properties below, named
  logic words_ok;
  logic info_ok;
  logic shape_ok;
  logic lanes_ok;
  logic low_next_ok;
  logic steps_ok;
  logic item_kind_ok;
  logic item_shape_ok;
  logic marker_ok;
  logic marker_mb_ok;
  logic marker_slice_ok;

  always_comb begin
    words_ok = (!valid_q[0] || word_ok(pre_word_q)) && (!valid_q[1] || word_ok(rng_word_q)) &&
        (!valid_q[2] || word_ok(pos_word_q));
    info_ok = (!valid_q[0] || pre_info_q == info(pre_word_q)) &&
        (!valid_q[1] || rng_info_q == info(rng_word_q)) &&
        (!valid_q[2] || pos_info_q == info(pos_word_q));
    shape_ok = pos_count_q <= PosCountW'(MaxPos) && (pos_put_q >> pos_count_q) == '0
        && (pos_word_q.kind == BW_BINS || (pos_put_q == '0 && pos_count_q == '0));
    lanes_ok = lane_matches(pre_lane_q[0], pre_word_q.lane[0]) &&
        (pre_word_q.count != 2'd2 || lane_matches(pre_lane_q[1], pre_word_q.lane[1]));
    low_next_ok = {1'b0, low_d} == rng_ref.coder.low && low_count == rng_ref.steps.count
        && low_put == rng_ref.steps.put && ((low_bit ^ rng_ref.steps.bit_value) & low_put) == '0;
    steps_ok = pos_count_q == pos_steps_q.count && pos_put_q == pos_steps_q.put
        && ((pos_bit_q ^ pos_steps_q.bit_value) & pos_put_q) == '0;
    item_kind_ok = !item_o.marker && item_o.kind == RES_BITS && item_o.ctx == item_word_q.ctx
        && item_o.aborted == item_word_q.abort;
    item_shape_ok = item_o.tail_len < PosCountW'(MaxPos) && (item_o.tail & ~tail_mask) == '0
        && item_o.fits == (item_len <= (RunW + 2)'(ChunkW));
    marker_ok = item_o.marker && item_o.ctx == item_word_q.ctx
        && item_o.aborted == (item_word_q.kind == BW_SLICE_END && item_word_q.abort);
    marker_mb_ok = item_o.kind == (item_word_q.kind == BW_PCM ? RES_PCM_FLUSH : RES_MB_END)
        && item_o.data == FieldW'({item_mb_q, item_word_q.mb_addr});
    marker_slice_ok = item_o.kind == RES_SLICE_END && item_o.data == FieldW'(item_bins_q);
  end

  logic bins_valid;
  logic pcm_or_mb;
  logic slice_end;

  assign bins_valid = valid_q[1] && rng_word_q.kind == BW_BINS;
  assign pcm_or_mb  = marker_item && item_word_q.kind != BW_SLICE_END;
  assign slice_end  = marker_item && item_word_q.kind == BW_SLICE_END;

  // input
  `AKB_FV_ASSUME(a_word_legal, word_valid_i, word_ok(word_i), clk_i, rst_ni)

  // words in flight
  `BAE_PIPE(a_words_legal, 1'b1, words_ok)
  `BAE_PIPE(a_valid, 1'b1, {pos_valid_q, rng_valid_q, pre_valid_q} == valid_q)
  `BAE_PIPE(a_info, 1'b1, info_ok)
  `BAE_PIPE(a_step_shape, valid_q[2], shape_ok)

`ifndef BAE_CORE_RESOLVE
  `AKB_FV_ASSERT(a_pre_lane, valid_q[0] && pre_word_q.kind == BW_BINS, lanes_ok, clk_i, rst_ni)

  // codILow + codIRange never exceeds 1024, so no carry goes past bit 9
  `AKB_FV_ASSERT(a_ref_coder, 1'b1, coder_ok(coder_q) && coder_ok(rng_ref.coder), clk_i, rst_ni)
  `AKB_FV_ASSERT(a_range, 1'b1, range_q == rng_ref.coder.range, clk_i, rst_ni)
  `AKB_FV_ASSERT(a_low, 1'b1, {1'b0, low_q} == coder_q.low, clk_i, rst_ni)
  `AKB_FV_ASSERT(a_low_next, bins_valid, low_next_ok, clk_i, rst_ni)
  `AKB_FV_ASSERT(a_steps, valid_q[2], steps_ok, clk_i, rst_ni)
`endif

`ifndef BAE_CORE_STAGES
  // no wrap of the outstanding count, which the core flags in simulation
  `AKB_FV_ASSUME(a_out_short, 1'b1,
                 put_q.outstanding < OutCountW'((64'd1 << OutW) - 64'(MaxSteps)), clk_i, rst_ni)

  // PutBit state and the marker counts
  `BAE_ITEM(a_first, 1'b1, first_q == put_q.first)
  `BAE_ITEM(a_out, 1'b1, out_q == OutW'(put_q.outstanding))
  `BAE_ITEM(a_counts, 1'b1, mb_bits_q == mb_q && bins_q == slice_bins_q)

  // items
  `BAE_ITEM(a_item_valid, 1'b1, item_valid_o == item_expected_q)
  `BAE_ITEM(a_item_hold, hold_q, item_valid_o == hold_valid_q && item_o == hold_item_q)
  `BAE_ITEM(a_item_kind, bins_item, item_kind_ok)
  `BAE_ITEM(a_item_shape, bins_item, item_shape_ok)
  `BAE_ITEM(a_marker, marker_item, marker_ok)
  `BAE_ITEM(a_marker_mb, pcm_or_mb, marker_mb_ok)
  `BAE_ITEM(a_marker_slice, slice_end, marker_slice_ok)
`ifndef BAE_CORE_ITEMS
  `AKB_FV_ASSERT(a_item_bits, bins_item, item_bits_ok, clk_i, rst_ni)
`endif
`endif

  `undef BAE_PIPE
  `undef BAE_ITEM
  `undef BAE_CORE_RESOLVE

endmodule
