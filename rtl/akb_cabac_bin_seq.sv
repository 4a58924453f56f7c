// Macroblock-layer sequencer of the CABAC binarizer.
// We walk the syntax of clause 7.3.5 one record a cycle: the macroblock
// head, the sub-macroblock types, the intra modes four blocks at a time, each
// ref_idx, each mvd pair, the coded block pattern, mb_qp_delta and the
// residual. Every context increment comes from the slot descriptor, whose
// neighbor edges and own fields are flops, so each record is a single stage
// of selection and binarization.

`include "akb_assert.svh"

module akb_cabac_bin_seq
  import akb_pkg::*;
  import akb_cabac_bin_pkg::*;
(
    input logic clk_i,
    // the assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic     tok_valid_i,
    output logic     tok_ready_o,
    input  res_tok_t tok_i,

    // the descriptor beats and derived fields are read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_ctx_t [NumSliceCtx-1:0] slice_ctx_i,
    input mb_desc_t   [   NumSlots-1:0] slot_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic rec_valid_o,
    input  logic rec_ready_i,
    output rec_t rec_o,

    output logic start_valid_o,
    input  logic start_ready_i,
    output logic start_slot_o,
    output logic start_ctx_o,

    output logic mb_done_o,
    output logic mb_done_slot_o,
    output logic mb_done_res_o,

    output logic idle_o
);

  typedef enum logic [3:0] {
    ST_IDLE  = 4'd0,
    ST_HEAD  = 4'd1,
    ST_SUB   = 4'd2,
    ST_IPRED = 4'd3,
    ST_REF   = 4'd4,
    ST_MVD   = 4'd5,
    ST_CBP   = 4'd6,
    ST_QP    = 4'd7,
    ST_RES   = 4'd8
  } seq_state_e;

  // saturated |mvd| as the neighbor state keeps it
  function automatic logic [AbsMvdW-1:0] sat_abs(logic [LevelW-1:0] v);
    logic [LevelW-1:0] a;
    a = v[LevelW-1] ? (~v + LevelW'(1)) : v;
    sat_abs = (a > LevelW'(32)) ? AbsMvdW'(AbsMvdSat) : AbsMvdW'(a);
  endfunction

  function automatic mvd_part_t mvd_part(logic [LevelW-1:0] v, logic [1:0] inc);
    mvd_part_t p;
    logic [LevelW-1:0] minus1;
    p = '0;
    p.zero = (v == '0);
    p.neg = v[LevelW-1];
    minus1 = p.neg ? ~v : v - LevelW'(1);
    p.big = !p.zero && (minus1[MvdRestW-1:3] != '0);
    p.short_abs = p.zero ? 4'd0 : minus1[3:0] + 4'd1;
    p.rest = minus1[MvdRestW-1:0];
    for (int b = 0; b < MvdRestW; b++) begin
      if (minus1[b]) p.msb = 4'(b);
    end
    p.inc = inc;
    if (p.zero) p.count = MvdCountW'(1);
    else if (p.big) p.count = {p.msb, 1'b0} + MvdCountW'(8);
    else p.count = MvdCountW'(p.short_abs) + MvdCountW'(2);
    return p;
  endfunction

  // luma4x4BlkIdx of the 4x4 block at (x, y)
  function automatic logic [3:0] block_at(logic [1:0] x, logic [1:0] y);
    block_at = {y[1], x[1], y[0], x[0]};
  endfunction

  // first 4x4 block of the partition or sub-macroblock partition covering blk
  function automatic logic [3:0] cover_block(part_shape_e mb_shape, sub_shape_e sub_part,
                                             logic [3:0] blk);
    cover_block = blk;
    unique case (mb_shape)
      PART_16X16: cover_block = 4'd0;
      PART_16X8:  cover_block = {blk[3], 3'b000};
      PART_8X16:  cover_block = {1'b0, blk[2], 2'b00};
      default: begin
        unique case (sub_part)
          SUB_8X8: cover_block = {blk[3:2], 2'b00};
          SUB_8X4: cover_block = {blk[3:2], blk[1], 1'b0};
          SUB_4X8: cover_block = {blk[3:2], 1'b0, blk[0]};
          default: cover_block = blk;
        endcase
      end
    endcase
  endfunction

  function automatic logic [1:0] part_of(part_shape_e mb_shape, logic [1:0] b8);
    unique case (mb_shape)
      PART_16X16: part_of = 2'd0;
      PART_16X8: part_of = {1'b0, b8[1]};
      PART_8X16: part_of = {1'b0, b8[0]};
      default: part_of = b8;
    endcase
  endfunction

  function automatic logic [3:0] first_block(part_shape_e mb_shape, logic [1:0] p);
    unique case (mb_shape)
      PART_16X16: first_block = 4'd0;
      PART_16X8: first_block = {p[0], 3'b000};
      PART_8X16: first_block = {1'b0, p[0], 2'b00};
      default: first_block = {p, 2'b00};
    endcase
  endfunction

  // first coded ref_idx or mvd, list 0 first
  function automatic logic [2:0] first_ref(logic [1:0][3:0] mask);
    logic list;
    list = (mask[0] == 4'd0);
    first_ref = {list, 2'd0};
    for (int p = 3; p >= 0; p--) begin
      if (mask[list][p]) first_ref = {list, 2'(p)};
    end
  endfunction

  function automatic logic [4:0] first_mvd(logic [1:0][15:0] mask);
    logic list;
    list = (mask[0] == 16'd0);
    first_mvd = {list, 4'd0};
    for (int b = 15; b >= 0; b--) begin
      if (mask[list][b]) first_mvd = {list, 4'(b)};
    end
  endfunction

  // -------------------------------------------------------------------------
  // Macroblock under way
  // -------------------------------------------------------------------------
  seq_state_e state_q, state_d;
  logic slot_q, slot_d;
  logic ctx_q, ctx_d;
  logic [MbAddrW-1:0] mb_addr_q, mb_addr_d;
  logic last_q, last_d;
  logic [1:0] group_q, group_d;
  logic [1:0][3:0] ref_left_q, ref_left_d;
  logic [1:0][15:0] mvd_left_q, mvd_left_d;
  logic qp_nonzero_q, qp_nonzero_d;
  logic started_q;
  logic slice_load;
  logic slice_held;
  slice_kind_e slice_kind_q;
  logic [1:0][4:0] ref_active_minus1_q;
  logic [1:0] chroma_format_q;
  logic transform_8x8_mode_q;
  logic direct_8x8_inference_q;

  // the descriptors are read in part
  /* verilator lint_off UNUSEDSIGNAL */
  mb_desc_t desc;
  slice_ctx_t slice;
  slice_ctx_t tok_slice;
  slice_ctx_t slice_live;
  /* verilator lint_on UNUSEDSIGNAL */
  slice_kind_e kind;
  logic pcm;
  logic nxn;
  logic i16;
  logic direct16;
  logic inter;
  logic has_res;
  part_shape_e shape;
  sub_shape_e [3:0] sub;
  logic [1:0][3:0] ref_coded;

  assign desc = slot_desc_i[slot_q];
  assign tok_slice = slice_ctx_i[tok_i.ctx];
  assign kind = slice.kind;
  assign pcm = (desc.mb_class == CLS_I_PCM);
  assign nxn = (desc.mb_class == CLS_I_NXN);
  assign i16 = (desc.mb_class == CLS_I_16X16);
  assign direct16 = (desc.mb_class == CLS_B_DIRECT);
  assign inter = (desc.mb_class == CLS_INTER);
  assign has_res = !pcm && (i16 || (desc.cbp != 6'd0));
  assign shape = part_shape(kind, desc.mb_type);

  // coded ref_idx by list and partition
  always_comb begin
    logic [2:0] num_parts;
    for (int b = 0; b < 4; b++) begin
      sub[b] = sub_shape(kind, desc.sub_mb_type[b]);
    end
    unique case (shape)
      PART_16X16: num_parts = 3'd1;
      PART_16X8, PART_8X16: num_parts = 3'd2;
      default: num_parts = 3'd4;
    endcase
    for (int l = 0; l < 2; l++) begin
      logic [4:0] active_minus1;
      active_minus1 = (l == 1) ? slice.d0.num_ref_idx_l1_active_minus1 :
                          slice.d0.num_ref_idx_l0_active_minus1;
      for (int p = 0; p < 4; p++) begin
        ref_coded[l][p] = inter && (3'(p) < num_parts) && (active_minus1 != 5'd0) &&
            desc.mvd_valid[l][first_block(shape, 2'(p))];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Next ref_idx and mvd
  // -------------------------------------------------------------------------
  // The next ref_idx and mvd are found a cycle ahead, so the priority search
  // stays off the context path.
  logic ref_list_q, ref_list_d;
  logic [1:0] ref_part_q, ref_part_d;
  logic [1:0][3:0] ref_left_next;
  logic [CtxIdxW-1:0] ref_ctx;
  logic ref_more;
  logic mvd_list_q, mvd_list_d;
  logic [3:0] mvd_block_q, mvd_block_d;
  logic [1:0][15:0] mvd_left_next;
  logic [1:0][1:0] mvd_inc;
  logic mvd_more;

  always_comb begin
    logic [3:0] blk;
    logic [1:0] nb;
    logic [1:0] x;
    logic [1:0] y;
    logic cond_a;
    logic cond_b;
    nb  = '0;
    blk = first_block(shape, ref_part_q);
    x   = {blk[2], blk[0]};
    y   = {blk[3], blk[1]};
    // 8x8 block left of, then above, the partition
    if (x != 2'd0) begin
      nb = {y[1], x[1] && x[0]};
      cond_a = desc.ref_idx[ref_list_q][part_of(shape, nb)] != 5'd0;
    end else begin
      cond_a = desc.left_avail && desc.left.ref_gt0[ref_list_q][y[1]];
    end
    if (y != 2'd0) begin
      nb = {y[1] && y[0], x[1]};
      cond_b = desc.ref_idx[ref_list_q][part_of(shape, nb)] != 5'd0;
    end else begin
      cond_b = desc.top_avail && desc.top.ref_gt0[ref_list_q][x[1]];
    end
    ref_ctx = CtxRefIdx + CtxIdxW'(cond_a) + CtxIdxW'({cond_b, 1'b0});
    ref_left_next = ref_left_q;
    ref_left_next[ref_list_q][ref_part_q] = 1'b0;
    ref_more = (ref_left_next != '0);
  end

  // absMvdComp of neighbors A and B of the partition
  always_comb begin
    logic [1:0] x;
    logic [1:0] y;
    x = {mvd_block_q[2], mvd_block_q[0]};
    y = {mvd_block_q[3], mvd_block_q[1]};
    for (int c = 0; c < 2; c++) begin
      logic [AbsMvdW-1:0] abs_a;
      logic [AbsMvdW-1:0] abs_b;
      logic [AbsMvdW:0] sum;
      logic [3:0] nb;
      logic [3:0] cv;
      nb = '0;
      cv = '0;
      if (x != 2'd0) begin
        nb = block_at(x - 2'd1, y);
        cv = cover_block(shape, sub[nb[3:2]], nb);
        abs_a = desc.mvd_valid[mvd_list_q][cv] ? sat_abs(desc.mvd[mvd_list_q][cv][c]) : '0;
      end else begin
        abs_a = desc.left_avail ? desc.left.abs_mvd[mvd_list_q][y][c] : '0;
      end
      if (y != 2'd0) begin
        nb = block_at(x, y - 2'd1);
        cv = cover_block(shape, sub[nb[3:2]], nb);
        abs_b = desc.mvd_valid[mvd_list_q][cv] ? sat_abs(desc.mvd[mvd_list_q][cv][c]) : '0;
      end else begin
        abs_b = desc.top_avail ? desc.top.abs_mvd[mvd_list_q][x][c] : '0;
      end
      sum = {1'b0, abs_a} + {1'b0, abs_b};
      if (sum < (AbsMvdW + 1)'(3)) mvd_inc[c] = 2'd0;
      else if (sum > (AbsMvdW + 1)'(32)) mvd_inc[c] = 2'd2;
      else mvd_inc[c] = 2'd1;
    end
    mvd_left_next = mvd_left_q;
    mvd_left_next[mvd_list_q][mvd_block_q] = 1'b0;
    mvd_more = (mvd_left_next != '0);
  end

  // -------------------------------------------------------------------------
  // Literal records
  // -------------------------------------------------------------------------
  queue_entry_t [LitW-1:0] head_lit;
  logic [LitCountW-1:0] head_count;
  queue_entry_t [LitW-1:0] sub_lit;
  logic [LitCountW-1:0] sub_count;
  queue_entry_t [LitW-1:0] ipred_lit;
  logic [LitCountW-1:0] ipred_count;
  queue_entry_t [LitW-1:0] cbp_lit;
  logic [LitCountW-1:0] cbp_count;
  queue_entry_t eos;
  queue_entry_t mb_end;

  assign eos = terminate_bin(last_q);
  assign mb_end = marker_entry(BW_MB_END, mb_addr_q, 1'b0);

  akb_cabac_bin_lit u_lit (
      .desc_i       (desc),
      .slice_i      (slice),
      .group_i      (group_q),
      .mb_addr_i    (mb_addr_q),
      .eos_i        (eos),
      .mb_end_i     (mb_end),
      .head_o       (head_lit),
      .head_count_o (head_count),
      .sub_o        (sub_lit),
      .sub_count_o  (sub_count),
      .ipred_o      (ipred_lit),
      .ipred_count_o(ipred_count),
      .cbp_o        (cbp_lit),
      .cbp_count_o  (cbp_count)
  );

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------
  logic rec_valid_q;
  rec_t rec_q;
  rec_t rec_d;
  logic emit;
  logic can_emit;
  logic start_fire;
  logic head_ok;
  logic [6:0] qp_mapped;
  seq_state_e after_sub;
  seq_state_e after_ref;

  assign can_emit   = !rec_valid_q || rec_ready_i;

  // The slice fields that the macroblock needs are copied when its token is
  // taken, so that the context select stays off the record paths. The
  // context is held for the whole slice, so the copy cannot go stale.
  assign slice_load = (state_q == ST_IDLE) && tok_valid_i && can_emit && (tok_i.kind == RTOK_MB);

  always_ff @(posedge clk_i) begin
    if (slice_load) begin
      slice_kind_q <= tok_slice.kind;
      ref_active_minus1_q[0] <= tok_slice.d0.num_ref_idx_l0_active_minus1;
      ref_active_minus1_q[1] <= tok_slice.d0.num_ref_idx_l1_active_minus1;
      chroma_format_q <= tok_slice.d0.chroma_format_idc;
      transform_8x8_mode_q <= tok_slice.d0.transform_8x8_mode_flag;
      direct_8x8_inference_q <= tok_slice.d0.direct_8x8_inference_flag;
    end
  end

  always_comb begin
    slice = '0;
    slice.kind = slice_kind_q;
    slice.d0.num_ref_idx_l0_active_minus1 = ref_active_minus1_q[0];
    slice.d0.num_ref_idx_l1_active_minus1 = ref_active_minus1_q[1];
    slice.d0.chroma_format_idc = chroma_format_q;
    slice.d0.transform_8x8_mode_flag = transform_8x8_mode_q;
    slice.d0.direct_8x8_inference_flag = direct_8x8_inference_q;
  end

  // the copy matches the context while the macroblock is under way
  assign slice_live = slice_ctx_i[ctx_q];
  always_comb begin
    slice_held = slice.kind == slice_live.kind &&
        slice.d0.num_ref_idx_l0_active_minus1 == slice_live.d0.num_ref_idx_l0_active_minus1 &&
        slice.d0.num_ref_idx_l1_active_minus1 == slice_live.d0.num_ref_idx_l1_active_minus1 &&
        slice.d0.chroma_format_idc == slice_live.d0.chroma_format_idc &&
        slice.d0.transform_8x8_mode_flag == slice_live.d0.transform_8x8_mode_flag &&
        slice.d0.direct_8x8_inference_flag == slice_live.d0.direct_8x8_inference_flag;
  end

  assign start_valid_o = (state_q == ST_HEAD) && has_res && !started_q;
  assign start_slot_o = slot_q;
  assign start_ctx_o = ctx_q;
  assign start_fire = start_valid_o && start_ready_i;
  assign head_ok = !has_res || started_q || start_fire;

  assign after_ref = (mvd_left_q != '0) ? ST_MVD : ST_CBP;
  assign after_sub = (ref_coded != '0) ? ST_REF : ((desc.mvd_valid != '0) ? ST_MVD : ST_CBP);

  always_comb begin
    logic signed [7:0] v;
    v = 8'(desc.mb_qp_delta);
    qp_mapped = (v > 8'sd0) ? 7'((v <<< 1) - 8'sd1) : 7'(-(v <<< 1));
  end

  always_comb begin
    state_d = state_q;
    slot_d = slot_q;
    ctx_d = ctx_q;
    mb_addr_d = mb_addr_q;
    last_d = last_q;
    group_d = group_q;
    ref_left_d = ref_left_q;
    mvd_left_d = mvd_left_q;
    ref_list_d = ref_list_q;
    ref_part_d = ref_part_q;
    mvd_list_d = mvd_list_q;
    mvd_block_d = mvd_block_q;
    qp_nonzero_d = qp_nonzero_q;
    emit = 1'b0;
    tok_ready_o = 1'b0;
    mb_done_o = 1'b0;
    mb_done_res_o = 1'b0;

    rec_d = '0;
    rec_d.kind = REC_LIT;
    rec_d.ctx = ctx_q;

    unique case (state_q)
      ST_IDLE: begin
        tok_ready_o = can_emit;
        rec_d.ctx   = tok_i.ctx;
        if (tok_valid_i && can_emit) begin
          unique case (tok_i.kind)
            RTOK_SLICE_START: begin
              logic [MbAddrW-1:0] init;
              logic [5:0] qp;
              if (tok_slice.slice_qp < 8'sd0) qp = 6'd0;
              else if (tok_slice.slice_qp > 8'sd51) qp = 6'd51;
              else qp = 6'(tok_slice.slice_qp);
              init = {9'd0, tok_slice.kind == SLICE_I, tok_slice.d0.cabac_init_idc, qp};
              emit = 1'b1;
              rec_d.count = LitCountW'(1);
              rec_d.lit[0] = marker_entry(BW_SLICE_START, init, 1'b0);
              qp_nonzero_d = 1'b0;
            end
            RTOK_SKIP: begin
              logic [CtxIdxW-1:0] c;
              c = ((tok_slice.kind == SLICE_B) ? CtxSkipB : CtxSkipP) +
                  CtxIdxW'(tok_i.skip_ctx[0]) + CtxIdxW'(tok_i.skip_ctx[1]);
              emit = 1'b1;
              rec_d.count = LitCountW'(3);
              rec_d.lit[0] = regular_bin(c, 1'b1);
              rec_d.lit[1] = terminate_bin(tok_i.last);
              rec_d.lit[2] = marker_entry(BW_MB_END, tok_i.mb_addr, 1'b0);
              qp_nonzero_d = 1'b0;
            end
            RTOK_MB: begin
              slot_d = tok_i.slot;
              ctx_d = tok_i.ctx;
              mb_addr_d = tok_i.mb_addr;
              last_d = tok_i.last;
              state_d = ST_HEAD;
            end
            default: begin
              // Send zero as the slice end address. The token's address is undefined until a
              // macroblock header passes after reset, and the CABAC units never read it here.
              emit = 1'b1;
              rec_d.count = LitCountW'(1);
              rec_d.lit[0] = marker_entry(BW_SLICE_END, '0, tok_i.abort);
            end
          endcase
        end
      end

      ST_HEAD: begin
        rec_d.count = head_count;
        rec_d.lit   = head_lit;
        if (can_emit && head_ok) begin
          emit = 1'b1;
          group_d = '0;
          ref_left_d = ref_coded;
          mvd_left_d = desc.mvd_valid;
          {ref_list_d, ref_part_d} = first_ref(ref_coded);
          {mvd_list_d, mvd_block_d} = first_mvd(desc.mvd_valid);
          if (pcm) begin
            mb_done_o = 1'b1;
            qp_nonzero_d = 1'b0;
            state_d = ST_IDLE;
          end else if (nxn) begin
            state_d = ST_IPRED;
          end else if (i16) begin
            state_d = ST_QP;
          end else if (direct16) begin
            state_d = ST_CBP;
          end else if (shape == PART_8X8) begin
            state_d = ST_SUB;
          end else begin
            state_d = after_sub;
          end
        end
      end

      ST_SUB: begin
        rec_d.count = sub_count;
        rec_d.lit   = sub_lit;
        if (can_emit) begin
          emit = 1'b1;
          state_d = after_sub;
        end
      end

      ST_IPRED: begin
        rec_d.count = ipred_count;
        rec_d.lit   = ipred_lit;
        if (can_emit) begin
          emit = 1'b1;
          group_d = group_q + 2'd1;
          if (desc.transform_8x8 || group_q == 2'd3) state_d = ST_CBP;
        end
      end

      ST_REF: begin
        rec_d.kind = REC_UNARY;
        rec_d.value = 7'(desc.ref_idx[ref_list_q][ref_part_q]);
        rec_d.unary_ctx = {CtxRefIdx + 9'd5, CtxRefIdx + 9'd4, ref_ctx};
        if (can_emit) begin
          emit = 1'b1;
          ref_left_d = ref_left_next;
          {ref_list_d, ref_part_d} = first_ref(ref_left_next);
          if (!ref_more) state_d = after_ref;
        end
      end

      ST_MVD: begin
        rec_d.kind = REC_MVD;
        for (int c = 0; c < 2; c++) begin
          rec_d.mvd[c] = mvd_part(desc.mvd[mvd_list_q][mvd_block_q][c], mvd_inc[c]);
        end
        if (can_emit) begin
          emit = 1'b1;
          mvd_left_d = mvd_left_next;
          {mvd_list_d, mvd_block_d} = first_mvd(mvd_left_next);
          if (!mvd_more) state_d = ST_CBP;
        end
      end

      ST_CBP: begin
        rec_d.count = cbp_count;
        rec_d.lit   = cbp_lit;
        if (can_emit) begin
          emit = 1'b1;
          if (has_res) begin
            state_d = ST_QP;
          end else begin
            mb_done_o = 1'b1;
            qp_nonzero_d = 1'b0;
            state_d = ST_IDLE;
          end
        end
      end

      ST_QP: begin
        rec_d.kind = REC_UNARY;
        rec_d.value = qp_mapped;
        rec_d.unary_ctx = {CtxQpDelta + 9'd3, CtxQpDelta + 9'd2, CtxQpDelta + 9'(qp_nonzero_q)};
        if (can_emit) begin
          emit = 1'b1;
          mb_done_o = 1'b1;
          mb_done_res_o = 1'b1;
          qp_nonzero_d = (desc.mb_qp_delta != 7'sd0);
          state_d = ST_RES;
        end
      end

      ST_RES: begin
        rec_d.kind   = REC_RES;
        rec_d.count  = LitCountW'(2);
        rec_d.lit[0] = eos;
        rec_d.lit[1] = mb_end;
        if (can_emit) begin
          emit = 1'b1;
          state_d = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  assign mb_done_slot_o = slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      slot_q <= 1'b0;
      ctx_q <= 1'b0;
      mb_addr_q <= '0;
      last_q <= 1'b0;
      group_q <= '0;
      ref_left_q <= '0;
      mvd_left_q <= '0;
      ref_list_q <= 1'b0;
      ref_part_q <= '0;
      mvd_list_q <= 1'b0;
      mvd_block_q <= '0;
      qp_nonzero_q <= 1'b0;
      started_q <= 1'b0;
      rec_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      slot_q <= slot_d;
      ctx_q <= ctx_d;
      mb_addr_q <= mb_addr_d;
      last_q <= last_d;
      group_q <= group_d;
      ref_left_q <= ref_left_d;
      mvd_left_q <= mvd_left_d;
      ref_list_q <= ref_list_d;
      ref_part_q <= ref_part_d;
      mvd_list_q <= mvd_list_d;
      mvd_block_q <= mvd_block_d;
      qp_nonzero_q <= qp_nonzero_d;
      started_q <= (state_d == ST_HEAD) && (started_q || start_fire);
      if (emit) rec_valid_q <= 1'b1;
      else if (rec_ready_i) rec_valid_q <= 1'b0;
    end
  end

  // the record goes without reset, qualified by its valid bit
  always_ff @(posedge clk_i) begin
    if (emit) rec_q <= rec_d;
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign idle_o = (state_q == ST_IDLE) && !rec_valid_q;

  `AKB_ASSERT_HANDSHAKE(a_tok, tok_valid_i, tok_ready_o, tok_i, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_rec, rec_valid_o, rec_ready_i, rec_o, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_start, start_valid_o, start_ready_i, {start_slot_o, start_ctx_o}, clk_i,
                        rst_ni)
  `AKB_ASSERT(
      a_lit_count,
      rec_valid_o && rec_o.kind == REC_LIT |-> rec_o.count != '0 && rec_o.count <= LitCountW'(LitW),
      clk_i, rst_ni)
  `AKB_ASSERT(a_slice_copy, state_q != ST_IDLE |-> slice_held, clk_i, rst_ni)
  `AKB_ASSERT(a_no_ref0, state_q == ST_HEAD |-> desc.mb_type != P_8X8REF0 || kind != SLICE_P,
              clk_i, rst_ni)

endmodule
