// Top-level testbench classes for akb_ec
package akb_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  `include "akb_gen_dpi.svh"
  `include "akb_model_dpi.svh"

  // Context initialization for the context memory checker
  import "DPI-C" function void akb_tb_ctx_init(input int slice_qp, input int cabac_init_idc, input int i_slice);
  import "DPI-C" function int akb_tb_ctx_state(input int ctx_idx);

  // Register map
  localparam logic [11:0] RegId         = 12'h000;
  localparam logic [11:0] RegVersion    = 12'h004;
  localparam logic [11:0] RegBuild      = 12'h008;
  localparam logic [11:0] RegCtrl       = 12'h010;
  localparam logic [11:0] RegIrqEn      = 12'h014;
  localparam logic [11:0] RegStatus     = 12'h018;
  localparam logic [11:0] RegErrSticky  = 12'h01C;
  localparam logic [11:0] RegErrFirst   = 12'h020;
  localparam logic [11:0] RegErrFirstMb = 12'h024;
  localparam logic [11:0] RegCntErrors  = 12'h028;
  localparam logic [11:0] RegCntSlices  = 12'h040;
  localparam logic [11:0] RegCntNals    = 12'h044;
  localparam logic [11:0] RegCntMbs     = 12'h048;
  localparam logic [11:0] RegCntBins    = 12'h04C;
  localparam logic [11:0] RegCntBytes   = 12'h050;
  localparam logic [11:0] RegCntAborts  = 12'h054;
  localparam logic [11:0] RegCntInBeats = 12'h058;
  localparam logic [11:0] RegCntOutBeats = 12'h05C;
  localparam logic [11:0] RegCntBinCycles = 12'h060;
  localparam logic [11:0] RegFirstBinLast = 12'h064;

  localparam logic [31:0] IdValue      = 32'h414B_4543;
  localparam logic [31:0] VersionValue = 32'h0001_0101;
  localparam logic [31:0] StickyMask   = 32'h0000_3FFE;

  // Edges from the edge that takes a transfer to the edge that counts it
  localparam int TransferLag = 1;

  // Run options from plusargs
  class akb_cfg;
    string       case_path = "";
    string       case_name = "";
    int unsigned seed = 1;
    string       out_dir = "";
    int          gap_pct = 20;
    int          bp_pct = 20;
    bit          stat_en = 0;
    string       test = "stream";
    longint      max_cycles = 2_000_000;
    int          stall_cycles = 20_000;
    int          max_errors = 1;
    int          limit = 0;
    int          resets = 3;
    int          pause_cycles = 100;
    longint      min_run = 0;
    longint      min_packet = 0;

    function void load();
      int value;
      void'($value$plusargs("CASE=%s", case_path));
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("OUT_DIR=%s", out_dir));
      void'($value$plusargs("GAP_PCT=%d", gap_pct));
      void'($value$plusargs("BP_PCT=%d", bp_pct));
      if ($value$plusargs("STAT=%d", value)) stat_en = value != 0;
      void'($value$plusargs("TEST=%s", test));
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      void'($value$plusargs("STALL_CYCLES=%d", stall_cycles));
      void'($value$plusargs("MAX_ERRORS=%d", max_errors));
      void'($value$plusargs("LIMIT=%d", limit));
      void'($value$plusargs("RESETS=%d", resets));
      void'($value$plusargs("PAUSE=%d", pause_cycles));
      void'($value$plusargs("MIN_RUN=%d", min_run));
      void'($value$plusargs("MIN_PACKET=%d", min_packet));
      case_name = case_path;
      for (int i = case_path.len() - 1; i >= 0; i--) begin
        if (case_path[i] == "/") begin
          case_name = case_path.substr(i + 1, case_path.len() - 1);
          break;
        end
      end
    endfunction
  endclass

  // Failure accounting shared by every component
  class akb_report;
    static int errors = 0;
    static int max_errors = 1;
    static bit stop_requested = 0;

    static function void fail(string text);
      errors++;
      $error("TB FAIL: %s", text);
      if (errors >= max_errors) stop_requested = 1;
    endfunction

    static function void note(string text);
      $display("TB NOTE: %s", text);
    endfunction
  endclass

  // Context memory checker counts, read at the end of a test
  class akb_ctx_count;
    static int slices = 0;
    static int checked_bins = 0;
    static int pending = 0;
  endclass

  // Input record walker. It follows the record layout just far enough to
  // find macroblocks, their types and their levels for coverage and for the
  // rate measurements. Anything it cannot follow makes it wait for tlast.
  class akb_record_walker;
    typedef enum int {
      WalkRecordStart,
      WalkPsEntries,
      WalkDesc1,
      WalkTail,
      WalkMbHeader,
      WalkMbBody,
      WalkDiscard
    } walk_state_e;

    walk_state_e state = WalkRecordStart;
    int          beats_left;

    // slice being walked
    int          slice_type;
    int          chroma_format;
    int          bit_depth;
    int          width_mbs;
    int          height_mbs;
    int          first_mb;
    bit          transform_8x8_mode;
    int          profile;
    int          tail_entries;
    int          mb_count_in_slice;

    // macroblock being walked
    int          mb_type;
    bit          mb_skip;
    bit          mb_pcm;
    bit          mb_t8x8;
    int          body_kind[$];
    logic [255:0] quad_beats[4];
    int          quad_fill;

    // results for the observers
    int          mbs_total;
    longint      mb_header_cycles[$];
    bit          mb_one_beat[$];
    bit          mb_skipped[$];
    bit          mb_slice_first[$];
    int          max_prefix_in_mb;
    bit          new_slice;
    bit          new_mb;
    bit          mb_done;
    int          slices_total;
    int          cabac_slices;

    localparam int BodyMotion = 0;
    localparam int BodyLuma4x4 = 1;
    localparam int BodyLuma8x8 = 2;
    localparam int BodyChromaDc = 3;
    localparam int BodyChromaAc = 4;
    localparam int BodyDc16 = 5;
    localparam int BodyPcm = 6;

    function void reset();
      state = WalkRecordStart;
      body_kind.delete();
      quad_fill = 0;
    endfunction

    // Partition predictions of B_16x8 and B_8x16 types 4 to 21, two bits per
    // partition (1 list 0, 2 list 1, 3 both), after ITU-T H.264 table 7-14
    function int b_part_lists(int t);
      int table_lists[18] = '{5, 5, 10, 10, 9, 9, 6, 6, 13, 13, 14, 14, 7, 7, 11, 11, 15, 15};
      return table_lists[t - 4];
    endfunction

    // Sub-macroblock lists of B_8x8, ITU-T H.264 table 7-18
    function int b_sub_lists(int t);
      int table_lists[13] = '{0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
      return (t < 13) ? table_lists[t] : 0;
    endfunction

    function int chroma_blocks();
      return (chroma_format == 2) ? 8 : 4;
    endfunction

    // Beats after the macroblock header; false when the type is not legal
    function bit plan_body(logic [255:0] beat);
      int slice_class = slice_type % 5;
      int intra_type = -1;
      int lists = 0;
      int cbp_luma;
      int cbp_chroma;
      bit dc16 = 0;

      body_kind.delete();
      mb_type = beat[10:5];
      mb_t8x8 = beat[11] && transform_8x8_mode;
      cbp_luma = beat[15:12];
      cbp_chroma = beat[17:16];
      mb_pcm = 0;

      case (slice_class)
        2: begin
          if (mb_type > 25) return 0;
          intra_type = mb_type;
        end
        0: begin
          if (mb_type > 30) return 0;
          if (mb_type >= 5) intra_type = mb_type - 5;
          else lists = 1;
        end
        1: begin
          if (mb_type > 48) return 0;
          if (mb_type >= 23) intra_type = mb_type - 23;
          else if (mb_type == 0) lists = 0;
          else if (mb_type <= 3) lists = mb_type;
          else if (mb_type <= 21) lists = b_part_lists(mb_type) | (b_part_lists(mb_type) >> 2);
          else for (int i = 0; i < 4; i++) lists |= b_sub_lists(beat[25+4*i +: 4]);
          lists &= 3;
        end
        default: return 0;
      endcase

      if (intra_type == 25) begin
        mb_pcm = 1;
        repeat (16 + (chroma_format == 0 ? 0 : (chroma_format == 1 ? 8 : 16))) body_kind.push_back(BodyPcm);
        return 1;
      end
      if (intra_type >= 1) begin
        dc16 = 1;
        cbp_luma = (intra_type >= 13) ? 15 : 0;
        cbp_chroma = ((intra_type - 1) / 4) % 3;
        mb_t8x8 = 0;
      end
      if (chroma_format == 0) cbp_chroma = 0;
      if (cbp_chroma == 3) return 0;

      if (lists & 1) repeat (2) body_kind.push_back(BodyMotion);
      if (lists & 2) repeat (2) body_kind.push_back(BodyMotion);
      if (dc16) body_kind.push_back(BodyDc16);
      for (int q = 0; q < 4; q++) begin
        if (cbp_luma[q]) repeat (4) body_kind.push_back(mb_t8x8 ? BodyLuma8x8 : BodyLuma4x4);
      end
      if (cbp_chroma != 0) repeat (2) body_kind.push_back(BodyChromaDc);
      if (cbp_chroma == 2) repeat (2 * chroma_blocks()) body_kind.push_back(BodyChromaAc);
      return 1;
    endfunction

    // Largest level_prefix of one residual block, ITU-T H.264 clause 9.2.2.1
    function int block_max_prefix(int levels[16], int count);
      int nonzero[$];
      int trailing_ones = 0;
      int suffix_length;
      int worst = -1;

      for (int i = count - 1; i >= 0; i--) if (levels[i] != 0) nonzero.push_back(levels[i]);
      foreach (nonzero[i]) begin
        if (trailing_ones < 3 && i == trailing_ones && (nonzero[i] == 1 || nonzero[i] == -1)) trailing_ones++;
      end
      suffix_length = (nonzero.size() > 10 && trailing_ones < 3) ? 1 : 0;

      for (int i = trailing_ones; i < nonzero.size(); i++) begin
        int level = nonzero[i];
        int magnitude = (level < 0) ? -level : level;
        int level_code = (level > 0) ? 2 * level - 2 : -2 * level - 1;
        int prefix;
        int base;

        if (i == trailing_ones && trailing_ones < 3) level_code -= 2;
        base = (15 << suffix_length) + ((suffix_length == 0) ? 15 : 0);
        if (suffix_length == 0 && level_code < 14) prefix = level_code;
        else if (suffix_length == 0 && level_code < 30) prefix = 14;
        else if (suffix_length > 0 && level_code < (15 << suffix_length)) prefix = level_code >> suffix_length;
        else if (level_code - base < 4096) prefix = 15;
        else begin
          prefix = 16;
          while (level_code - base >= (1 << (prefix - 2)) - 4096) prefix++;
        end
        if (prefix > worst) worst = prefix;

        if (suffix_length == 0) suffix_length = 1;
        if (magnitude > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
      end
      return worst;
    endfunction

    function void scan_levels(int kind, logic [255:0] beat);
      int levels[16];
      int count = 16;
      int prefix;

      if (kind == BodyLuma8x8) begin
        quad_beats[quad_fill] = beat;
        quad_fill++;
        if (quad_fill < 4) return;
        quad_fill = 0;
        for (int part = 0; part < 4; part++) begin
          for (int k = 0; k < 16; k++) begin
            int position = 4 * k + part;
            levels[k] = $signed(quad_beats[position / 16][16*(position%16) +: 16]);
          end
          prefix = block_max_prefix(levels, 16);
          if (prefix > max_prefix_in_mb) max_prefix_in_mb = prefix;
        end
        return;
      end
      for (int n = 0; n < 16; n++) levels[n] = $signed(beat[16*n +: 16]);
      if (kind == BodyChromaDc) count = (chroma_format == 2) ? 8 : 4;
      prefix = block_max_prefix(levels, count);
      if (prefix > max_prefix_in_mb) max_prefix_in_mb = prefix;
    endfunction

    // Walk one accepted beat
    function void push(logic [255:0] beat, bit last, longint cycle);
      new_slice = 0;
      new_mb = 0;
      mb_done = 0;
      case (state)
        WalkRecordStart: begin
          if (beat[3:0] == 4'd1) begin
            beats_left = (beat[41:32] + 3) / 4;
            state = WalkPsEntries;
          end else if (beat[3:0] == 4'd2) begin
            profile = beat[26:19];
            chroma_format = beat[28:27];
            bit_depth = 8 + beat[31:29];
            width_mbs = beat[44:35] + 1;
            height_mbs = beat[54:45] + 1;
            first_mb = beat[72:55];
            slice_type = beat[76:73];
            transform_8x8_mode = beat[187];
            tail_entries = beat[198:189];
            if (beat[159]) cabac_slices++;
            mb_count_in_slice = 0;
            slices_total++;
            new_slice = 1;
            state = WalkDesc1;
          end else begin
            state = WalkDiscard;
          end
        end
        WalkPsEntries: begin
          beats_left--;
        end
        WalkDesc1: begin
          beats_left = (tail_entries + 3) / 4;
          state = (beats_left == 0) ? WalkMbHeader : WalkTail;
        end
        WalkTail: begin
          beats_left--;
          if (beats_left == 0) state = WalkMbHeader;
        end
        WalkMbHeader: begin
          if (beat[3:0] != 4'd3) begin
            state = WalkDiscard;
          end else begin
            mbs_total++;
            mb_count_in_slice++;
            mb_header_cycles.push_back(cycle);
            max_prefix_in_mb = -1;
            mb_skip = beat[4];
            new_mb = 1;
            quad_fill = 0;
            if (mb_skip) body_kind.delete();
            else if (!plan_body(beat)) state = WalkDiscard;
            mb_skipped.push_back(mb_skip);
            mb_slice_first.push_back(mb_count_in_slice == 1);
            mb_one_beat.push_back(state != WalkDiscard && body_kind.size() == 0);
            if (state != WalkDiscard && body_kind.size() != 0) state = WalkMbBody;
            else if (state != WalkDiscard) mb_done = 1;
          end
        end
        WalkMbBody: begin
          int kind = body_kind.pop_front();
          if (kind != BodyMotion && kind != BodyPcm) scan_levels(kind, beat);
          if (body_kind.size() == 0) begin
            state = WalkMbHeader;
            mb_done = 1;
          end
        end
        default: ;
      endcase
      if (last) state = WalkRecordStart;
    endfunction
  endclass

  // Cover points of the test plan
  class akb_coverage;
    int slice_class;
    int chroma_format;
    int bit_depth;
    bit width_one;
    bit mid_row_start;
    int mb_kind;
    bit t8x8;
    int level_prefix;
    int error_code;
    bit bp_half_packet;
    bit reset_in_packet;
    bit collide_counter;
    bit collide_sticky;

    covergroup cg_slice;
      cp_type: coverpoint slice_class {
        bins p = {0};
        bins b = {1};
        bins i = {2};
      }
      cp_chroma: coverpoint chroma_format {
        bins c400 = {0};
        bins c420 = {1};
        bins c422 = {2};
      }
      cp_depth: coverpoint bit_depth {
        bins d8 = {8};
        bins d9 = {9};
        bins d10 = {10};
      }
      cp_width_one: coverpoint width_one;
      cp_mid_row: coverpoint mid_row_start;
      x_format: cross cp_type, cp_chroma, cp_depth;
    endgroup

    // mb_kind is 64 * slice class + mb_type, 255 for a skip
    covergroup cg_mb;
      cp_mb: coverpoint mb_kind {
        bins p_types[] = {[0:30]};
        bins b_types[] = {[64:112]};
        bins i_types[] = {[128:153]};
        bins skip = {255};
      }
      cp_t8x8: coverpoint t8x8;
    endgroup

    covergroup cg_level;
      cp_prefix: coverpoint level_prefix {
        bins short_codes = {[0:13]};
        bins escape_14 = {14};
        bins escape_15 = {15};
        bins escape_long[] = {[16:19]};
      }
    endgroup

    covergroup cg_error;
      cp_code: coverpoint error_code {
        bins codes[] = {[1:13]};
      }
    endgroup

    covergroup cg_traffic;
      cp_bp_half: coverpoint bp_half_packet {
        bins hit = {1};
      }
      cp_reset_mid: coverpoint reset_in_packet {
        bins hit = {1};
      }
      cp_counter_collide: coverpoint collide_counter {
        bins hit = {1};
      }
      cp_sticky_collide: coverpoint collide_sticky {
        bins hit = {1};
      }
    endgroup

    function new();
      cg_slice = new;
      cg_mb = new;
      cg_level = new;
      cg_error = new;
      cg_traffic = new;
    endfunction

    function void sample_walker(akb_record_walker walker);
      if (walker.new_slice) begin
        slice_class = walker.slice_type % 5;
        chroma_format = walker.chroma_format;
        bit_depth = walker.bit_depth;
        width_one = walker.width_mbs == 1;
        mid_row_start = (walker.first_mb % walker.width_mbs) != 0;
        cg_slice.sample();
      end
      if (walker.new_mb) begin
        mb_kind = walker.mb_skip ? 255 : 64 * (walker.slice_type % 5) + walker.mb_type;
        t8x8 = walker.mb_t8x8 && !walker.mb_skip;
        cg_mb.sample();
      end
    endfunction

    function void sample_prefix(int prefix);
      if (prefix < 0) return;
      level_prefix = prefix;
      cg_level.sample();
    endfunction

    function void sample_errors(logic [31:0] sticky);
      for (int code = 1; code <= 13; code++) begin
        if (sticky[code]) begin
          error_code = code;
          cg_error.sample();
        end
      end
    endfunction

    function void sample_traffic(bit bp_half, bit reset_mid, bit counter, bit sticky);
      bp_half_packet = bp_half;
      reset_in_packet = reset_mid;
      collide_counter = counter;
      collide_sticky = sticky;
      cg_traffic.sample();
    endfunction

    function void print();
      $display("COVER slice %0.1f mb %0.1f level %0.1f error %0.1f traffic %0.1f",
               cg_slice.get_coverage(), cg_mb.get_coverage(), cg_level.get_coverage(),
               cg_error.get_coverage(), cg_traffic.get_coverage());
    endfunction
  endclass

  // State shared by the agents: model, counts and event logs
  class akb_board;
    chandle          model;
    akb_cfg          cfg;
    akb_coverage     cov;
    akb_record_walker walker;

    // counts since the last reset or counter clear
    longint          in_beats;
    longint          out_beats;
    longint          out_bytes;
    longint          in_beats_total;

    // handshake log for the counter collision checks, by edge number
    longint          in_cycles[$];
    longint          out_cycles[$];
    int              out_keep_bytes[$];

    // counter baselines at the last clear, for the model's counts
    longint          base_nals;
    longint          base_slices;
    longint          base_mbs;
    longint          base_aborts;
    longint          base_bins;
    longint          base_packets;

    // packet checks
    int              packets_checked;
    int              packets_aborted;
    int              packets_cut;
    bit              stat_expected;
    longint          slice_len_queue[$];
    longint          stat_bytes_queue[$];
    int              stat_checked;
    int              stat_rejected;
    longint          longest_packet;
    int              stream_handle[int];
    longint          last_progress;
    int              reset_count;

    function new(akb_cfg cfg, akb_coverage cov);
      this.cfg = cfg;
      this.cov = cov;
      walker = new;
    endfunction

    function void clear_counts();
      in_beats = 0;
      out_beats = 0;
      out_bytes = 0;
      in_cycles.delete();
      out_cycles.delete();
      out_keep_bytes.delete();
      base_nals = 0;
      base_slices = 0;
      base_mbs = 0;
      base_aborts = 0;
      base_bins = 0;
    endfunction

    function void on_reset();
      akb_model_dpi_reset(model);
      clear_counts();
      slice_len_queue.delete();
      stat_bytes_queue.delete();
      walker.reset();
      reset_count++;
    endfunction

    function void push_beat(logic [255:0] beat, bit last, longint cycle);
      akb_model_dpi_push_beat(model, beat, last);
      in_beats++;
      in_beats_total++;
      in_cycles.push_back(cycle);
      last_progress = cycle;
      walker.push(beat, last, cycle);
      cov.sample_walker(walker);
      if (walker.mb_done) cov.sample_prefix(walker.max_prefix_in_mb);
    endfunction

    function void pair_slice_bytes();
      while (slice_len_queue.size() != 0 && stat_bytes_queue.size() != 0) begin
        longint packet_len = slice_len_queue.pop_front();
        longint record_bytes = stat_bytes_queue.pop_front();
        if (packet_len != record_bytes)
          akb_report::fail($sformatf("slice statistics record says %0d bytes, its packet had %0d",
                                     record_bytes, packet_len));
      end
    endfunction

    function void write_stream(int tag, byte unsigned data[$]);
      int handle;
      if (cfg.out_dir == "") return;
      if (!stream_handle.exists(tag)) begin
        handle = $fopen($sformatf("%s/stream_%0d.264", cfg.out_dir, tag), "wb");
        if (handle == 0) begin
          akb_report::fail($sformatf("cannot write %s/stream_%0d.264", cfg.out_dir, tag));
          return;
        end
        stream_handle[tag] = handle;
      end
      handle = stream_handle[tag];
      foreach (data[i]) $fwrite(handle, "%c", data[i]);
    endfunction

    function void close_streams();
      foreach (stream_handle[tag]) $fclose(stream_handle[tag]);
      stream_handle.delete();
    endfunction

    function longint model_count(string name);
      return akb_model_dpi_count(model, name);
    endfunction
  endclass

  // Record source on s_axis
  class akb_source;
    virtual akb_tb_if vif;
    akb_board     board;
    akb_cfg       cfg;
    chandle       gen;

    logic [255:0] beat;
    bit           beat_last;
    bit           have_beat;
    bit           gen_done;
    bit           enabled;
    bit           record_start = 1;
    bit           skip_to_record;
    int           gap_pct;
    int           beats_fetched;

    // hold_cabac stops the input before every CABAC slice descriptor until
    // the test sets pass_slice
    bit           hold_cabac;
    bit           held;
    bit           pass_slice;

    function new(virtual akb_tb_if vif, akb_board board, akb_cfg cfg, chandle gen);
      this.vif = vif;
      this.board = board;
      this.cfg = cfg;
      this.gen = gen;
      gap_pct = cfg.gap_pct;
    endfunction

    function bit done();
      return gen_done && !have_beat;
    endfunction

    // A reset cuts the record in flight; the rest of it is dropped so that
    // the first beat after reset opens a record.
    function void cut();
      if (have_beat && !record_start) begin
        have_beat = 0;
        skip_to_record = !beat_last;
      end else if (!have_beat && !record_start) begin
        skip_to_record = 1;
      end
      record_start = 1;
    endfunction

    function void fetch();
      bit [255:0] data;
      bit last;
      while (!have_beat && !gen_done) begin
        if (akb_gen_dpi_next(gen, data, last) == 0) begin
          gen_done = 1;
        end else if (skip_to_record) begin
          if (last) skip_to_record = 0;
        end else begin
          beat = data;
          beat_last = last;
          have_beat = 1;
          beats_fetched++;
        end
      end
    endfunction

    task run();
      bit accepted;
      bit holding;
      bit driving;
      forever begin
        @(posedge vif.clk);

        // Offer junk while the block is in reset; none of it may be taken
        if (!vif.rst_n || vif.released < 1) begin
          vif.s_tvalid <= $urandom();
          vif.s_tdata <= {8{$urandom()}};
          vif.s_tlast <= $urandom();
          driving = 0;
          continue;
        end
        accepted = 0;
        if (vif.s_tvalid === 1'b1 && vif.s_tready === 1'b1 && vif.released >= 2) begin
          if (record_start && beat[3:0] == 4'd2 && beat[159]) pass_slice = 0;
          board.push_beat(beat, beat_last, vif.cycle);
          record_start = beat_last;
          have_beat = 0;
          accepted = 1;
        end
        if (enabled && !have_beat) fetch();
        holding = driving && !accepted;
        held = hold_cabac && !holding && have_beat && record_start && beat[3:0] == 4'd2 && beat[159] && !pass_slice;
        if (vif.released >= 1 && have_beat && enabled && !held && (holding || $urandom_range(99) >= gap_pct)) begin
          vif.s_tvalid <= 1'b1;
          vif.s_tdata <= beat;
          vif.s_tlast <= beat_last;
          driving = 1;
        end else if (!holding || !have_beat) begin
          vif.s_tvalid <= 1'b0;
          driving = 0;
          vif.s_tdata <= $urandom();
          vif.s_tlast <= 1'b0;
        end
      end
    endtask
  endclass

  // One packet as the block sent it
  class akb_packet;
    byte unsigned data[$];
    int           tag;
    bit           aborted;
    int           index;
    longint       beats_in;
  endclass

  // NAL packet sink on m_axis
  class akb_sink;
    virtual akb_tb_if vif;
    akb_board     board;
    akb_cfg       cfg;
    int           bp_pct;

    byte unsigned bytes[$];
    int           tag;
    bit           in_packet;
    bit           cut_allowed;
    int           packet_index;
    akb_packet    finished[$];

    function new(virtual akb_tb_if vif, akb_board board, akb_cfg cfg);
      this.vif = vif;
      this.board = board;
      this.cfg = cfg;
      bp_pct = cfg.bp_pct;
    endfunction

    // The sink is not reset with the block, as a downstream unit would not be
    function void note_reset();
      if (in_packet) cut_allowed = 1;
      if (finished.size() != 0)
        akb_report::note($sformatf("reset drops %0d packets that the model had not closed yet", finished.size()));
      finished.delete();
    endfunction

    function string hex_window(const ref byte unsigned data[$], input int centre);
      string text = "";
      int first = (centre > 8) ? centre - 8 : 0;
      for (int i = first; i < data.size() && i < centre + 8; i++)
        text = {text, $sformatf("%s%02x", (i == centre) ? "[" : " ", data[i]), (i == centre) ? "]" : ""};
      return text;
    endfunction

    // Emulation prevention seen from outside: no start-code prefix in the
    // payload, and every 00 00 03 is followed by a byte of 0 to 3
    function void check_payload(bit aborted);
      for (int i = 5; i + 2 < bytes.size(); i++) begin
        if (bytes[i] == 0 && bytes[i+1] == 0 && bytes[i+2] < 3) begin
          akb_report::fail($sformatf("packet %0d tag %0d: start-code prefix 00 00 %02x at byte %0d",
                                     packet_index, tag, bytes[i+2], i));
          return;
        end
        if (bytes[i] == 0 && bytes[i+1] == 0 && bytes[i+2] == 3 && i + 3 < bytes.size() && bytes[i+3] > 3) begin
          akb_report::fail($sformatf("packet %0d tag %0d: 00 00 03 %02x at byte %0d",
                                     packet_index, tag, bytes[i+3], i));
          return;
        end
      end
      if (!aborted && bytes.size() > 5 && bytes[bytes.size()-1] == 0)
        akb_report::fail($sformatf("packet %0d tag %0d ends in a zero byte", packet_index, tag));
    endfunction

    // Compare the oldest finished packet with the oldest model packet. The
    // model may close a packet later than the block does (an abort found by
    // the coder), so packets wait here until the model has one.
    function void match();
      while (finished.size() != 0 && akb_model_dpi_nal_ready(board.model) != 0) compare(finished.pop_front());
    endfunction

    function void compare(akb_packet packet);
      int exp_len;
      int exp_min;
      int exp_tag;
      bit exp_aborted;
      byte unsigned expected[$];
      int diff = -1;
      bit length_ok;
      int nal_type = (packet.data.size() > 4) ? packet.data[4] & 8'h1F : -1;

      exp_len = akb_model_dpi_nal_len(board.model);
      exp_min = akb_model_dpi_nal_min_len(board.model);
      exp_tag = akb_model_dpi_nal_tag(board.model);
      exp_aborted = akb_model_dpi_nal_aborted(board.model) != 0;
      for (int i = 0; i < exp_len; i++) expected.push_back(akb_model_dpi_nal_byte(board.model, i));
      akb_model_dpi_nal_pop(board.model);

      if (exp_aborted && exp_min != exp_len) length_ok = packet.data.size() >= exp_min && packet.data.size() <= exp_len;
      else length_ok = packet.data.size() == exp_len;
      for (int i = 0; i < packet.data.size() && i < exp_len; i++) begin
        if (packet.data[i] != expected[i]) begin
          diff = i;
          break;
        end
      end
      if (diff < 0 && !length_ok) diff = (packet.data.size() < exp_len) ? packet.data.size() : exp_len;

      if (packet.tag != exp_tag || packet.aborted != exp_aborted || !length_ok || diff >= 0) begin
        string text;
        text = $sformatf("packet %0d (case %s seed %0d, beats in %0d): tag %0d expected %0d, aborted %0d expected %0d, length %0d expected %0d",
                         packet.index, cfg.case_name, cfg.seed, packet.beats_in, packet.tag, exp_tag, packet.aborted,
                         exp_aborted, packet.data.size(), exp_len);
        if (exp_min != exp_len) text = {text, $sformatf(" (at least %0d)", exp_min)};
        if (nal_type >= 0) text = {text, $sformatf(", nal_unit_type %0d", nal_type)};
        if (diff >= 0) begin
          text = {text, $sformatf(", first difference at byte %0d: expected %s, got %s", diff,
                                  (diff < exp_len) ? $sformatf("%02x", expected[diff]) : "end",
                                  (diff < packet.data.size()) ? $sformatf("%02x", packet.data[diff]) : "end")};
          text = {text, "\n  expected:", hex_window(expected, diff), "\n  actual:  ", hex_window(packet.data, diff)};
        end
        akb_report::fail(text);
      end

      board.packets_checked++;
      if (packet.aborted) board.packets_aborted++;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.released >= 2 && vif.m_tvalid === 1'b1 && vif.m_tready !== 1'b1 && in_packet)
          board.cov.sample_traffic(1, 0, 0, 0);
        if (vif.released >= 2 && vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) take_beat();
        match();
        vif.m_tready <= ($urandom_range(99) >= bp_pct);
      end
    endtask

    function void take_beat();
      logic [7:0] keep = vif.m_tkeep;
      board.out_beats++;
      board.out_cycles.push_back(vif.cycle);
      board.out_keep_bytes.push_back($countones(keep));
      board.last_progress = vif.cycle;

      if (vif.m_tuser[8]) begin
        if (in_packet) begin
          if (cut_allowed) board.packets_cut++;
          else akb_report::fail($sformatf("packet %0d tag %0d: start of packet after %0d bytes without tlast",
                                          packet_index, tag, bytes.size()));
        end
        bytes.delete();
        in_packet = 1;
        cut_allowed = 0;
        tag = vif.m_tuser[7:0];
      end else if (!in_packet) begin
        akb_report::fail($sformatf("m_axis beat outside a packet (tuser %03x)", vif.m_tuser));
        return;
      end else if (vif.m_tuser[7:0] != tag) begin
        akb_report::fail($sformatf("packet %0d: tag changed from %0d to %0d inside the packet",
                                   packet_index, tag, vif.m_tuser[7:0]));
      end

      for (int i = 0; i < 8; i++) begin
        if (keep[i]) begin
          bytes.push_back(vif.m_tdata[8*i +: 8]);
          board.out_bytes++;
        end
      end

      if (vif.m_tlast) begin
        akb_packet packet = new;
        int nal_type = (bytes.size() > 4) ? bytes[4] & 8'h1F : -1;
        check_payload(vif.m_tuser[9]);
        packet.data = bytes;
        packet.tag = tag;
        packet.aborted = vif.m_tuser[9];
        packet.index = packet_index;
        packet.beats_in = board.in_beats_total;
        finished.push_back(packet);
        if (bytes.size() > board.longest_packet) board.longest_packet = bytes.size();

        // the stream files take the block's own bytes, so the decoder check
        // does not depend on the model
        if (!packet.aborted) board.write_stream(packet.tag, packet.data);
        if (board.stat_expected && (nal_type == 1 || nal_type == 5)) begin
          board.slice_len_queue.push_back(bytes.size());
          board.pair_slice_bytes();
        end
        packet_index++;
        in_packet = 0;
        bytes.delete();
      end
    endfunction
  endclass

  // Statistics sink on stat_axis
  class akb_stat_sink;
    virtual akb_tb_if vif;
    akb_board     board;
    int           bp_pct;
    int           record_index;
    logic [63:0]  received[$];

    function new(virtual akb_tb_if vif, akb_board board, int bp_pct);
      this.vif = vif;
      this.board = board;
      this.bp_pct = bp_pct;
    endfunction

    function string describe(logic [63:0] record);
      if (record[1:0] == 2'd1)
        return $sformatf("macroblock tag %0d address %0d bits %0d skipped %0d", record[9:2], record[27:10],
                         record[47:28], record[48]);
      if (record[1:0] == 2'd2)
        return $sformatf("slice tag %0d aborted %0d rejected %0d bytes %0d macroblocks %0d", record[9:2], record[10],
                         record[11], record[43:12], record[61:44]);
      return "unknown kind";
    endfunction

    function void check(logic [63:0] actual);
      logic [63:0] expected;
      logic [63:0] mask = '1;
      int unsigned min_bytes;

      expected = akb_model_dpi_stat_peek(board.model);
      min_bytes = akb_model_dpi_stat_min_bytes(board.model);
      akb_model_dpi_stat_pop(board.model);

      // A rejected descriptor has no packet to pair with, and its record must
      // come exactly in its descriptor's place among the others.
      if (expected[1:0] == 2'd2 && expected[11]) begin
        if (actual[1:0] != 2'd2 || !actual[11])
          akb_report::fail($sformatf("statistics record %0d: the record of the rejected descriptor (tag %0d) is missing or out of order, got %s",
                                     record_index, expected[9:2], describe(actual)));
        board.stat_rejected++;
      end else if (actual[1:0] == 2'd2 && actual[11]) begin
        akb_report::fail($sformatf("statistics record %0d: rejected record (tag %0d) where the model has %s",
                                   record_index, actual[9:2], describe(expected)));
      end

      // An aborted slice whose end is not fixed has a range of byte counts;
      // the exact count is matched against its packet instead.
      if (expected[1:0] == 2'd2 && !expected[11]) begin
        mask[43:12] = '0;
        if (actual[43:12] < min_bytes || actual[43:12] > expected[43:12])
          akb_report::fail($sformatf("statistics record %0d: slice bytes %0d outside %0d to %0d",
                                     record_index, actual[43:12], min_bytes, expected[43:12]));
        board.stat_bytes_queue.push_back(actual[43:12]);
        board.pair_slice_bytes();
      end
      if ((actual & mask) != (expected & mask))
        akb_report::fail($sformatf("statistics record %0d (case %s seed %0d): expected %016x (%s), got %016x (%s)",
                                   record_index, board.cfg.case_name, board.cfg.seed, expected, describe(expected),
                                   actual, describe(actual)));
      board.stat_checked++;
      record_index++;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!board.stat_expected) begin
          while (akb_model_dpi_stat_ready(board.model) != 0) akb_model_dpi_stat_pop(board.model);
        end
        if (vif.released >= 2 && vif.st_tvalid === 1'b1 && vif.st_tready === 1'b1) begin
          board.last_progress = vif.cycle;
          if (!board.stat_expected) akb_report::fail($sformatf("statistics record %016x while STAT_EN is clear", vif.st_tdata));
          else received.push_back(vif.st_tdata);
        end

        // records wait until the model has made theirs
        while (received.size() != 0 && akb_model_dpi_stat_ready(board.model) != 0) check(received.pop_front());
        vif.st_tready <= ($urandom_range(99) >= bp_pct);
      end
    endtask
  endclass

  // APB4 requester
  class akb_apb;
    virtual akb_tb_if vif;
    logic [31:0]  rdata;
    bit           slverr;
    longint       access_cycle;
    time          access_time = -1;

    // The failure dump takes the bus over from the test once its access ends
    bit           busy;
    bit           locked;

    function new(virtual akb_tb_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    // Setup and access phases; returns at the completing edge, so a call made
    // at once after another runs back to back
    task access(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strb, bit owner = 0);
      int waited = 0;
      while ((locked && !owner) || (busy && owner)) @(posedge vif.clk);
      busy = 1;
      if ($time != access_time) @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? data : $urandom();
      vif.pstrb <= write ? strb : 4'b0000;
      vif.pprot <= $urandom();
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        waited++;
        if (waited > 16) begin
          akb_report::fail($sformatf("APB access to %03x never completed", addr));
          break;
        end
      end while (vif.pready !== 1'b1);
      rdata = vif.prdata;
      slverr = vif.pslverr;
      access_cycle = vif.cycle;
      access_time = $time;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      busy = 0;
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      access(addr, 0, '0, '0);
      data = rdata;
      if (slverr) akb_report::fail($sformatf("read of %03x completed with pslverr", addr));
    endtask

    task write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      access(addr, 1, data, strb);
      if (slverr) akb_report::fail($sformatf("write of %03x completed with pslverr", addr));
    endtask

    task expect_read(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask, string what);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask))
        akb_report::fail($sformatf("%s: register %03x reads %08x, expected %08x (mask %08x)",
                                   what, addr, data, expected, mask));
    endtask
  endclass

  // Environment and tests
  class akb_env;
    virtual akb_tb_if vif;
    akb_cfg       cfg;
    akb_coverage  cov;
    akb_board     board;
    akb_source    source;
    akb_sink      sink;
    akb_stat_sink stat_sink;
    akb_apb       apb;
    chandle       gen;
    int           param_max_width;
    bit           param_cabac;
    bit           param_t8x8;
    bit           param_high422;
    logic [31:0]  irq_enable;
    bit           counter_collided;
    bit           sticky_collided;

    // collision test state by counter: input beats, output beats, bytes
    longint       clear_edge[3];
    bit           collided[3];

    function new(virtual akb_tb_if vif, int max_width, bit cabac, bit t8x8, bit high422);
      this.vif = vif;
      param_max_width = max_width;
      param_cabac = cabac;
      param_t8x8 = t8x8;
      param_high422 = high422;
      cfg = new;
      cfg.load();
      akb_report::max_errors = cfg.max_errors;
      cov = new;
      board = new(cfg, cov);
    endfunction

    function void build();
      if (cfg.case_path == "") $fatal(1, "no +CASE given");
      gen = akb_gen_dpi_new(cfg.case_path, cfg.seed);
      if (gen == null) $fatal(1, "case %s could not be opened", cfg.case_path);
      check_param("MAX_WIDTH_MBS", param_max_width);
      check_param("TRANSFORM_8X8_EN", param_t8x8);
      check_param("HIGH422_EN", param_high422);

      check_param("CABAC_EN", param_cabac);
      board.model = akb_model_dpi_new(param_max_width, param_cabac, param_t8x8, param_high422);
      source = new(vif, board, cfg, gen);
      sink = new(vif, board, cfg);
      stat_sink = new(vif, board, cfg.bp_pct);
      apb = new(vif);
    endfunction

    function void check_param(string name, int value);
      int wanted = akb_gen_dpi_param(gen, name);
      if (wanted != value)
        $fatal(1, "case %s wants %s=%0d, the block is built with %0d", cfg.case_name, name, wanted, value);
    endfunction

    // Reset pulse; release_offset is in ps from a rising edge (may be negative)
    task pulse_reset(int cycles, int release_offset_ps = 300);
      bit mid_packet = sink.in_packet;
      #($urandom_range(1500) * 1ps);
      vif.rst_n = 1'b0;
      board.on_reset();
      board.stat_expected = 0;
      source.cut();
      sink.note_reset();
      stat_sink.received.delete();
      apb.idle();
      cov.sample_traffic(0, mid_packet, 0, 0);

      // APB writes to CTRL and IRQ_EN during reset must have no effect
      repeat (cycles) begin
        @(posedge vif.clk);
        vif.psel <= $urandom();
        vif.penable <= $urandom();
        vif.pwrite <= 1'b1;
        vif.paddr <= $urandom_range(1) ? RegCtrl : RegIrqEn;
        vif.pwdata <= $urandom();
        vif.pstrb <= 4'hF;
      end
      apb.idle();
      if (release_offset_ps < 0) begin
        @(negedge vif.clk);
        #(1000ps + release_offset_ps * 1ps);
      end else begin
        @(posedge vif.clk);
        #(release_offset_ps * 1ps);
      end
      vif.rst_n = 1'b1;
    endtask

    task wait_released();
      while (vif.released < 2) @(posedge vif.clk);
    endtask

    // Watchdog: no handshake for stall_cycles while work is pending is a hang
    task watchdog();
      forever begin
        @(posedge vif.clk);
        if (vif.cycle > cfg.max_cycles) begin
          dump_state("cycle limit");
          $fatal(1, "WATCHDOG: cycle limit %0d reached", cfg.max_cycles);
        end
        if (vif.cycle - board.last_progress > cfg.stall_cycles && work_pending()) begin
          dump_state("no progress");
          $fatal(1, "WATCHDOG: no progress for %0d cycles", cfg.stall_cycles);
        end
        if (akb_report::stop_requested) begin
          dump_errors();
          summary();
          $fatal(1, "stopped after %0d failures", akb_report::errors);
        end
      end
    endtask

    // Error registers of both sides, to go with a failure report
    task dump_errors();
      logic [31:0] sticky;
      logic [31:0] first;
      logic [31:0] first_mb;
      logic [31:0] coder;
      apb.locked = 1;
      apb.access(RegErrSticky, 0, '0, '0, 1);
      sticky = apb.rdata;
      apb.access(RegErrFirst, 0, '0, '0, 1);
      first = apb.rdata;
      apb.access(RegErrFirstMb, 0, '0, '0, 1);
      first_mb = apb.rdata;
      $display("TB ERRORS block: ERR_STICKY %08x, first code %0d tag %0d macroblock %0d (valid %0d)",
               sticky, first[3:0], first[15:8], first_mb[17:0], first[31]);
      first = akb_model_dpi_err_first(board.model);
      $display("TB ERRORS model: ERR_STICKY %08x, first code %0d tag %0d macroblock %0d (valid %0d)",
               akb_model_dpi_err_sticky(board.model), first[3:0], first[15:8],
               akb_model_dpi_err_first_mb(board.model), first[31]);
      first = akb_model_dpi_err_first_ingress(board.model);
      coder = akb_model_dpi_err_first_coder(board.model);
      $display("TB ERRORS model, first ingress error: code %0d tag %0d macroblock %0d (valid %0d)", first[3:0],
               first[15:8], akb_model_dpi_err_first_ingress_mb(board.model), first[31]);
      $display("TB ERRORS model, first coder error: code %0d tag %0d macroblock %0d (valid %0d)", coder[3:0],
               coder[15:8], akb_model_dpi_err_first_coder_mb(board.model), coder[31]);
    endtask

    function bit work_pending();
      return (source.enabled && !source.done()) || akb_model_dpi_nal_ready(board.model) != 0 || sink.in_packet
          || (board.stat_expected && akb_model_dpi_stat_ready(board.model) != 0);
    endfunction

    function void dump_state(string why);
      $display("TB STATE (%s) at cycle %0d: beats in %0d, beats fetched %0d, source done %0d, packets checked %0d",
               why, vif.cycle, board.in_beats_total, source.beats_fetched, source.done(), board.packets_checked);
      if (akb_model_dpi_nal_ready(board.model) != 0)
        $display("  model packet waiting: tag %0d, %0d bytes, aborted %0d, %0d packets queued",
                 akb_model_dpi_nal_tag(board.model), akb_model_dpi_nal_len(board.model),
                 akb_model_dpi_nal_aborted(board.model), akb_model_dpi_nal_ready(board.model));
      if (sink.in_packet) $display("  DUT packet open: tag %0d, %0d bytes so far", sink.tag, sink.bytes.size());
      if (board.stat_expected && akb_model_dpi_stat_ready(board.model) != 0)
        $display("  model statistics record waiting: %s, %0d records queued",
                 stat_sink.describe(akb_model_dpi_stat_peek(board.model)), akb_model_dpi_stat_ready(board.model));
      $display("  ports: s_tvalid %b s_tready %b m_tvalid %b m_tready %b stat_tvalid %b",
               vif.s_tvalid, vif.s_tready, vif.m_tvalid, vif.m_tready, vif.st_tvalid);
    endfunction

    task start_agents();
      fork
        source.run();
        sink.run();
        stat_sink.run();
        watchdog();
      join_none
    endtask

    // Programming before traffic
    task setup_block();
      logic [31:0] ctrl = 32'h1 | (cfg.stat_en ? 32'h2 : 32'h0);
      irq_enable = $urandom() & StickyMask;
      apb.write(RegCtrl, ctrl);
      apb.write(RegIrqEn, irq_enable);
      board.stat_expected = cfg.stat_en;
    endtask

    task run_traffic();
      source.enabled = 1;
      board.last_progress = vif.cycle;
      wait_drained();
    endtask

    task wait_drained();
      int quiet = 0;
      while (quiet < 64) begin
        @(posedge vif.clk);
        if (work_pending() || vif.m_tvalid === 1'b1 || vif.st_tvalid === 1'b1) quiet = 0;
        else quiet++;
      end
    endtask

    // Registers against the model and the testbench counts
    task check_counters(string what);
      logic [31:0] sticky;
      apb.expect_read(RegCntNals, board.model_count("NALS") - board.base_nals, '1, {what, " CNT_NALS"});
      apb.expect_read(RegCntSlices, board.model_count("SLICES") - board.base_slices, '1, {what, " CNT_SLICES"});
      apb.expect_read(RegCntMbs, board.model_count("MBS") - board.base_mbs, '1, {what, " CNT_MBS"});
      apb.expect_read(RegCntAborts, board.model_count("ABORTS") - board.base_aborts, '1, {what, " CNT_ABORTS"});
      if (board.walker.cabac_slices != 0) check_bins(what);
      if (board.walker.cabac_slices == 0) begin
        apb.expect_read(RegCntBins, 32'd0, '1, {what, " CNT_BINS"});
        apb.expect_read(RegCntBinCycles, 32'd0, '1, {what, " CNT_BIN_CYCLES"});
        apb.expect_read(RegFirstBinLast, 32'd0, '1, {what, " FIRST_BIN_LAST"});
      end
      apb.expect_read(RegCntInBeats, board.in_beats, '1, {what, " CNT_IN_BEATS"});
      apb.expect_read(RegCntOutBeats, board.out_beats, '1, {what, " CNT_OUT_BEATS"});
      apb.expect_read(RegCntBytes, board.out_bytes, '1, {what, " CNT_BYTES"});
      apb.expect_read(RegCntErrors, akb_model_dpi_err_count(board.model), '1, {what, " CNT_ERRORS"});
      sticky = akb_model_dpi_err_sticky(board.model);
      apb.expect_read(RegErrSticky, sticky, StickyMask, {what, " ERR_STICKY"});
      check_err_first(what);
      cov.sample_errors(sticky);
      if (board.packets_checked - board.base_packets != board.model_count("NALS") - board.base_nals && board.reset_count == 0)
        akb_report::fail($sformatf("%s: %0d packets seen, the model counts %0d", what,
                                   board.packets_checked - board.base_packets, board.model_count("NALS") - board.base_nals));
    endtask

    // An abort leaves the bins already in flight to the design, so CNT_BINS
    // is compared with the model only where nothing was aborted.
    task check_bins(string what);
      logic [31:0] bin_count;
      logic [31:0] cycles;
      longint expected = board.model_count("BINS") - board.base_bins;
      apb.read(RegCntBins, bin_count);
      apb.read(RegCntBinCycles, cycles);
      if (board.model_count("ABORTS") == board.base_aborts && board.reset_count == 0 && bin_count != expected[31:0])
        akb_report::fail($sformatf("%s CNT_BINS: register %03x reads %08x, expected %08x", what, RegCntBins, bin_count,
                                   expected[31:0]));
      if ((bin_count == 0) != (cycles == 0))
        akb_report::fail($sformatf("%s: CNT_BINS %0d with CNT_BIN_CYCLES %0d", what, bin_count, cycles));
      if (cfg.test == "stream" && cycles != 0)
        $display("TARGET case=%s metric=cabac_bins slices=%0d bins=%0d cycles=%0d bins_per_cycle=%0.3f",
                 cfg.case_name, board.walker.cabac_slices, bin_count, cycles, real'(bin_count) / real'(cycles));
    endtask

    // ERR_FIRST and ERR_FIRST_MB. The coder finds LEVEL_PREFIX behind the
    // ingress, so when both sources have erred since ERR_STICKY was zero the
    // block holds the first error of either one, and the address must belong
    // to the same error.
    task check_err_first(string what);
      logic [31:0] first = akb_model_dpi_err_first(board.model);
      logic [31:0] ingress = akb_model_dpi_err_first_ingress(board.model);
      logic [31:0] coder = akb_model_dpi_err_first_coder(board.model);
      logic [31:0] value;
      logic [31:0] address;
      logic [31:0] mask = 32'h8000_FF0F;

      if (!(ingress[31] && coder[31])) begin
        // code and tag are compared only while the valid bit is set
        apb.expect_read(RegErrFirst, first, first[31] ? mask : 32'h8000_0000, {what, " ERR_FIRST"});
        if (first[31])
          apb.expect_read(RegErrFirstMb, akb_model_dpi_err_first_mb(board.model), 32'h0003_FFFF,
                          {what, " ERR_FIRST_MB"});
        return;
      end

      apb.read(RegErrFirst, value);
      apb.read(RegErrFirstMb, address);
      if ((value & mask) == (ingress & mask)) begin
        if (address[17:0] != akb_model_dpi_err_first_ingress_mb(board.model))
          akb_report::fail($sformatf("%s ERR_FIRST_MB: reads %0d with the ingress error %08x, expected %0d", what,
                                     address[17:0], value, akb_model_dpi_err_first_ingress_mb(board.model)));
      end else if ((value & mask) == (coder & mask)) begin
        if (address[17:0] != akb_model_dpi_err_first_coder_mb(board.model))
          akb_report::fail($sformatf("%s ERR_FIRST_MB: reads %0d with the coder error %08x, expected %0d", what,
                                     address[17:0], value, akb_model_dpi_err_first_coder_mb(board.model)));
      end else begin
        akb_report::fail($sformatf("%s ERR_FIRST: reads %08x, expected ingress %08x or coder %08x", what, value,
                                   ingress, coder));
      end
    endtask

    task check_idle_and_irq(string what);
      logic [31:0] sticky;
      apb.expect_read(RegStatus, 32'h1, 32'h3, {what, " STATUS idle"});
      apb.read(RegErrSticky, sticky);
      @(posedge vif.clk);
      if (vif.irq !== |(sticky & irq_enable & StickyMask))
        akb_report::fail($sformatf("%s: irq_o %b with ERR_STICKY %08x and IRQ_EN %08x", what, vif.irq, sticky, irq_enable));
    endtask

    // irq_o follows IRQ_EN and ERR_STICKY within two edges
    task check_irq_after(bit expected, string what);
      repeat (2) @(posedge vif.clk);
      if (vif.irq !== expected) akb_report::fail($sformatf("irq_o %b two edges after %s, expected %b", vif.irq, what, expected));
    endtask

    task clear_errors_check_irq();
      logic [31:0] sticky;
      apb.read(RegErrSticky, sticky);
      sticky &= StickyMask;

      apb.write(RegErrSticky, 32'h0);
      apb.expect_read(RegErrSticky, sticky, StickyMask, "ERR_STICKY after a W1C of zero");
      apb.write(RegIrqEn, 32'h0);
      irq_enable = 0;
      check_irq_after(0, "IRQ_EN cleared");
      apb.write(RegIrqEn, StickyMask);
      irq_enable = StickyMask;
      check_irq_after(sticky != 0, "IRQ_EN set");

      apb.write(RegErrSticky, sticky);
      akb_model_dpi_clear_errors(board.model);
      check_irq_after(0, "ERR_STICKY cleared");
      apb.expect_read(RegErrSticky, 32'h0, StickyMask, "W1C of every set bit");
      apb.expect_read(RegErrFirst, 32'h0, 32'h8000_0000, "ERR_FIRST valid after W1C");
    endtask

    function void check_leftovers();
      foreach (sink.finished[i])
        akb_report::fail($sformatf("packet %0d tag %0d: %0d bytes (aborted %0d) where the model has no packet",
                                   sink.finished[i].index, sink.finished[i].tag, sink.finished[i].data.size(),
                                   sink.finished[i].aborted));
      foreach (stat_sink.received[i])
        akb_report::fail($sformatf("statistics record %016x (%s) where the model has none", stat_sink.received[i],
                                   stat_sink.describe(stat_sink.received[i])));
      sink.finished.delete();
      stat_sink.received.delete();
    endfunction

    function void check_ctx_checker();
      if (!param_cabac) return;
`ifdef AKB_GATE
      akb_report::note("context memory checker: not bound, the netlist has no context memory to probe");
      return;
`endif
      if (akb_ctx_count::pending != 0)
        akb_report::fail($sformatf("context memory checker: %0d words entered and never left", akb_ctx_count::pending));
      if (board.walker.cabac_slices != 0 && akb_ctx_count::slices == 0)
        akb_report::fail($sformatf("context memory checker saw no slice start for %0d CABAC slices",
                                   board.walker.cabac_slices));
      akb_report::note($sformatf("context memory checker: %0d slice starts, %0d regular bins checked",
                                 akb_ctx_count::slices, akb_ctx_count::checked_bins));
    endfunction

    // Longest run of outstanding bits in the model, which coded the same bins
    function void check_longest_run();
      longint run;
      if (!param_cabac) return;
      run = board.model_count("LONGEST_RUN");
      akb_report::note($sformatf("longest outstanding run %0d bits", run));
      if (cfg.min_run > 0 && run < cfg.min_run)
        akb_report::fail($sformatf("longest outstanding run %0d bits, the case needs %0d", run, cfg.min_run));
    endfunction

    // A case built around a long packet must have made one
    function void check_longest_packet();
      if (cfg.min_packet > 0 && board.longest_packet < cfg.min_packet)
        akb_report::fail($sformatf("longest packet %0d bytes, the case needs %0d", board.longest_packet,
                                   cfg.min_packet));
    endfunction

    task finish_stream();
      check_ctx_checker();
      check_longest_run();
      check_longest_packet();
      check_leftovers();
      check_counters("end of test");
      check_idle_and_irq("end of test");
      if (cfg.out_dir != "") akb_gen_dpi_write_reference(gen, cfg.out_dir);
    endtask

    // Tests
    task test_stream();
      setup_block();
      run_traffic();
      finish_stream();
    endtask

    task test_regs();
      logic [31:0] data;
      logic [31:0] build_value;
      logic [11:0] unmapped[] = '{12'h00C, 12'h02C, 12'h030, 12'h03C, 12'h068, 12'h100, 12'hFFC};
      logic [11:0] unaligned[] = '{12'h001, 12'h012, 12'h016, 12'h05D, 12'h043};

      build_value = {param_max_width[15:0], 13'd0, param_high422, param_t8x8, param_cabac};
      apb.expect_read(RegId, IdValue, '1, "ID");
      apb.expect_read(RegVersion, VersionValue, '1, "VERSION");
      apb.expect_read(RegBuild, build_value, 32'hFFFF_0007, "BUILD");
      apb.expect_read(RegCtrl, 32'h1, 32'h3, "CTRL reset value");
      apb.expect_read(RegIrqEn, 32'h0, StickyMask, "IRQ_EN reset value");
      apb.expect_read(RegStatus, 32'h1, 32'h3, "STATUS after reset");
      apb.expect_read(RegErrSticky, 32'h0, StickyMask, "ERR_STICKY reset value");
      apb.expect_read(RegErrFirst, 32'h0, 32'h8000_0000, "ERR_FIRST reset value");
      foreach (unmapped[i]) begin
        apb.access(unmapped[i], 0, '0, '0);
        if (!apb.slverr) akb_report::fail($sformatf("read of unmapped %03x without pslverr", unmapped[i]));
        apb.access(unmapped[i], 1, '1, 4'hF);
        if (!apb.slverr) akb_report::fail($sformatf("write of unmapped %03x without pslverr", unmapped[i]));
      end
      foreach (unaligned[i]) begin
        apb.access(unaligned[i], 0, '0, '0);
        if (!apb.slverr) akb_report::fail($sformatf("read of unaligned %03x without pslverr", unaligned[i]));
        apb.access(unaligned[i], 1, '1, 4'hF);
        if (!apb.slverr) akb_report::fail($sformatf("write of unaligned %03x without pslverr", unaligned[i]));
      end

      // unaligned writes next to CTRL and IRQ_EN must change nothing
      apb.expect_read(RegCtrl, 32'h1, 32'h3, "CTRL after unaligned writes");
      apb.expect_read(RegIrqEn, 32'h0, StickyMask, "IRQ_EN after unaligned writes");

      // read-only registers ignore writes without an error
      apb.write(RegId, 32'h0);
      apb.write(RegBuild, 32'h0);
      apb.write(RegStatus, 32'h0);
      apb.write(RegFirstBinLast, 32'hFFFF_FFFF);
      apb.expect_read(RegFirstBinLast, 32'h0, '1, "FIRST_BIN_LAST after reset and a write");
      apb.expect_read(RegId, IdValue, '1, "ID after write");
      apb.expect_read(RegBuild, build_value, 32'hFFFF_0007, "BUILD after write");

      // byte strobes on IRQ_EN
      apb.write(RegIrqEn, 32'hFFFF_FFFF, 4'b0001);
      apb.expect_read(RegIrqEn, 32'h0000_00FE, StickyMask, "IRQ_EN after byte 0 write");
      apb.write(RegIrqEn, 32'h0000_0000, 4'b0000);
      apb.expect_read(RegIrqEn, 32'h0000_00FE, StickyMask, "IRQ_EN after a write with no strobe");
      apb.write(RegIrqEn, 32'hFFFF_FFFF, 4'b0010);
      apb.expect_read(RegIrqEn, 32'h0000_3FFE, StickyMask, "IRQ_EN after byte 1 write");
      apb.write(RegIrqEn, 32'h0000_0000, 4'b1101);
      apb.expect_read(RegIrqEn, 32'h0000_3F00, StickyMask, "IRQ_EN after bytes 0, 2 and 3 written");
      apb.write(RegIrqEn, 32'h0);
      apb.write(RegCtrl, 32'h0000_0002, 4'b0010);
      apb.expect_read(RegCtrl, 32'h1, 32'h3, "CTRL after a byte 1 write");

      // traffic with a pause inside a record
      setup_block();
      source.enabled = 1;
      board.last_progress = vif.cycle;
      repeat (200) @(posedge vif.clk);
      if (cfg.pause_cycles > 0) pause_input();
      wait_drained();
      check_counters("after traffic");
      check_idle_and_irq("after traffic");

      // RC counters: a write with no strobe keeps, any strobe clears
      apb.write(RegCntInBeats, 32'h0, 4'b0000);
      apb.expect_read(RegCntInBeats, board.in_beats, '1, "CNT_IN_BEATS after a write with no strobe");
      clear_all_counters();
      check_counters("after counter clear");

      // W1C and irq
      clear_errors_check_irq();
    endtask

    task clear_all_counters();
      logic [11:0] counters[] = '{RegCntErrors, RegCntSlices, RegCntNals, RegCntMbs, RegCntBins, RegCntBytes,
                                  RegCntAborts, RegCntInBeats, RegCntOutBeats, RegCntBinCycles};
      foreach (counters[i]) apb.write(counters[i], $urandom(), 4'b0001 << $urandom_range(3));
      board.in_beats = 0;
      board.out_beats = 0;
      board.out_bytes = 0;
      board.base_nals = board.model_count("NALS");
      board.base_slices = board.model_count("SLICES");
      board.base_mbs = board.model_count("MBS");
      board.base_aborts = board.model_count("ABORTS");
      board.base_bins = board.model_count("BINS");
      board.base_packets = board.packets_checked;
      akb_model_dpi_clear_count(board.model, "ERRORS");
    endtask

    // CTRL.ENABLE low stops the input at the next beat
    task pause_input();
      longint stop_edge;
      apb.write(RegCtrl, cfg.stat_en ? 32'h2 : 32'h0);
      stop_edge = apb.access_cycle;
      repeat (cfg.pause_cycles) @(posedge vif.clk);
      if (board.in_cycles.size() != 0 && board.in_cycles[$] > stop_edge)
        akb_report::fail($sformatf("beat accepted at edge %0d after CTRL.ENABLE was cleared at edge %0d",
                                   board.in_cycles[$], stop_edge));
      apb.write(RegCtrl, cfg.stat_en ? 32'h3 : 32'h1);
      board.last_progress = vif.cycle;
    endtask

    // Counter clear and read while the counter counts. Events are weighted
    // (bytes for CNT_BYTES) and logged by the edge that takes them. A read
    // completing on edge R holds the events taken before edge R - TransferLag,
    // and a clear completing on edge W keeps the events from edge W - TransferLag on.
    task test_collide();
      setup_block();
      source.gap_pct = 0;
      sink.bp_pct = 0;
      source.enabled = 1;
      board.last_progress = vif.cycle;
      repeat (100) @(posedge vif.clk);
      collide_counter(RegCntInBeats, "CNT_IN_BEATS", 0);

      // output counters: retry until a clear lands on a transfer
      for (int kind = 1; kind < 3; kind++) begin
        for (int attempt = 0; attempt < 20 && !collided[kind] && !source.done(); attempt++) begin
          while (!(sink.in_packet && vif.m_tvalid === 1'b1) && !source.done()) @(posedge vif.clk);
          collide_counter(kind == 1 ? RegCntOutBeats : RegCntBytes, kind == 1 ? "CNT_OUT_BEATS" : "CNT_BYTES", kind);
        end
      end
      wait_drained();
      for (int kind = 0; kind < 3; kind++) begin
        logic [11:0] addr = (kind == 0) ? RegCntInBeats : (kind == 1) ? RegCntOutBeats : RegCntBytes;
        longint expected = events_total(kind) - events_before(kind, clear_edge[kind] - TransferLag);
        logic [31:0] value;
        apb.read(addr, value);
        if (value != expected[31:0])
          akb_report::fail($sformatf("counter %03x cleared at edge %0d (event counted on that edge %0d) reads %0d, expected %0d",
                                     addr, clear_edge[kind], collided[kind], value, expected));
      end
      apb.expect_read(RegCntNals, board.model_count("NALS"), '1, "CNT_NALS after the collision test");
    endtask

    task collide_counter(logic [11:0] addr, string name, int kind);
      logic [31:0] value;
      longint expected;
      longint kept_from = (clear_edge[kind] > 0) ? events_before(kind, clear_edge[kind] - TransferLag) : 0;

      apb.read(addr, value);
      expected = events_before(kind, apb.access_cycle - TransferLag) - kept_from;
      if (value != expected[31:0])
        akb_report::fail($sformatf("%s read at edge %0d while counting gives %0d, expected %0d", name, apb.access_cycle,
                                   value, expected));
      apb.write(addr, 32'h0);
      clear_edge[kind] = apb.access_cycle;
      collided[kind] = events_on(kind, clear_edge[kind] - TransferLag);
      akb_report::note($sformatf("%s cleared on edge %0d, event counted on that edge %0d", name, clear_edge[kind], collided[kind]));
      counter_collided |= collided[kind];
      cov.sample_traffic(0, 0, collided[kind], 0);
    endtask

    // Weighted events of kind 0 (input beats), 1 (output beats), 2 (bytes)
    function longint events_before(int kind, longint limit_edge);
      longint count = 0;
      if (kind == 0) foreach (board.in_cycles[i]) begin
        if (board.in_cycles[i] < limit_edge) count++;
      end
      else foreach (board.out_cycles[i]) begin
        if (board.out_cycles[i] < limit_edge) count += (kind == 1) ? 1 : board.out_keep_bytes[i];
      end
      return count;
    endfunction

    function longint events_total(int kind);
      return events_before(kind, vif.cycle + 1);
    endfunction

    function bit events_on(int kind, longint at);
      return events_before(kind, at + 1) != events_before(kind, at);
    endfunction

    // W1C in the cycle an error sets. The traffic is deterministic with no
    // gaps and no backpressure, so it is replayed after a reset: two passes
    // poll ERR_STICKY on alternate edges to find the set edge, and a third
    // clears it on exactly that edge.
    task test_w1c_collide();
      longint set_edge[2];
      longint start_edge;
      longint set_at;
      longint write_at;
      logic [31:0] value;

      source.gap_pct = 0;
      sink.bp_pct = 0;
      stat_sink.bp_pct = 0;
      for (int pass = 0; pass < 2; pass++) begin
        replay_start(start_edge);
        if (pass == 1) @(posedge vif.clk);
        set_edge[pass] = -1;
        while (vif.cycle - start_edge < cfg.stall_cycles) begin
          apb.access(RegErrSticky, 0, '0, '0);
          if ((apb.rdata & StickyMask) != 0) begin
            set_edge[pass] = apb.access_cycle - start_edge;
            break;
          end
        end
        if (set_edge[pass] < 0) begin
          akb_report::fail("w1c_collide: no error seen; the case must inject one");
          return;
        end
      end

      // each pass saw the bit one or two edges after it set
      set_at = (set_edge[0] < set_edge[1]) ? set_edge[0] - 1 : set_edge[1] - 1;
      replay_start(start_edge);
      while (vif.cycle - start_edge < set_at - 3) @(posedge vif.clk);
      apb.write(RegErrSticky, StickyMask);
      write_at = apb.access_cycle - start_edge;
      sticky_collided = write_at == set_at;
      cov.sample_traffic(0, 0, 0, sticky_collided);
      apb.read(RegErrSticky, value);
      akb_report::note($sformatf("w1c_collide: error sets on edge %0d after the start, W1C landed on edge %0d, ERR_STICKY then %08x",
                                 set_at, write_at, value));
      if (!sticky_collided)
        akb_report::fail("w1c_collide: the W1C write missed the edge on which the error sets");
      else if ((value & StickyMask) == 0)
        akb_report::fail($sformatf("W1C on the edge an error set (edge %0d after start) cleared the new bit", set_at));
      apb.expect_read(RegErrFirst, 32'h8000_0000, 32'h8000_0000, "ERR_FIRST after W1C on the set edge");
      source.gap_pct = cfg.gap_pct;
      sink.bp_pct = cfg.bp_pct;
      stat_sink.bp_pct = cfg.bp_pct;
      clean_run();
    endtask

    // Reset and run the whole case once more from its first record, so that
    // the stream files hold one uncut run for the decoder check
    task clean_run();
      longint start_edge;
      board.close_streams();
      replay_start(start_edge, 0);
      setup_block();
      source.enabled = 1;
      board.last_progress = vif.cycle;
      wait_drained();
      finish_stream();
    endtask

    task replay_start(output longint start_edge, input bit enable = 1);
      source.enabled = 0;
      pulse_reset(4);
      akb_gen_dpi_free(gen);
      gen = akb_gen_dpi_new(cfg.case_path, cfg.seed);
      source.gen = gen;
      source.gen_done = 0;
      source.have_beat = 0;
      source.skip_to_record = 0;
      source.record_start = 1;
      wait_released();
      @(posedge vif.clk);
      start_edge = vif.cycle;
      source.enabled = enable;
      board.last_progress = vif.cycle;
    endtask

    // Reset with nothing in flight
    task test_reset_alone();
      pulse_reset(5);
      wait_released();
      apb.expect_read(RegId, IdValue, '1, "ID after reset");
      apb.expect_read(RegCtrl, 32'h1, 32'h3, "CTRL after reset");
      apb.expect_read(RegIrqEn, 32'h0, StickyMask, "IRQ_EN after reset");
      test_stream();
    endtask

    // Resets while a packet is half sent
    task test_reset_mid();
      int done_resets = 0;
      setup_block();
      source.enabled = 1;
      board.last_progress = vif.cycle;
      while (done_resets < cfg.resets && !source.done()) begin
        int wait_packets = board.packets_checked + 1 + $urandom_range(3);
        while (!source.done() && !(sink.in_packet && sink.bytes.size() >= 16 && board.packets_checked >= wait_packets))
          @(posedge vif.clk);
        if (source.done()) break;
        source.enabled = 0;
        pulse_reset(1 + $urandom_range(6));
        wait_released();
        setup_block();
        source.enabled = 1;
        board.last_progress = vif.cycle;
        done_resets++;
      end
      if (done_resets == 0) akb_report::fail("reset_mid: no packet was long enough to cut");
      clean_run();
      akb_report::note($sformatf("reset_mid: %0d resets, %0d packets cut", done_resets, board.packets_cut));
    endtask

    // Releases just before, just after and away from a rising edge
    task test_reset_edges();
      int offsets[] = '{-1, 1, 300, -999, 999};
      foreach (offsets[i]) begin
        source.enabled = 0;
        pulse_reset(3, offsets[i]);
        check_release(offsets[i]);
      end
      test_stream();
    endtask

    // pready_o must rise on the third edge that sees rst_ni high
    task check_release(int offset);
      int edges = 0;
      while (edges < 3) begin
        @(posedge vif.clk);
        if (vif.rst_n) edges++;
        if (edges > 0 && edges < 3 && vif.pready !== 1'b0)
          akb_report::fail($sformatf("pready_o %b on edge %0d after release (offset %0d ps)", vif.pready, edges, offset));
      end
      if (vif.pready !== 1'b1)
        akb_report::fail($sformatf("pready_o %b on the third edge after release (offset %0d ps)", vif.pready, offset));
    endtask

    // Every port used in the first cycle after release
    task test_first_cycle();
      longint first_edge;
      source.enabled = 0;
      source.gap_pct = 0;
      sink.bp_pct = 0;
      stat_sink.bp_pct = 0;
      pulse_reset(4);
      source.enabled = 1;
      while (vif.released < 1 || !vif.rst_n) @(posedge vif.clk);
      board.stat_expected = 0;
      irq_enable = 0;

      // setup phase in the cycle before the third edge
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= RegId;
      vif.pstrb <= 4'b0000;
      @(posedge vif.clk);
      first_edge = vif.cycle;
      if (vif.pready !== 1'b1) akb_report::fail("pready_o low in the first cycle after release");
      if (vif.s_tvalid !== 1'b1 || vif.m_tready !== 1'b1 || vif.st_tready !== 1'b1)
        akb_report::fail("testbench did not drive every port in the first cycle after release");
      vif.penable <= 1'b1;
      @(posedge vif.clk);
      if (vif.prdata !== IdValue) akb_report::fail($sformatf("first-cycle read of ID gives %08x", vif.prdata));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      board.last_progress = vif.cycle;
      wait_drained();
      if (board.in_cycles.size() != 0)
        akb_report::note($sformatf("first beat accepted %0d edges after the first cycle", board.in_cycles[0] - first_edge));
      finish_stream();
    endtask

    // Rate measurements at the input, with the input always valid and the
    // output always ready. "all" averages every macroblock over the middle
    // half of the case. "skip" and "one_beat" average the spacing within runs
    // of macroblocks of that kind, each run inside one slice.
    task test_targets();
      string metric = "all";
      longint cycles = 0;
      int count = 0;
      int total;
      int warmup = 64;
      int run_length = 0;
      longint worst_gap = 0;
      real per_mb;
      void'($value$plusargs("METRIC=%s", metric));
      void'($value$plusargs("WARMUP=%d", warmup));
      cfg.stat_en = 0;
      source.gap_pct = 0;
      sink.bp_pct = 0;
      setup_block();
      run_traffic();
      if (metric == "cabac") begin
        cabac_targets();
        return;
      end

      total = board.walker.mb_header_cycles.size();
      if (metric == "all") begin
        for (int k = total / 4; k < (3 * total) / 4; k++) begin
          cycles += board.walker.mb_header_cycles[k+1] - board.walker.mb_header_cycles[k];
          count++;
        end
      end else begin
        // The first WARMUP macroblocks of a run are not counted. While they
        // enter, the block can still be writing the slice header, closing the
        // previous slice or coding the macroblocks before the run, and its
        // queues keep taking them meanwhile, so that earlier work shows up as
        // gaps among them.
        for (int k = 0; k < total; k++) begin
          bit of_kind;
          longint gap;
          case (metric)
            "skip": of_kind = board.walker.mb_skipped[k];
            default: of_kind = board.walker.mb_one_beat[k] && !board.walker.mb_skipped[k];
          endcase
          if (!of_kind) run_length = 0;
          else if (board.walker.mb_slice_first[k]) run_length = 1;
          else run_length++;
          if (run_length > warmup && run_length > 1) begin
            gap = board.walker.mb_header_cycles[k] - board.walker.mb_header_cycles[k-1];
            cycles += gap;
            count++;
            if (gap > worst_gap) worst_gap = gap;
          end
        end
      end
      if (count < 8) begin
        akb_report::fail($sformatf("targets: case %s has only %0d macroblock pairs for metric %s", cfg.case_name, count, metric));
        return;
      end
      per_mb = real'(cycles) / real'(count);
      if (metric == "all")
        $display("TARGET case=%s metric=%s mbs=%0d cycles_per_mb=%0.2f limit=%0d", cfg.case_name, metric, count, per_mb,
                 cfg.limit);
      else
        $display("TARGET case=%s metric=%s mbs=%0d cycles_per_mb=%0.2f worst_gap=%0d warmup=%0d limit=%0d", cfg.case_name,
                 metric, count, per_mb, worst_gap, warmup, cfg.limit);
      finish_stream();
      if (cfg.limit > 0 && per_mb > cfg.limit)
        akb_report::fail($sformatf("target missed: %0.2f cycles per macroblock (%s) for case %s, limit %0d",
                                   per_mb, metric, cfg.case_name, cfg.limit));
      if (metric != "all" && cfg.limit > 0 && worst_gap > cfg.limit)
        akb_report::fail($sformatf("target missed: a %s macroblock took %0d cycles inside a run for case %s, limit %0d",
                                   metric, worst_gap, cfg.case_name, cfg.limit));
    endtask

    // CABAC rate from CNT_BINS over CNT_BIN_CYCLES, with the input always
    // valid and the output always ready
    task cabac_targets();
      logic [31:0] bin_count;
      logic [31:0] cycles;
      real rate;
      real min_rate = 1.8;
      void'($value$plusargs("MIN_RATE=%f", min_rate));
      apb.read(RegCntBins, bin_count);
      apb.read(RegCntBinCycles, cycles);
      if (board.walker.cabac_slices == 0 || cycles == 0) begin
        akb_report::fail($sformatf("targets: case %s gave no CABAC bins (%0d CABAC slices, CNT_BINS %0d, CNT_BIN_CYCLES %0d)",
                                   cfg.case_name, board.walker.cabac_slices, bin_count, cycles));
        finish_stream();
        return;
      end
      rate = real'(bin_count) / real'(cycles);
      $display("TARGET case=%s metric=cabac_bins slices=%0d bins=%0d cycles=%0d bins_per_cycle=%0.3f limit=%0.2f",
               cfg.case_name, board.walker.cabac_slices, bin_count, cycles, rate, min_rate);
      finish_stream();
      if (rate < min_rate)
        akb_report::fail($sformatf("target missed: %0.3f CABAC bins per cycle for case %s, limit %0.2f", rate, cfg.case_name, min_rate));
    endtask

    // First-bin latency. Before every CABAC slice the input is held until
    // STATUS.IDLE, then the descriptor and the macroblocks follow without a
    // gap and FIRST_BIN_LAST is read once the block is idle again.
    task test_first_bin();
      int measured = 0;
      int worst = -1;
      bit sent = 0;
      logic [31:0] status;
      logic [31:0] value;
      cfg.stat_en = 0;
      source.gap_pct = 0;
      sink.bp_pct = 0;
      stat_sink.bp_pct = 0;
      setup_block();
      source.hold_cabac = 1;
      source.enabled = 1;
      board.last_progress = vif.cycle;
      forever begin
        while (!source.held && !source.done() && !akb_report::stop_requested) @(posedge vif.clk);
        if (akb_report::stop_requested) break;
        if (source.done()) wait_drained();
        do begin
          apb.read(RegStatus, status);
          board.last_progress = vif.cycle;
        end while (status[0] !== 1'b1);
        if (sent) begin
          apb.read(RegFirstBinLast, value);
          measured++;
          if (int'(value) > worst) worst = int'(value);
          if (cfg.limit > 0 && value > cfg.limit)
            akb_report::note($sformatf("first_bin: CABAC slice %0d took %0d cycles", measured, value));
        end
        if (source.done()) break;
        source.pass_slice = 1;
        sent = 1;
        while (source.pass_slice && !akb_report::stop_requested) @(posedge vif.clk);
      end
      source.hold_cabac = 0;
      if (measured == 0) begin
        akb_report::fail($sformatf("first_bin: case %s has no CABAC slice", cfg.case_name));
        finish_stream();
        return;
      end
      $display("TARGET case=%s metric=first_bin slices=%0d worst_cycles=%0d limit=%0d", cfg.case_name, measured, worst,
               cfg.limit);
      finish_stream();
      if (cfg.limit > 0 && worst > cfg.limit)
        akb_report::fail($sformatf("target missed: first bin %0d cycles after the descriptor for case %s, limit %0d",
                                   worst, cfg.case_name, cfg.limit));
    endtask

    function void summary();
      $display("TB SUMMARY test=%s case=%s seed=%0d packets=%0d aborted=%0d cut=%0d stat=%0d rejected=%0d beats_in=%0d errors=%0d",
               cfg.test, cfg.case_name, cfg.seed, board.packets_checked, board.packets_aborted, board.packets_cut,
               board.stat_checked, board.stat_rejected, board.in_beats_total, akb_report::errors);
      cov.print();
    endfunction

    task run();
      build();
      apb.idle();
      vif.s_tvalid <= 1'b0;
      vif.m_tready <= 1'b0;
      vif.st_tready <= 1'b0;
      start_agents();

      // A falling edge after time 0, so that no asynchronous reset misses it
      vif.rst_n = 1'b1;
      #400ps;
      vif.rst_n = 1'b0;
      repeat (5) @(posedge vif.clk);
      #300ps;
      vif.rst_n = 1'b1;
      wait_released();
      case (cfg.test)
        "stream": test_stream();
        "regs": test_regs();
        "collide": test_collide();
        "w1c_collide": test_w1c_collide();
        "reset_alone": test_reset_alone();
        "reset_mid": test_reset_mid();
        "reset_edges": test_reset_edges();
        "first_cycle": test_first_cycle();
        "targets": test_targets();
        "first_bin": test_first_bin();
        default: $fatal(1, "unknown test %s", cfg.test);
      endcase
      board.close_streams();
      summary();
      if (akb_report::errors != 0) $fatal(1, "FAILED %s", cfg.test);
      $display("TB END test=%s: no testbench check failed", cfg.test);
      $finish;
    endtask
  endclass

endpackage
