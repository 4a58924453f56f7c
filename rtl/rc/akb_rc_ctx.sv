// Context unit: stream tables and the plan and completion engine
//
// The configuration and model tables are single-port RAMs of one word per
// stream. The engine reads the configuration once per job, in one cycle,
// and the register block gets the port in any other cycle. A per-stream
// acknowledge toggle tells the engine that INIT or the first COMMIT made the
// stream's state fresh.
module akb_rc_ctx
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NUM_STREAMS-1:0] init_toggle_i,
    output logic [NUM_STREAMS-1:0] init_ack_o,

    // configuration table port of the register block
    input  logic          reg_cfg_req_i,
    input  logic          reg_cfg_we_i,
    input  stream_t       reg_cfg_stream_i,
    input  rc_cfg_entry_t reg_cfg_wdata_i,
    output logic          reg_cfg_gnt_o,
    output logic          reg_cfg_rvalid_o,
    output rc_cfg_entry_t reg_cfg_rdata_o,

    // plan jobs
    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  rc_plan_job_t job_i,
    output logic         plan_valid_o,
    input  logic         plan_ready_i,
    output rc_plan_t     plan_o,

    // completion jobs and reports
    input  logic                    comp_valid_i,
    output logic                    comp_ready_o,
    input  rc_comp_job_t            comp_i,
    input  logic         [PosW-1:0] fb_position_i,
    input  logic                    fb_settled_i,
    input  logic                    snap_ready_i,
    output logic                    snap_take_o,
    output rc_snap_req_t            snap_req_o,
    input  rc_snap_t                snap_i,
    input  logic                    snap_lost_i,
    output logic                    rpt_valid_o,
    input  logic                    rpt_ready_i,
    output rc_rpt_t                 rpt_o,

    // errors, events and status
    output rc_err_event_t             err_o,
    output logic                      ev_underflow_o,
    output logic                      ev_overflow_o,
    output logic          [BitsW-1:0] ev_stuffing_bits_o,
    output logic                      idle_o
);

  `include "akb_assert.svh"

  localparam int unsigned AddrW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned CfgEntryW = $bits(rc_cfg_entry_t);
  localparam int unsigned ModelW = $bits(rc_model_t);
  localparam int unsigned NewestW = 14 + MbW;
  localparam int unsigned MainW = ModelW - NewestW;
  localparam int unsigned MainLimitW = 512;

  stream_t engine_stream;
  logic engine_cfg_read;
  logic model_read;
  logic model_write;
  rc_model_t model_wdata;
  rc_model_t model_rdata;
  rc_cfg_entry_t cfg_rdata;
  logic ack_write;
  logic ack_value;
  logic engine_stream_ok;
  logic toggle;
  logic fresh;
  logic [NUM_STREAMS-1:0] ack_q;
  logic reg_gnt;
  logic reg_rvalid_q;
  logic cfg_en;
  logic [AddrW-1:0] cfg_addr;

  // configuration port: the engine's read cycle wins
  assign reg_gnt  = reg_cfg_req_i && !engine_cfg_read;
  assign cfg_en   = engine_cfg_read || reg_gnt;
  assign cfg_addr = engine_cfg_read ? AddrW'(engine_stream) : AddrW'(reg_cfg_stream_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rvalid_q <= 1'b0;
    end else begin
      reg_rvalid_q <= reg_gnt && !reg_cfg_we_i;
    end
  end

  assign reg_cfg_gnt_o = reg_gnt;
  assign reg_cfg_rvalid_o = reg_rvalid_q;
  assign reg_cfg_rdata_o = cfg_rdata;

  akb_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(CfgEntryW)
  ) u_cfg_table (
      .clk_i  (clk_i),
      .en_i   (cfg_en),
      .we_i   (reg_gnt && reg_cfg_we_i),
      .addr_i (cfg_addr),
      .wdata_i(reg_cfg_wdata_i),
      .rdata_o(cfg_rdata)
  );

  // The main word fills two 256-bit macros. The projection fields of the
  // newest picture lead the model word and sit in a narrow table of their
  // own, because a third wide column would be mostly empty.
  if (MainW > MainLimitW) begin : g_model_too_wide
    $error("model word of %0d bits exceeds %0d", MainW, MainLimitW);
  end

  akb_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(MainW)
  ) u_model_table (
      .clk_i  (clk_i),
      .en_i   (model_read || model_write),
      .we_i   (model_write),
      .addr_i (AddrW'(engine_stream)),
      .wdata_i(model_wdata[MainW-1:0]),
      .rdata_o(model_rdata[MainW-1:0])
  );

  akb_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(NewestW)
  ) u_newest_table (
      .clk_i  (clk_i),
      .en_i   (model_read || model_write),
      .we_i   (model_write),
      .addr_i (AddrW'(engine_stream)),
      .wdata_i(model_wdata[ModelW-1:MainW]),
      .rdata_o(model_rdata[ModelW-1:MainW])
  );

  // fresh state
  assign init_ack_o = ack_q;
  assign engine_stream_ok = 32'(engine_stream) < NUM_STREAMS;
  assign toggle = engine_stream_ok && init_toggle_i[AddrW'(engine_stream)];
  assign fresh = engine_stream_ok && (toggle != ack_q[AddrW'(engine_stream)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= '0;
    end else if (ack_write) begin
      ack_q[AddrW'(engine_stream)] <= ack_value;
    end
  end

  akb_rc_ctx_engine #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready_o),
      .job_i             (job_i),
      .comp_valid_i      (comp_valid_i),
      .comp_ready_o      (comp_ready_o),
      .comp_i            (comp_i),
      .fb_position_i     (fb_position_i),
      .fb_settled_i      (fb_settled_i),
      .snap_ready_i      (snap_ready_i),
      .snap_take_o       (snap_take_o),
      .snap_req_o        (snap_req_o),
      .snap_i            (snap_i),
      .snap_lost_i       (snap_lost_i),
      .stream_o          (engine_stream),
      .cfg_read_o        (engine_cfg_read),
      .cfg_rdata_i       (cfg_rdata),
      .model_read_o      (model_read),
      .model_write_o     (model_write),
      .model_wdata_o     (model_wdata),
      .model_rdata_i     (model_rdata),
      .toggle_i          (toggle),
      .fresh_i           (fresh),
      .ack_write_o       (ack_write),
      .ack_value_o       (ack_value),
      .plan_valid_o      (plan_valid_o),
      .plan_ready_i      (plan_ready_i),
      .plan_o            (plan_o),
      .rpt_valid_o       (rpt_valid_o),
      .rpt_ready_i       (rpt_ready_i),
      .rpt_o             (rpt_o),
      .err_o             (err_o),
      .ev_underflow_o    (ev_underflow_o),
      .ev_overflow_o     (ev_overflow_o),
      .ev_stuffing_bits_o(ev_stuffing_bits_o),
      .idle_o            (idle_o)
  );

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(a_reg_cfg, reg_cfg_req_i, reg_cfg_gnt_o, {reg_cfg_we_i, reg_cfg_stream_i,
                                                                  reg_cfg_wdata_i}, clk_i, rst_ni)
  `AKB_ASSERT(a_reg_cfg_wait, reg_cfg_req_i && !reg_cfg_gnt_o |=> reg_cfg_gnt_o, clk_i, rst_ni)
  `AKB_ASSERT(a_reg_cfg_stream, reg_cfg_gnt_o |-> 32'(reg_cfg_stream_i) < NUM_STREAMS, clk_i,
              rst_ni)
  `AKB_ASSERT(a_engine_stream,
              engine_cfg_read || model_read || model_write |-> 32'(engine_stream) < NUM_STREAMS,
              clk_i, rst_ni)
  `AKB_ASSERT(a_engine_port, !(model_read && model_write), clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_reg_cfg_req_known, reg_cfg_req_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
