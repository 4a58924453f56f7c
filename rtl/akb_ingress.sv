// Record ingress: parsing, checks, slice contexts and macroblock tokens
//
// Beats pass through three stages. Stage 0 (akb_ingress_classify) holds the
// accepted beat, tells what it is from the record state, decodes macroblock
// headers and checks the header-like beats. Stage 1 (akb_ingress_check)
// checks and counts the levels, writes the beat into its store slot and looks
// up the neighbors. Stage 2 (akb_ingress_emit) builds the macroblock
// descriptor and, once a record item is complete, sends its tokens, commits
// the slot and writes the neighbor edges. An error in stage 1 drops the beat
// behind it, and the record is discarded up to tlast.

`include "akb_assert.svh"

module akb_ingress
  import akb_pkg::*;
  import akb_ingress_pkg::*;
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
    input  logic               enable_i,

    // slice contexts
    output slice_ctx_t [NumSliceCtx-1:0] slice_ctx_o,
    input  logic                         hdr_ctx_release_i,
    input  logic                         hdr_ctx_release_idx_i,
    input  logic                         res_ctx_release_i,
    input  logic                         res_ctx_release_idx_i,

    // macroblock store
    input  logic     [ NumSlots-1:0] slot_busy_i,
    output logic                     store_wr_en_o,
    output logic                     store_wr_slot_o,
    output logic     [BeatAddrW-1:0] store_wr_addr_o,
    output logic     [  InBeatW-1:0] store_wr_data_o,
    output logic                     store_commit_o,
    output logic                     store_commit_slot_o,
    output mb_desc_t                 store_commit_desc_o,

    // token streams
    output logic     hdr_tok_valid_o,
    input  logic     hdr_tok_ready_i,
    output hdr_tok_t hdr_tok_o,
    output logic     res_tok_valid_o,
    input  logic     res_tok_ready_i,
    output res_tok_t res_tok_o,

    // status
    output err_event_t err_o,
    output logic       in_record_o,
    output logic       desc_done_o,
    output logic       desc_done_ctx_o,
    output logic       idle_o
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic                                                 stall;
  logic                                                 kill;

  // slice contexts and position
  slice_ctx_t   [NumSliceCtx-1:0]                       ctx;
  logic                                                 ctx_free;
  logic                                                 ctx_alloc_idx;
  logic                                                 slice_ready;
  logic                                                 div_busy;
  logic         [    MbAddrW-1:0]                       mb_addr;
  logic         [     MbDimW-1:0]                       col;
  logic         [    MbAddrW-1:0]                       first_mb;
  logic         [    MbAddrW-1:0]                       top_first_mb;

  // stage 0
  logic                                                 s0_fwd;
  stage0_beat_t                                         s0_beat;
  logic                                                 s0_idle;

  // stage 1
  logic                                                 s1_adv;
  logic                                                 s1_valid;
  logic         [    InBeatW-1:0]                       s1_data;
  slice_desc0_t                                         s1_d0;
  // descriptor views are declared whole although the slice reads some fields
  /* verilator lint_off UNUSEDSIGNAL */
  slice_desc1_t                                         s1_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_e                                                s1_cls;
  logic                                                 s1_last;
  logic         [            2:0]                       s1_nent;
  logic                                                 s1_ent_last;
  logic                                                 s1_mb_last;
  logic                                                 s1_in_slice;
  logic                                                 s1_entry_bad;
  logic         [            2:0]                       s1_good;
  slice_kind_e                                          s1_kind;
  logic                                                 s1_idr;
  logic                                                 s1_cabac;
  logic signed  [            7:0]                       s1_slice_qp;
  logic         [    MbAddrW-1:0]                       s1_pic_size;
  logic         [    MbAddrW-1:0]                       s1_mb_addr;
  logic         [     MbDimW-1:0]                       s1_col;
  logic                                                 s1_slot;
  logic                                                 s1_ctx;
  logic         [       TagW-1:0]                       s1_tag;
  mb_dec_t                                              s1_dec;
  body_pos_t                                            s1_pos;
  logic                                                 s1_err;
  logic                                                 s1_coded_mb_beat;
  logic         [        TcW-1:0]                       st_total;
  logic         [            3:0][TcW-1:0]              st_part;
  logic                                                 st_any;
  logic         [            7:0][    1:0][AbsMvdW-1:0] st_abs;

  // neighbors
  logic                                                 nbr_rd;
  logic                                                 nbr_wr;
  logic         [     MbDimW-1:0]                       nbr_wr_col;
  logic                                                 quad_any;
  logic                                                 emit_idle;
  nbr_edge_t                                            edge_bottom;
  nbr_edge_t                                            edge_right;
  nbr_edge_t                                            nbr_top;
  nbr_edge_t                                            nbr_left;
  logic                                                 nbr_top_avail;
  logic                                                 nbr_left_avail;

  // ---------------------------------------------------------------------------
  // Stage 0: classify and decode
  // ---------------------------------------------------------------------------

  akb_ingress_classify #(
      .MAX_WIDTH_MBS   (MAX_WIDTH_MBS),
      .CABAC_EN        (CABAC_EN),
      .TRANSFORM_8X8_EN(TRANSFORM_8X8_EN),
      .HIGH422_EN      (HIGH422_EN)
  ) u_classify (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tlast_i (s_axis_tlast_i),
      .enable_i       (enable_i),
      .stall_i        (stall),
      .kill_i         (kill),
      .slice_ctx_i    (ctx),
      .ctx_free_i     (ctx_free),
      .ctx_alloc_idx_i(ctx_alloc_idx),
      .slice_ready_i  (slice_ready),
      .mb_addr_i      (mb_addr),
      .slot_busy_i    (slot_busy_i),
      .commit_i       (store_commit_o),
      .commit_slot_i  (store_commit_slot_o),
      .drop_i         (s1_adv && s1_err && s1_coded_mb_beat),
      .drop_slot_i    (s1_slot),
      .fwd_o          (s0_fwd),
      .beat_o         (s0_beat),
      .in_record_o    (in_record_o),
      .desc_done_o    (desc_done_o),
      .desc_done_ctx_o(desc_done_ctx_o),
      .idle_o         (s0_idle)
  );

  // ---------------------------------------------------------------------------
  // Slice contexts and macroblock position
  // ---------------------------------------------------------------------------

  akb_ingress_slice u_slice (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (s0_fwd && (s0_beat.cls == BEAT_DESC0)),
      .alloc_idx_o      (ctx_alloc_idx),
      .free_o           (ctx_free),
      .cancel_i         (s1_adv && s1_err && (s1_cls == BEAT_DESC0 || s1_cls == BEAT_DESC1)),
      .cancel_idx_i     (s1_ctx),
      .hdr_release_i    (hdr_ctx_release_i),
      .hdr_release_idx_i(hdr_ctx_release_idx_i),
      .res_release_i    (res_ctx_release_i),
      .res_release_idx_i(res_ctx_release_idx_i),
      .desc0_i          (s1_adv && s1_valid && (s1_cls == BEAT_DESC0) && !s1_err),
      .desc0_idx_i      (s1_ctx),
      .desc0_data_i     (s1_d0),
      .kind_i           (s1_kind),
      .idr_i            (s1_idr),
      .cabac_i          (s1_cabac),
      .slice_qp_i       (s1_slice_qp),
      .pic_size_i       (s1_pic_size),
      .desc1_i          (s1_adv && s1_valid && (s1_cls == BEAT_DESC1) && !s1_err),
      .desc1_idx_i      (s1_ctx),
      .desc1_data_i     (s1_d1),
      .mb_next_i        (s0_fwd && (s0_beat.cls == BEAT_MB_HDR)),
      .mb_addr_o        (mb_addr),
      .col_o            (col),
      .first_mb_o       (first_mb),
      .top_first_mb_o   (top_first_mb),
      .ready_o          (slice_ready),
      .busy_o           (div_busy),
      .slice_ctx_o      (ctx)
  );

  assign slice_ctx_o = ctx;

  // ---------------------------------------------------------------------------
  // Stage 1: check and count
  // ---------------------------------------------------------------------------

  assign s1_d0 = slice_desc0_t'(s1_data);
  assign s1_d1 = slice_desc1_t'(s1_data);
  assign s1_adv = !stall;
  assign kill = s1_adv && s1_err && !s1_last;

  akb_ingress_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stall_i        (stall),
      .fwd_i          (s0_fwd),
      .beat_i         (s0_beat),
      .mb_addr_i      (mb_addr),
      .col_i          (col),
      .slice_ctx_i    (ctx),
      .quad_any_i     (quad_any),
      .valid_o        (s1_valid),
      .data_o         (s1_data),
      .last_o         (s1_last),
      .cls_o          (s1_cls),
      .mb_last_o      (s1_mb_last),
      .in_slice_o     (s1_in_slice),
      .nent_o         (s1_nent),
      .ent_last_o     (s1_ent_last),
      .entry_bad_o    (s1_entry_bad),
      .good_o         (s1_good),
      .kind_o         (s1_kind),
      .idr_o          (s1_idr),
      .cabac_o        (s1_cabac),
      .slice_qp_o     (s1_slice_qp),
      .pic_size_o     (s1_pic_size),
      .slot_o         (s1_slot),
      .ctx_o          (s1_ctx),
      .tag_o          (s1_tag),
      .mb_addr_o      (s1_mb_addr),
      .col_o          (s1_col),
      .dec_o          (s1_dec),
      .pos_o          (s1_pos),
      .total_o        (st_total),
      .part_o         (st_part),
      .any_o          (st_any),
      .abs_mvd_o      (st_abs),
      .err_o          (s1_err),
      .coded_mb_beat_o(s1_coded_mb_beat),
      .err_event_o    (err_o),
      .store_wr_en_o  (store_wr_en_o),
      .store_wr_slot_o(store_wr_slot_o),
      .store_wr_addr_o(store_wr_addr_o),
      .store_wr_data_o(store_wr_data_o)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: descriptor, tokens and commit
  // ---------------------------------------------------------------------------

  akb_ingress_emit u_emit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slice_ctx_i        (ctx),
      .beat_valid_i       (s1_valid),
      .beat_err_i         (s1_err),
      .cls_i              (s1_cls),
      .data_i             (s1_data),
      .last_i             (s1_last),
      .mb_last_i          (s1_mb_last),
      .in_slice_i         (s1_in_slice),
      .ctx_i              (s1_ctx),
      .tag_i              (s1_tag),
      .slot_i             (s1_slot),
      .col_i              (s1_col),
      .mb_addr_i          (s1_mb_addr),
      .nent_i             (s1_nent),
      .ent_last_i         (s1_ent_last),
      .entry_bad_i        (s1_entry_bad),
      .good_i             (s1_good),
      .dec_i              (s1_dec),
      .pos_i              (s1_pos),
      .total_i            (st_total),
      .part_i             (st_part),
      .any_i              (st_any),
      .abs_mvd_i          (st_abs),
      .quad_any_o         (quad_any),
      .stall_o            (stall),
      .hdr_tok_valid_o    (hdr_tok_valid_o),
      .hdr_tok_ready_i    (hdr_tok_ready_i),
      .hdr_tok_o          (hdr_tok_o),
      .res_tok_valid_o    (res_tok_valid_o),
      .res_tok_ready_i    (res_tok_ready_i),
      .res_tok_o          (res_tok_o),
      .store_commit_o     (store_commit_o),
      .store_commit_slot_o(store_commit_slot_o),
      .store_commit_desc_o(store_commit_desc_o),
      .top_i              (nbr_top),
      .left_i             (nbr_left),
      .top_avail_i        (nbr_top_avail),
      .left_avail_i       (nbr_left_avail),
      .nbr_wr_o           (nbr_wr),
      .nbr_col_o          (nbr_wr_col),
      .bottom_o           (edge_bottom),
      .right_o            (edge_right),
      .idle_o             (emit_idle)
  );

  // neighbor store
  // the read of the next macroblock and the write of this one share a cycle
  assign nbr_rd = s1_adv && s1_valid && (s1_cls == BEAT_MB_HDR) && !s1_err;

  akb_neighbor #(
      .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
  ) u_neighbor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_i          (nbr_rd),
      .rd_col_i      (s1_col),
      .rd_mb_addr_i  (s1_mb_addr),
      .first_mb_i    (first_mb),
      .top_first_mb_i(top_first_mb),
      .wr_i          (nbr_wr),
      .wr_col_i      (nbr_wr_col),
      .wr_bottom_i   (edge_bottom),
      .wr_right_i    (edge_right),
      .top_o         (nbr_top),
      .left_o        (nbr_left),
      .top_avail_o   (nbr_top_avail),
      .left_avail_o  (nbr_left_avail)
  );

  assign idle_o = s0_idle && !s1_valid && emit_idle && !div_busy;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_commit_free, store_commit_o |-> !slot_busy_i[store_commit_slot_o], clk_i, rst_ni)
  `AKB_ASSERT(a_write_free, store_wr_en_o |-> !slot_busy_i[store_wr_slot_o], clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_store_known, {store_wr_en_o, store_commit_o}, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

  // one slice start or rejection per descriptor taken
`ifndef AKB_NO_SVA
  logic       sva_taken;
  logic       sva_answered;
  logic [1:0] sva_open_q;

  assign sva_taken = s0_fwd && (s0_beat.cls == BEAT_DESC0);
  assign sva_answered = hdr_tok_valid_o && hdr_tok_ready_i &&
      (hdr_tok_o.kind == HTOK_SLICE_START || hdr_tok_o.kind == HTOK_REJECT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_open_q <= '0;
    end else begin
      sva_open_q <= sva_open_q + 2'(sva_taken) - 2'(sva_answered);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_descriptor_answered, sva_answered |-> sva_open_q != '0, clk_i, rst_ni)
  `AKB_ASSERT(a_descriptors_open, sva_open_q <= 2'(NumSliceCtx), clk_i, rst_ni)
  `AKB_ASSERT(a_idle_no_descriptor, idle_o |-> sva_open_q == '0, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
