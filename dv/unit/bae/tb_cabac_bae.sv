// Unit testbench of the CABAC arithmetic coder against the one-bin coder of ITU-T H.264 clause 9.3.4
module tb_cabac_bae;
  import akb_pkg::*;
  import bae_ref_pkg::RangeTabLps;
  import bae_ref_pkg::RefInit;
  import bae_ref_pkg::ref_coder_t;
  import bae_ref_pkg::ref_state_t;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      bae_valid;
  logic      bae_ready;
  bae_word_t bae_word;
  logic      res_valid;
  logic      res_ready;
  res_word_t res_word;
  logic      idle;

  always #1 clk = !clk;

  akb_cabac_bae dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bae_valid_i(bae_valid),
      .bae_ready_o(bae_ready),
      .bae_i      (bae_word),
      .res_valid_o(res_valid),
      .res_ready_i(res_ready),
      .res_o      (res_word),
      .idle_o     (idle)
  );

  // ---------------------------------------------------------------------------
  // Reference coder, one bin at a time
  // ---------------------------------------------------------------------------
  // bae_ref_pkg codes each bin and logs its renormalization steps, and PutBit
  // writes them out here. The expected bits go to a queue because the long
  // run phase outgrows any fixed history.
  ref_coder_t  ref_coder;
  bit          ref_first;
  longint      ref_out;
  longint      ref_written;
  longint      ref_base;
  longint      ref_max_out;
  int unsigned ref_bins;
  bit          exp_bits      [$];
  res_word_t   exp_marker    [$];
  longint      exp_marker_pos[$];

  function automatic void ref_init();
    ref_coder = RefInit;
    ref_first = 1'b1;
    ref_out   = 0;
  endfunction

  function automatic void put_bit(bit b);
    if (ref_first) begin
      ref_first = 1'b0;
    end else begin
      exp_bits.push_back(b);
      ref_written++;
    end
    while (ref_out > 0) begin
      exp_bits.push_back(!b);
      ref_written++;
      ref_out--;
    end
  endfunction

  function automatic void encode_bin(coded_bin_t bin);
    ref_state_t s;
    ref_bins++;
    s = '0;
    s.coder = ref_coder;
    s = bae_ref_pkg::encode_bin(s, bin);
    ref_coder = s.coder;
    for (int i = 0; i < int'(s.steps.count); i++) begin
      if (s.steps.put[i]) begin
        put_bit(s.steps.bit_value[i]);
      end else begin
        ref_out++;
        if (ref_out > ref_max_out) ref_max_out = ref_out;
      end
    end
    if (ref_coder.low >= 1024) $fatal(1, "reference: codILow %0d out of range", ref_coder.low);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus, built ahead with the expected output
  // ---------------------------------------------------------------------------
  bae_word_t stim[$];
  int unsigned seed = 1;
  int unsigned total_bins;
  bit slice_ctx;

  function automatic coded_bin_t make_bin(bin_kind_e kind, bit value);
    coded_bin_t bin;
    bin = '0;
    bin.kind = kind;
    bin.value = value;
    if (kind == BIN_REGULAR) begin
      bin.state = CtxStateW'($urandom_range(62));
      bin.mps   = 1'($urandom_range(1));
      for (int q = 0; q < 4; q++) bin.range_lps[q] = RangeTabLps[bin.state][q];
      // mostly MPS at high states, as real contexts are
      bin.value = ($urandom_range(99) < 25 + 40 * (bin.state < 10)) ? !bin.mps : bin.mps;
    end
    return bin;
  endfunction

  function automatic coded_bin_t random_bin();
    int unsigned pick = $urandom_range(99);
    if (pick < 70) return make_bin(BIN_REGULAR, 1'b0);
    if (pick < 92) return make_bin(BIN_BYPASS, 1'($urandom_range(1)));
    return make_bin(BIN_TERM, 1'b0);
  endfunction

  function automatic bae_word_t marker(bin_word_kind_e kind, logic [MbAddrW-1:0] addr, bit abort);
    bae_word_t w;
    w = '0;
    w.kind = kind;
    w.ctx = slice_ctx;
    w.abort = abort;
    w.mb_addr = addr;
    return w;
  endfunction

  function automatic void push_bins(coded_bin_t b0, coded_bin_t b1, int count);
    bae_word_t w;
    w = marker(BW_BINS, '0, 1'b0);
    w.count = 2'(count);
    w.lane[0] = b0;
    encode_bin(b0);
    if (count == 2) begin
      w.lane[1] = b1;
      encode_bin(b1);
    end
    stim.push_back(w);
  endfunction

  function automatic void expect_marker(res_kind_e kind, bit abort, logic [FieldW-1:0] data);
    res_word_t m;
    m = '0;
    m.kind = kind;
    m.abort = abort;
    m.ctx = slice_ctx;
    m.data = data;
    exp_marker.push_back(m);
    exp_marker_pos.push_back(exp_bits.size());
  endfunction

  function automatic void mb_marker(bin_word_kind_e kind, logic [MbAddrW-1:0] addr);
    longint bits = ref_written + ref_out - ref_base;
    stim.push_back(marker(kind, addr, 1'b0));
    expect_marker(kind == BW_PCM ? RES_PCM_FLUSH : RES_MB_END, 1'b0, FieldW'({ResBitsW'(bits), addr
                  }));
    ref_base = ref_written + ref_out;
  endfunction

  function automatic void random_bins(int words);
    for (int i = 0; i < words; i++) begin
      push_bins(random_bin(), random_bin(), $urandom_range(1, 2));
    end
  endfunction

  // Bypass bins of value 1 leave codILow at 512 - codIRange unchanged, and each
  // of them adds an outstanding bit. We reach that value with a short search
  // over bypass bins, then repeat it.
  function automatic int unsigned bypass_low(int unsigned low, bit v);
    int unsigned y = 2 * low + (v ? int'(ref_coder.range) : 0);
    if (y >= 1024) return y - 1024;
    if (y >= 512) return y - 512;
    return y;
  endfunction

  function automatic void push_bypass(bit values[$]);
    while (values.size() != 0) begin
      bae_word_t w;
      w = marker(BW_BINS, '0, 1'b0);
      w.count = values.size() >= 2 ? 2'd2 : 2'd1;
      for (int l = 0; l < int'(w.count); l++) begin
        w.lane[l] = make_bin(BIN_BYPASS, values.pop_front());
        encode_bin(w.lane[l]);
      end
      stim.push_back(w);
    end
  endfunction

  function automatic void outstanding_run(int count);
    int          prev                                 [1024];
    bit          prev_v                               [1024];
    int unsigned queue                                [   $];
    int unsigned target = 512 - int'(ref_coder.range);
    bit          path                                 [   $];
    for (int i = 0; i < 1024; i++) prev[i] = -1;
    prev[ref_coder.low] = int'(ref_coder.low);
    queue.push_back(ref_coder.low);
    while (queue.size() != 0 && prev[target] < 0) begin
      int unsigned low = queue.pop_front();
      for (int v = 0; v < 2; v++) begin
        int unsigned next = bypass_low(low, v[0]);
        if (prev[next] < 0) begin
          prev[next]   = int'(low);
          prev_v[next] = v[0];
          queue.push_back(next);
        end
      end
    end
    if (prev[target] < 0) $fatal(1, "no bypass path to codILow %0d", target);
    for (int unsigned node = target; node != ref_coder.low; node = prev[node]) begin
      path.push_front(prev_v[node]);
    end
    for (int i = 0; i < count; i++) path.push_back(1'b1);
    push_bypass(path);
  endfunction

  function automatic void build_slice(int mbs, bit abort, bit long_run);
    logic [MbAddrW-1:0] addr;
    bae_word_t w;
    slice_ctx = 1'($urandom_range(1));
    w = marker(BW_SLICE_START, MbAddrW'($urandom_range(511)), 1'b0);
    stim.push_back(w);
    ref_init();
    ref_bins = 0;
    ref_base = ref_written;
    addr = MbAddrW'($urandom_range(1000));
    for (int m = 0; m < mbs; m++) begin
      bit last = (m == mbs - 1);
      if (abort && last) begin
        random_bins($urandom_range(1, 6));
        break;
      end
      random_bins($urandom_range(0, 12));
      if (long_run && m == 0) begin
        outstanding_run(6000);
        random_bins(3);
      end

      // Runs of about one to three output words end with a random tail, so
      // that the last part of a run and the bits after it often straddle a
      // 64-bit chunk.
      if ($urandom_range(3) == 0) begin
        outstanding_run($urandom_range(40, 200));
        random_bins($urandom_range(1, 3));
      end
      if ($urandom_range(9) == 0) begin
        // I_PCM: mb_type ends with the terminate bin of value 1
        random_bins($urandom_range(0, 3));
        push_bins(make_bin(BIN_TERM, 1'b1), '0, 1);
        mb_marker(BW_PCM, addr);
        ref_init();
      end
      if (last) begin
        push_bins(make_bin(BIN_TERM, 1'b1), '0, 1);
      end else if ($urandom_range(1)) begin
        push_bins(random_bin(), make_bin(BIN_TERM, 1'b0), 2);
      end else begin
        push_bins(make_bin(BIN_TERM, 1'b0), random_bin(), 2);
      end
      mb_marker(BW_MB_END, addr);
      addr++;
    end
    stim.push_back(marker(BW_SLICE_END, '0, abort));
    expect_marker(RES_SLICE_END, abort, FieldW'(ref_bins));
    total_bins += ref_bins;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, check and measure
  // ---------------------------------------------------------------------------
  int unsigned gap_pct;
  int unsigned stall_pct;
  longint      got_pos;
  int          errors;
  int          markers_seen;
  bit          partial_seen;
  longint      cycle;
  longint      first_bin_cycle;
  longint      last_bin_cycle;
  longint      bins_accepted;
  longint      max_cycles = 2000000;

  // ready as sampled at the last rising edge
  bit          bae_ready_seen;

  always @(posedge clk) bae_ready_seen <= bae_ready;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3 * max_cycles) begin
      $display("FAIL: watchdog");
      $fatal(1, "tb_cabac_bae watchdog");
    end
  end

  always @(posedge clk) begin
    if (rst_n && bae_valid && bae_ready && bae_word.kind == BW_BINS) begin
      if (bins_accepted == 0) first_bin_cycle = cycle;
      last_bin_cycle = cycle;
      bins_accepted += bae_word.count;
    end
  end

  task automatic check_output();
    if (res_word.kind == RES_BITS) begin
      if (partial_seen) begin
        $display("FAIL: RES_BITS after a partial word, at bit %0d", got_pos);
        errors++;
      end
      if (res_word.len == 0 || res_word.len > 64) begin
        $display("FAIL: RES_BITS length %0d", res_word.len);
        errors++;
      end
      if (res_word.len < 64 && (res_word.data >> res_word.len) != 0) begin
        $display("FAIL: RES_BITS bits above len");
        errors++;
      end
      partial_seen = res_word.len < 64;
      if (exp_marker.size() != 0 && res_word.ctx != exp_marker[0].ctx) begin
        $display("FAIL: RES_BITS ctx %0d", res_word.ctx);
        errors++;
      end
      for (int i = int'(res_word.len) - 1; i >= 0; i--) begin
        if (got_pos >= exp_bits.size() || exp_bits[got_pos] != res_word.data[i]) begin
          if (errors < 10) $display("FAIL: bit %0d is %0d", got_pos, res_word.data[i]);
          errors++;
        end
        got_pos++;
      end
    end else begin
      partial_seen = 1'b0;
      if (exp_marker.size() == 0) begin
        $display("FAIL: unexpected marker %s", res_word.kind.name());
        errors++;
      end else begin
        res_word_t m = exp_marker.pop_front();
        longint pos = exp_marker_pos.pop_front();
        if (res_word.kind != m.kind || res_word.abort != m.abort || res_word.ctx != m.ctx) begin
          $display("FAIL: marker %s abort %0d ctx %0d, expected %s abort %0d ctx %0d",
                   res_word.kind.name(), res_word.abort, res_word.ctx, m.kind.name(), m.abort,
                   m.ctx);
          errors++;
        end
        if (m.kind == RES_SLICE_END ? res_word.data[31:0] != m.data[31:0]
                                    : res_word.data[41:0] != m.data[41:0]) begin
          $display("FAIL: marker %s data %h, expected %h", m.kind.name(), res_word.data, m.data);
          errors++;
        end
        if (pos != got_pos) begin
          $display("FAIL: marker %s after bit %0d, expected after %0d", m.kind.name(), got_pos,
                   pos);
          errors++;
        end
        markers_seen++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) check_output();
  end

  always @(negedge clk) begin
    res_ready <= ($urandom_range(99) >= stall_pct);
  end

  task automatic drive();
    while (stim.size() != 0) begin
      @(negedge clk);
      if (!bae_valid || bae_ready_seen) begin
        if ($urandom_range(99) < gap_pct) begin
          bae_valid <= 1'b0;
        end else begin
          bae_valid <= 1'b1;
          bae_word  <= stim.pop_front();
        end
      end
    end
  endtask

  task automatic run_phase(string name, int unsigned gaps, int unsigned stalls);
    longint start = cycle;
    gap_pct = gaps;
    stall_pct = stalls;
    bins_accepted = 0;
    drive();
    @(negedge clk);
    while (!bae_ready_seen) @(negedge clk);
    bae_valid <= 1'b0;
    while (exp_marker.size() != 0 && cycle - start < max_cycles) @(negedge clk);
    repeat (4) @(negedge clk);
    if (exp_marker.size() != 0) begin
      $display("FAIL: %s timed out with %0d markers outstanding", name, exp_marker.size());
      errors++;
    end
    if (got_pos != exp_bits.size()) begin
      $display("FAIL: %s ended after %0d of %0d bits", name, got_pos, exp_bits.size());
      errors++;
    end
    if (!idle) begin
      $display("FAIL: %s left the coder busy", name);
      errors++;
    end
    $display("%s: %0d bits, %0d markers, %0d bins in %0d cycles (%.3f bins/cycle)", name,
             exp_bits.size(), markers_seen, bins_accepted, last_bin_cycle - first_bin_cycle + 1,
             real'(bins_accepted) / real'(last_bin_cycle - first_bin_cycle + 1));
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("max_cycles=%d", max_cycles)) begin
    end
    void'($urandom(seed));
    bae_valid = 1'b0;
    bae_word = '0;
    res_ready = 1'b0;
    cycle = 0;
    ref_written = 0;
    ref_max_out = 0;
    errors = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // throughput: two regular or bypass bins a word, no gaps, output always ready
    begin
      bae_word_t w;
      slice_ctx = 1'b0;
      stim.push_back(marker(BW_SLICE_START, '0, 1'b0));
      ref_init();
      ref_bins = 0;
      ref_base = ref_written;
      for (int i = 0; i < 2000; i++) begin
        automatic
        coded_bin_t
        b0 = make_bin(
            $urandom_range(3) == 0 ? BIN_BYPASS : BIN_REGULAR, 1'($urandom_range(1))
        );
        automatic
        coded_bin_t
        b1 = make_bin(
            $urandom_range(3) == 0 ? BIN_BYPASS : BIN_REGULAR, 1'($urandom_range(1))
        );
        push_bins(b0, b1, 2);
      end
      push_bins(make_bin(BIN_TERM, 1'b1), '0, 1);
      mb_marker(BW_MB_END, '0);
      stim.push_back(marker(BW_SLICE_END, '0, 1'b0));
      expect_marker(RES_SLICE_END, 1'b0, FieldW'(ref_bins));
      run_phase("throughput", 0, 0);
    end

    // random slices with gaps and backpressure
    for (int s = 0; s < 40; s++) begin
      build_slice($urandom_range(1, 12), $urandom_range(5) == 0, 1'b0);
    end
    run_phase("random", 20, 30);

    // a long outstanding run, then more slices
    build_slice(3, 1'b0, 1'b1);
    for (int s = 0; s < 4; s++) build_slice($urandom_range(1, 6), 1'b0, 1'b0);
    run_phase("outstanding", 10, 40);

    $display("longest outstanding run: %0d bits", ref_max_out);
    if (ref_max_out < 1000) begin
      $display("FAIL: the outstanding run stayed at %0d bits", ref_max_out);
      errors++;
    end
    if (errors != 0) begin
      $display("tb_cabac_bae: FAIL (%0d errors)", errors);
      $fatal(1, "tb_cabac_bae failed");
    end
    $display("tb_cabac_bae: PASS");
    $finish;
  end

endmodule
