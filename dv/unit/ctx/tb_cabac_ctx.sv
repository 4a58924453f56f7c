// Unit testbench of the CABAC context memory against a one-bin context model
module tb_cabac_ctx;
  import akb_pkg::*;

  // context model and random source
  import "DPI-C" function void ctx_ref_seed(input int seed);
  import "DPI-C" function int ctx_ref_rand(input int n);
  import "DPI-C" function int ctx_ref_held(input int ctx_idx);
  import "DPI-C" function void ctx_ref_load(
    input int slice_qp,
    input int column
  );
  import "DPI-C" function int ctx_ref_peek(input int ctx_idx);
  import "DPI-C" function int ctx_ref_code(
    input int ctx_idx,
    input int value
  );
  import "DPI-C" function int ctx_ref_range_lps(
    input int p_state_idx,
    input int q_range_idx
  );

  // slice-start fields in mb_addr
  localparam int StartQpLsb = 0;
  localparam int StartIdcLsb = 6;
  localparam int StartIntraBit = 8;
  localparam int MaxQp = 51;

  localparam int MaxEventLag = 3;
  localparam int StallLimit = 5000;
  localparam int HistoryDepth = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic bin_valid = 1'b0;
  logic bin_ready;
  bin_word_t bin_word = '0;
  logic bae_valid;
  logic bae_ready = 1'b0;
  bae_word_t bae_word;
  logic [1:0] ev_bins;
  logic ev_bin_cycles;
  logic [31:0] ev_bin_cycles_val;
  logic idle;

  akb_cabac_ctx dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .bin_valid_i        (bin_valid),
      .bin_ready_o        (bin_ready),
      .bin_i              (bin_word),
      .bae_valid_o        (bae_valid),
      .bae_ready_i        (bae_ready),
      .bae_o              (bae_word),
      .ev_bins_o          (ev_bins),
      .ev_bin_cycles_o    (ev_bin_cycles),
      .ev_bin_cycles_val_o(ev_bin_cycles_val),
      .idle_o             (idle)
  );

  int seed = 1;
  int verbose = 0;
  int total_words = 60000;
  int resets_wanted = 4;
  longint max_cycles = 3000000;
  int max_errors = 5;

  longint cycle = 0;
  int errors = 0;

  function automatic void fail(input string msg);
    $display("tb_cabac_ctx: ERROR at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic int rand_below(input int n);
    return ctx_ref_rand(n);
  endfunction

  function automatic bit chance(input int percent);
    return ctx_ref_rand(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int held[$];

  // traffic settings of the current phase
  int gap_mode = 0;
  int ready_mode = 0;
  int hot_count = 0;
  int hot[3];
  int mps_bias = 50;

  bit sending = 1'b0;
  int words_sent = 0;
  bit in_slice = 1'b0;
  int slice_words_left = 0;
  int directed_starts = 0;
  int seq = 0;

  // regular contexts of the last generated words, [0] the latest, -1 for none
  int recent[2][2] = '{'{-1, -1}, '{-1, -1}};

  function automatic bin_word_t random_word();
    logic [63:0] bits;
    for (int i = 0; i < 64; i += 16) bits[i+:16] = 16'(ctx_ref_rand(65536));
    return bin_word_t'(bits[$bits(bin_word_t)-1:0]);
  endfunction

  // a lane that could be a bin, for lanes that carry none
  function automatic bin_t idle_lane();
    bin_t lane;
    lane.kind = bin_kind_e'(rand_below(3));
    if (lane.kind == BIN_REGULAR) lane.ctx_idx = CtxIdxW'(held[rand_below(held.size())]);
    else lane.ctx_idx = CtxIdxW'(rand_below(1 << CtxIdxW));
    lane.value = 1'(rand_below(2));
    return lane;
  endfunction

  function automatic int pick_context(input int lane, input int lane0_ctx);
    int r;
    if (lane == 1 && lane0_ctx >= 0 && chance(35)) return lane0_ctx;
    r = rand_below(100);
    if (r < 30 && recent[0][r%2] >= 0) return recent[0][r%2];
    if (r < 42 && recent[1][r%2] >= 0) return recent[1][r%2];
    if (hot_count > 0) return hot[rand_below(hot_count)];
    return held[rand_below(held.size())];
  endfunction

  function automatic void remember(input int ctx0, input int ctx1);
    recent[1] = recent[0];
    recent[0][0] = ctx0;
    recent[0][1] = ctx1;
  endfunction

  function automatic bin_word_t start_word();
    bin_word_t w;
    int column;
    int qp;
    int idc;
    w = random_word();
    if (directed_starts < 8) begin
      column = directed_starts % 4;
      qp = directed_starts < 4 ? 0 : MaxQp;
      directed_starts++;
    end else begin
      column = rand_below(4);
      qp = chance(10) ? 0 : chance(10) ? MaxQp : rand_below(MaxQp + 1);
    end
    idc = column == 0 ? rand_below(4) : column - 1;
    w.kind = BW_SLICE_START;
    w.count = '0;
    w.lane[0] = idle_lane();
    w.lane[1] = idle_lane();
    w.mb_addr = MbAddrW'(seq << (StartIntraBit + 1));
    w.mb_addr[StartIntraBit] = column == 0;
    w.mb_addr[StartIdcLsb+:2] = 2'(idc);
    w.mb_addr[StartQpLsb+:6] = 6'(qp);
    slice_words_left = chance(15) ? 1 + rand_below(4) : 1 + rand_below(400);
    remember(-1, -1);
    return w;
  endfunction

  function automatic bin_word_t marker_word(input bin_word_kind_e kind);
    bin_word_t w;
    w = random_word();
    w.kind = kind;
    w.count = 2'(rand_below(3));
    w.lane[0] = idle_lane();
    w.lane[1] = idle_lane();
    w.abort = kind == BW_SLICE_END ? chance(20) : w.abort;
    w.mb_addr = MbAddrW'(seq);
    remember(-1, -1);
    return w;
  endfunction

  function automatic bin_word_t bins_word();
    bin_word_t w;
    int ctx[2] = '{-1, -1};
    w = random_word();
    w.kind = BW_BINS;
    w.count = chance(70) ? 2'd2 : 2'd1;
    w.mb_addr = MbAddrW'(seq);
    w.lane[1] = idle_lane();
    for (int lane = 0; lane < int'(w.count); lane++) begin
      int r;
      r = rand_below(100);
      if (r < 78) begin
        ctx[lane] = pick_context(lane, ctx[0]);
        w.lane[lane].kind = BIN_REGULAR;
        w.lane[lane].ctx_idx = CtxIdxW'(ctx[lane]);
        // mostly the MPS, so that states climb to 62 as well as fall to 0
        w.lane[lane].value = 1'(ctx_ref_peek(ctx[lane]) >> 6) ^ !chance(mps_bias);
      end else if (r < 90) begin
        w.lane[lane].kind = BIN_BYPASS;
        w.lane[lane].ctx_idx = CtxIdxW'(rand_below(1 << CtxIdxW));
        w.lane[lane].value = 1'(rand_below(2));
      end else begin
        // a terminate bin of value 1 is always alone in its word
        w.lane[lane].kind = BIN_TERM;
        w.lane[lane].ctx_idx = CtxIdxW'(chance(50) ? 276 : rand_below(1 << CtxIdxW));
        w.lane[lane].value = w.count == 2'd1 && chance(30);
      end
    end
    remember(ctx[0], ctx[1]);
    return w;
  endfunction

  function automatic bin_word_t next_word();
    bin_word_t w;
    int r;
    if (!in_slice) begin
      w = start_word();
      in_slice = 1'b1;
    end else if (slice_words_left == 0) begin
      w = marker_word(BW_SLICE_END);
      in_slice = 1'b0;
    end else begin
      slice_words_left--;
      r = rand_below(100);
      if (r < 4) w = marker_word(BW_MB_END);
      else if (r < 5) w = marker_word(BW_PCM);
      else w = bins_word();
    end
    seq++;
    words_sent++;
    return w;
  endfunction

  function automatic bit input_gap();
    unique case (gap_mode)
      0: return 1'b0;
      1: return chance(20);
      2: return chance(60);
      default: return chance(3);
    endcase
  endfunction

  int ready_run = 0;
  bit ready_level = 1'b1;

  function automatic bit next_ready();
    unique case (ready_mode)
      0: return 1'b1;
      1: return chance(80);
      2: return chance(50);
      3: return chance(20);
      4: return !bae_ready || !chance(25);  // single-cycle stalls
      default: begin
        // long stalls
        if (ready_run == 0) begin
          ready_level = !ready_level;
          ready_run   = ready_level ? 5 + rand_below(50) : 20 + rand_below(280);
        end
        ready_run--;
        return ready_level;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    bin_word_t in;
    bae_word_t out;
    bit        linked;
    longint    stalls;
  } expect_t;

  expect_t expected[$];
  bin_word_t history[$];

  bit loaded = 1'b0;
  longint stall_cycles = 0;
  longint words_in = 0;
  longint words_out = 0;
  longint bins_in = 0;
  longint regular_checked = 0;
  longint starts_in = 0;
  longint markers_in = 0;
  longint last_out_cycle = 0;
  longint last_in_cycle = 0;
  longint prev_bins_cycle = -10;
  int prev_bins_ctx[2] = '{-1, -1};

  // port-side counts of the cases that the context memory forwards
  longint seen_same_word = 0;
  longint seen_next_word = 0;
  longint seen_two_apart = 0;
  longint seen_next_stalled = 0;
  int seen_early_ctx[2] = '{-1, -1};

  // ev_bins_o at each allowed lag, and the bin-cycle spans of closed slices
  int bins_at_edge[MaxEventLag+1];
  bit lag_ok[MaxEventLag+1];
  longint ev_bins_total = 0;
  longint slice_first = -1;
  longint slice_last = -1;
  longint spans[$];
  longint span_events = 0;

  int first_edge = 0;
  int first_cycle_transfers = 0;
  int resets_done = 0;

  function automatic string lane_text(input bin_t lane);
    return $sformatf("%s ctxIdx %0d value %0d", lane.kind.name(), lane.ctx_idx, lane.value);
  endfunction

  function automatic string word_text(input bin_word_t w);
    string text;
    text = $sformatf(
        "%s count %0d ctx %0d abort %0d mb_addr 0x%05h",
        w.kind.name(),
        w.count,
        w.ctx,
        w.abort,
        w.mb_addr
    );
    if (w.kind == BW_BINS) begin
      for (int lane = 0; lane < int'(w.count); lane++) begin
        text = {text, $sformatf(", lane %0d %s", lane, lane_text(w.lane[lane]))};
      end
    end
    return text;
  endfunction

  function automatic void dump_history();
    $display("tb_cabac_ctx: last words in, oldest first:");
    foreach (history[i]) $display("  %s", word_text(history[i]));
  endfunction

  function automatic void accept(input bin_word_t w);
    expect_t e;
    e.in = w;
    e.stalls = stall_cycles;
    e.linked = 1'b0;
    e.out = '0;
    e.out.kind = w.kind;
    e.out.count = w.count;
    e.out.ctx = w.ctx;
    e.out.abort = w.abort;
    e.out.mb_addr = w.mb_addr;
    words_in++;
    history.push_back(w);
    if (history.size() > HistoryDepth) void'(history.pop_front());

    unique case (w.kind)
      BW_SLICE_START: begin
        int qp;
        int column;
        qp = int'(w.mb_addr[StartQpLsb+:6]);
        column = w.mb_addr[StartIntraBit] ? 0 : 1 + int'(w.mb_addr[StartIdcLsb+:2]);
        ctx_ref_load(qp, column);
        loaded = 1'b1;
        starts_in++;
        slice_first = -1;
      end
      BW_BINS: begin
        int ctx[2] = '{-1, -1};
        if (!loaded) fail("bins before the first slice start");
        bins_in += w.count;
        bins_at_edge[0] = int'(w.count);
        if (slice_first < 0) slice_first = cycle;
        slice_last = cycle;
        for (int lane = 0; lane < int'(w.count); lane++) begin
          e.out.lane[lane].kind  = w.lane[lane].kind;
          e.out.lane[lane].value = w.lane[lane].value;
          if (w.lane[lane].kind == BIN_REGULAR) begin
            int coded;
            ctx[lane] = int'(w.lane[lane].ctx_idx);
            if (ctx_ref_held(ctx[lane]) == 0) fail($sformatf("stimulus: ctxIdx %0d", ctx[lane]));
            coded = ctx_ref_code(ctx[lane], int'(w.lane[lane].value));
            e.out.lane[lane].state = CtxStateW'(coded);
            e.out.lane[lane].mps = coded[6];
            for (int q = 0; q < 4; q++) begin
              e.out.lane[lane].range_lps[q] = 8'(ctx_ref_range_lps(coded % 64, q));
            end
          end
        end
        if (ctx[0] >= 0 && ctx[0] == ctx[1]) seen_same_word++;
        if (ctx[0] >= 0 && prev_bins_cycle == cycle - 1 &&
            (ctx[0] == prev_bins_ctx[0] || ctx[0] == prev_bins_ctx[1])) begin
          seen_next_word++;
          e.linked = 1'b1;
        end
        if (ctx[0] >= 0 && (ctx[0] == seen_early_ctx[0] || ctx[0] == seen_early_ctx[1]))
          seen_two_apart++;
        seen_early_ctx  = prev_bins_ctx;
        prev_bins_ctx   = ctx;
        prev_bins_cycle = cycle;
      end
      BW_SLICE_END: begin
        spans.push_back(slice_first < 0 ? 0 : slice_last - slice_first + 1);
        slice_first = -1;
        markers_in++;
      end
      default: markers_in++;
    endcase
    if (w.kind != BW_BINS) begin
      seen_early_ctx = prev_bins_ctx;
      prev_bins_ctx  = '{-1, -1};
    end
    expected.push_back(e);
    if (verbose > 0) $display("%0d in  %s", cycle, word_text(w));
  endfunction

  function automatic void compare(input bae_word_t o);
    expect_t e;
    string   where;
    words_out++;
    if (expected.size() == 0) begin
      fail($sformatf("word out with none expected: %s mb_addr 0x%05h", o.kind.name(), o.mb_addr));
      return;
    end
    e = expected.pop_front();
    where = $sformatf("word %0d (%s)", words_out, word_text(e.in));
    if (verbose > 0) $display("%0d out %s mb_addr 0x%05h", cycle, o.kind.name(), o.mb_addr);
    if (e.linked && stall_cycles != e.stalls) seen_next_stalled++;

    if ($isunknown({o.kind, o.ctx, o.abort, o.mb_addr})) begin
      fail($sformatf("%s: unknown bits in the word", where));
      return;
    end
    if (o.kind != e.out.kind || o.ctx != e.out.ctx || o.abort != e.out.abort ||
        o.mb_addr != e.out.mb_addr) begin
      fail($sformatf(
           "%s: out %s ctx %0d abort %0d mb_addr 0x%05h",
           where,
           o.kind.name(),
           o.ctx,
           o.abort,
           o.mb_addr
           ));
      dump_history();
      return;
    end
    if (e.in.kind != BW_BINS) return;
    if (o.count != e.out.count) begin
      fail($sformatf("%s: count %0d", where, o.count));
      return;
    end
    for (int lane = 0; lane < int'(e.out.count); lane++) begin
      coded_bin_t want;
      coded_bin_t got;
      want = e.out.lane[lane];
      got  = o.lane[lane];
      if (got.kind !== want.kind || got.value !== want.value) begin
        fail($sformatf("%s lane %0d: out %0d value %0d", where, lane, got.kind, got.value));
        continue;
      end
      if (want.kind != BIN_REGULAR) continue;
      regular_checked++;
      if (got.state !== want.state || got.mps !== want.mps) begin
        fail($sformatf(
             "%s lane %0d: ctxIdx %0d expected pStateIdx %0d valMPS %0d, actual %0d %0d",
             where,
             lane,
             e.in.lane[lane].ctx_idx,
             want.state,
             want.mps,
             got.state,
             got.mps
             ));
        dump_history();
      end else if (got.range_lps !== want.range_lps) begin
        fail($sformatf(
             "%s lane %0d: rangeLPS %0d %0d %0d %0d for pStateIdx %0d",
             where,
             lane,
             got.range_lps[0],
             got.range_lps[1],
             got.range_lps[2],
             got.range_lps[3],
             want.state
             ));
      end
    end
  endfunction

  function automatic void clear_scoreboard();
    expected.delete();
    history.delete();
    spans.delete();
    loaded = 1'b0;
    in_slice = 1'b0;
    slice_first = -1;
    prev_bins_cycle = -10;
    prev_bins_ctx = '{-1, -1};
    seen_early_ctx = '{-1, -1};
    remember(-1, -1);
    remember(-1, -1);
    for (int lag = 0; lag <= MaxEventLag; lag++) bins_at_edge[lag] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked checks and drivers
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // a flop sees no reset event at time 0, so the check starts at the second edge
      if (cycle > 0 && bae_valid !== 1'b0) fail("bae_valid_o set during reset");
      // offer traffic that must be ignored
      bin_valid <= chance(50);
      bin_word  <= random_word();
      bae_ready <= chance(50);
    end else begin
      logic in_fire;
      logic out_fire;
      in_fire  = bin_valid && bin_ready;
      out_fire = bae_valid && bae_ready;

      if (idle && expected.size() != 0)
        fail($sformatf("idle_o with %0d words inside", expected.size()));

      if (first_edge != 0) begin
        first_edge = 0;
        if (in_fire) first_cycle_transfers++;
        else fail("no transfer in the first cycle after reset");
      end

      for (int lag = MaxEventLag; lag > 0; lag--) bins_at_edge[lag] = bins_at_edge[lag-1];
      bins_at_edge[0] = 0;
      if (in_fire) begin
        accept(bin_word);
        last_in_cycle = cycle;
      end
      if (out_fire) begin
        compare(bae_word);
        last_out_cycle = cycle;
      end
      if (bae_valid && !bae_ready) stall_cycles++;

      // ev_bins_o follows the accepted bins at one fixed lag
      if (ev_bins > 2'd2) fail($sformatf("ev_bins_o %0d", ev_bins));
      ev_bins_total += ev_bins;
      for (int lag = 0; lag <= MaxEventLag; lag++) begin
        if (int'(ev_bins) != bins_at_edge[lag]) lag_ok[lag] = 1'b0;
      end

      if (ev_bin_cycles) begin
        span_events++;
        if (ev_bin_cycles_val != 0)
          while (spans.size() != 0 && spans[0] == 0) void'(spans.pop_front());
        if (spans.size() == 0) begin
          fail($sformatf("ev_bin_cycles_o of %0d with no slice ended", ev_bin_cycles_val));
        end else begin
          if (longint'(ev_bin_cycles_val) != spans[0])
            fail($sformatf("ev_bin_cycles_val_o %0d, expected %0d", ev_bin_cycles_val, spans[0]));
          void'(spans.pop_front());
        end
      end

      // own input, then the output ready
      if (in_fire || !bin_valid) begin
        if (sending && words_sent < total_words && !input_gap()) begin
          bin_valid <= 1'b1;
          bin_word  <= next_word();
        end else begin
          bin_valid <= 1'b0;
          bin_word  <= random_word();
        end
      end
      bae_ready <= next_ready();

      if (expected.size() != 0 && cycle - last_out_cycle > StallLimit)
        fail($sformatf("no word out for %0d cycles", StallLimit));
      if (bin_valid && cycle - last_in_cycle > StallLimit)
        fail($sformatf("no word taken for %0d cycles", StallLimit));
      if (cycle > max_cycles) fail($sformatf("cycle limit %0d reached", max_cycles));
      if (errors >= max_errors) begin
        $display("tb_cabac_ctx: FAIL, %0d errors", errors);
        $fatal(1, "tb_cabac_ctx failed");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake assertions
  // ---------------------------------------------------------------------------

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bae_valid && !bae_ready |=> bae_valid && $stable(
      bae_word
  ))
  else fail("bae_o changed or was withdrawn while stalled");

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_valid && !bin_ready |=> bin_valid && $stable(
      bin_word
  ))
  else fail("testbench input changed while stalled");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bin_ready, bae_valid, idle, ev_bins, ev_bin_cycles}
  ))
  else fail("unknown control output");

  a_span_known :
  assert property (@(posedge clk) disable iff (!rst_n) ev_bin_cycles |-> !$isunknown(
      ev_bin_cycles_val
  ))
  else fail("unknown ev_bin_cycles_val_o");

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic release_reset();
    @(negedge clk);
    bin_valid = 1'b1;
    bin_word = next_word();
    bae_ready = 1'b1;
    first_edge = 1;
    rst_n = 1'b1;
  endtask

  // Asserts reset between edges while the traffic runs, then releases it after
  // a falling edge with a slice start offered, so the first edge can take it.
  task automatic reset_cycle(input int cycles);
    @(posedge clk);
    #(1 + rand_below(8));
    rst_n = 1'b0;
    #1;
    if (bae_valid !== 1'b0) fail("bae_valid_o set right after reset");
    clear_scoreboard();
    repeat (cycles) @(posedge clk);
    release_reset();
    resets_done++;
  endtask

  task automatic new_phase();
    gap_mode   = rand_below(4);
    ready_mode = rand_below(6);
    hot_count  = rand_below(4);
    for (int i = 0; i < 3; i++) hot[i] = held[rand_below(held.size())];
    mps_bias = rand_below(6) == 0 ? 5 : 50 + rand_below(51);
    if (verbose > 0)
      $display(
          "%0d phase: gaps %0d ready %0d hot %0d bias %0d",
          cycle,
          gap_mode,
          ready_mode,
          hot_count,
          mps_bias
      );
  endtask

  initial begin
    longint drain_start;
    int event_lag;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("words=%d", total_words));
    void'($value$plusargs("resets=%d", resets_wanted));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    ctx_ref_seed(seed);
    for (int i = 0; i < 1 << CtxIdxW; i++) if (ctx_ref_held(i) != 0) held.push_back(i);
    if (held.size() != 307) fail($sformatf("%0d contexts held, expected 307", held.size()));
    for (int lag = 0; lag <= MaxEventLag; lag++) lag_ok[lag] = 1'b1;
    clear_scoreboard();
    sending = 1'b1;

    // out of the first reset straight into traffic
    repeat (3) @(posedge clk);
    release_reset();

    while (words_sent < total_words) begin
      int phase_cycles;
      new_phase();
      phase_cycles = 200 + rand_below(1500);
      if (resets_done < resets_wanted && chance(8)) begin
        // now and then in the middle of a context load
        if (chance(50)) begin
          longint starts_before;
          int wait_cycles;
          starts_before = starts_in;
          wait_cycles   = 0;
          while (starts_in == starts_before && wait_cycles < StallLimit) begin
            @(posedge clk);
            wait_cycles++;
          end
          repeat (rand_below(30)) @(posedge clk);
        end else begin
          repeat (rand_below(phase_cycles)) @(posedge clk);
        end
        reset_cycle(1 + rand_below(4));
      end else begin
        repeat (phase_cycles) @(posedge clk);
      end
    end

    // the resets still owed, then drain
    while (resets_done < resets_wanted) reset_cycle(1 + rand_below(4));
    if (in_slice) begin
      slice_words_left = 0;
      total_words = words_sent + 1;
    end else begin
      total_words = words_sent;
    end
    sending = 1'b0;
    ready_mode = 1;
    drain_start = cycle;
    while ((expected.size() != 0 || bin_valid || !idle) && cycle - drain_start < StallLimit) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    if (expected.size() != 0 || bin_valid)
      fail($sformatf("%0d words still inside", expected.size()));
    if (!idle) fail("idle_o low after the drain");
    if (!(lag_ok[0] || lag_ok[1] || lag_ok[2] || lag_ok[3]))
      fail("ev_bins_o does not follow the accepted bins at any lag of 0 to 3 edges");
    if (ev_bins_total != bins_in) fail($sformatf("ev_bins_o counted %0d bins", ev_bins_total));
    foreach (spans[i]) begin
      if (spans[i] != 0) fail($sformatf("no ev_bin_cycles_o for a span of %0d", spans[i]));
    end
    if (first_cycle_transfers != resets_done + 1) fail("a first-cycle transfer is missing");
    if (seen_same_word == 0 || seen_next_word == 0 || seen_two_apart == 0 || seen_next_stalled == 0)
      fail("a forwarding case was never sent");

    $display("tb_cabac_ctx: seed %0d, %0d words in, %0d out, %0d bins, %0d regular bins checked",
             seed, words_in, words_out, bins_in, regular_checked);
    $display(
        "tb_cabac_ctx: %0d slice starts, %0d markers, %0d resets, %0d stall cycles, %0d cycles",
        starts_in, markers_in, resets_done, stall_cycles, cycle);
    event_lag = -1;
    for (int lag = MaxEventLag; lag >= 0; lag--) if (lag_ok[lag]) event_lag = lag;
    $display("tb_cabac_ctx: ev_bins_o %0d bins at a lag of %0d edges, %0d bin-cycle events",
             ev_bins_total, event_lag, span_events);
    $display("tb_cabac_ctx: same context in a word %0d, next word %0d (%0d stalled), two apart %0d",
             seen_same_word, seen_next_word, seen_next_stalled, seen_two_apart);
    if (errors != 0) begin
      $display("tb_cabac_ctx: FAIL, %0d errors", errors);
      $fatal(1, "tb_cabac_ctx failed");
    end
    $display("tb_cabac_ctx: PASS");
    $finish;
  end

endmodule
