// Header and Exp-Golomb writer
//
// We turn the ingress header tokens into the assembler's command stream. When
// a token leaves the queue, akb_hdr_writer_plan decodes it into the set of
// syntax items it needs (parameter-set entries, slice header fields, CAVLC
// macroblock-layer fields), and the sequencer then emits one item a cycle, so
// absent fields cost no cycle. Items pass through the Exp-Golomb coder into
// the field packer, which fills 64-bit CMD_BITS words and flushes them ahead
// of every other command. In a CABAC slice the arithmetic coder writes the
// macroblocks, so we add only the alignment, the splices, the I_PCM samples
// and a mark per macroblock, which the assembler pairs with the coder's
// macroblock end.

`include "akb_assert.svh"

module akb_hdr_writer
  import akb_pkg::*;
  import akb_hdr_writer_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tok_valid_i,
    output logic                         tok_ready_o,
    input  hdr_tok_t                     tok_i,
    input  slice_ctx_t [NumSliceCtx-1:0] slice_ctx_i,
    input  mb_desc_t   [   NumSlots-1:0] slot_desc_i,
    output logic                         rd_en_o,
    output logic                         rd_slot_o,
    output logic       [  BeatAddrW-1:0] rd_addr_o,
    input  logic       [    InBeatW-1:0] rd_data_i,
    output logic                         slot_release_o,
    output logic                         slot_release_slot_o,
    output logic                         ctx_release_o,
    output logic                         ctx_release_idx_o,
    output logic                         cmd_valid_o,
    input  logic                         cmd_ready_i,
    output hdr_cmd_t                     cmd_o,
    output logic                         idle_o
);

  // ---------------------------------------------------------------------------
  // Token intake
  // ---------------------------------------------------------------------------

  // Tokens are taken into a queue one a cycle, ahead of the sequencer. A
  // macroblock that needs nothing from its slot (a short CAVLC macroblock, or
  // any CABAC one but I_PCM) gives the slot back here, so the ingress keeps
  // going while a slice header is written. Its token carries the fact, because
  // the slot may hold another macroblock by the time the token is loaded.
  localparam int unsigned IntakeDepth = 16;
  localparam int unsigned IntraBlocks = 16;

  typedef struct packed {
    hdr_tok_t tok;
    logic     released;
  } intake_t;

  // the slot descriptor is read for the class and pattern only
  /* verilator lint_off UNUSEDSIGNAL */
  mb_desc_t intake_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     intake_cabac;
  logic     intake_free;
  logic     intake_push;
  logic     intake_ready;
  logic     late_release_q;
  logic     late_release_slot_q;
  logic     intake_block;
  logic     short_release;
  intake_t  intake_in;
  intake_t  intake_head;
  logic     head_valid;
  logic     head_ready;
  hdr_tok_t head;
  logic     head_released;
  logic     intake_empty;

  assign intake_desc  = slot_desc_i[tok_i.slot];
  assign intake_cabac = slice_ctx_i[tok_i.ctx].cabac;
  always_comb begin
    if (intake_cabac) begin
      intake_free = intake_desc.mb_class != CLS_I_PCM;
    end else begin
      intake_free = intake_desc.mb_class == CLS_B_DIRECT && intake_desc.cbp == '0;
    end
  end

  assign intake_block = late_release_q && tok_i.kind == HTOK_MB && intake_free;
  assign tok_ready_o = intake_ready && !intake_block;
  assign intake_push = tok_valid_i && tok_ready_o;
  assign short_release = intake_push && tok_i.kind == HTOK_MB && intake_free;
  assign intake_in = '{tok: tok_i, released: tok_i.kind == HTOK_MB && intake_free};

  akb_fifo #(
      .WIDTH($bits(intake_t)),
      .DEPTH(IntakeDepth)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(tok_valid_i && !intake_block),
      .push_ready_o(intake_ready),
      .push_data_i (intake_in),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_ready),
      .pop_data_o  (intake_head),
      .empty_o     (intake_empty)
  );

  assign head = intake_head.tok;
  assign head_released = intake_head.released;

  // ---------------------------------------------------------------------------
  // Token decode
  // ---------------------------------------------------------------------------

  logic                             load;
  logic                             tok_ctx;
  // Contexts and descriptors carry fields for the other units as well.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_ctx_t                       dctx;
  mb_desc_t                         ddesc;
  /* verilator lint_on UNUSEDSIGNAL */
  item_set_t                        plan;
  logic       [  MbAddrW-1:0]       skip_run;
  logic       [  MbAddrW-1:0]       mb_count;

  // macroblock decode
  logic                             mb_pcm;
  logic                             mb_nxn;
  logic                             mb_t8_first;
  logic                             mb_chroma_mode;
  logic                             mb_sub_types;
  logic                             mb_cbp;
  logic                             mb_t8_second;
  logic                             mb_qp_delta;
  logic       [          1:0]       ref_one_bit;
  logic       [          1:0][ 3:0] ref_mask;
  logic       [          1:0][15:0] mvd_mask;
  // the intra modes are built a cycle later from the loaded slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   FieldW-1:0]       head_intra_modes;
  logic       [FieldLenW-1:0]       head_intra_len;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [          5:0]       cbp_code;

  assign dctx  = slice_ctx_i[tok_ctx];
  assign ddesc = slot_desc_i[head.slot];

  akb_hdr_writer_mb u_mb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .check_i      (head_valid && head.kind == HTOK_MB && !head_released),
      .ctx_i        (dctx),
      .desc_i       (ddesc),
      .pcm_o        (mb_pcm),
      .nxn_o        (mb_nxn),
      .t8_first_o   (mb_t8_first),
      .chroma_mode_o(mb_chroma_mode),
      .sub_types_o  (mb_sub_types),
      .cbp_o        (mb_cbp),
      .t8_second_o  (mb_t8_second),
      .qp_delta_o   (mb_qp_delta),
      .ref_one_bit_o(ref_one_bit),
      .ref_mask_o   (ref_mask),
      .mvd_mask_o   (mvd_mask),
      .intra_modes_o(head_intra_modes),
      .intra_len_o  (head_intra_len),
      .cbp_code_o   (cbp_code)
  );

  akb_hdr_writer_plan u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_valid_i    (head_valid),
      .head_i          (head),
      .head_released_i (head_released),
      .load_i          (load),
      .ctx_i           (dctx),
      .mb_pcm_i        (mb_pcm),
      .mb_nxn_i        (mb_nxn),
      .mb_t8_first_i   (mb_t8_first),
      .mb_chroma_mode_i(mb_chroma_mode),
      .mb_sub_types_i  (mb_sub_types),
      .mb_cbp_i        (mb_cbp),
      .mb_t8_second_i  (mb_t8_second),
      .mb_qp_delta_i   (mb_qp_delta),
      .ref_mask_i      (ref_mask),
      .mvd_mask_i      (mvd_mask),
      .plan_o          (plan),
      .tok_ctx_o       (tok_ctx),
      .skip_run_o      (skip_run),
      .mb_count_o      (mb_count)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic                                x_valid_q;
  item_e                               x_item_q;
  item_set_t                           x_rest_q;
  hdr_tok_kind_e                       x_kind_q;
  logic                                x_ctx_q;
  logic                                x_slot_q;
  logic                                x_last_q;
  logic                                x_abort_q;
  logic                                x_ps_q;
  logic          [  MbAddrW-1:0]       x_mb_addr_q;
  entry_t                              x_entry_q;
  logic          [  MbAddrW-1:0]       x_count_q;
  logic          [          1:0]       x_ref_one_bit_q;
  logic          [          1:0][ 3:0] x_ref_mask_q;
  logic          [          1:0][15:0] x_mvd_mask_q;
  logic                                x_mvd_y_q;
  logic          [          1:0]       x_sub_q;
  logic                                x_fill_q;
  logic          [   FieldW-1:0]       x_intra_q;
  logic          [FieldLenW-1:0]       x_intra_len_q;
  logic          [          5:0]       x_cbp_code_q;

  // the current token's context and slot, read in place until released
  /* verilator lint_off UNUSEDSIGNAL */
  slice_ctx_t                          xctx;
  mb_desc_t                            xdesc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                advance;
  logic                                item_ready;
  logic                                item_done;
  logic                                step;
  logic                                finish;
  logic                                list;
  logic          [          1:0]       ref_index;
  logic          [          3:0]       mvd_block;
  logic          [   LevelW-1:0]       mvd_value;
  logic                                single_ref;
  logic                                single_mvd;
  logic          [   FieldW-1:0]       intra_modes;
  logic          [FieldLenW-1:0]       intra_len;
  logic          [          4:0]       intra_blocks;
  logic          [          4:0]       rem_count;
  field_t                              field;

  logic                                pcm_valid;
  logic          [   FieldW-1:0]       pcm_data;
  logic          [FieldLenW-1:0]       pcm_len;
  logic                                pcm_last;
  logic                                pcm_release;
  logic                                pcm_busy;
  logic                                eg_busy;
  logic                                code_valid;
  hdr_cmd_t                            code;
  logic                                pack_busy;
  logic                                ctx_release_q;
  logic                                ctx_release_idx_q;

  assign xctx = slice_ctx_i[x_ctx_q];
  assign xdesc = slot_desc_i[x_slot_q];

  assign list = (x_item_q == IT_REF_L1) || (x_item_q == IT_MVD_L1);
  assign ref_index = first_of4(x_ref_mask_q[list]);
  assign mvd_block = first_of16(x_mvd_mask_q[list]);
  assign mvd_value = xdesc.mvd[list][mvd_block][x_mvd_y_q];
  assign single_ref = (x_ref_mask_q[list] & (x_ref_mask_q[list] - 4'd1)) == '0;
  assign single_mvd = (x_mvd_mask_q[list] & (x_mvd_mask_q[list] - 16'd1)) == '0;

  // prev_intra_pred_mode_flag and rem_intra_pred_mode as one field
  always_comb begin
    intra_modes = '0;
    intra_blocks = xdesc.transform_8x8 ? 5'd4 : 5'd16;
    rem_count = '0;
    for (int i = 0; i < IntraBlocks; i++) begin
      if (5'(i) < intra_blocks) begin
        if (xdesc.prev_intra_pred_mode_flag[i]) begin
          intra_modes = {intra_modes[FieldW-2:0], 1'b1};
        end else begin
          intra_modes = {intra_modes[FieldW-5:0], 1'b0, xdesc.rem_intra_pred_mode[i]};
          rem_count   = rem_count + 5'd1;
        end
      end
    end
    intra_len = FieldLenW'(intra_blocks) + FieldLenW'(rem_count) * FieldLenW'(3);
  end

  always_comb begin
    unique case (x_item_q)
      IT_SUB_TYPES: item_done = x_sub_q == 2'd3;
      IT_REF_L0, IT_REF_L1: item_done = single_ref;
      IT_MVD_L0, IT_MVD_L1: item_done = x_mvd_y_q && single_mvd;
      IT_PCM_SAMPLES: item_done = pcm_last;
      default: item_done = 1'b1;
    endcase
  end

  assign item_ready = (x_item_q != IT_PCM_SAMPLES) || pcm_valid;
  assign step = x_valid_q && item_ready && advance;
  assign finish = step && item_done && (x_rest_q == '0);
  assign head_ready = !x_valid_q || finish;
  assign load = head_valid && head_ready;

  akb_hdr_writer_field u_field (
      .item_i       (x_item_q),
      .kind_i       (x_kind_q),
      .ctx_idx_i    (x_ctx_q),
      .last_i       (x_last_q),
      .abort_i      (x_abort_q),
      .ps_i         (x_ps_q),
      .mb_addr_i    (x_mb_addr_q),
      .count_i      (x_count_q),
      .entry_i      (x_entry_q),
      .ctx_i        (xctx),
      .desc_i       (xdesc),
      .list_i       (list),
      .ref_index_i  (ref_index),
      .ref_one_bit_i(x_ref_one_bit_q),
      .mvd_value_i  (mvd_value),
      .sub_i        (x_sub_q),
      .intra_i      (x_intra_q),
      .intra_len_i  (x_intra_len_q),
      .cbp_code_i   (x_cbp_code_q),
      .pcm_data_i   (pcm_data),
      .pcm_len_i    (pcm_len),
      .field_o      (field)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
      x_item_q <= IT_END;
      x_rest_q <= '0;
      x_kind_q <= HTOK_END;
      x_ctx_q <= 1'b0;
      x_slot_q <= 1'b0;
      x_last_q <= 1'b0;
      x_abort_q <= 1'b0;
      x_ps_q <= 1'b0;
      x_mvd_y_q <= 1'b0;
      x_sub_q <= '0;
      x_ref_mask_q <= '0;
      x_mvd_mask_q <= '0;
    end else if (load) begin
      x_valid_q <= plan != '0;
      x_item_q <= first_item(plan);
      x_rest_q <= plan & (plan - item_set_t'(1));
      x_kind_q <= head.kind;
      x_ctx_q <= tok_ctx;
      x_slot_q <= head.slot;
      x_last_q <= head.last;
      x_abort_q <= head.abort;
      x_ps_q <= head.ps;
      x_mvd_y_q <= 1'b0;
      x_sub_q <= '0;
      x_ref_mask_q <= ref_mask;
      x_mvd_mask_q <= mvd_mask;
    end else if (step) begin
      if (finish) x_valid_q <= 1'b0;
      if (item_done) begin
        x_item_q <= first_item(x_rest_q);
        x_rest_q <= x_rest_q & (x_rest_q - item_set_t'(1));
      end
      unique case (x_item_q)
        IT_SUB_TYPES: x_sub_q <= x_sub_q + 2'd1;
        IT_REF_L0, IT_REF_L1:
        x_ref_mask_q[list] <= x_ref_mask_q[list] & (x_ref_mask_q[list] - 4'd1);
        IT_MVD_L0, IT_MVD_L1: begin
          x_mvd_y_q <= !x_mvd_y_q;
          if (x_mvd_y_q) begin
            x_mvd_mask_q[list] <= x_mvd_mask_q[list] & (x_mvd_mask_q[list] - 16'd1);
          end
        end
        default: ;
      endcase
    end
  end

  // values fixed when the token is taken
  always_ff @(posedge clk_i) begin
    if (load) begin
      x_mb_addr_q <= head.mb_addr;
      x_entry_q   <= entry_t'(head.entry);
      unique case (head.kind)
        HTOK_SKIP: x_count_q <= skip_run + MbAddrW'(1);
        HTOK_END:  x_count_q <= mb_count;
        default:   x_count_q <= skip_run;
      endcase
      x_ref_one_bit_q <= ref_one_bit;
      x_cbp_code_q <= cbp_code;
    end
  end

  // The intra modes are taken from the loaded slot a cycle after the load,
  // which keeps the intake's read out of their decode. mb_type always comes
  // first, so they are in place before IT_INTRA_MODES can be written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_fill_q <= 1'b0;
    end else begin
      x_fill_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_fill_q) begin
      x_intra_q <= intra_modes;
      x_intra_len_q <= intra_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------

  // Slots of other macroblocks go back one cycle after their splice or, for
  // I_PCM, after the last sample read. Such a release takes the store's port
  // from the intake, which then waits a cycle with a token that releases too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_release_q <= 1'b0;
      late_release_slot_q <= 1'b0;
      ctx_release_q <= 1'b0;
      ctx_release_idx_q <= 1'b0;
    end else begin
      late_release_q <= (step && x_item_q == IT_SPLICE) || pcm_release;
      late_release_slot_q <= pcm_release ? rd_slot_o : x_slot_q;
      ctx_release_q <= step && x_item_q == IT_END && !x_ps_q;
      ctx_release_idx_q <= x_ctx_q;
    end
  end

  assign slot_release_o = short_release || late_release_q;
  assign slot_release_slot_o = short_release ? tok_i.slot : late_release_slot_q;
  assign ctx_release_o = ctx_release_q;
  assign ctx_release_idx_o = ctx_release_idx_q;

  // ---------------------------------------------------------------------------
  // I_PCM samples, Exp-Golomb coder, packer
  // ---------------------------------------------------------------------------

  akb_hdr_writer_pcm u_pcm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (load && head.kind == HTOK_MB && !head_released && mb_pcm),
      .slot_i         (head.slot),
      .chroma_format_i(dctx.d0.chroma_format_idc),
      .depth_luma_i   (dctx.d0.bit_depth_luma_minus8),
      .depth_chroma_i (dctx.d0.bit_depth_chroma_minus8),
      .take_i         (step && x_item_q == IT_PCM_SAMPLES),
      .group_valid_o  (pcm_valid),
      .group_data_o   (pcm_data),
      .group_len_o    (pcm_len),
      .group_last_o   (pcm_last),
      .rd_en_o        (rd_en_o),
      .rd_slot_o      (rd_slot_o),
      .rd_addr_o      (rd_addr_o),
      .rd_data_i      (rd_data_i),
      .release_o      (pcm_release),
      .busy_o         (pcm_busy)
  );

  akb_hdr_writer_eg u_eg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .advance_i       (advance),
      .fld_valid_i     (x_valid_q && item_ready),
      .fld_i           (field.cmd),
      .fld_coding_i    (field.coding),
      .fld_suffix_i    (field.suffix),
      .fld_suffix_len_i(field.suffix_len),
      .code_valid_o    (code_valid),
      .code_o          (code),
      .busy_o          (eg_busy)
  );

  akb_hdr_writer_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .code_valid_i(code_valid),
      .code_i      (code),
      .advance_o   (advance),
      .cmd_valid_o (cmd_valid_o),
      .cmd_ready_i (cmd_ready_i),
      .cmd_o       (cmd_o),
      .busy_o      (pack_busy)
  );

  assign idle_o = intake_empty && !x_valid_q && !pcm_busy && !eg_busy && !pack_busy && skip_run == '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(tok_hold, tok_valid_i, tok_ready_o, tok_i, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(cmd_hold, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(tok_valid_known, tok_valid_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(cmd_valid_known, cmd_valid_o, clk_i, rst_ni)
  `AKB_ASSERT(
      mb_slot_matches,
      tok_valid_i && tok_i.kind == HTOK_MB |-> intake_desc.ctx == tok_i.ctx && intake_desc.mb_addr == tok_i.mb_addr,
      clk_i, rst_ni)
  `AKB_ASSERT(entry_coding_legal,
              x_valid_q && x_item_q == IT_ENTRY |-> x_entry_q.coding != ENT_RESERVED, clk_i, rst_ni)
  `AKB_ASSERT(intra_after_fill, x_valid_q && x_item_q == IT_INTRA_MODES |-> !x_fill_q, clk_i,
              rst_ni)
  `AKB_ASSERT(pcm_read_only_in_pcm, rd_en_o |-> x_valid_q && x_kind_q == HTOK_MB, clk_i, rst_ni)
  `AKB_ASSERT(one_slot_release, !(short_release && late_release_q), clk_i, rst_ni)
  `AKB_ASSERT(splice_pcm_apart, !(step && x_item_q == IT_SPLICE && pcm_release), clk_i, rst_ni)
  `AKB_COVER(pcm_macroblock, step && x_item_q == IT_PCM_SAMPLES && pcm_last, clk_i, rst_ni)
  `AKB_COVER(skip_run_written, step && x_item_q == IT_SKIP_RUN && x_kind_q == HTOK_SKIP, clk_i,
             rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
