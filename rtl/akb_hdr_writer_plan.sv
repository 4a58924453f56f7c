// Token plans of the header writer
//
// We tell which syntax items a token needs when it leaves the intake queue:
// a parameter-set start, the slice header with its tail of entries, or the
// CAVLC macroblock layer, and in a CABAC slice only the I_PCM samples and the
// mark. The slice state (tail entries left, skip run and macroblock count) is
// kept here and moves as the tokens are taken.

`include "akb_assert.svh"

module akb_hdr_writer_plan
  import akb_pkg::*;
  import akb_hdr_writer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // token at the head of the intake queue
    input logic       head_valid_i,
    input hdr_tok_t   head_i,
    input logic       head_released_i,
    input logic       load_i,
    input slice_ctx_t ctx_i,

    // macroblock decode
    input logic             mb_pcm_i,
    input logic             mb_nxn_i,
    input logic             mb_t8_first_i,
    input logic             mb_chroma_mode_i,
    input logic             mb_sub_types_i,
    input logic             mb_cbp_i,
    input logic             mb_t8_second_i,
    input logic             mb_qp_delta_i,
    input logic [1:0][ 3:0] ref_mask_i,
    input logic [1:0][15:0] mvd_mask_i,

    output item_set_t               plan_o,
    output logic                    tok_ctx_o,
    output logic      [MbAddrW-1:0] skip_run_o,
    output logic      [MbAddrW-1:0] mb_count_o
);

  logic                         in_slice_q;
  logic                         slice_ctx_q;
  logic       [EntryCountW-1:0] tail_left_q;
  logic       [    MbAddrW-1:0] skip_run_q;
  logic       [    MbAddrW-1:0] mb_count_q;

  // Tokens and contexts carry fields for the other units as well.
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_tok_t                     head;
  slice_ctx_t                   dctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         load;
  item_set_t                    header_items;
  item_set_t                    tail_items;
  item_set_t                    mb_items;
  item_set_t                    plan;
  logic                         mb_short;

  assign head = head_i;
  assign dctx = ctx_i;
  assign load = load_i;
  assign tok_ctx_o = (head.kind == HTOK_SLICE_START) ? head.ctx : slice_ctx_q;

  // slice header around the tail entries
  always_comb begin
    header_items = '0;
    header_items[IT_SL_START] = 1'b1;
    header_items[IT_FIRST_MB] = 1'b1;
    header_items[IT_SLICE_TYPE] = 1'b1;
    header_items[IT_PPS_ID] = 1'b1;
    header_items[IT_FRAME_NUM] = 1'b1;
    header_items[IT_IDR_PIC_ID] = dctx.idr;
    header_items[IT_POC_LSB] = dctx.d0.pic_order_cnt_type == 2'd0;
    header_items[IT_DPOC_BOTTOM] = dctx.d0.pic_order_cnt_type == 2'd0 &&
        dctx.d0.bottom_field_pic_order_in_frame_present_flag;
    header_items[IT_DPOC_0] = dctx.d0.pic_order_cnt_type == 2'd1 &&
        !dctx.d0.delta_pic_order_always_zero_flag;
    header_items[IT_DPOC_1] = dctx.d0.pic_order_cnt_type == 2'd1 &&
        !dctx.d0.delta_pic_order_always_zero_flag &&
        dctx.d0.bottom_field_pic_order_in_frame_present_flag;
    header_items[IT_DIRECT_SPATIAL] = dctx.kind == SLICE_B;
    header_items[IT_OVERRIDE] = dctx.kind != SLICE_I;
    header_items[IT_NUM_REF_L0] = dctx.kind != SLICE_I && dctx.d0.num_ref_idx_active_override_flag;
    header_items[IT_NUM_REF_L1] = dctx.kind == SLICE_B && dctx.d0.num_ref_idx_active_override_flag;

    tail_items = '0;
    tail_items[IT_CABAC_INIT] = dctx.cabac && dctx.kind != SLICE_I;
    tail_items[IT_SLICE_QP] = 1'b1;
    tail_items[IT_DEBLOCK_IDC] = dctx.d0.deblocking_filter_control_present_flag;
    tail_items[IT_ALPHA] = dctx.d0.deblocking_filter_control_present_flag &&
        dctx.d0.disable_deblocking_filter_idc != 2'd1;
    tail_items[IT_BETA] = tail_items[IT_ALPHA];
    tail_items[IT_CABAC_ALIGN] = dctx.cabac;
    tail_items[IT_HDR_MARK] = 1'b1;
    tail_items[IT_HDR_SPLICE] = dctx.cabac;
  end

  always_comb begin
    mb_items = '0;
    mb_items[IT_SKIP_RUN] = dctx.kind != SLICE_I;
    mb_items[IT_MB_TYPE] = 1'b1;
    mb_items[IT_PCM_ALIGN] = mb_pcm_i;
    mb_items[IT_PCM_SAMPLES] = mb_pcm_i;
    mb_items[IT_T8_FIRST] = mb_t8_first_i;
    mb_items[IT_INTRA_MODES] = mb_nxn_i;
    mb_items[IT_CHROMA_MODE] = mb_chroma_mode_i;
    mb_items[IT_SUB_TYPES] = mb_sub_types_i;
    mb_items[IT_REF_L0] = ref_mask_i[0] != '0;
    mb_items[IT_REF_L1] = ref_mask_i[1] != '0;
    mb_items[IT_MVD_L0] = mvd_mask_i[0] != '0;
    mb_items[IT_MVD_L1] = mvd_mask_i[1] != '0;
    mb_items[IT_CBP] = mb_cbp_i;
    mb_items[IT_T8_SECOND] = mb_t8_second_i;
    mb_items[IT_QP_DELTA] = mb_qp_delta_i;
    mb_items[IT_SPLICE] = !mb_pcm_i;
    mb_items[IT_MARK] = 1'b1;
  end

  // B_Direct_16x16 without residual in a CAVLC slice: mb_skip_run, mb_type
  // and coded_block_pattern are written as one field, then the splice and the
  // mark travel on the same command
  assign mb_short = head_released_i && !dctx.cabac;

  always_comb begin
    plan = '0;
    unique case (head.kind)
      HTOK_PS_START: plan[IT_PS_START] = 1'b1;
      HTOK_ENTRY: begin
        plan[IT_ENTRY] = 1'b1;
        if (in_slice_q && tail_left_q == EntryCountW'(1)) plan = plan | tail_items;
      end
      HTOK_SLICE_START: begin
        plan = header_items;
        if (dctx.d0.tail_entry_count == '0) plan = plan | tail_items;
      end
      HTOK_MB: begin
        if (dctx.cabac) begin
          // The arithmetic coder writes the macroblock, only I_PCM samples are
          // ours. The mark waits in the command queue for the coder's end of
          // the macroblock, which it brings the skipped flag.
          plan[IT_PCM_ALIGN]   = !head_released_i;
          plan[IT_PCM_SAMPLES] = !head_released_i;
          plan[IT_PCM_SPLICE]  = !head_released_i;
          plan[IT_MARK]        = 1'b1;
        end else if (mb_short) begin
          plan[IT_SHORT_MB] = 1'b1;
        end else begin
          plan = mb_items;
        end
      end
      HTOK_SKIP: begin
        plan[IT_SKIP_RUN] = head.last && !dctx.cabac;
        plan[IT_MARK] = 1'b1;
      end
      HTOK_END:      plan[IT_END] = 1'b1;
      HTOK_REJECT:   plan[IT_REJECT] = 1'b1;
      default:       plan = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_slice_q  <= 1'b0;
      slice_ctx_q <= 1'b0;
      tail_left_q <= '0;
      skip_run_q  <= '0;
      mb_count_q  <= '0;
    end else if (load) begin
      unique case (head.kind)
        HTOK_SLICE_START: begin
          in_slice_q  <= 1'b1;
          slice_ctx_q <= head.ctx;
          tail_left_q <= dctx.d0.tail_entry_count;
          skip_run_q  <= '0;
          mb_count_q  <= '0;
        end
        HTOK_ENTRY: begin
          if (in_slice_q && tail_left_q != '0) tail_left_q <= tail_left_q - EntryCountW'(1);
        end
        HTOK_MB: begin
          skip_run_q <= '0;
          mb_count_q <= mb_count_q + MbAddrW'(1);
        end
        HTOK_SKIP: begin
          if (!dctx.cabac) skip_run_q <= head.last ? '0 : skip_run_q + MbAddrW'(1);
          mb_count_q <= mb_count_q + MbAddrW'(1);
        end
        HTOK_END: begin
          in_slice_q <= 1'b0;
          skip_run_q <= '0;
        end
        default: ;
      endcase
    end
  end

  assign plan_o     = plan;
  assign skip_run_o = skip_run_q;
  assign mb_count_o = mb_count_q;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(tok_kind_legal, head_valid_i |-> head.kind <= HTOK_REJECT, clk_i, rst_ni)
  `AKB_ASSERT(slice_start_outside_slice,
              head_valid_i && head.kind == HTOK_SLICE_START |-> !in_slice_q, clk_i, rst_ni)
  `AKB_ASSERT(ps_start_outside_slice, head_valid_i && head.kind == HTOK_PS_START |-> !in_slice_q,
              clk_i, rst_ni)
  `AKB_ASSERT(reject_outside_slice, head_valid_i && head.kind == HTOK_REJECT |-> !in_slice_q,
              clk_i, rst_ni)
  `AKB_ASSERT(
      mb_after_tail,
      head_valid_i && head.kind inside {HTOK_MB, HTOK_SKIP} |-> in_slice_q && tail_left_q == '0 && head.ctx == slice_ctx_q,
      clk_i, rst_ni)
  `AKB_ASSERT(entry_within_tail,
              head_valid_i && head.kind == HTOK_ENTRY && in_slice_q |-> tail_left_q != '0, clk_i,
              rst_ni)
  `AKB_ASSERT(slice_end_in_slice, head_valid_i && head.kind == HTOK_END && !head.ps |-> in_slice_q,
              clk_i, rst_ni)
  `AKB_COVER(short_macroblock, load && mb_short, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
