// Ingress stage 1: beat checks, level counts and store writes
//
// We check each beat that stage 0 passes on and count the levels and motion
// vector differences of body beats. A good macroblock beat is written into its
// store slot here. The first error of a record is reported with its code, tag
// and macroblock address, and stage 0 then drops the rest of the record.

`include "akb_assert.svh"

module akb_ingress_check
  import akb_pkg::*;
  import akb_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic stall_i,

    // beat from stage 0
    input logic                       fwd_i,
    input stage0_beat_t               beat_i,
    input logic         [MbAddrW-1:0] mb_addr_i,
    input logic         [ MbDimW-1:0] col_i,

    input slice_ctx_t [NumSliceCtx-1:0] slice_ctx_i,
    input logic                         quad_any_i,

    // beat to stage 2
    output logic                                            valid_o,
    output logic        [InBeatW-1:0]                       data_o,
    output logic                                            last_o,
    output beat_e                                           cls_o,
    output logic                                            mb_last_o,
    output logic                                            in_slice_o,
    output logic        [        2:0]                       nent_o,
    output logic                                            ent_last_o,
    output logic                                            entry_bad_o,
    output logic        [        2:0]                       good_o,
    output slice_kind_e                                     kind_o,
    output logic                                            idr_o,
    output logic                                            cabac_o,
    output logic signed [        7:0]                       slice_qp_o,
    output logic        [MbAddrW-1:0]                       pic_size_o,
    output logic                                            slot_o,
    output logic                                            ctx_o,
    output logic        [   TagW-1:0]                       tag_o,
    output logic        [MbAddrW-1:0]                       mb_addr_o,
    output logic        [ MbDimW-1:0]                       col_o,
    output mb_dec_t                                         dec_o,
    output body_pos_t                                       pos_o,
    output logic        [    TcW-1:0]                       total_o,
    output logic        [        3:0][TcW-1:0]              part_o,
    output logic                                            any_o,
    output logic        [        7:0][    1:0][AbsMvdW-1:0] abs_mvd_o,
    output logic                                            err_o,
    output logic                                            coded_mb_beat_o,

    // error report and store writes
    output err_event_t                 err_event_o,
    output logic                       store_wr_en_o,
    output logic                       store_wr_slot_o,
    output logic       [BeatAddrW-1:0] store_wr_addr_o,
    output logic       [  InBeatW-1:0] store_wr_data_o
);

  // Context and descriptor views are declared whole although the checks read
  // only some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_ctx_t                                         s1_ctx;
  slice_desc1_t                                       s1_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               s1_valid_q;
  logic         [  InBeatW-1:0]                       s1_data_q;
  beat_e                                              s1_cls_q;
  logic                                               s1_last_q;
  logic                                               s1_framing_q;
  logic                                               s1_addr_err_q;
  logic         [          2:0]                       s1_nent_q;
  logic                                               s1_ent_last_q;
  logic                                               s1_mb_last_q;
  logic                                               s1_in_slice_q;
  logic                                               s1_ps_bad_q;
  logic                                               s1_entry_bad_q;
  logic         [          2:0]                       s1_good_q;
  slice_kind_e                                        s1_kind_q;
  logic                                               s1_idr_q;
  logic                                               s1_cabac_q;
  logic signed  [          7:0]                       s1_slice_qp_q;
  logic         [  MbAddrW-1:0]                       s1_pic_size_q;
  err_code_e                                          s1_desc_err_q;
  logic         [BeatAddrW-1:0]                       s1_beat_q;
  logic         [  MbAddrW-1:0]                       s1_mb_addr_q;
  logic         [   MbDimW-1:0]                       s1_col_q;
  logic                                               s1_slot_q;
  logic                                               s1_ctx_q;
  logic         [     TagW-1:0]                       s1_tag_q;
  mb_dec_t                                            s1_dec_q;
  body_pos_t                                          s1_pos_q;
  logic                                               s1_adv;
  err_code_e                                          s1_code;
  logic                                               s1_err;
  logic                                               s1_coded_mb_beat;
  logic         [      TcW-1:0]                       st_total;
  logic         [          3:0][TcW-1:0]              st_part;
  logic                                               st_any;
  logic                                               st_level_err;
  logic                                               st_pcm_err;
  logic         [          7:0][    1:0][AbsMvdW-1:0] st_abs;
  logic                                               empty_8x8;
  err_event_t                                         err_q;
  logic                                               s0_fwd;
  logic                                               quad_any;

  assign s1_ctx = slice_ctx_i[s1_ctx_q];
  assign s1_d1 = slice_desc1_t'(s1_data_q);
  assign s1_adv = !stall_i;
  assign s0_fwd = fwd_i;
  assign quad_any = quad_any_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_cls_q       <= BEAT_BAD;
      s1_last_q      <= 1'b0;
      s1_framing_q   <= 1'b0;
      s1_addr_err_q  <= 1'b0;
      s1_nent_q      <= '0;
      s1_ent_last_q  <= 1'b0;
      s1_mb_last_q   <= 1'b0;
      s1_in_slice_q  <= 1'b0;
      s1_ps_bad_q    <= 1'b0;
      s1_entry_bad_q <= 1'b0;
      s1_good_q      <= '0;
      s1_desc_err_q  <= ERR_NONE;
      s1_beat_q      <= '0;
      s1_slot_q      <= 1'b0;
      s1_ctx_q       <= 1'b0;
      s1_tag_q       <= '0;
    end else if (s1_adv) begin
      s1_valid_q <= s0_fwd;
      if (s0_fwd) begin
        s1_cls_q       <= beat_i.cls;
        s1_last_q      <= beat_i.last;
        s1_framing_q   <= beat_i.framing;
        s1_addr_err_q  <= beat_i.addr_err;
        s1_nent_q      <= beat_i.nent;
        s1_ent_last_q  <= beat_i.ent_last;
        s1_mb_last_q   <= beat_i.mb_last;
        s1_in_slice_q  <= beat_i.in_slice;
        s1_ps_bad_q    <= beat_i.ps_bad;
        s1_entry_bad_q <= beat_i.entry_bad;
        s1_good_q      <= beat_i.good;
        s1_desc_err_q  <= beat_i.desc_err;
        s1_beat_q      <= (beat_i.cls == BEAT_MB_HDR) ? '0 : beat_i.beat_idx;
        s1_slot_q      <= (beat_i.cls == BEAT_MB_HDR) ? beat_i.slot : s1_slot_q;
        s1_ctx_q       <= beat_i.ctx;
        s1_tag_q       <= beat_i.tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv && s0_fwd) begin
      s1_data_q     <= beat_i.data;
      s1_kind_q     <= beat_i.kind;
      s1_idr_q      <= beat_i.idr;
      s1_cabac_q    <= beat_i.cabac;
      s1_slice_qp_q <= beat_i.slice_qp;
      s1_pic_size_q <= beat_i.pic_size;
      s1_mb_addr_q  <= (beat_i.cls == BEAT_MB_BODY) ? s1_mb_addr_q : mb_addr_i;
      s1_col_q      <= (beat_i.cls == BEAT_MB_BODY) ? s1_col_q : col_i;
      s1_dec_q      <= beat_i.dec;
      s1_pos_q      <= beat_i.pos;
    end
  end

  // body beat statistics
  akb_ingress_beat_stats u_beat_stats (
      .beat_i(s1_data_q),
      .ac_only_i         ((s1_pos_q.region == REGION_LUMA && s1_pos_q.i16) ||
                        (s1_pos_q.region == REGION_CHROMA_AC)),
      .chroma_dc_i(s1_pos_q.region == REGION_CHROMA_DC),
      .chroma_422_i(s1_ctx.d0.chroma_format_idc == 2'd2),
      .pcm_i(s1_pos_q.region == REGION_PCM),
      .pcm_depth_minus8_i(s1_pos_q.pcm_chroma ? s1_ctx.d0.bit_depth_chroma_minus8 :
                                              s1_ctx.d0.bit_depth_luma_minus8),
      .total_o(st_total),
      .part_o(st_part),
      .any_o(st_any),
      .level_err_o(st_level_err),
      .pcm_err_o(st_pcm_err),
      .abs_mvd_o(st_abs)
  );

  // CABAC cannot code an 8x8 block whose pattern bit is set and levels are all zero
  assign empty_8x8 = s1_ctx.cabac && (s1_pos_q.region == REGION_LUMA) &&
                     s1_pos_q.transform_8x8 && (s1_pos_q.sub == 2'd3) && !quad_any && !st_any;

  // error of the beat in stage 1
  always_comb begin
    s1_code = ERR_NONE;
    unique case (s1_cls_q)
      BEAT_BAD: s1_code = ERR_KIND;
      BEAT_PS_HDR: begin
        if (s1_ps_bad_q) s1_code = ERR_PS_HEADER;
        else if (s1_framing_q) s1_code = ERR_FRAMING;
      end
      BEAT_PS_ENTRY, BEAT_TAIL: begin
        if (s1_entry_bad_q) s1_code = ERR_ENTRY;
        else if (s1_framing_q) s1_code = ERR_FRAMING;
      end
      BEAT_DESC0: begin
        if (s1_desc_err_q != ERR_NONE) s1_code = s1_desc_err_q;
        else if (s1_framing_q) s1_code = ERR_FRAMING;
      end
      BEAT_DESC1: begin
        if (s1_d1.reserved != '0) s1_code = ERR_DESC_FIELD;
        else if (s1_framing_q) s1_code = ERR_FRAMING;
      end
      BEAT_MB_HDR: begin
        if (s1_addr_err_q) s1_code = ERR_MB_ADDR;
        else if (s1_dec_q.type_err) s1_code = ERR_MB_TYPE;
        else if (s1_dec_q.field_err) s1_code = ERR_MB_FIELD;
        else if (s1_framing_q) s1_code = ERR_FRAMING;
      end
      default: begin
        if (st_level_err) s1_code = ERR_LEVEL;
        else if (st_pcm_err) s1_code = ERR_PCM_SAMPLE;
        else if (empty_8x8) s1_code = ERR_EMPTY_8X8;
        else if (s1_framing_q) s1_code = ERR_FRAMING;
      end
    endcase
  end

  assign s1_err = s1_valid_q && (s1_code != ERR_NONE);
  assign s1_coded_mb_beat = (s1_cls_q == BEAT_MB_BODY) ||
                            ((s1_cls_q == BEAT_MB_HDR) && !s1_dec_q.skip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= s1_adv && s1_err;
      err_q.code  <= s1_code;
      err_q.tag   <= s1_tag_q;
      if (s1_cls_q == BEAT_MB_HDR || s1_cls_q == BEAT_MB_BODY ||
          (s1_cls_q == BEAT_BAD && s1_in_slice_q)) begin
        err_q.mb_addr <= s1_mb_addr_q;
      end else if (s1_cls_q == BEAT_TAIL) begin
        err_q.mb_addr <= s1_ctx.d0.first_mb_in_slice;
      end else begin
        err_q.mb_addr <= '0;
      end
    end
  end

  assign err_event_o     = err_q;

  // beats into the store slot
  assign store_wr_en_o   = s1_adv && s1_valid_q && s1_coded_mb_beat && !s1_err;
  assign store_wr_slot_o = s1_slot_q;
  assign store_wr_addr_o = s1_beat_q;
  assign store_wr_data_o = s1_data_q;

  assign valid_o         = s1_valid_q;
  assign data_o          = s1_data_q;
  assign last_o          = s1_last_q;
  assign cls_o           = s1_cls_q;
  assign mb_last_o       = s1_mb_last_q;
  assign in_slice_o      = s1_in_slice_q;
  assign nent_o          = s1_nent_q;
  assign ent_last_o      = s1_ent_last_q;
  assign entry_bad_o     = s1_entry_bad_q;
  assign good_o          = s1_good_q;
  assign kind_o          = s1_kind_q;
  assign idr_o           = s1_idr_q;
  assign cabac_o         = s1_cabac_q;
  assign slice_qp_o      = s1_slice_qp_q;
  assign pic_size_o      = s1_pic_size_q;
  assign slot_o          = s1_slot_q;
  assign ctx_o           = s1_ctx_q;
  assign tag_o           = s1_tag_q;
  assign mb_addr_o       = s1_mb_addr_q;
  assign col_o           = s1_col_q;
  assign dec_o           = s1_dec_q;
  assign pos_o           = s1_pos_q;
  assign total_o         = st_total;
  assign part_o          = st_part;
  assign any_o           = st_any;
  assign abs_mvd_o       = st_abs;
  assign err_o           = s1_err;
  assign coded_mb_beat_o = s1_coded_mb_beat;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_err_code, err_event_o.valid |-> err_event_o.code != ERR_NONE, clk_i, rst_ni)
  `AKB_ASSERT(a_block_count,
              s1_valid_q && (s1_cls_q == BEAT_MB_BODY) |-> st_total <= TcW'(LevelsPerBeat), clk_i,
              rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
