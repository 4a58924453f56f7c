// Field of the header writer's current syntax item
//
// We turn the item under way into a command or a field for the Exp-Golomb
// coder, reading the slice context and the slot descriptor in place. Items
// that repeat (sub-macroblock types, ref_idx, mvd, I_PCM sample groups) get
// their index and value from the sequencer.

module akb_hdr_writer_field
  import akb_pkg::*;
  import akb_hdr_writer_pkg::*;
(
    input item_e                       item_i,
    input hdr_tok_kind_e               kind_i,
    input logic                        ctx_idx_i,
    input logic                        last_i,
    input logic                        abort_i,
    input logic                        ps_i,
    input logic          [MbAddrW-1:0] mb_addr_i,
    input logic          [MbAddrW-1:0] count_i,
    // Reserved entry bits are checked by the ingress, and the context and
    // slot are read in part.
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t                      entry_i,
    input slice_ctx_t                  ctx_i,
    input mb_desc_t                    desc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // macroblock layer
    input logic                 list_i,
    input logic [          1:0] ref_index_i,
    input logic [          1:0] ref_one_bit_i,
    input logic [   LevelW-1:0] mvd_value_i,
    input logic [          1:0] sub_i,
    input logic [   FieldW-1:0] intra_i,
    input logic [FieldLenW-1:0] intra_len_i,
    input logic [          5:0] cbp_code_i,
    input logic [   FieldW-1:0] pcm_data_i,
    input logic [FieldLenW-1:0] pcm_len_i,

    output field_t field_o
);

  field_t field;

  // field of the current item
  always_comb begin
    field = field_u('0, '0);
    unique case (item_i)
      IT_PS_START: field = field_cmd(CMD_NAL_START, FieldW'(entry_i[15:0]));
      IT_SL_START: begin
        field = field_cmd(CMD_NAL_START, '0);
        field.cmd.data[7:0] = {1'b0, ctx_i.d0.nal_ref_idc, ctx_i.d0.nal_unit_type};
        field.cmd.data[15:8] = ctx_i.d0.stream_tag;
        field.cmd.data[CmdStartSliceBit] = 1'b1;
        field.cmd.data[CmdStartCabacBit] = ctx_i.cabac;
        field.cmd.data[CmdStartCtxBit] = ctx_idx_i;
      end
      IT_FIRST_MB: field = field_ue(32'(ctx_i.d0.first_mb_in_slice));
      IT_SLICE_TYPE: field = field_ue(32'(ctx_i.d0.slice_type));
      IT_PPS_ID: field = field_ue(32'(ctx_i.d0.pic_parameter_set_id));
      IT_FRAME_NUM: begin
        field = field_u(
          FieldW'(ctx_i.d0.frame_num),
          FieldLenW'(ctx_i.d0.log2_max_frame_num_minus4) + FieldLenW'(4)
        );
      end
      IT_IDR_PIC_ID: field = field_ue(32'(ctx_i.d0.idr_pic_id));
      IT_POC_LSB: begin
        field = field_u(
          FieldW'(ctx_i.d0.pic_order_cnt_lsb),
          FieldLenW'(ctx_i.d0.log2_max_pic_order_cnt_lsb_minus4) + FieldLenW'(4)
        );
      end
      IT_DPOC_BOTTOM: field = field_se(ctx_i.d1.delta_pic_order_cnt_bottom);
      IT_DPOC_0: field = field_se(ctx_i.d1.delta_pic_order_cnt_0);
      IT_DPOC_1: field = field_se(ctx_i.d1.delta_pic_order_cnt_1);
      IT_DIRECT_SPATIAL: field = field_u(FieldW'(ctx_i.d0.direct_spatial_mv_pred_flag), 7'd1);
      IT_OVERRIDE: field = field_u(FieldW'(ctx_i.d0.num_ref_idx_active_override_flag), 7'd1);
      IT_NUM_REF_L0: field = field_ue(32'(ctx_i.d0.num_ref_idx_l0_active_minus1));
      IT_NUM_REF_L1: field = field_ue(32'(ctx_i.d0.num_ref_idx_l1_active_minus1));
      IT_ENTRY: begin
        field = field_u(FieldW'(entry_i.value), FieldLenW'(entry_i.width));
        field.coding = entry_i.coding;
      end
      IT_CABAC_INIT: field = field_ue(32'(ctx_i.d0.cabac_init_idc));
      IT_SLICE_QP: field = field_se(32'(ctx_i.d0.slice_qp_delta));
      IT_DEBLOCK_IDC: field = field_ue(32'(ctx_i.d0.disable_deblocking_filter_idc));
      IT_ALPHA: field = field_se(32'(ctx_i.d0.slice_alpha_c0_offset_div2));
      IT_BETA: field = field_se(32'(ctx_i.d0.slice_beta_offset_div2));
      IT_SKIP_RUN: field = field_ue(32'(count_i));
      IT_SHORT_MB: begin
        // mb_type 0 and coded_block_pattern codeNum 0 are one bit each
        field = field_ue(32'(count_i));
        field.suffix = 2'b11;
        field.suffix_len = 2'd2;
        field.cmd.splice = 1'b1;
        field.cmd.mark = 1'b1;
        field.cmd.mark_last = last_i;
        field.cmd.mark_addr = mb_addr_i;
      end
      IT_MB_TYPE: field = field_ue(32'(desc_i.mb_type));
      IT_PCM_ALIGN: field = field_cmd(CMD_ALIGN_ZERO, '0);
      IT_PCM_SAMPLES: field = field_u(pcm_data_i, pcm_len_i);
      IT_T8_FIRST, IT_T8_SECOND: field = field_u(FieldW'(desc_i.transform_8x8), 7'd1);
      IT_INTRA_MODES: field = field_u(intra_i, intra_len_i);
      IT_CHROMA_MODE: field = field_ue(32'(desc_i.intra_chroma_pred_mode));
      IT_SUB_TYPES: field = field_ue(32'(desc_i.sub_mb_type[sub_i]));
      IT_REF_L0, IT_REF_L1: begin
        // te(v) with cMax 1 is the inverted bit
        if (ref_one_bit_i[list_i]) begin
          field = field_u(FieldW'(!desc_i.ref_idx[list_i][ref_index_i][0]), 7'd1);
        end else begin
          field = field_ue(32'(desc_i.ref_idx[list_i][ref_index_i]));
        end
      end
      IT_MVD_L0, IT_MVD_L1: field = field_se(32'(signed'(mvd_value_i)));
      IT_CBP: field = field_ue(32'(cbp_code_i));
      IT_QP_DELTA: field = field_se(32'(desc_i.mb_qp_delta));
      IT_SPLICE, IT_HDR_SPLICE, IT_PCM_SPLICE: field = field_cmd(CMD_SPLICE, '0);
      IT_CABAC_ALIGN: field = field_cmd(CMD_ALIGN_ONE, '0);
      IT_HDR_MARK: begin
        field = field_cmd(CMD_MB_MARK, '0);
        field.cmd.data[CmdMarkHeaderBit] = 1'b1;
      end
      IT_MARK: begin
        field = field_cmd(CMD_MB_MARK, FieldW'(mb_addr_i));
        field.cmd.data[CmdMarkSkipBit] = kind_i == HTOK_SKIP;
        field.cmd.data[CmdMarkLastBit] = last_i;
      end
      IT_REJECT: begin
        field = field_cmd(CMD_MB_MARK, '0);
        field.cmd.data[15:8] = entry_i[15:8];
        field.cmd.data[CmdMarkRejectBit] = 1'b1;
      end
      IT_END: begin
        field = field_cmd(abort_i ? CMD_NAL_ABORT : CMD_NAL_END, '0);
        if (!ps_i) begin
          field.cmd.data[MbAddrW-1:0] = count_i;
          field.cmd.data[CmdEndRawBitsLo+:RawMbBitsW] = raw_mb_bits(
            ctx_i.d0.chroma_format_idc,
            ctx_i.d0.bit_depth_luma_minus8,
            ctx_i.d0.bit_depth_chroma_minus8
          );
        end
      end
      default: ;
    endcase
  end

  assign field_o = field;

endmodule
