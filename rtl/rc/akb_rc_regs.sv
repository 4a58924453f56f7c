// Akebia-RC APB4 register block
//
// Ordinary registers complete in the access phase with no wait states. A CMD
// write holds pready_o low while the command runs: COMMIT and READ go through
// the context engine's configuration port, INIT asks the request unit whether
// the stream is busy, and ABANDON and FLUSH_ALL are handed to the request
// unit. Event inputs are registered before they count, so every counter lags
// its event by one cycle.

`include "akb_assert.svh"

module akb_rc_regs
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS      = 256,
    parameter int unsigned SLICES_IN_FLIGHT = 32
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [RcApbAddrW-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [RcApbDataW-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [RcApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // stream configuration
    output logic                            enable_o,
    output logic          [NUM_STREAMS-1:0] cfg_valid_o,
    output logic          [NUM_STREAMS-1:0] init_toggle_o,
    input  logic          [NUM_STREAMS-1:0] init_ack_i,
    output logic                            cfg_req_o,
    output logic                            cfg_we_o,
    output stream_t                         cfg_stream_o,
    output rc_cfg_entry_t                   cfg_wdata_o,
    input  logic                            cfg_gnt_i,
    input  logic                            cfg_rvalid_i,
    input  rc_cfg_entry_t                   cfg_rdata_i,

    // commands run by the request unit
    output logic    abandon_valid_o,
    output logic    abandon_all_o,
    output stream_t abandon_stream_o,
    input  logic    abandon_done_i,
    output stream_t query_stream_o,
    input  logic    query_busy_i,

    // errors, events and status
    input rc_err_event_t                                  err_req_i,
    input rc_err_event_t                                  err_ctx_i,
    input rc_err_event_t                                  err_bu_i,
    input rc_err_event_t                                  err_aq_i,
    input rc_err_event_t [                           1:0] err_fb_i,
    input logic                                           ev_request_i,
    input logic                                           ev_picture_i,
    input logic                                           ev_record_i,
    input logic                                           ev_lost_i,
    input logic                                           ev_underflow_i,
    input logic                                           ev_overflow_i,
    input logic          [                     BitsW-1:0] ev_stuffing_bits_i,
    input logic                                           idle_i,
    input logic          [$clog2(SLICES_IN_FLIGHT+1)-1:0] ifq_count_i
);

  localparam int unsigned NumCounters = 7;
  localparam int unsigned NumErrSources = 7;
  localparam int unsigned IfqCountW = $clog2(SLICES_IN_FLIGHT + 1);
  // per-stream flops are indexed with the stream number cut to their size
  localparam int unsigned IdxW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  typedef enum logic [2:0] {
    CNT_REQUESTS   = 3'd0,
    CNT_PICTURES   = 3'd1,
    CNT_RECORDS    = 3'd2,
    CNT_LOST       = 3'd3,
    CNT_UNDERFLOWS = 3'd4,
    CNT_OVERFLOWS  = 3'd5,
    CNT_STUFFING   = 3'd6
  } counter_e;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_DECODE,
    STEP_QUERY,
    STEP_READ,
    STEP_READ_WAIT,
    STEP_WRITE,
    STEP_ABANDON,
    STEP_END
  } step_e;

  // stored bits of each staging word; the rest read as zero
  localparam logic [RcApbDataW-1:0] CfgMask[CfgWords] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h3FFF_FFFF,
      32'h00FF_FFFF,
      32'h7FFF_FFFF,
      32'hFFFF_FFFF,
      32'h7F7F_7F7F,
      32'h7F7F_7F7F,
      32'h7F7F_7F7F
  };

  localparam logic [RcApbDataW-1:0] ParamsValue = {
    9'd0, 7'(SLICES_IN_FLIGHT), 7'd0, 9'(NUM_STREAMS)
  };

  localparam logic [RcApbAddrW-1:0] CounterAddr[NumCounters] = '{
      RC_REG_CNT_REQUESTS,
      RC_REG_CNT_PICTURES,
      RC_REG_CNT_RECORDS,
      RC_REG_CNT_LOST,
      RC_REG_CNT_UNDERFLOWS,
      RC_REG_CNT_OVERFLOWS,
      RC_REG_CNT_STUFFING
  };

  localparam logic [IfqCountW-1:0] IfqFull = IfqCountW'(SLICES_IN_FLIGHT);

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic access;
  logic fixed_hit;
  logic cfg_hit;
  logic counter_hit;
  logic mapped;
  logic wr;
  logic [3:0] cfg_index;
  counter_e counter_index;
  logic [RcApbDataW-1:0] byte_mask;

  assign cfg_index = paddr_i[5:2];
  assign counter_index = counter_e'(paddr_i[4:2]);
  assign cfg_hit = (paddr_i[11:6] == RC_REG_CFG0[11:6]) && (paddr_i[1:0] == 2'd0) &&
      (32'(cfg_index) < CfgWords);

  always_comb begin
    counter_hit = 1'b0;
    for (int i = 0; i < NumCounters; i++) begin
      counter_hit = counter_hit || (paddr_i == CounterAddr[i]);
    end
    unique case (paddr_i)
      RC_REG_ID, RC_REG_VERSION, RC_REG_CTRL, RC_REG_STATUS, RC_REG_ERR, RC_REG_ERR_FIRST,
      RC_REG_IRQ_EN, RC_REG_PARAMS, RC_REG_CMD, RC_REG_CFG_GEN:
      fixed_hit = 1'b1;
      default: fixed_hit = 1'b0;
    endcase
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign mapped = fixed_hit || cfg_hit || counter_hit;
  assign access = psel_i && penable_i;
  assign wr = access && pwrite_i && mapped;

  // ---------------------------------------------------------------------------
  // Control and staging
  // ---------------------------------------------------------------------------
  logic enable_q;
  logic [NumErr-1:0] irq_en_q;
  logic [NumErr-1:0] irq_en_d;
  logic [CfgWords-1:0][RcApbDataW-1:0] cfg_q;
  logic [GenW-1:0] cfg_gen_q;
  logic read_done;

  assign irq_en_d = (wr && paddr_i == RC_REG_IRQ_EN) ?
      ((irq_en_q & ~byte_mask[NumErr-1:0]) | (pwdata_i[NumErr-1:0] & byte_mask[NumErr-1:0])) :
      irq_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q  <= 1'b0;
      irq_en_q  <= '0;
      cfg_q     <= '0;
      cfg_gen_q <= '0;
    end else begin
      irq_en_q <= irq_en_d;
      if (wr && paddr_i == RC_REG_CTRL && pstrb_i[0]) begin
        enable_q <= pwdata_i[0];
      end
      if (wr && cfg_hit) begin
        cfg_q[cfg_index] <= ((cfg_q[cfg_index] & ~byte_mask) | (pwdata_i & byte_mask)) &
            CfgMask[cfg_index];
      end
      if (read_done) begin
        cfg_q     <= cfg_rdata_i.cfg;
        cfg_gen_q <= cfg_rdata_i.gen;
      end
    end
  end

  assign enable_o = enable_q;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  step_e step_q;
  step_e step_d;
  rc_cmd_e cmd_op_q;
  stream_t cmd_stream_q;
  logic cmd_refused_q;
  logic [GenW-1:0] gen_q;
  logic [NUM_STREAMS-1:0] cfg_valid_q;
  logic [NUM_STREAMS-1:0] init_toggle_q;

  logic cmd_access;
  logic cmd_start;
  logic cmd_stream_ok;
  logic cmd_committed;
  logic cmd_bad;
  logic refuse;
  logic write_done;
  logic init_done;

  assign cmd_access = access && pwrite_i && (paddr_i == RC_REG_CMD);
  assign cmd_start = cmd_access && (step_q == STEP_IDLE);

  // A stream past the last one reads as zero, so that no X leaves the tables
  // when NUM_STREAMS is not a power of two.
  assign cmd_stream_ok = 32'(cmd_stream_q) < NUM_STREAMS;
  assign cmd_committed = cmd_stream_ok && cfg_valid_q[IdxW'(cmd_stream_q)];
  assign cmd_bad = !cmd_stream_ok || (cmd_op_q == CMD_NONE) || (cmd_op_q > CMD_READ);

  always_comb begin
    step_d = step_q;
    refuse = 1'b0;
    unique case (step_q)
      STEP_IDLE: begin
        if (cmd_start) begin
          step_d = STEP_DECODE;
        end
      end
      STEP_DECODE: begin
        if (cmd_bad || (cmd_op_q inside {CMD_INIT, CMD_READ} && !cmd_committed)) begin
          refuse = 1'b1;
          step_d = STEP_END;
        end else begin
          unique case (cmd_op_q)
            CMD_COMMIT: step_d = cmd_committed ? STEP_READ : STEP_WRITE;
            CMD_INIT: step_d = STEP_QUERY;
            CMD_READ: step_d = STEP_READ;
            default: step_d = STEP_ABANDON;
          endcase
        end
      end
      STEP_QUERY: begin
        refuse = query_busy_i;
        step_d = STEP_END;
      end
      STEP_READ: begin
        if (cfg_gnt_i) begin
          step_d = STEP_READ_WAIT;
        end
      end
      STEP_READ_WAIT: begin
        if (cfg_rvalid_i) begin
          step_d = (cmd_op_q == CMD_COMMIT) ? STEP_WRITE : STEP_END;
        end
      end
      STEP_WRITE: begin
        if (cfg_gnt_i) begin
          step_d = STEP_END;
        end
      end
      STEP_ABANDON: begin
        if (abandon_done_i) begin
          step_d = STEP_END;
        end
      end
      STEP_END: step_d = STEP_IDLE;
      default:  step_d = STEP_IDLE;
    endcase
  end

  assign read_done  = (step_q == STEP_READ_WAIT) && cfg_rvalid_i && (cmd_op_q == CMD_READ);
  assign write_done = (step_q == STEP_WRITE) && cfg_gnt_i;
  assign init_done  = (step_q == STEP_QUERY) && !query_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= STEP_IDLE;
      cmd_op_q      <= CMD_NONE;
      cmd_stream_q  <= '0;
      cmd_refused_q <= 1'b0;
      gen_q         <= '0;
      cfg_valid_q   <= '0;
      init_toggle_q <= '0;
    end else begin
      step_q <= step_d;

      if (cmd_start) begin
        if (pstrb_i[0]) begin
          cmd_op_q <= rc_cmd_e'(pwdata_i[CmdOpW-1:0]);
        end
        if (pstrb_i[1]) begin
          cmd_stream_q <= pwdata_i[8+:StreamW];
        end
        cmd_refused_q <= 1'b0;
      end
      if (refuse) begin
        cmd_refused_q <= 1'b1;
      end

      // generation: 1 on the first commit, else the stored one plus one
      if (step_q == STEP_DECODE) begin
        gen_q <= GenW'(1);
      end
      if (step_q == STEP_READ_WAIT && cfg_rvalid_i) begin
        gen_q <= cfg_rdata_i.gen + GenW'(1);
      end

      // The first commit makes the state fresh, as INIT does. A toggle that
      // the engine has not acknowledged yet already asks for a fresh state,
      // and toggling it back would cancel the request.
      if (write_done) begin
        cfg_valid_q[IdxW'(cmd_stream_q)] <= 1'b1;
      end
      if (cmd_stream_ok && ((write_done && !cmd_committed) || init_done) &&
          init_toggle_q[IdxW'(cmd_stream_q)] == init_ack_i[IdxW'(cmd_stream_q)]) begin
        init_toggle_q[IdxW'(cmd_stream_q)] <= !init_toggle_q[IdxW'(cmd_stream_q)];
      end
    end
  end

  assign cfg_valid_o = cfg_valid_q;
  assign init_toggle_o = init_toggle_q;

  assign cfg_req_o = (step_q == STEP_READ) || (step_q == STEP_WRITE);
  assign cfg_we_o = (step_q == STEP_WRITE);
  assign cfg_stream_o = cmd_stream_q;
  assign cfg_wdata_o = '{gen: gen_q, cfg: rc_cfg_t'(cfg_q)};

  assign abandon_valid_o = (step_q == STEP_ABANDON);
  assign abandon_all_o = (cmd_op_q == CMD_FLUSH_ALL);
  assign abandon_stream_o = cmd_stream_q;
  assign query_stream_o = cmd_stream_q;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  rc_err_event_t [NumErrSources-1:0] err_event;
  rc_err_event_t first_candidate;
  rc_err_event_t first_err_q;
  logic [NumErr-1:0] err_q;
  logic [NumErr-1:0] err_set;
  logic [NumErr-1:0] err_kept;
  logic [NumErr-1:0] err_d;
  logic err_write;
  logic irq_q;

  assign err_event = {
    rc_err_event_t'{valid: refuse, code: ERR_CMD_REFUSED, stream: cmd_stream_q},
    err_fb_i[1],
    err_fb_i[0],
    err_aq_i,
    err_bu_i,
    err_ctx_i,
    err_req_i
  };

  // lowest bit wins, then the lowest source
  always_comb begin
    err_set = '0;
    first_candidate = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      if (err_event[s].valid) begin
        err_set[err_event[s].code] = 1'b1;
        if (!first_candidate.valid || err_event[s].code < first_candidate.code) begin
          first_candidate = err_event[s];
        end
      end
    end
  end

  assign err_write = wr && (paddr_i == RC_REG_ERR);
  assign err_kept = err_write ? (err_q & ~(pwdata_i[NumErr-1:0] & byte_mask[NumErr-1:0])) : err_q;
  assign err_d = err_kept | err_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q       <= '0;
      first_err_q <= '0;
      irq_q       <= 1'b0;
    end else begin
      err_q <= err_d;
      if (err_kept == '0) begin
        first_err_q <= first_candidate;
      end
      irq_q <= |(err_d & irq_en_d);
    end
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [NumCounters-1:0] event_q;
  logic [BitsW-1:0] stuffing_q;
  logic [NumCounters-1:0][RcApbDataW-1:0] counter_q;
  logic [NumCounters-1:0][RcApbDataW-1:0] increment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q    <= '0;
      stuffing_q <= '0;
    end else begin
      event_q <= {
        1'b0, ev_overflow_i, ev_underflow_i, ev_lost_i, ev_record_i, ev_picture_i, ev_request_i
      };
      stuffing_q <= ev_stuffing_bits_i;
    end
  end

  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      increment[i] = RcApbDataW'(event_q[i]);
    end
    increment[CNT_STUFFING] = stuffing_q;
  end

  // A counter write is registered with the events, so that the APB inputs
  // do not reach the counter adders in the access cycle. Reads come at least
  // two cycles after a write, so the delay is not seen.
  logic [NumCounters-1:0] counter_write_q;
  logic [ RcApbDataW-1:0] counter_wdata_q;
  logic [ RcApbDataW-1:0] counter_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_write_q <= '0;
      counter_wdata_q <= '0;
      counter_mask_q  <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        counter_write_q[i] <= wr && counter_hit && (counter_index == counter_e'(i));
      end
      counter_wdata_q <= pwdata_i;
      counter_mask_q  <= byte_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (counter_write_q[i]) begin
          counter_q[i] <= ((counter_q[i] & ~counter_mask_q) | (counter_wdata_q & counter_mask_q)) +
              increment[i];
        end else begin
          counter_q[i] <= counter_q[i] + increment[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------
  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i) begin
      unique case (paddr_i)
        RC_REG_ID: prdata_o = RcId;
        RC_REG_VERSION: prdata_o = RcVersion;
        RC_REG_CTRL: prdata_o = {31'd0, enable_q};
        RC_REG_STATUS:
        prdata_o = {
          16'd0, 8'(ifq_count_i), 5'd0, ifq_count_i == IfqFull, ifq_count_i == '0, idle_i
        };
        RC_REG_ERR: prdata_o = RcApbDataW'(err_q);
        RC_REG_ERR_FIRST:
        prdata_o = {
          first_err_q.valid,
          15'd0,
          first_err_q.stream,
          4'd0,
          ErrCodeW'(first_err_q.code) + ErrCodeW'(first_err_q.valid)
        };
        RC_REG_IRQ_EN: prdata_o = RcApbDataW'(irq_en_q);
        RC_REG_PARAMS: prdata_o = ParamsValue;
        RC_REG_CMD: prdata_o = {15'd0, cmd_refused_q, cmd_stream_q, 5'd0, cmd_op_q};
        RC_REG_CFG_GEN: prdata_o = RcApbDataW'(cfg_gen_q);
        default: begin
          if (cfg_hit) begin
            prdata_o = cfg_q[cfg_index];
          end else if (counter_hit) begin
            prdata_o = counter_q[counter_index];
          end
        end
      endcase
    end
  end

  // A CMD write waits for its command. pready_o comes from a flop rather
  // than the reset itself, to keep the reset net out of the data logic.
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign pready_o  = out_of_reset_q && !(cmd_access && step_q != STEP_END);
  assign pslverr_o = access && (!mapped || (cmd_access && step_q == STEP_END && cmd_refused_q));

  // bits the register map leaves unused, pprot_i included
  logic unused_bits;
  assign unused_bits = ^{pprot_i, event_q[CNT_STUFFING]};

  // checks
  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_KNOWN(a_psel_known, psel_i, clk_i, rst_ni)
  `AKB_ASSERT(a_access_known, psel_i && penable_i |-> !$isunknown({paddr_i, pwrite_i}), clk_i,
              rst_ni)
  `AKB_ASSERT(a_penable_after_setup, penable_i |-> psel_i, clk_i, rst_ni)
  `AKB_ASSERT(a_cmd_access_held, cmd_access && !pready_o |=> cmd_access && $stable(pwdata_i),
              clk_i, rst_ni)
  `AKB_ASSERT(a_step_needs_access, step_q != STEP_IDLE |-> cmd_access, clk_i, rst_ni)
  `AKB_ASSERT(a_cfg_req_held, cfg_req_o && !cfg_gnt_i |=> cfg_req_o && $stable
                              ({cfg_we_o, cfg_stream_o, cfg_wdata_o}), clk_i, rst_ni)
  `AKB_ASSERT(a_gnt_when_asked, cfg_gnt_i |-> cfg_req_o, clk_i, rst_ni)
  `AKB_ASSERT(a_rvalid_when_waiting, cfg_rvalid_i |-> step_q == STEP_READ_WAIT, clk_i, rst_ni)
  `AKB_ASSERT(a_abandon_held, abandon_valid_o && !abandon_done_i |=> abandon_valid_o && $stable
                              ({abandon_all_o, abandon_stream_o}), clk_i, rst_ni)
  `AKB_ASSERT(a_done_when_asked, abandon_done_i |-> abandon_valid_o, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_err_known, {err_req_i.valid, err_ctx_i.valid, err_bu_i.valid, err_aq_i.valid,
                                  err_fb_i[0].valid, err_fb_i[1].valid}, clk_i, rst_ni)
  `AKB_ASSERT(a_first_err_valid, first_err_q.valid == (err_q != '0), clk_i, rst_ni)
  `AKB_ASSERT(a_irq_follows_err, irq_o == |(err_q & irq_en_q), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
