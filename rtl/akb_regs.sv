// APB4 register block
//
// Accesses complete in the access phase with no wait states. Errors from the
// ingress and the coder set sticky bits, are counted and, while the sticky
// register is clear, are captured as the first error. Event counters clear on
// any write with a strobe set, and an event in the same cycle counts after
// the clear. Transfers on the stream ports are registered before they count,
// so their counters lag the port by one cycle.
module akb_regs
  import akb_pkg::*;
#(
    parameter int unsigned MAX_WIDTH_MBS    = 512,
    parameter bit          CABAC_EN         = 1'b1,
    parameter bit          TRANSFORM_8X8_EN = 1'b1,
    parameter bit          HIGH422_EN       = 1'b1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic       [ApbAddrW-1:0] paddr_i,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic       [ApbDataW-1:0] pwdata_i,
    input  logic       [         3:0] pstrb_i,
    input  logic       [         2:0] pprot_i,
    output logic       [ApbDataW-1:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output logic                      enable_o,
    output logic                      stat_en_o,
    input  err_event_t                ingress_err_i,
    input  err_event_t                coder_err_i,
    input  logic                      ev_in_beat_i,
    input  logic                      ev_out_beat_i,
    input  logic       [OutKeepW-1:0] ev_out_keep_i,
    input  logic                      ev_nal_i,
    input  logic                      ev_abort_i,
    input  logic                      ev_slice_i,
    input  logic                      ev_mb_i,
    input  logic       [         1:0] ev_bins_i,
    input  logic                      ev_bin_cycles_i,
    input  logic       [ApbDataW-1:0] ev_bin_cycles_val_i,
    input  logic                      ev_desc_done_i,
    input  logic                      ev_desc_done_ctx_i,
    input  logic                      ev_first_bin_i,
    input  logic                      ev_first_bin_ctx_i,
    input  logic                      idle_i,
    input  logic                      in_record_i,
    output logic                      irq_o
);

  `include "akb_assert.svh"

  localparam int unsigned NumCounters = 10;
  localparam int unsigned StickyLsb = 1;
  localparam int unsigned StickyMsb = 13;

  typedef enum logic [3:0] {
    CNT_ERRORS     = 4'd0,
    CNT_SLICES     = 4'd1,
    CNT_NALS       = 4'd2,
    CNT_MBS        = 4'd3,
    CNT_BINS       = 4'd4,
    CNT_BYTES      = 4'd5,
    CNT_ABORTS     = 4'd6,
    CNT_IN_BEATS   = 4'd7,
    CNT_OUT_BEATS  = 4'd8,
    CNT_BIN_CYCLES = 4'd9
  } counter_e;

  localparam logic [ApbAddrW-1:0] CounterAddr[NumCounters] = '{
      REG_CNT_ERRORS,
      REG_CNT_SLICES,
      REG_CNT_NALS,
      REG_CNT_MBS,
      REG_CNT_BINS,
      REG_CNT_BYTES,
      REG_CNT_ABORTS,
      REG_CNT_IN_BEATS,
      REG_CNT_OUT_BEATS,
      REG_CNT_BIN_CYCLES
  };

  localparam logic [ApbDataW-1:0] BuildValue = {
    16'(MAX_WIDTH_MBS), 13'd0, HIGH422_EN, TRANSFORM_8X8_EN, CABAC_EN
  };

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic access;
  logic mapped;
  logic wr;
  logic any_strobe;
  logic [ApbDataW-1:0] byte_mask;
  logic [NumCounters-1:0] counter_hit;

  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      counter_hit[i] = (paddr_i == CounterAddr[i]);
    end
    unique case (paddr_i)
      REG_ID, REG_VERSION, REG_BUILD, REG_CTRL, REG_IRQ_EN, REG_STATUS, REG_ERR_STICKY,
      REG_ERR_FIRST, REG_ERR_FIRST_MB, REG_FIRST_BIN_LAST:
      mapped = 1'b1;
      default: mapped = |counter_hit;
    endcase
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  // Unaligned addresses match no entry, so mapped covers both error cases.
  assign access = psel_i && penable_i;
  assign wr = access && pwrite_i && mapped;
  assign any_strobe = |pstrb_i;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic enable_q;
  logic stat_en_q;
  logic [StickyMsb:StickyLsb] irq_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q  <= 1'b1;
      stat_en_q <= 1'b0;
      irq_en_q  <= '0;
    end else if (wr) begin
      if (paddr_i == REG_CTRL && pstrb_i[0]) begin
        enable_q  <= pwdata_i[0];
        stat_en_q <= pwdata_i[1];
      end
      if (paddr_i == REG_IRQ_EN) begin
        irq_en_q <= (irq_en_q & ~byte_mask[StickyMsb:StickyLsb]) |
                    (pwdata_i[StickyMsb:StickyLsb] & byte_mask[StickyMsb:StickyLsb]);
      end
    end
  end

  assign enable_o  = enable_q;
  assign stat_en_o = stat_en_q;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  logic [StickyMsb:StickyLsb] sticky_q;
  logic [StickyMsb:StickyLsb] sticky_kept;
  logic [StickyMsb:StickyLsb] sticky_set;
  logic [StickyMsb:StickyLsb] sticky_clear;
  err_event_t first_err_q;
  err_event_t first_candidate;
  logic irq_q;

  always_comb begin
    sticky_set = '0;
    for (int code = StickyLsb; code <= StickyMsb; code++) begin
      if (ingress_err_i.valid && ingress_err_i.code == err_code_e'(code)) begin
        sticky_set[code] = 1'b1;
      end
      if (coder_err_i.valid && coder_err_i.code == err_code_e'(code)) begin
        sticky_set[code] = 1'b1;
      end
    end
  end

  assign sticky_clear = (wr && paddr_i == REG_ERR_STICKY) ?
      (pwdata_i[StickyMsb:StickyLsb] & byte_mask[StickyMsb:StickyLsb]) : '0;
  assign sticky_kept = sticky_q & ~sticky_clear;

  // the ingress wins a tie
  assign first_candidate = ingress_err_i.valid ? ingress_err_i : coder_err_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q    <= '0;
      first_err_q <= '0;
      irq_q       <= 1'b0;
    end else begin
      sticky_q <= sticky_kept | sticky_set;
      if ((sticky_kept == '0) && first_candidate.valid) begin
        first_err_q <= first_candidate;
      end
      irq_q <= |(sticky_q & irq_en_q);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Port transfer events
  // ---------------------------------------------------------------------------
  // The stream handshakes come from the ports too late for a 32-bit increment
  // in the same cycle, so we register them first. These five counters
  // therefore count a transfer one cycle after its handshake.
  localparam int unsigned OutBytesW = $clog2(OutKeepW + 1);

  logic in_beat_q;
  logic out_beat_q;
  logic [OutBytesW-1:0] out_bytes_q;
  logic nal_q;
  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beat_q   <= 1'b0;
      out_beat_q  <= 1'b0;
      out_bytes_q <= '0;
      nal_q       <= 1'b0;
      abort_q     <= 1'b0;
    end else begin
      in_beat_q   <= ev_in_beat_i;
      out_beat_q  <= ev_out_beat_i;
      out_bytes_q <= ev_out_beat_i ? OutBytesW'($countones(ev_out_keep_i)) : '0;
      nal_q       <= ev_nal_i;
      abort_q     <= ev_abort_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [NumCounters-1:0][ApbDataW-1:0] counter_q;
  logic [NumCounters-1:0][ApbDataW-1:0] increment;

  always_comb begin
    increment = '0;
    increment[CNT_ERRORS] = ApbDataW'(ingress_err_i.valid) + ApbDataW'(coder_err_i.valid);
    increment[CNT_SLICES] = ApbDataW'(ev_slice_i);
    increment[CNT_NALS] = ApbDataW'(nal_q);
    increment[CNT_MBS] = ApbDataW'(ev_mb_i);
    increment[CNT_BINS] = ApbDataW'(ev_bins_i);
    increment[CNT_BYTES] = ApbDataW'(out_bytes_q);
    increment[CNT_ABORTS] = ApbDataW'(abort_q);
    increment[CNT_IN_BEATS] = ApbDataW'(in_beat_q);
    increment[CNT_OUT_BEATS] = ApbDataW'(out_beat_q);
    increment[CNT_BIN_CYCLES] = ev_bin_cycles_i ? ev_bin_cycles_val_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (wr && counter_hit[i] && any_strobe) begin
          counter_q[i] <= increment[i];
        end else begin
          counter_q[i] <= counter_q[i] + increment[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First-bin latency
  // ---------------------------------------------------------------------------
  // The descriptor event reaches this block two cycles after its beat was
  // accepted on s_axis. The first-bin event comes late from the bin queue, so
  // it is registered and used a cycle after the bin left. The stamp is taken
  // one cycle back, which nets out both delays.
  localparam logic [ApbDataW-1:0] DescEventDelay = 32'd2;
  localparam logic [ApbDataW-1:0] FirstBinEventDelay = 32'd1;

  logic [ApbDataW-1:0] cycle_q;
  logic [NumSliceCtx-1:0][ApbDataW-1:0] desc_stamp_q;
  logic first_bin_q;
  logic first_bin_ctx_q;
  logic [ApbDataW-1:0] first_bin_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q          <= '0;
      desc_stamp_q     <= '0;
      first_bin_q      <= 1'b0;
      first_bin_ctx_q  <= 1'b0;
      first_bin_last_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (ev_desc_done_i) begin
        desc_stamp_q[ev_desc_done_ctx_i] <= cycle_q - DescEventDelay + FirstBinEventDelay;
      end
      first_bin_q     <= ev_first_bin_i;
      first_bin_ctx_q <= ev_first_bin_ctx_i;
      if (first_bin_q) begin
        first_bin_last_q <= cycle_q - desc_stamp_q[first_bin_ctx_q];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i) begin
      unique case (paddr_i)
        REG_ID: prdata_o = ID_VALUE;
        REG_VERSION: prdata_o = VERSION_VALUE;
        REG_BUILD: prdata_o = BuildValue;
        REG_CTRL: prdata_o = {30'd0, stat_en_q, enable_q};
        REG_IRQ_EN: prdata_o = {18'd0, irq_en_q, 1'b0};
        REG_STATUS: prdata_o = {30'd0, in_record_i, idle_i};
        REG_ERR_STICKY: prdata_o = {18'd0, sticky_q, 1'b0};
        REG_ERR_FIRST:
        prdata_o = {(sticky_q != '0), 15'd0, first_err_q.tag, 4'd0, first_err_q.code};
        REG_ERR_FIRST_MB: prdata_o = {14'd0, first_err_q.mb_addr};
        REG_FIRST_BIN_LAST: prdata_o = first_bin_last_q;
        default: begin
          for (int i = 0; i < NumCounters; i++) begin
            if (counter_hit[i]) begin
              prdata_o = counter_q[i];
            end
          end
        end
      endcase
    end
  end

  // bits the register map leaves unused, pprot_i included
  logic unused_bits;
  assign unused_bits = ^{pprot_i, pwdata_i[31:14], byte_mask[31:14], byte_mask[0], first_err_q.valid};

  // The synchronized reset is itself a flop output, so it can drive pready_o.
  assign pready_o = rst_ni;
  assign pslverr_o = access && !mapped;

  // checks
  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_KNOWN(a_psel_known, psel_i, clk_i, rst_ni)
  `AKB_ASSERT(a_access_known, psel_i && penable_i |-> !$isunknown({paddr_i, pwrite_i}), clk_i,
              rst_ni)
  `AKB_ASSERT_KNOWN(a_err_known, {ingress_err_i.valid, coder_err_i.valid}, clk_i, rst_ni)
  `AKB_ASSERT(a_penable_after_setup, penable_i |-> psel_i, clk_i, rst_ni)
  `AKB_ASSERT(a_irq_follows_sticky, irq_o == $past(|(sticky_q & irq_en_q)), clk_i, rst_ni)
  `AKB_ASSERT(a_port_events, (nal_q || abort_q || out_bytes_q != '0) |-> out_beat_q, clk_i, rst_ni)
  `AKB_ASSERT(a_abort_is_nal, abort_q |-> nal_q, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
