// Akebia-RC: rate control and macroblock QP modulation, top level
//
// Requests are checked and planned by the request unit with the context
// engine, dispatched slices are split into basic units by the basic-unit
// control, and the AQ unit turns each activity beat into a macroblock QP.
// Statistics records come back through the feedback unit, which retires the
// in-flight slices and sends each finished picture to the engine as a
// completion job; the engine writes the picture report. The queues between
// the units are held here, and every unit runs on the synchronized reset.

`include "akb_assert.svh"

module akb_rc
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS      = 256,
    parameter int unsigned SLICES_IN_FLIGHT = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // slice requests and slice QPs
    input  logic [ReqW-1:0] req_axis_tdata_i,
    input  logic            req_axis_tvalid_i,
    output logic            req_axis_tready_o,
    output logic [SqpW-1:0] sqp_axis_tdata_o,
    output logic            sqp_axis_tvalid_o,
    input  logic            sqp_axis_tready_i,

    // activity and macroblock QPs
    input  logic [ ActW-1:0] act_axis_tdata_i,
    input  logic             act_axis_tlast_i,
    input  logic             act_axis_tvalid_i,
    output logic             act_axis_tready_o,
    output logic [MbqpW-1:0] mbqp_axis_tdata_o,
    output logic             mbqp_axis_tlast_o,
    output logic             mbqp_axis_tvalid_o,
    input  logic             mbqp_axis_tready_i,

    // statistics and picture reports
    input  logic [StatInW-1:0] stat_axis_tdata_i,
    input  logic               stat_axis_tvalid_i,
    output logic               stat_axis_tready_o,
    output logic [   RptW-1:0] rpt_axis_tdata_o,
    output logic               rpt_axis_tvalid_o,
    input  logic               rpt_axis_tready_i,

    // APB4 registers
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

    output logic irq_o
);

  localparam int unsigned SliceDepth = 2;
  localparam int unsigned BuDepth = 4;
  localparam int unsigned CompDepth = 4;
  localparam int unsigned RptDepth = 2;
  localparam int unsigned MbqpDepth = 2;
  localparam int unsigned IfqCountW = $clog2(SLICES_IN_FLIGHT + 1);

  logic rst_n;

  // register block outputs
  logic enable;
  logic [NUM_STREAMS-1:0] cfg_valid;
  logic [NUM_STREAMS-1:0] init_toggle;
  logic [NUM_STREAMS-1:0] init_ack;
  logic reg_cfg_req;
  logic reg_cfg_we;
  stream_t reg_cfg_stream;
  rc_cfg_entry_t reg_cfg_wdata;
  logic reg_cfg_gnt;
  logic reg_cfg_rvalid;
  rc_cfg_entry_t reg_cfg_rdata;
  logic abandon_valid;
  logic abandon_all;
  stream_t abandon_stream;
  logic abandon_done;
  stream_t query_stream;
  logic query_busy;

  // request unit
  logic job_valid;
  logic job_ready;
  rc_plan_job_t job;
  logic plan_valid;
  logic plan_ready;
  rc_plan_t plan;
  logic slice_push_valid;
  logic slice_push_ready;
  rc_slice_t slice_push;
  logic resp_valid;
  logic resp_ready;
  rc_sqp_t resp;
  logic [IfqCountW-1:0] ifq_count;
  rc_inflight_t [SLICES_IN_FLIGHT-1:0] ifq_entries;
  logic ifq_pop;
  logic [NUM_STREAMS-1:0][1:0] done_count;

  // slice queue to the basic-unit control
  logic slice_valid;
  logic slice_ready;
  rc_slice_t slice;

  // basic units to the AQ unit
  logic bu_push_valid;
  logic bu_push_ready;
  rc_bu_t bu_push;
  logic bu_valid;
  logic bu_ready;
  rc_bu_t bu;

  // snapshots
  logic snap_valid;
  logic snap_ready;
  rc_snap_req_t snap_req;
  logic snap_rvalid;
  rc_snap_t snap;

  // macroblock QPs to the port
  logic mbqp_push_valid;
  logic mbqp_push_ready;
  logic mbqp_push_last;
  logic [MbqpW-1:0] mbqp_push;
  logic mbqp_empty;

  // issue sums to the feedback unit
  logic sums_push_valid;
  logic sums_push_ready;
  rc_sums_t sums_push;
  logic sums_valid;
  logic sums_ready;
  rc_sums_t sums;

  // completion jobs and reports
  logic comp_push_valid;
  logic comp_push_ready;
  rc_comp_job_t comp_push;
  logic comp_valid;
  logic comp_ready;
  rc_comp_job_t comp;
  logic [PosW-1:0] fb_position;
  logic fb_settled;
  logic plan_snap_ready;
  logic plan_snap_take;
  rc_snap_req_t plan_snap_req;
  rc_snap_t plan_snap;
  logic plan_snap_lost;
  logic rpt_push_valid;
  logic rpt_push_ready;
  rc_rpt_t rpt_push;

  // errors, events and status
  rc_err_event_t err_req;
  rc_err_event_t err_ctx;
  rc_err_event_t err_bu;
  rc_err_event_t err_aq;
  rc_err_event_t [1:0] err_fb;
  logic ev_request;
  logic ev_lost;
  logic ev_underflow;
  logic ev_overflow;
  logic [BitsW-1:0] ev_stuffing_bits;
  logic idle_req;
  logic idle_ctx;
  logic idle_bu;
  logic idle_aq;
  logic idle_fb;
  logic slice_empty;
  logic bu_empty;
  logic sums_empty;
  logic comp_empty;
  logic rpt_empty;
  logic idle;

  akb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  akb_rc_regs #(
      .NUM_STREAMS     (NUM_STREAMS),
      .SLICES_IN_FLIGHT(SLICES_IN_FLIGHT)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .paddr_i           (paddr_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .enable_o          (enable),
      .cfg_valid_o       (cfg_valid),
      .init_toggle_o     (init_toggle),
      .init_ack_i        (init_ack),
      .cfg_req_o         (reg_cfg_req),
      .cfg_we_o          (reg_cfg_we),
      .cfg_stream_o      (reg_cfg_stream),
      .cfg_wdata_o       (reg_cfg_wdata),
      .cfg_gnt_i         (reg_cfg_gnt),
      .cfg_rvalid_i      (reg_cfg_rvalid),
      .cfg_rdata_i       (reg_cfg_rdata),
      .abandon_valid_o   (abandon_valid),
      .abandon_all_o     (abandon_all),
      .abandon_stream_o  (abandon_stream),
      .abandon_done_i    (abandon_done),
      .query_stream_o    (query_stream),
      .query_busy_i      (query_busy),
      .err_req_i         (err_req),
      .err_ctx_i         (err_ctx),
      .err_bu_i          (err_bu),
      .err_aq_i          (err_aq),
      .err_fb_i          (err_fb),
      .ev_request_i      (ev_request),
      .ev_picture_i      (rpt_axis_tvalid_o && rpt_axis_tready_i),
      .ev_record_i       (stat_axis_tvalid_i && stat_axis_tready_o),
      .ev_lost_i         (ev_lost),
      .ev_underflow_i    (ev_underflow),
      .ev_overflow_i     (ev_overflow),
      .ev_stuffing_bits_i(ev_stuffing_bits),
      .idle_i            (idle),
      .ifq_count_i       (ifq_count)
  );

  akb_rc_req #(
      .NUM_STREAMS     (NUM_STREAMS),
      .SLICES_IN_FLIGHT(SLICES_IN_FLIGHT)
  ) u_req (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .enable_i         (enable),
      .req_axis_tdata_i (req_axis_tdata_i),
      .req_axis_tvalid_i(req_axis_tvalid_i),
      .req_axis_tready_o(req_axis_tready_o),
      .sqp_axis_tdata_o (sqp_axis_tdata_o),
      .sqp_axis_tvalid_o(sqp_axis_tvalid_o),
      .sqp_axis_tready_i(sqp_axis_tready_i),
      .cfg_valid_i      (cfg_valid),
      .done_count_i     (done_count),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .plan_valid_i     (plan_valid),
      .plan_ready_o     (plan_ready),
      .plan_i           (plan),
      .slice_valid_o    (slice_push_valid),
      .slice_ready_i    (slice_push_ready),
      .slice_o          (slice_push),
      .resp_valid_i     (resp_valid),
      .resp_ready_o     (resp_ready),
      .resp_i           (resp),
      .ifq_count_o      (ifq_count),
      .ifq_entries_o    (ifq_entries),
      .ifq_pop_i        (ifq_pop),
      .abandon_valid_i  (abandon_valid),
      .abandon_all_i    (abandon_all),
      .abandon_stream_i (abandon_stream),
      .abandon_done_o   (abandon_done),
      .query_stream_i   (query_stream),
      .query_busy_o     (query_busy),
      .commit_write_i   (reg_cfg_gnt && reg_cfg_we),
      .err_o            (err_req),
      .ev_request_o     (ev_request),
      .idle_o           (idle_req)
  );

  akb_rc_ctx #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .init_toggle_i     (init_toggle),
      .init_ack_o        (init_ack),
      .reg_cfg_req_i     (reg_cfg_req),
      .reg_cfg_we_i      (reg_cfg_we),
      .reg_cfg_stream_i  (reg_cfg_stream),
      .reg_cfg_wdata_i   (reg_cfg_wdata),
      .reg_cfg_gnt_o     (reg_cfg_gnt),
      .reg_cfg_rvalid_o  (reg_cfg_rvalid),
      .reg_cfg_rdata_o   (reg_cfg_rdata),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .plan_valid_o      (plan_valid),
      .plan_ready_i      (plan_ready),
      .plan_o            (plan),
      .comp_valid_i      (comp_valid),
      .comp_ready_o      (comp_ready),
      .comp_i            (comp),
      .fb_position_i     (fb_position),
      .fb_settled_i      (fb_settled),
      .snap_ready_i      (plan_snap_ready),
      .snap_take_o       (plan_snap_take),
      .snap_req_o        (plan_snap_req),
      .snap_i            (plan_snap),
      .snap_lost_i       (plan_snap_lost),
      .rpt_valid_o       (rpt_push_valid),
      .rpt_ready_i       (rpt_push_ready),
      .rpt_o             (rpt_push),
      .err_o             (err_ctx),
      .ev_underflow_o    (ev_underflow),
      .ev_overflow_o     (ev_overflow),
      .ev_stuffing_bits_o(ev_stuffing_bits),
      .idle_o            (idle_ctx)
  );

  akb_fifo #(
      .WIDTH($bits(rc_slice_t)),
      .DEPTH(SliceDepth)
  ) u_slice_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(slice_push_valid),
      .push_ready_o(slice_push_ready),
      .push_data_i (slice_push),
      .pop_valid_o (slice_valid),
      .pop_ready_i (slice_ready),
      .pop_data_o  (slice),
      .empty_o     (slice_empty)
  );

  akb_rc_bu #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_bu (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .slice_valid_i(slice_valid),
      .slice_ready_o(slice_ready),
      .slice_i      (slice),
      .resp_valid_o (resp_valid),
      .resp_ready_i (resp_ready),
      .resp_o       (resp),
      .snap_valid_o (snap_valid),
      .snap_ready_i (snap_ready),
      .snap_req_o   (snap_req),
      .snap_rvalid_i(snap_rvalid),
      .snap_i       (snap),
      .bu_valid_o   (bu_push_valid),
      .bu_ready_i   (bu_push_ready),
      .bu_o         (bu_push),
      .err_o        (err_bu),
      .idle_o       (idle_bu)
  );

  akb_fifo #(
      .WIDTH($bits(rc_bu_t)),
      .DEPTH(BuDepth)
  ) u_bu_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(bu_push_valid),
      .push_ready_o(bu_push_ready),
      .push_data_i (bu_push),
      .pop_valid_o (bu_valid),
      .pop_ready_i (bu_ready),
      .pop_data_o  (bu),
      .empty_o     (bu_empty)
  );

  akb_rc_aq #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_aq (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .act_axis_tdata_i  (act_axis_tdata_i),
      .act_axis_tlast_i  (act_axis_tlast_i),
      .act_axis_tvalid_i (act_axis_tvalid_i),
      .act_axis_tready_o (act_axis_tready_o),
      .mbqp_axis_tdata_o (mbqp_push),
      .mbqp_axis_tlast_o (mbqp_push_last),
      .mbqp_axis_tvalid_o(mbqp_push_valid),
      .mbqp_axis_tready_i(mbqp_push_ready),
      .bu_valid_i        (bu_valid),
      .bu_ready_o        (bu_ready),
      .bu_i              (bu),
      .sums_valid_o      (sums_push_valid),
      .sums_ready_i      (sums_push_ready),
      .sums_o            (sums_push),
      .err_o             (err_aq),
      .idle_o            (idle_aq)
  );

  // The port's ready only moves this queue's pointers, so it does not reach
  // the stall of the AQ pipeline in the same cycle.
  akb_fifo #(
      .WIDTH(MbqpW + 1),
      .DEPTH(MbqpDepth)
  ) u_mbqp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(mbqp_push_valid),
      .push_ready_o(mbqp_push_ready),
      .push_data_i ({mbqp_push_last, mbqp_push}),
      .pop_valid_o (mbqp_axis_tvalid_o),
      .pop_ready_i (mbqp_axis_tready_i),
      .pop_data_o  ({mbqp_axis_tlast_o, mbqp_axis_tdata_o}),
      .empty_o     (mbqp_empty)
  );

  akb_fifo #(
      .WIDTH($bits(rc_sums_t)),
      .DEPTH(SLICES_IN_FLIGHT)
  ) u_sums_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(sums_push_valid),
      .push_ready_o(sums_push_ready),
      .push_data_i (sums_push),
      .pop_valid_o (sums_valid),
      .pop_ready_i (sums_ready),
      .pop_data_o  (sums),
      .empty_o     (sums_empty)
  );

  akb_rc_fb #(
      .NUM_STREAMS     (NUM_STREAMS),
      .SLICES_IN_FLIGHT(SLICES_IN_FLIGHT)
  ) u_fb (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .stat_axis_tdata_i (stat_axis_tdata_i),
      .stat_axis_tvalid_i(stat_axis_tvalid_i),
      .stat_axis_tready_o(stat_axis_tready_o),
      .ifq_count_i       (ifq_count),
      .ifq_entries_i     (ifq_entries),
      .ifq_pop_o         (ifq_pop),
      .sums_valid_i      (sums_valid),
      .sums_ready_o      (sums_ready),
      .sums_i            (sums),
      .comp_valid_o      (comp_push_valid),
      .comp_ready_i      (comp_push_ready),
      .comp_o            (comp_push),
      .comp_pending_i    (!comp_empty),
      .snap_valid_i      (snap_valid),
      .snap_ready_o      (snap_ready),
      .snap_req_i        (snap_req),
      .snap_rvalid_o     (snap_rvalid),
      .snap_o            (snap),
      .plan_snap_ready_o (plan_snap_ready),
      .plan_snap_take_i  (plan_snap_take),
      .plan_snap_req_i   (plan_snap_req),
      .plan_snap_o       (plan_snap),
      .plan_snap_lost_o  (plan_snap_lost),
      .position_o        (fb_position),
      .settled_o         (fb_settled),
      .done_count_o      (done_count),
      .err_o             (err_fb),
      .ev_lost_o         (ev_lost),
      .idle_o            (idle_fb)
  );

  akb_fifo #(
      .WIDTH($bits(rc_comp_job_t)),
      .DEPTH(CompDepth)
  ) u_comp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(comp_push_valid),
      .push_ready_o(comp_push_ready),
      .push_data_i (comp_push),
      .pop_valid_o (comp_valid),
      .pop_ready_i (comp_ready),
      .pop_data_o  (comp),
      .empty_o     (comp_empty)
  );

  akb_fifo #(
      .WIDTH(RptW),
      .DEPTH(RptDepth)
  ) u_rpt_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(rpt_push_valid),
      .push_ready_o(rpt_push_ready),
      .push_data_i (rpt_push),
      .pop_valid_o (rpt_axis_tvalid_o),
      .pop_ready_i (rpt_axis_tready_i),
      .pop_data_o  (rpt_axis_tdata_o),
      .empty_o     (rpt_empty)
  );

  assign idle = idle_req && idle_ctx && idle_bu && idle_aq && idle_fb && slice_empty && bu_empty &&
      sums_empty && comp_empty && rpt_empty && mbqp_empty;

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_no_req_in_reset, !rst_n |-> !req_axis_tready_o, clk_i, 1'b1)
  `AKB_ASSERT(a_no_act_in_reset, !rst_n |-> !act_axis_tready_o, clk_i, 1'b1)
  `AKB_ASSERT(a_no_stat_in_reset, !rst_n |-> !stat_axis_tready_o, clk_i, 1'b1)
  `AKB_ASSERT(a_no_output_in_reset,
              !rst_n |-> !(sqp_axis_tvalid_o || mbqp_axis_tvalid_o || rpt_axis_tvalid_o), clk_i,
              1'b1)
  `AKB_ASSERT_HANDSHAKE(a_sqp, sqp_axis_tvalid_o, sqp_axis_tready_i, sqp_axis_tdata_o, clk_i, rst_n)
  `AKB_ASSERT_HANDSHAKE(a_mbqp, mbqp_axis_tvalid_o, mbqp_axis_tready_i, {
                        mbqp_axis_tlast_o, mbqp_axis_tdata_o}, clk_i, rst_n)
  `AKB_ASSERT_HANDSHAKE(a_rpt, rpt_axis_tvalid_o, rpt_axis_tready_i, rpt_axis_tdata_o, clk_i, rst_n)
  /* verilator lint_on SYNCASYNCNET */

endmodule
