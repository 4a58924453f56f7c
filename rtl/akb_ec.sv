// Akebia-EC: H.264 entropy encoder top level
//
// The ingress checks records and fills the two macroblock store slots, the
// header writer and the residual coder of the slice's entropy mode (CAVLC, or
// the CABAC binarizer, context memory and arithmetic coder) read the slots,
// and the assembler merges their streams into NAL packets. Every unit boundary is a valid/ready queue
// owned here, and all logic runs on the synchronized reset.

`include "akb_assert.svh"

module akb_ec
  import akb_pkg::*;
#(
    parameter int unsigned MAX_WIDTH_MBS    = 512,
    parameter bit          CABAC_EN         = 1'b1,
    parameter bit          TRANSFORM_8X8_EN = 1'b1,
    parameter bit          HIGH422_EN       = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // record input
    input  logic [InBeatW-1:0] s_axis_tdata_i,
    input  logic               s_axis_tvalid_i,
    output logic               s_axis_tready_o,
    input  logic               s_axis_tlast_i,

    // NAL output
    output logic [OutBeatW-1:0] m_axis_tdata_o,
    output logic [OutKeepW-1:0] m_axis_tkeep_o,
    output logic                m_axis_tvalid_o,
    input  logic                m_axis_tready_i,
    output logic                m_axis_tlast_o,
    output logic [  TuserW-1:0] m_axis_tuser_o,

    // statistics sideband
    output logic [StatW-1:0] stat_axis_tdata_o,
    output logic             stat_axis_tvalid_o,
    input  logic             stat_axis_tready_i,

    // APB4 registers
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output logic irq_o
);

  localparam int unsigned HdrTokDepth = 8;
  localparam int unsigned ResTokDepth = 8;
  localparam int unsigned CmdDepth = 32;
  localparam int unsigned ResDepth = 32;

  logic rst_n;

  // reset synchronizer
  akb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // control and status
  logic                         enable;
  logic                         stat_en;
  logic                         ingress_idle;
  logic                         in_record;
  logic                         hdr_idle;
  logic                         cavlc_idle;
  logic                         asm_idle;
  logic                         block_idle;
  err_event_t                   ingress_err;
  err_event_t                   coder_err;
  logic                         ev_slice;
  logic                         slice_closed;
  logic                         ev_mb;

  // residual path
  logic                         cavlc_tok_valid;
  logic                         cavlc_tok_ready;
  logic                         cavlc_rd_en;
  logic                         cavlc_rd_slot;
  logic       [  BeatAddrW-1:0] cavlc_rd_addr;
  logic                         cavlc_slot_release;
  logic                         cavlc_slot_release_slot;
  logic                         cavlc_ctx_release;
  logic                         cavlc_ctx_release_idx;
  res_word_t                    cavlc_res;
  logic                         cavlc_res_valid;
  logic                         cavlc_res_ready;

  logic                         cabac_tok_valid;
  logic                         cabac_tok_ready;
  logic                         cabac_rd_en;
  logic                         cabac_rd_slot;
  logic       [  BeatAddrW-1:0] cabac_rd_addr;
  logic                         cabac_slot_release;
  logic                         cabac_slot_release_slot;
  logic                         cabac_ctx_release;
  logic                         cabac_ctx_release_idx;
  res_word_t                    cabac_res;
  logic                         cabac_res_valid;
  logic                         cabac_res_ready;
  logic                         cabac_idle;
  logic                         router_idle;

  logic       [            1:0] ev_bins;
  logic                         ev_bin_cycles;
  logic       [   ApbDataW-1:0] ev_bin_cycles_val;
  logic                         ev_desc_done;
  logic                         ev_desc_done_ctx;
  logic                         ev_first_bin;
  logic                         ev_first_bin_ctx;

  // slice contexts and slots
  slice_ctx_t [NumSliceCtx-1:0] slice_ctx;
  mb_desc_t   [   NumSlots-1:0] slot_desc;
  logic       [   NumSlots-1:0] slot_busy;

  logic                         hdr_ctx_release;
  logic                         hdr_ctx_release_idx;
  logic                         res_ctx_release;
  logic                         res_ctx_release_idx;

  logic                         store_wr_en;
  logic                         store_wr_slot;
  logic       [  BeatAddrW-1:0] store_wr_addr;
  logic       [    InBeatW-1:0] store_wr_data;
  logic                         store_commit;
  logic                         store_commit_slot;
  mb_desc_t                     store_commit_desc;

  logic                         hdr_rd_en;
  logic                         hdr_rd_slot;
  logic       [  BeatAddrW-1:0] hdr_rd_addr;
  logic       [    InBeatW-1:0] hdr_rd_data;
  logic                         hdr_slot_release;
  logic                         hdr_slot_release_slot;

  logic                         res_rd_en;
  logic                         res_rd_slot;
  logic       [  BeatAddrW-1:0] res_rd_addr;
  logic       [    InBeatW-1:0] res_rd_data;
  logic                         res_slot_release;
  logic                         res_slot_release_slot;

  // token, command and residual queues
  hdr_tok_t                     hdr_tok_in;
  logic                         hdr_tok_in_valid;
  logic                         hdr_tok_in_ready;
  hdr_tok_t                     hdr_tok_out;
  logic                         hdr_tok_out_valid;
  logic                         hdr_tok_out_ready;

  res_tok_t                     res_tok_in;
  logic                         res_tok_in_valid;
  logic                         res_tok_in_ready;
  res_tok_t                     res_tok_out;
  logic                         res_tok_out_valid;
  logic                         res_tok_out_ready;

  hdr_cmd_t                     cmd_in;
  logic                         cmd_in_valid;
  logic                         cmd_in_ready;
  hdr_cmd_t                     cmd_out;
  logic                         cmd_out_valid;
  logic                         cmd_out_ready;

  res_word_t                    res_in;
  logic                         res_in_valid;
  logic                         res_in_ready;
  res_word_t                    res_out;
  logic                         res_out_valid;
  logic                         res_out_ready;

  logic                         hdr_tok_empty;
  logic                         res_tok_empty;
  logic                         cmd_empty;
  logic                         res_empty;

  // ingress
  akb_ingress #(
      .MAX_WIDTH_MBS   (MAX_WIDTH_MBS),
      .CABAC_EN        (CABAC_EN),
      .TRANSFORM_8X8_EN(TRANSFORM_8X8_EN),
      .HIGH422_EN      (HIGH422_EN)
  ) u_ingress (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .s_axis_tdata_i       (s_axis_tdata_i),
      .s_axis_tvalid_i      (s_axis_tvalid_i),
      .s_axis_tready_o      (s_axis_tready_o),
      .s_axis_tlast_i       (s_axis_tlast_i),
      .enable_i             (enable),
      .slice_ctx_o          (slice_ctx),
      .hdr_ctx_release_i    (hdr_ctx_release),
      .hdr_ctx_release_idx_i(hdr_ctx_release_idx),
      .res_ctx_release_i    (res_ctx_release),
      .res_ctx_release_idx_i(res_ctx_release_idx),
      .slot_busy_i          (slot_busy),
      .store_wr_en_o        (store_wr_en),
      .store_wr_slot_o      (store_wr_slot),
      .store_wr_addr_o      (store_wr_addr),
      .store_wr_data_o      (store_wr_data),
      .store_commit_o       (store_commit),
      .store_commit_slot_o  (store_commit_slot),
      .store_commit_desc_o  (store_commit_desc),
      .hdr_tok_valid_o      (hdr_tok_in_valid),
      .hdr_tok_ready_i      (hdr_tok_in_ready),
      .hdr_tok_o            (hdr_tok_in),
      .res_tok_valid_o      (res_tok_in_valid),
      .res_tok_ready_i      (res_tok_in_ready),
      .res_tok_o            (res_tok_in),
      .err_o                (ingress_err),
      .in_record_o          (in_record),
      .desc_done_o          (ev_desc_done),
      .desc_done_ctx_o      (ev_desc_done_ctx),
      .idle_o               (ingress_idle)
  );

  // macroblock store
  akb_mb_store u_mb_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .wr_en_i           (store_wr_en),
      .wr_slot_i         (store_wr_slot),
      .wr_addr_i         (store_wr_addr),
      .wr_data_i         (store_wr_data),
      .commit_i          (store_commit),
      .commit_slot_i     (store_commit_slot),
      .commit_desc_i     (store_commit_desc),
      .slot_busy_o       (slot_busy),
      .slot_desc_o       (slot_desc),
      .hdr_rd_en_i       (hdr_rd_en),
      .hdr_rd_slot_i     (hdr_rd_slot),
      .hdr_rd_addr_i     (hdr_rd_addr),
      .hdr_rd_data_o     (hdr_rd_data),
      .hdr_release_i     (hdr_slot_release),
      .hdr_release_slot_i(hdr_slot_release_slot),
      .res_rd_en_i       (res_rd_en),
      .res_rd_slot_i     (res_rd_slot),
      .res_rd_addr_i     (res_rd_addr),
      .res_rd_data_o     (res_rd_data),
      .res_release_i     (res_slot_release),
      .res_release_slot_i(res_slot_release_slot)
  );

  // ingress to header writer tokens
  akb_fifo #(
      .WIDTH($bits(hdr_tok_t)),
      .DEPTH(HdrTokDepth)
  ) u_hdr_tok_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(hdr_tok_in_valid),
      .push_ready_o(hdr_tok_in_ready),
      .push_data_i (hdr_tok_in),
      .pop_valid_o (hdr_tok_out_valid),
      .pop_ready_i (hdr_tok_out_ready),
      .pop_data_o  (hdr_tok_out),
      .empty_o     (hdr_tok_empty)
  );

  // ingress to residual path tokens
  akb_fifo #(
      .WIDTH($bits(res_tok_t)),
      .DEPTH(ResTokDepth)
  ) u_res_tok_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(res_tok_in_valid),
      .push_ready_o(res_tok_in_ready),
      .push_data_i (res_tok_in),
      .pop_valid_o (res_tok_out_valid),
      .pop_ready_i (res_tok_out_ready),
      .pop_data_o  (res_tok_out),
      .empty_o     (res_tok_empty)
  );

  // header writer
  akb_hdr_writer u_hdr_writer (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tok_valid_i        (hdr_tok_out_valid),
      .tok_ready_o        (hdr_tok_out_ready),
      .tok_i              (hdr_tok_out),
      .slice_ctx_i        (slice_ctx),
      .slot_desc_i        (slot_desc),
      .rd_en_o            (hdr_rd_en),
      .rd_slot_o          (hdr_rd_slot),
      .rd_addr_o          (hdr_rd_addr),
      .rd_data_i          (hdr_rd_data),
      .slot_release_o     (hdr_slot_release),
      .slot_release_slot_o(hdr_slot_release_slot),
      .ctx_release_o      (hdr_ctx_release),
      .ctx_release_idx_o  (hdr_ctx_release_idx),
      .cmd_valid_o        (cmd_in_valid),
      .cmd_ready_i        (cmd_in_ready),
      .cmd_o              (cmd_in),
      .idle_o             (hdr_idle)
  );

  // residual path: CAVLC coder, or the CABAC binarizer, context memory and
  // arithmetic coder, chosen per slice by the router
  akb_res_router #(
      .CABAC_EN(CABAC_EN)
  ) u_res_router (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .slice_ctx_i              (slice_ctx),
      .tok_valid_i              (res_tok_out_valid),
      .tok_ready_o              (res_tok_out_ready),
      .tok_i                    (res_tok_out),
      .cavlc_tok_valid_o        (cavlc_tok_valid),
      .cavlc_tok_ready_i        (cavlc_tok_ready),
      .cavlc_idle_i             (cavlc_idle),
      .cavlc_rd_en_i            (cavlc_rd_en),
      .cavlc_rd_slot_i          (cavlc_rd_slot),
      .cavlc_rd_addr_i          (cavlc_rd_addr),
      .cavlc_slot_release_i     (cavlc_slot_release),
      .cavlc_slot_release_slot_i(cavlc_slot_release_slot),
      .cavlc_ctx_release_i      (cavlc_ctx_release),
      .cavlc_ctx_release_idx_i  (cavlc_ctx_release_idx),
      .cavlc_res_valid_i        (cavlc_res_valid),
      .cavlc_res_ready_o        (cavlc_res_ready),
      .cavlc_res_i              (cavlc_res),
      .cabac_tok_valid_o        (cabac_tok_valid),
      .cabac_tok_ready_i        (cabac_tok_ready),
      .cabac_idle_i             (cabac_idle),
      .cabac_rd_en_i            (cabac_rd_en),
      .cabac_rd_slot_i          (cabac_rd_slot),
      .cabac_rd_addr_i          (cabac_rd_addr),
      .cabac_slot_release_i     (cabac_slot_release),
      .cabac_slot_release_slot_i(cabac_slot_release_slot),
      .cabac_ctx_release_i      (cabac_ctx_release),
      .cabac_ctx_release_idx_i  (cabac_ctx_release_idx),
      .cabac_res_valid_i        (cabac_res_valid),
      .cabac_res_ready_o        (cabac_res_ready),
      .cabac_res_i              (cabac_res),
      .rd_en_o                  (res_rd_en),
      .rd_slot_o                (res_rd_slot),
      .rd_addr_o                (res_rd_addr),
      .slot_release_o           (res_slot_release),
      .slot_release_slot_o      (res_slot_release_slot),
      .ctx_release_o            (res_ctx_release),
      .ctx_release_idx_o        (res_ctx_release_idx),
      .res_valid_o              (res_in_valid),
      .res_ready_i              (res_in_ready),
      .res_o                    (res_in),
      .idle_o                   (router_idle)
  );

  // CAVLC residual coder
  akb_cavlc u_cavlc (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tok_valid_i        (cavlc_tok_valid),
      .tok_ready_o        (cavlc_tok_ready),
      .tok_i              (res_tok_out),
      .slice_ctx_i        (slice_ctx),
      .slot_desc_i        (slot_desc),
      .rd_en_o            (cavlc_rd_en),
      .rd_slot_o          (cavlc_rd_slot),
      .rd_addr_o          (cavlc_rd_addr),
      .rd_data_i          (res_rd_data),
      .slot_release_o     (cavlc_slot_release),
      .slot_release_slot_o(cavlc_slot_release_slot),
      .ctx_release_o      (cavlc_ctx_release),
      .ctx_release_idx_o  (cavlc_ctx_release_idx),
      .res_valid_o        (cavlc_res_valid),
      .res_ready_i        (cavlc_res_ready),
      .res_o              (cavlc_res),
      .err_o              (coder_err),
      .idle_o             (cavlc_idle)
  );

  if (CABAC_EN) begin : g_cabac
    bin_word_t bin_word;
    logic      bin_valid;
    logic      bin_ready;
    bae_word_t bae_word;
    logic      bae_valid;
    logic      bae_ready;
    logic      bin_idle;
    logic      ctx_idle;
    logic      bae_idle;
    logic      first_bin;

    // binarizer and context selector
    akb_cabac_bin u_cabac_bin (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .tok_valid_i        (cabac_tok_valid),
        .tok_ready_o        (cabac_tok_ready),
        .tok_i              (res_tok_out),
        .slice_ctx_i        (slice_ctx),
        .slot_desc_i        (slot_desc),
        .rd_en_o            (cabac_rd_en),
        .rd_slot_o          (cabac_rd_slot),
        .rd_addr_o          (cabac_rd_addr),
        .rd_data_i          (res_rd_data),
        .slot_release_o     (cabac_slot_release),
        .slot_release_slot_o(cabac_slot_release_slot),
        .ctx_release_o      (cabac_ctx_release),
        .ctx_release_idx_o  (cabac_ctx_release_idx),
        .bin_valid_o        (bin_valid),
        .bin_ready_i        (bin_ready),
        .bin_o              (bin_word),
        .first_bin_o        (first_bin),
        .idle_o             (bin_idle)
    );

    // context memory
    akb_cabac_ctx u_cabac_ctx (
        .clk_i              (clk_i),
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
        .idle_o             (ctx_idle)
    );

    // arithmetic coder
    akb_cabac_bae u_cabac_bae (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .bae_valid_i(bae_valid),
        .bae_ready_o(bae_ready),
        .bae_i      (bae_word),
        .res_valid_o(cabac_res_valid),
        .res_ready_i(cabac_res_ready),
        .res_o      (cabac_res),
        .idle_o     (bae_idle)
    );

    assign cabac_idle = bin_idle && !bin_valid && ctx_idle && bae_idle;
    assign ev_first_bin = first_bin;
    assign ev_first_bin_ctx = bin_word.ctx;
  end else begin : g_no_cabac
    // A build without CABAC rejects CABAC slices at intake, so the router
    // never selects this side.
    assign cabac_tok_ready = 1'b0;
    assign cabac_rd_en = 1'b0;
    assign cabac_rd_slot = 1'b0;
    assign cabac_rd_addr = '0;
    assign cabac_slot_release = 1'b0;
    assign cabac_slot_release_slot = 1'b0;
    assign cabac_ctx_release = 1'b0;
    assign cabac_ctx_release_idx = 1'b0;
    assign cabac_res_valid = 1'b0;
    assign cabac_res = '0;
    assign cabac_idle = 1'b1;
    assign ev_bins = '0;
    assign ev_bin_cycles = 1'b0;
    assign ev_bin_cycles_val = '0;
    assign ev_first_bin = 1'b0;
    assign ev_first_bin_ctx = 1'b0;

    logic unused_cabac;
    assign unused_cabac = ^{cabac_tok_valid, cabac_res_ready};
  end

  // header commands
  akb_fifo #(
      .WIDTH($bits(hdr_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(cmd_in_valid),
      .push_ready_o(cmd_in_ready),
      .push_data_i (cmd_in),
      .pop_valid_o (cmd_out_valid),
      .pop_ready_i (cmd_out_ready),
      .pop_data_o  (cmd_out),
      .empty_o     (cmd_empty)
  );

  // coder words
  akb_fifo #(
      .WIDTH($bits(res_word_t)),
      .DEPTH(ResDepth)
  ) u_res_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(res_in_valid),
      .push_ready_o(res_in_ready),
      .push_data_i (res_in),
      .pop_valid_o (res_out_valid),
      .pop_ready_i (res_out_ready),
      .pop_data_o  (res_out),
      .empty_o     (res_empty)
  );

  // assembler
  akb_assembler u_assembler (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cmd_valid_i       (cmd_out_valid),
      .cmd_ready_o       (cmd_out_ready),
      .cmd_i             (cmd_out),
      .res_valid_i       (res_out_valid),
      .res_ready_o       (res_out_ready),
      .res_i             (res_out),
      .stat_en_i         (stat_en),
      .m_axis_tdata_o    (m_axis_tdata_o),
      .m_axis_tkeep_o    (m_axis_tkeep_o),
      .m_axis_tvalid_o   (m_axis_tvalid_o),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tlast_o    (m_axis_tlast_o),
      .m_axis_tuser_o    (m_axis_tuser_o),
      .stat_axis_tdata_o (stat_axis_tdata_o),
      .stat_axis_tvalid_o(stat_axis_tvalid_o),
      .stat_axis_tready_i(stat_axis_tready_i),
      .slice_done_o      (ev_slice),
      .slice_closed_o    (slice_closed),
      .mb_done_o         (ev_mb),
      .idle_o            (asm_idle)
  );

  assign block_idle = ingress_idle && hdr_tok_empty && res_tok_empty && hdr_idle && cavlc_idle &&
                      cabac_idle && router_idle &&
                      cmd_empty && res_empty && asm_idle;

  // registers
  akb_regs #(
      .MAX_WIDTH_MBS   (MAX_WIDTH_MBS),
      .CABAC_EN        (CABAC_EN),
      .TRANSFORM_8X8_EN(TRANSFORM_8X8_EN),
      .HIGH422_EN      (HIGH422_EN)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .enable_o(enable),
      .stat_en_o(stat_en),
      .ingress_err_i(ingress_err),
      .coder_err_i(coder_err),
      .ev_in_beat_i(s_axis_tvalid_i && s_axis_tready_o),
      .ev_out_beat_i(m_axis_tvalid_o && m_axis_tready_i),
      .ev_out_keep_i(m_axis_tkeep_o),
      .ev_nal_i(m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o),
      .ev_abort_i     (m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o &&
                     m_axis_tuser_o[TuserAbortBit]),
      .ev_slice_i(ev_slice),
      .ev_mb_i(ev_mb),
      .ev_bins_i(ev_bins),
      .ev_bin_cycles_i(ev_bin_cycles),
      .ev_bin_cycles_val_i(ev_bin_cycles_val),
      .ev_desc_done_i(ev_desc_done),
      .ev_desc_done_ctx_i(ev_desc_done_ctx),
      .ev_first_bin_i(ev_first_bin),
      .ev_first_bin_ctx_i(ev_first_bin_ctx),
      .idle_i(block_idle),
      .in_record_i(in_record),
      .irq_o(irq_o)
  );

  // output packet framing
  logic out_in_packet_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_in_packet_q <= 1'b0;
    end else if (m_axis_tvalid_o && m_axis_tready_i) begin
      out_in_packet_q <= !m_axis_tlast_o;
    end
  end

  // top-level invariants
  `AKB_ASSERT(m_axis_sop_first_beat,
              m_axis_tvalid_o |-> m_axis_tuser_o[TuserSopBit] == !out_in_packet_q, clk_i, rst_n)
  // A simulation that starts in reset from a random state sees no reset edge,
  // so the flops take their reset values only at the first clock edge. The
  // port checks therefore start one cycle into reset.
  `AKB_ASSERT(no_input_in_reset, !rst_n ##1 !rst_n |-> !s_axis_tready_o, clk_i, 1'b1)
  `AKB_ASSERT(no_output_in_reset, !rst_n ##1 !rst_n |-> !m_axis_tvalid_o && !stat_axis_tvalid_o,
              clk_i, 1'b1)
  `AKB_ASSERT_HANDSHAKE(m_axis_hs, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o}, clk_i,
                        rst_n)
  `AKB_ASSERT_HANDSHAKE(stat_axis_hs, stat_axis_tvalid_o, stat_axis_tready_i, stat_axis_tdata_o,
                        clk_i, rst_n)
  `AKB_ASSERT(m_axis_keep_contiguous,
              m_axis_tvalid_o |-> ((m_axis_tkeep_o & (m_axis_tkeep_o + 8'd1)) == 8'd0), clk_i,
              rst_n)
  `AKB_ASSERT(m_axis_full_unless_last,
              m_axis_tvalid_o && !m_axis_tlast_o |-> m_axis_tkeep_o == 8'hFF, clk_i, rst_n)

  // Every slice start or rejection that the ingress sends is closed exactly
  // once by the assembler, where the slice record is made.
`ifndef AKB_NO_SVA
  localparam int unsigned SvaSlicesW = 8;

  logic                  sva_slice_open;
  logic [SvaSlicesW-1:0] sva_slices_q;

  assign sva_slice_open = hdr_tok_in_valid && hdr_tok_in_ready &&
      (hdr_tok_in.kind == HTOK_SLICE_START || hdr_tok_in.kind == HTOK_REJECT);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sva_slices_q <= '0;
    end else begin
      sva_slices_q <= sva_slices_q + SvaSlicesW'(sva_slice_open) - SvaSlicesW'(slice_closed);
    end
  end

  `AKB_ASSERT(slice_closed_once, slice_closed |-> sva_slices_q != '0, clk_i, rst_n)
  `AKB_ASSERT(slices_bounded, !(&sva_slices_q), clk_i, rst_n)
  `AKB_ASSERT(idle_no_open_slice, block_idle |-> sva_slices_q == '0, clk_i, rst_n)
`endif

endmodule
