// Ingress stage 0: record state, classification and decode
//
// We hold the accepted beat and tell what it is from the record state: a
// parameter-set header or entry, a slice descriptor beat or tail entry, or a
// macroblock header or body beat. Macroblock headers are decoded here and the
// header-like beats checked, so stage 1 gets each beat with its class, its
// position in the macroblock and its store slot.

`include "akb_assert.svh"

module akb_ingress_classify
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

    // stage 1 and the slice contexts
    input logic                         stall_i,
    input logic                         kill_i,
    input slice_ctx_t [NumSliceCtx-1:0] slice_ctx_i,
    input logic                         ctx_free_i,
    input logic                         ctx_alloc_idx_i,
    input logic                         slice_ready_i,
    input logic       [    MbAddrW-1:0] mb_addr_i,

    // store slots
    input logic [NumSlots-1:0] slot_busy_i,
    input logic                commit_i,
    input logic                commit_slot_i,
    input logic                drop_i,
    input logic                drop_slot_i,

    // beat to stage 1
    output logic         fwd_o,
    output stage0_beat_t beat_o,

    // status
    output logic in_record_o,
    output logic desc_done_o,
    output logic desc_done_ctx_o,
    output logic idle_o
);

  // header, four motion beats, DC, sixteen luma, two chroma DC and sixteen
  // 4:2:2 chroma AC beats
  localparam int unsigned MaxMbBeats = 40;

  typedef enum logic [2:0] {
    ST_RECORD,
    ST_PS,
    ST_DESC1,
    ST_TAIL,
    ST_MB_HDR,
    ST_MB_BODY,
    ST_DISCARD
  } state_e;

  logic                           stall;
  logic                           ctx_free;
  logic                           ctx_alloc_idx;
  logic                           slice_ready;
  logic         [    MbAddrW-1:0] mb_addr;

  // Record and context views are declared whole although each stage reads
  // only some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_ctx_t                     cur;
  ps_hdr_beat_t                   s0_ps;
  slice_desc0_t                   s0_d0;
  mb_dec_t                        plan_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           cur_ctx_q;
  logic         [EntryCountW-1:0] tail_count_q;
  logic         [       TagW-1:0] rec_tag_q;

  // stage 0
  logic                           s0_valid_q;
  logic         [    InBeatW-1:0] s0_data_q;
  logic                           s0_last_q;
  state_e                         st_q;
  state_e                         st_next;
  logic         [EntryCountW-1:0] left_q;
  logic         [EntryCountW-1:0] left_next;
  logic         [  BeatAddrW-1:0] beat_idx_q;
  logic         [  BeatAddrW-1:0] num_beats_q;
  beat_e                          s0_cls;
  logic                           s0_hold;
  logic                           s0_framing;
  logic                           s0_addr_err;
  logic         [            2:0] s0_nent;
  logic                           s0_ent_last;
  logic                           s0_mb_last;
  logic                           s0_in_slice;
  logic                           s0_ps_bad;
  logic                           s0_entry_bad;
  logic         [            2:0] s0_good;
  slice_kind_e                    s0_kind;
  logic                           s0_idr;
  logic                           s0_cabac;
  logic signed  [            7:0] s0_slice_qp;
  logic         [    MbAddrW-1:0] s0_pic_size;
  err_code_e                      s0_desc_err;
  logic                           s0_take;
  logic                           s0_fwd;
  logic                           kill;
  logic                           slot_ptr_q;
  logic         [   NumSlots-1:0] slot_pending_q;
  logic                           slot_free;
  mb_dec_t                        s0_dec;
  body_pos_t                      s0_pos;

  assign stall         = stall_i;
  assign kill          = kill_i;
  assign ctx_free      = ctx_free_i;
  assign ctx_alloc_idx = ctx_alloc_idx_i;
  assign slice_ready   = slice_ready_i;
  assign mb_addr       = mb_addr_i;

  assign cur           = slice_ctx_i[cur_ctx_q];
  assign s0_ps         = ps_hdr_beat_t'(s0_data_q);
  assign s0_d0         = slice_desc0_t'(s0_data_q);
  assign slot_free     = !slot_busy_i[slot_ptr_q] && !slot_pending_q[slot_ptr_q];

  akb_ingress_mb_decode u_mb_decode (
      .beat_i(s0_data_q),
      .slice_kind_i(cur.kind),
      .chroma_format_i(cur.d0.chroma_format_idc),
      .bit_depth_luma_minus8_i(cur.d0.bit_depth_luma_minus8),
      .cabac_i(cur.cabac),
      .transform_8x8_mode_i(cur.d0.transform_8x8_mode_flag),
      .direct_8x8_inference_i(cur.d0.direct_8x8_inference_flag),
      .num_ref_idx_minus1_i({
        cur.d0.num_ref_idx_l1_active_minus1, cur.d0.num_ref_idx_l0_active_minus1
      }),
      .dec_o(s0_dec)
  );

  akb_ingress_desc_check #(
      .MAX_WIDTH_MBS   (MAX_WIDTH_MBS),
      .CABAC_EN        (CABAC_EN),
      .TRANSFORM_8X8_EN(TRANSFORM_8X8_EN),
      .HIGH422_EN      (HIGH422_EN)
  ) u_desc_check (
      .beat_i    (s0_data_q),
      .kind_o    (s0_kind),
      .idr_o     (s0_idr),
      .cabac_o   (s0_cabac),
      .slice_qp_o(s0_slice_qp),
      .pic_size_o(s0_pic_size),
      .err_o     (s0_desc_err)
  );

  akb_ingress_entry_check u_entry_check (
      .beat_i(s0_data_q),
      .used_i(s0_nent),
      .bad_o (s0_entry_bad),
      .good_o(s0_good)
  );

  assign s0_ps_bad = (s0_ps.nal_unit_type != 5'd7 && s0_ps.nal_unit_type != 5'd8) ||
                     (s0_ps.entry_count == '0) || (s0_ps.reserved != '0) ||
                     (s0_ps.reserved1 != '0);

  // record state
  always_comb begin
    logic [3:0] kind;
    kind        = s0_data_q[3:0];
    s0_cls      = BEAT_BAD;
    st_next     = st_q;
    left_next   = left_q;
    s0_hold     = 1'b0;
    s0_framing  = 1'b0;
    s0_addr_err = 1'b0;
    s0_nent     = (left_q >= EntryCountW'(4)) ? 3'd4 : 3'(left_q);
    s0_ent_last = (left_q <= EntryCountW'(4));
    s0_mb_last  = 1'b0;
    s0_in_slice = 1'b0;
    unique case (st_q)
      ST_RECORD: begin
        if (kind == REC_PARAM_SET) begin
          s0_cls     = BEAT_PS_HDR;
          s0_framing = s0_last_q;
          st_next    = s0_last_q ? ST_RECORD : ST_PS;
          left_next  = s0_ps.entry_count;
        end else if (kind == REC_SLICE) begin
          s0_cls     = BEAT_DESC0;
          s0_hold    = !ctx_free;
          s0_framing = s0_last_q;
          st_next    = s0_last_q ? ST_RECORD : ST_DESC1;
        end else begin
          st_next = s0_last_q ? ST_RECORD : ST_DISCARD;
        end
      end
      ST_PS: begin
        s0_cls     = BEAT_PS_ENTRY;
        s0_framing = (s0_last_q != s0_ent_last);
        left_next  = left_q - EntryCountW'(s0_nent);
        if (s0_last_q) begin
          st_next = ST_RECORD;
        end else if (s0_ent_last) begin
          st_next = ST_DISCARD;
        end
      end
      ST_DESC1: begin
        s0_cls     = BEAT_DESC1;
        s0_framing = s0_last_q;
        left_next  = tail_count_q;
        if (s0_last_q) begin
          st_next = ST_RECORD;
        end else begin
          st_next = (tail_count_q != '0) ? ST_TAIL : ST_MB_HDR;
        end
      end
      ST_TAIL: begin
        s0_cls      = BEAT_TAIL;
        s0_framing  = s0_last_q;
        s0_in_slice = 1'b1;
        left_next   = left_q - EntryCountW'(s0_nent);
        if (s0_last_q) begin
          st_next = ST_RECORD;
        end else if (s0_ent_last) begin
          st_next = ST_MB_HDR;
        end
      end
      ST_MB_HDR: begin
        s0_in_slice = 1'b1;
        if (kind == REC_MB) begin
          s0_cls      = BEAT_MB_HDR;
          s0_hold     = !slice_ready || (!s0_dec.skip && !slot_free);
          s0_mb_last  = (s0_dec.num_beats == 6'd1);
          s0_framing  = s0_last_q && !s0_mb_last;
          s0_addr_err = (mb_addr >= cur.pic_size_in_mbs);
          if (s0_last_q) begin
            st_next = ST_RECORD;
          end else if (!s0_mb_last) begin
            st_next = ST_MB_BODY;
          end
        end else begin
          st_next = s0_last_q ? ST_RECORD : ST_DISCARD;
        end
      end
      ST_MB_BODY: begin
        s0_cls      = BEAT_MB_BODY;
        s0_in_slice = 1'b1;
        s0_mb_last  = (beat_idx_q == num_beats_q - 6'd1);
        s0_framing  = s0_last_q && !s0_mb_last;
        if (s0_last_q) begin
          st_next = ST_RECORD;
        end else if (s0_mb_last) begin
          st_next = ST_MB_HDR;
        end
      end
      default: begin
        st_next = s0_last_q ? ST_RECORD : ST_DISCARD;
      end
    endcase
  end

  // position of a body beat within its macroblock
  always_comb begin
    logic [1:0] motion;
    logic [3:0] luma;
    logic [3:0] chroma;
    motion               = 2'(beat_idx_q - 6'd1);
    luma                 = 4'(beat_idx_q - plan_q.luma_beat);
    chroma               = 4'(beat_idx_q - plan_q.chroma_ac_beat);
    s0_pos               = '0;
    s0_pos.i16           = plan_q.i16;
    s0_pos.transform_8x8 = plan_q.transform_8x8;
    s0_pos.list          = motion[1] || !plan_q.uses_l0;
    s0_pos.half          = motion[0];
    s0_pos.quadrant      = plan_q.quadrant_order[luma[3:2]];
    s0_pos.sub           = luma[1:0];
    s0_pos.pcm_chroma    = (beat_idx_q > 6'd16);
    if (plan_q.pcm) begin
      s0_pos.region = REGION_PCM;
    end else if (beat_idx_q < plan_q.first_block_beat) begin
      s0_pos.region = REGION_MOTION;
    end else if (beat_idx_q < plan_q.luma_beat) begin
      s0_pos.region = REGION_DC;
    end else if (beat_idx_q < plan_q.chroma_dc_beat) begin
      s0_pos.region = REGION_LUMA;
    end else if (beat_idx_q < plan_q.chroma_ac_beat) begin
      s0_pos.region = REGION_CHROMA_DC;
      s0_pos.comp   = (beat_idx_q != plan_q.chroma_dc_beat);
    end else begin
      s0_pos.region = REGION_CHROMA_AC;
      if (cur.d0.chroma_format_idc == 2'd2) begin
        s0_pos.comp       = chroma[3];
        s0_pos.chroma_blk = chroma[2:0];
      end else begin
        s0_pos.comp       = chroma[2];
        s0_pos.chroma_blk = {1'b0, chroma[1:0]};
      end
    end
  end

  // stage 0 hand-off; an error in stage 1 drops the beat behind it
  assign s0_take = s0_valid_q && !stall && (kill || (st_q == ST_DISCARD) || !s0_hold);
  assign s0_fwd = s0_take && !kill && (st_q != ST_DISCARD);

  // The reset gates tready itself, because stage 0 is empty during reset and
  // would otherwise offer to take a beat.
  assign s_axis_tready_o = rst_ni && enable_i && (!s0_valid_q || s0_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_last_q  <= 1'b0;
    end else if (s_axis_tready_o) begin
      s0_valid_q <= s_axis_tvalid_i;
      s0_last_q  <= s_axis_tlast_i;
    end else if (s0_take) begin
      s0_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axis_tready_o && s_axis_tvalid_i) begin
      s0_data_q <= s_axis_tdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q           <= ST_RECORD;
      left_q         <= '0;
      beat_idx_q     <= '0;
      num_beats_q    <= '0;
      slot_ptr_q     <= 1'b0;
      slot_pending_q <= '0;
      cur_ctx_q      <= 1'b0;
      tail_count_q   <= '0;
      rec_tag_q      <= '0;
      plan_q         <= '0;
    end else begin
      if (s0_take) begin
        if (kill) begin
          st_q <= s0_last_q ? ST_RECORD : ST_DISCARD;
        end else begin
          st_q   <= st_next;
          left_q <= left_next;
        end
      end else if (kill) begin
        st_q <= ST_DISCARD;
      end

      if (s0_fwd && (s0_cls == BEAT_DESC0)) begin
        cur_ctx_q    <= ctx_alloc_idx;
        tail_count_q <= s0_d0.tail_entry_count;
      end
      if (s0_fwd && (s0_cls == BEAT_PS_HDR || s0_cls == BEAT_DESC0)) begin
        rec_tag_q <= s0_data_q[11:4];
      end

      if (s0_fwd && (s0_cls == BEAT_MB_HDR)) begin
        plan_q      <= s0_dec;
        num_beats_q <= s0_dec.num_beats;
        beat_idx_q  <= 6'd1;
        if (!s0_dec.skip) begin
          slot_ptr_q <= !slot_ptr_q;
        end
      end else if (s0_fwd && (s0_cls == BEAT_MB_BODY)) begin
        beat_idx_q <= beat_idx_q + 6'd1;
      end

      // slots between header and commit
      for (int s = 0; s < NumSlots; s++) begin
        if (commit_i && (commit_slot_i == 1'(s))) begin
          slot_pending_q[s] <= 1'b0;
        end
        if (drop_i && (drop_slot_i == 1'(s))) begin
          slot_pending_q[s] <= 1'b0;
        end
        if (s0_fwd && (s0_cls == BEAT_MB_HDR) && !s0_dec.skip && (slot_ptr_q == 1'(s))) begin
          slot_pending_q[s] <= 1'b1;
        end
      end
    end
  end

  assign fwd_o = s0_fwd;

  always_comb begin
    beat_o.data = s0_data_q;
    beat_o.last = s0_last_q;
    beat_o.cls = s0_cls;
    beat_o.framing = s0_framing;
    beat_o.addr_err = s0_addr_err;
    beat_o.nent = s0_nent;
    beat_o.ent_last = s0_ent_last;
    beat_o.mb_last = s0_mb_last;
    beat_o.in_slice = s0_in_slice;
    beat_o.ps_bad = s0_ps_bad;
    beat_o.entry_bad = s0_entry_bad;
    beat_o.good = s0_good;
    beat_o.kind = s0_kind;
    beat_o.idr = s0_idr;
    beat_o.cabac = s0_cabac;
    beat_o.slice_qp = s0_slice_qp;
    beat_o.pic_size = s0_pic_size;
    beat_o.desc_err = s0_desc_err;
    beat_o.dec = s0_dec;
    beat_o.pos = s0_pos;
    beat_o.beat_idx = beat_idx_q;
    beat_o.slot = slot_ptr_q;
    beat_o.ctx = (s0_cls == BEAT_DESC0) ? ctx_alloc_idx : cur_ctx_q;
    beat_o.tag = (st_q == ST_RECORD) ? s0_data_q[11:4] : rec_tag_q;
  end

  // status
  assign in_record_o = (st_q != ST_RECORD) || s0_valid_q;

  // descriptor done, for the first-bin latency register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_done_o     <= 1'b0;
      desc_done_ctx_o <= 1'b0;
    end else begin
      desc_done_o     <= s0_take && !kill && st_next == ST_MB_HDR &&
          (st_q == ST_DESC1 || st_q == ST_TAIL);
      desc_done_ctx_o <= cur_ctx_q;
    end
  end
  assign idle_o = !s0_valid_q && (st_q == ST_RECORD);

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_mb_header_ready, s0_fwd && (s0_cls == BEAT_MB_HDR) |-> slice_ready, clk_i, rst_ni)
  `AKB_ASSERT(a_mb_header_slot, s0_fwd && (s0_cls == BEAT_MB_HDR) && !s0_dec.skip |-> slot_free,
              clk_i, rst_ni)
  `AKB_ASSERT(
      a_mb_size,
      s0_fwd && (s0_cls == BEAT_MB_HDR) && !s0_dec.type_err |-> s0_dec.num_beats <= BeatAddrW'(MaxMbBeats),
      clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_tready_known, s_axis_tready_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
