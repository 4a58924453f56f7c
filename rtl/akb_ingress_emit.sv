// Ingress stage 2: macroblock descriptor, tokens and commit
//
// Each beat leaving stage 1 updates the descriptor of the macroblock being
// built or opens a record event. An event holds the stage until all of its
// tokens have gone out on both streams. A finished coded macroblock is
// committed in the first cycle of its event, before any of its tokens can be
// taken, and its edges are written to the neighbor store in the last cycle,
// which is the cycle in which the next macroblock header reads its neighbors.

`include "akb_assert.svh"

module akb_ingress_emit
  import akb_pkg::*;
  import akb_ingress_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input slice_ctx_t [NumSliceCtx-1:0] slice_ctx_i,

    // beat from stage 1
    input  logic                                          beat_valid_i,
    input  logic                                          beat_err_i,
    input  beat_e                                         cls_i,
    input  logic      [InBeatW-1:0]                       data_i,
    input  logic                                          last_i,
    input  logic                                          mb_last_i,
    input  logic                                          in_slice_i,
    input  logic                                          ctx_i,
    input  logic      [   TagW-1:0]                       tag_i,
    input  logic                                          slot_i,
    input  logic      [ MbDimW-1:0]                       col_i,
    input  logic      [MbAddrW-1:0]                       mb_addr_i,
    input  logic      [        2:0]                       nent_i,
    input  logic                                          ent_last_i,
    input  logic                                          entry_bad_i,
    input  logic      [        2:0]                       good_i,
    // the beat layout and check results of these are used in stage 0 and 1 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  mb_dec_t                                       dec_i,
    input  body_pos_t                                     pos_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [    TcW-1:0]                       total_i,
    input  logic      [        3:0][TcW-1:0]              part_i,
    input  logic                                          any_i,
    input  logic      [        7:0][    1:0][AbsMvdW-1:0] abs_mvd_i,
    output logic                                          quad_any_o,
    output logic                                          stall_o,

    // tokens
    output logic     hdr_tok_valid_o,
    input  logic     hdr_tok_ready_i,
    output hdr_tok_t hdr_tok_o,
    output logic     res_tok_valid_o,
    input  logic     res_tok_ready_i,
    output res_tok_t res_tok_o,

    // store commit
    output logic     store_commit_o,
    output logic     store_commit_slot_o,
    output mb_desc_t store_commit_desc_o,

    // neighbors of the macroblock and its own edges
    input  nbr_edge_t              top_i,
    input  nbr_edge_t              left_i,
    input  logic                   top_avail_i,
    input  logic                   left_avail_i,
    output logic                   nbr_wr_o,
    output logic      [MbDimW-1:0] nbr_col_o,
    output nbr_edge_t              bottom_o,
    output nbr_edge_t              right_o,

    output logic idle_o
);

  typedef enum logic [2:0] {
    EV_NONE,
    EV_PS_START,
    EV_ENTRIES,
    EV_SLICE_START,
    EV_MB,
    EV_ABORT,
    EV_REJECT
  } event_e;

  logic                                               adv;
  logic                                               stall;

  // Record and context views are declared whole although only some of their
  // fields are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  ps_hdr_beat_t                                       ps;
  mb_hdr_beat_t                                       hdr;
  slice_ctx_t                                         ev_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  event_e                                             ev_q;
  logic                                               ev_ctx_q;
  logic                                               ev_ps_q;
  logic         [        2:0]                         ev_nent_q;
  logic                                               ev_end_q;
  logic                                               ev_abort_q;
  logic                                               ev_last_q;
  logic         [   TagW-1:0]                         ev_tag_q;
  logic         [InBeatW-1:0]                         ev_data_q;
  mb_desc_t                                           desc_q;
  logic                                               mb_skip_q;
  logic                                               mb_pcm_q;
  logic                                               mb_slot_q;
  logic         [ MbDimW-1:0]                         mb_col_q;
  // Tokens take the address from this reset copy, because an end token can
  // leave before the first macroblock header after reset.
  logic         [MbAddrW-1:0]                         mb_addr_q;
  logic         [       15:0][ 3:0]                   cover_q;
  logic         [        1:0][ 3:0]                   uses_q;
  logic         [        1:0][ 3:0]                   ref_gt0_q;
  logic                                               cpn_q;
  logic         [        1:0][15:0][1:0][AbsMvdW-1:0] abs_q;
  logic                                               quad_any_q;

  logic         [        2:0]                         hdr_step_q;
  logic         [        1:0]                         res_step_q;
  logic         [        2:0]                         hdr_total;
  logic         [        1:0]                         res_total;
  logic                                               hdr_fire;
  logic                                               res_fire;
  logic                                               hdr_done;
  logic                                               res_done;
  logic                                               ev_complete;
  logic                                               e_started_q;

  assign ps  = ps_hdr_beat_t'(data_i);
  assign hdr = mb_hdr_beat_t'(data_i);
  assign adv = !stall;

  // record events

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q       <= EV_NONE;
      ev_ctx_q   <= 1'b0;
      ev_ps_q    <= 1'b0;
      ev_nent_q  <= '0;
      ev_end_q   <= 1'b0;
      ev_abort_q <= 1'b0;
      ev_last_q  <= 1'b0;
      ev_tag_q   <= '0;
    end else if (adv) begin
      ev_q <= EV_NONE;
      if (beat_valid_i) begin
        unique case (cls_i)
          BEAT_PS_HDR: ev_q <= beat_err_i ? EV_NONE : EV_PS_START;
          BEAT_PS_ENTRY, BEAT_TAIL: ev_q <= EV_ENTRIES;
          BEAT_DESC0: ev_q <= beat_err_i ? EV_REJECT : EV_NONE;
          BEAT_DESC1: ev_q <= beat_err_i ? EV_REJECT : EV_SLICE_START;
          BEAT_MB_HDR, BEAT_MB_BODY: begin
            if (beat_err_i) begin
              ev_q <= EV_ABORT;
            end else if (mb_last_i) begin
              ev_q <= EV_MB;
            end
          end
          BEAT_BAD: ev_q <= in_slice_i ? EV_ABORT : EV_NONE;
          default: ev_q <= EV_NONE;
        endcase
        ev_ctx_q   <= ctx_i;
        ev_ps_q    <= (cls_i == BEAT_PS_HDR) || (cls_i == BEAT_PS_ENTRY);
        ev_nent_q  <= beat_err_i ? (entry_bad_i ? good_i : 3'd0) : nent_i;
        ev_end_q   <= !beat_err_i && ent_last_i && (cls_i == BEAT_PS_ENTRY);
        ev_abort_q <= beat_err_i;
        ev_last_q  <= last_i;
        ev_tag_q   <= tag_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && beat_valid_i) begin
      if (cls_i == BEAT_PS_HDR) begin
        ev_data_q <= InBeatW'({ps.stream_tag, 1'b0, ps.nal_ref_idc, ps.nal_unit_type});
      end else begin
        ev_data_q <= data_i;
      end
    end
  end

  // narrow macroblock state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mb_skip_q  <= 1'b0;
      mb_pcm_q   <= 1'b0;
      mb_slot_q  <= 1'b0;
      mb_col_q   <= '0;
      mb_addr_q  <= '0;
      cpn_q      <= 1'b0;
      quad_any_q <= 1'b0;
    end else if (adv && beat_valid_i && !beat_err_i) begin
      if (cls_i == BEAT_MB_HDR) begin
        mb_skip_q  <= dec_i.skip;
        mb_pcm_q   <= dec_i.pcm;
        mb_slot_q  <= slot_i;
        mb_col_q   <= col_i;
        mb_addr_q  <= mb_addr_i;
        cpn_q      <= dec_i.chroma_pred_nonzero;
        quad_any_q <= 1'b0;
      end else if (cls_i == BEAT_MB_BODY && pos_i.region == REGION_LUMA) begin
        quad_any_q <= (pos_i.sub == 2'd0) ? any_i : (quad_any_q || any_i);
      end
    end
  end

  // descriptor
  always_ff @(posedge clk_i) begin
    if (adv && beat_valid_i && !beat_err_i) begin
      if (cls_i == BEAT_MB_HDR) begin
        desc_q                  <= '0;
        desc_q.ctx              <= ctx_i;
        desc_q.mb_addr          <= mb_addr_i;
        desc_q.last_in_slice    <= last_i;
        desc_q.mb_class         <= dec_i.mb_class;
        desc_q.i_type           <= dec_i.i_type;
        desc_q.intra            <= dec_i.intra;
        desc_q.transform_8x8    <= dec_i.transform_8x8;
        desc_q.cbp              <= dec_i.cbp;
        desc_q.mb_qp_delta      <= dec_i.mb_qp_delta;
        desc_q.ref_idx          <= dec_i.ref_idx;
        desc_q.mvd_valid        <= dec_i.mvd_valid;
        desc_q.num_beats        <= dec_i.num_beats;
        desc_q.first_block_beat <= dec_i.first_block_beat;
        if (!dec_i.skip) begin
          desc_q.mb_type                   <= hdr.mb_type;
          desc_q.sub_mb_type               <= hdr.sub_mb_type;
          desc_q.prev_intra_pred_mode_flag <= hdr.prev_intra_pred_mode_flag;
          desc_q.rem_intra_pred_mode       <= hdr.rem_intra_pred_mode;
          desc_q.intra_chroma_pred_mode    <= hdr.intra_chroma_pred_mode;
        end
        cover_q   <= dec_i.mvd_cover;
        uses_q    <= dec_i.uses_b8;
        ref_gt0_q <= dec_i.ref_gt0_b8;
        abs_q     <= '0;
      end else if (cls_i == BEAT_MB_BODY) begin
        desc_q.last_in_slice <= last_i;
        unique case (pos_i.region)
          REGION_MOTION: begin
            for (int n = 0; n < 8; n++) begin
              desc_q.mvd[pos_i.list][8*pos_i.half+n] <= data_i[32*n+:32];
              abs_q[pos_i.list][8*pos_i.half+n]      <= abs_mvd_i[n];
            end
          end
          REGION_DC: desc_q.luma_dc_tc <= total_i;
          REGION_LUMA: begin
            if (pos_i.transform_8x8) begin
              // the four interleaved parts add up over the quadrant's four beats
              for (int i = 0; i < 4; i++) begin
                desc_q.luma_tc[4*pos_i.quadrant+i] <=
                    desc_q.luma_tc[4*pos_i.quadrant+i] + part_i[i];
              end
            end else begin
              desc_q.luma_tc[4*pos_i.quadrant+pos_i.sub] <= total_i;
            end
          end
          REGION_CHROMA_DC: desc_q.chroma_dc_tc[pos_i.comp] <= total_i;
          REGION_CHROMA_AC: desc_q.chroma_ac_tc[pos_i.comp][pos_i.chroma_blk] <= total_i;
          default: ;
        endcase
      end
    end
  end

  // tokens

  assign ev_ctx = slice_ctx_i[ev_ctx_q];

  always_comb begin
    hdr_total = 3'd0;
    res_total = 2'd0;
    unique case (ev_q)
      EV_PS_START: hdr_total = 3'd1;
      EV_SLICE_START: begin
        hdr_total = 3'd1;
        res_total = 2'd1;
      end
      EV_ENTRIES: begin
        hdr_total = ev_nent_q + 3'(ev_end_q || ev_abort_q);
        res_total = 2'(ev_abort_q && !ev_ps_q);
      end
      EV_MB: begin
        hdr_total = 3'd1 + 3'(ev_last_q);
        res_total = 2'd1 + 2'(ev_last_q);
      end
      EV_ABORT: begin
        hdr_total = 3'd1;
        res_total = 2'(!ev_ps_q);
      end
      EV_REJECT: hdr_total = 3'd1;
      default: ;
    endcase
  end

  assign hdr_tok_valid_o = (hdr_step_q < hdr_total);
  assign res_tok_valid_o = (res_step_q < res_total);
  assign hdr_fire        = hdr_tok_valid_o && hdr_tok_ready_i;
  assign res_fire        = res_tok_valid_o && res_tok_ready_i;
  assign hdr_done        = (hdr_step_q + 3'(hdr_fire)) >= hdr_total;
  assign res_done        = (res_step_q + 2'(res_fire)) >= res_total;
  assign ev_complete     = hdr_done && res_done;
  assign stall           = (ev_q != EV_NONE) && !ev_complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_step_q  <= '0;
      res_step_q  <= '0;
      e_started_q <= 1'b0;
    end else if (ev_q == EV_NONE || ev_complete) begin
      hdr_step_q  <= '0;
      res_step_q  <= '0;
      e_started_q <= 1'b0;
    end else begin
      hdr_step_q  <= hdr_step_q + 3'(hdr_fire);
      res_step_q  <= res_step_q + 2'(res_fire);
      e_started_q <= 1'b1;
    end
  end

  // header writer tokens
  always_comb begin
    hdr_tok_o         = '0;
    hdr_tok_o.ctx     = ev_ctx_q;
    hdr_tok_o.slot    = mb_slot_q;
    hdr_tok_o.mb_addr = mb_addr_q;
    hdr_tok_o.ps      = ev_ps_q;
    hdr_tok_o.kind    = HTOK_END;
    unique case (ev_q)
      EV_PS_START: begin
        hdr_tok_o.kind  = HTOK_PS_START;
        hdr_tok_o.entry = ev_data_q[EntryW-1:0];
      end
      EV_SLICE_START: hdr_tok_o.kind = HTOK_SLICE_START;
      EV_REJECT: begin
        hdr_tok_o.kind  = HTOK_REJECT;
        hdr_tok_o.entry = EntryW'({ev_tag_q, 8'd0});
      end
      EV_ENTRIES: begin
        if (hdr_step_q < ev_nent_q) begin
          hdr_tok_o.kind  = HTOK_ENTRY;
          hdr_tok_o.entry = ev_data_q[EntryW*hdr_step_q[1:0]+:EntryW];
        end else begin
          hdr_tok_o.abort = ev_abort_q;
        end
      end
      EV_MB: begin
        if (hdr_step_q == 3'd0) begin
          hdr_tok_o.kind = mb_skip_q ? HTOK_SKIP : HTOK_MB;
          hdr_tok_o.last = ev_last_q;
        end
      end
      default: hdr_tok_o.abort = 1'b1;
    endcase
  end

  // residual path tokens
  always_comb begin
    res_tok_o = '0;
    res_tok_o.ctx = ev_ctx_q;
    res_tok_o.slot = mb_slot_q;
    res_tok_o.mb_addr = mb_addr_q;
    res_tok_o.kind = RTOK_END;
    res_tok_o.skip_ctx = {
      top_avail_i && (top_i.mb_class != CLS_P_SKIP) && (top_i.mb_class != CLS_B_SKIP),
      left_avail_i && (left_i.mb_class != CLS_P_SKIP) && (left_i.mb_class != CLS_B_SKIP)
    };
    unique case (ev_q)
      EV_SLICE_START: res_tok_o.kind = RTOK_SLICE_START;
      EV_MB: begin
        if (res_step_q == 2'd0) begin
          res_tok_o.kind = mb_skip_q ? RTOK_SKIP : RTOK_MB;
          res_tok_o.last = ev_last_q;
        end
      end
      default: res_tok_o.abort = 1'b1;
    endcase
  end

  // commit in the first cycle of the event, before any token can be taken
  assign store_commit_o      = (ev_q == EV_MB) && !mb_skip_q && !e_started_q;
  assign store_commit_slot_o = mb_slot_q;

  always_comb begin
    store_commit_desc_o            = desc_q;
    store_commit_desc_o.left_avail = left_avail_i;
    store_commit_desc_o.top_avail  = top_avail_i;
    store_commit_desc_o.left       = left_avail_i ? left_i : '0;
    store_commit_desc_o.top        = top_avail_i ? top_i : '0;
  end

  akb_ingress_edges u_edges (
      .desc_i               (desc_q),
      .chroma_format_i      (ev_ctx.d0.chroma_format_idc),
      .pcm_i                (mb_pcm_q),
      .chroma_pred_nonzero_i(cpn_q),
      .mvd_cover_i          (cover_q),
      .uses_b8_i            (uses_q),
      .ref_gt0_b8_i         (ref_gt0_q),
      .abs_mvd_i            (abs_q),
      .bottom_o             (bottom_o),
      .right_o              (right_o)
  );


  assign nbr_wr_o   = (ev_q == EV_MB) && ev_complete;
  assign nbr_col_o  = mb_col_q;
  assign quad_any_o = quad_any_q;
  assign stall_o    = stall;
  assign idle_o     = (ev_q == EV_NONE);

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(a_hdr_tok_hold, hdr_tok_valid_o, hdr_tok_ready_i, hdr_tok_o, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_res_tok_hold, res_tok_valid_o, res_tok_ready_i, res_tok_o, clk_i, rst_ni)
  `AKB_ASSERT(a_commit_once, store_commit_o |=> !store_commit_o || !$past(stall), clk_i, rst_ni)
  `AKB_ASSERT(a_nbr_write_mb, nbr_wr_o |-> !stall, clk_i, rst_ni)
  `AKB_ASSERT(
      a_reject_per_descriptor,
      adv && beat_valid_i && beat_err_i && (cls_i == BEAT_DESC0 || cls_i == BEAT_DESC1) |=> ev_q == EV_REJECT,
      clk_i, rst_ni)
  `AKB_ASSERT(a_reject_header_only, ev_q == EV_REJECT |-> !res_tok_valid_o, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_tok_valid_known, {hdr_tok_valid_o, res_tok_valid_o, store_commit_o}, clk_i,
                    rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
