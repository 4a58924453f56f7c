// Snapshot side of the basic-unit decisions
//
// We take feedback snapshots ahead of the decisions and work out everything
// a decision needs that does not depend on the previous unit's QP: the
// remaining-macroblock log, the projection base, the guard rate and the
// guard QP from its own divider. The result is then searched over the clip
// range for the QPs at which the decision changes, so that a decision from a
// full result is a few compares. Two slots, tagged with stream and picture,
// hold the picture being split and the one the next slice belongs to, and a
// result serves the four-step decision before its search ends.
module akb_rc_bu_snap
  import akb_rc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  cur_want_i,
    input logic                  cur_refresh_i,
    input rc_bu_pic_t            cur_i,
    input logic                  cur_first_i,
    input logic       [PosW-1:0] cur_position_i,
    input logic                  next_want_i,
    input logic                  next_known_i,
    input rc_bu_pic_t            next_i,
    input logic                  next_first_i,
    input logic       [PosW-1:0] next_position_i,

    input logic     drop_i,
    input stream_t  drop_stream_i,
    input pic_seq_t drop_keep_i,

    input  logic                    use_cur_i,
    input  logic                    use_next_i,
    output logic                    cur_hit_o,
    output logic                    cur_full_o,
    output logic                    cur_guard_o,
    output logic                    guard_now_o,
    output logic signed [BuQpW-1:0] guard_now_qp_o,
    output logic                    next_full_o,
    output rc_bu_snap_t             cur_snap_o,
    output rc_bu_snap_t             next_snap_o,
    output logic                    cur_write_o,
    output logic                    cur_write_full_o,
    output rc_bu_snap_t             result_o,

    output logic         snap_valid_o,
    input  logic         snap_ready_i,
    output rc_snap_req_t snap_req_o,
    input  logic         snap_rvalid_i,
    input  rc_snap_t     snap_i,

    output logic idle_o
);

  `include "akb_assert.svh"

  localparam int unsigned Slots = BuSlots;
  localparam int unsigned GuardQuoW = 8;
  localparam int unsigned LastCalc = 3;
  localparam int unsigned InvW = 41;
  localparam int unsigned ThrW = InvW + 2;
  localparam int unsigned BoundW = 33;
  localparam int unsigned Searches = 3;
  localparam int unsigned CountW = 7;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_SNAP,
    JOB_HOLD,
    JOB_CALC,
    JOB_SEARCH
  } job_state_e;

  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_used_q;
  logic [Slots-1:0] slot_full_q;
  logic [Slots-1:0] slot_guard_q;
  stream_t slot_stream_q[Slots];
  pic_seq_t slot_seq_q[Slots];
  rc_bu_snap_t slot_data_q[Slots];
  logic [Slots-1:0] cur_match;
  logic [Slots-1:0] next_match;
  logic [Slots-1:0] job_match;
  logic [Slots-1:0] dropped;
  logic cur_hit;
  logic cur_full;
  logic next_hit;
  logic next_full;
  logic cur_used;
  logic cur_slot;
  logic next_slot;
  logic recent_q;
  logic dest;

  // job
  job_state_e job_q;
  rc_bu_pic_t pic_q;
  logic pic_known_q;
  logic cancel_q;
  logic [1:0] step_q;
  logic cur_need;
  logic next_need;
  logic start_cur;
  logic start_next;
  logic pick_next;
  logic job_start;
  logic calc_early;
  logic calc_done;
  logic partial_q;
  logic guard_pending_q;
  logic search_done;
  logic job_for_cur;
  logic job_for_next;
  logic job_wanted;
  logic other_miss;
  logic abort_point;
  logic job_abort;
  logic div_wait;
  logic [1:0] discard_q;
  logic job_planned;
  logic job_drop;
  logic write_partial;
  logic write_full;
  logic write_guard;
  logic forsake;
  logic rate_mode;
  rc_bu_pic_t job_pic;

  // snapshot handshake
  logic snap_pending_q;
  logic snap_wait_q;
  logic snap_answer;
  logic snap_take;
  logic [BitsW-1:0] snap_bits_q;
  logic [PosW-1:0] snap_pos_q;
  mb_count_t snap_mbs_q;

  // precompute
  logic signed [MbW:0] rem_signed;
  mb_count_t rem_q;
  logic signed [CpbW:0] room_q;
  logic row_back_q;
  logic [13:0] log_rem;
  logic [13:0] log_rem_q;
  logic [13:0] log_room;
  logic [13:0] log_room_q;
  logic [13:0] log_bits;
  logic [13:0] log_bits_q;
  logic [13:0] log_mbs;
  logic [13:0] log_mbs_q;
  logic room_open_q;
  logic signed [BuGuardW-1:0] rate_model_q;
  logic signed [BuGuardW-1:0] rate_seen;
  logic signed [BuGuardW-1:0] rate_q;
  logic signed [BuGuardW-1:0] guard_bias_q;
  logic signed [BuGuardW-1:0] guard_alpha;
  logic signed [BuLogW-1:0] base_q;
  logic signed [BuGuardW-1:0] lg0_q;
  logic div_start;
  logic signed [BuGuardW-1:0] div_num;
  logic [GuardQuoW-1:0] div_quot;
  logic div_busy;
  rc_bu_snap_t result;

  // threshold search
  logic signed [BuLogW:0] tol_hi;
  logic signed [BuLogW:0] tol_lo;
  logic [6:0] step_hi_q;
  logic [6:0] step_lo_q;
  logic [5:0] whole_hi_q;
  logic [5:0] whole_lo_q;
  logic [1:0] edge_hi_q;
  logic [1:0] edge_lo_q;
  logic [InvW-1:0] least_hi_q;
  logic [InvW-1:0] least_lo_q;
  logic [BoundW-1:0] bound_q[Searches];
  logic [BoundW-1:0] p3_bound_q;
  logic [CountW-1:0] range;
  logic [CountW-1:0] range_q;
  logic issuing_q;
  logic [1:0] sel_q;
  logic [2:0] bit_q;
  logic [CountW-1:0] found_q[Searches];
  logic issue;
  logic taken;
  logic [CountW-1:0] bit_mask;
  logic [CountW-1:0] cand_kept;
  logic [CountW-1:0] cand_taken;
  logic [CountW-1:0] issue_cand;
  logic signed [BuDeltaW-1:0] delta_kept;
  logic signed [BuDeltaW-1:0] delta_taken;
  logic p1_valid_q;
  logic p2_valid_q;
  logic p3_valid_q;
  logic [1:0] p1_sel_q;
  logic [1:0] p2_sel_q;
  logic [1:0] p3_sel_q;
  logic [CountW-1:0] p1_cand_q;
  logic [CountW-1:0] p2_cand_q;
  logic [CountW-1:0] p3_cand_q;
  logic p1_in_q;
  logic p2_in_q;
  logic p3_in_q;
  logic signed [BuDeltaW-1:0] p1_delta_q;
  logic signed [BuLogW-1:0] p2_slope_q;
  logic [31:0] p3_exp_q;
  logic [31:0] p3_gexp_q;
  logic [31:0] probe_exp;
  logic [31:0] probe_gexp;
  logic probe_true;

  // slot lookup
  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      cur_match[i] = slot_valid_q[i] && (slot_stream_q[i] == cur_i.stream) &&
          (slot_seq_q[i] == cur_i.pic_seq);
      next_match[i] = slot_valid_q[i] && (slot_stream_q[i] == next_i.stream) &&
          (slot_seq_q[i] == next_i.pic_seq);
      job_match[i] = slot_valid_q[i] && (slot_stream_q[i] == pic_q.stream) &&
          (slot_seq_q[i] == pic_q.pic_seq);
      dropped[i] = drop_i && (slot_stream_q[i] == drop_stream_i) && (slot_seq_q[i] != drop_keep_i);
    end
  end

  assign cur_hit = |cur_match;
  assign cur_full = |(cur_match & slot_full_q);
  assign next_hit = |next_match;
  assign next_full = |(next_match & slot_full_q);
  assign cur_slot = cur_match[1];
  assign next_slot = next_match[1];
  assign cur_used = slot_used_q[cur_slot];

  assign cur_hit_o = cur_hit;
  assign cur_full_o = cur_full;
  assign cur_guard_o = |(cur_match & slot_guard_q);
  assign next_full_o = next_full;
  assign cur_snap_o = slot_data_q[cur_slot];
  assign next_snap_o = slot_data_q[next_slot];

  // A result goes to its picture's slot, else to one that holds neither the
  // current picture nor the next one, and of two such, to the one less
  // recently written or taken. The other then is most often a picture whose
  // later slice is still to come.
  always_comb begin
    if (|job_match) begin
      dest = job_match[1];
    end else if (!slot_valid_q[0]) begin
      dest = 1'b0;
    end else if (!slot_valid_q[1]) begin
      dest = 1'b1;
    end else if (cur_match[0] || (next_want_i && next_match[0])) begin
      dest = 1'b1;
    end else if (cur_match[1] || (next_want_i && next_match[1])) begin
      dest = 1'b0;
    end else begin
      dest = !recent_q;
    end
  end

  // job choice
  // A picture being split without any result comes first, then a next
  // slice's picture without a full one, then a picture being split whose
  // result is only partial or was taken while more decisions are to come.
  assign cur_need = cur_want_i && !cur_hit;
  assign next_need = next_want_i && !next_full;
  assign start_cur = cur_need || (cur_want_i && cur_refresh_i && (!cur_full || cur_used));
  assign start_next = next_need;
  assign pick_next = !cur_need && start_next;
  assign job_start = (job_q == JOB_IDLE) && (start_cur || start_next);
  assign job_pic = pick_next ? next_i : cur_i;
  assign job_planned = pick_next ? next_first_i : (cur_need && cur_first_i);

  assign rate_mode = (pic_q.mode == MODE_CBR) || (pic_q.mode == MODE_VBR);
  assign calc_early = (job_q == JOB_CALC) && (step_q == 2'(LastCalc)) && rate_mode;
  assign calc_done = (job_q == JOB_CALC) && (step_q == 2'(LastCalc)) && !rate_mode;
  assign search_done = (job_q == JOB_SEARCH) && !issuing_q && !p1_valid_q && !p2_valid_q &&
      !p3_valid_q && !guard_pending_q;

  // Work that no decision waits for gives way. A job is dropped when its
  // picture is no longer wanted, or when its picture has a result while
  // another wanted picture lacks the one it needs. A snapshot already taken
  // by the feedback unit still comes back and is thrown away.
  assign job_for_cur = (pic_q.stream == cur_i.stream) && (pic_q.pic_seq == cur_i.pic_seq);
  assign job_for_next = (pic_q.stream == next_i.stream) && (pic_q.pic_seq == next_i.pic_seq);
  assign job_wanted = (cur_want_i && job_for_cur) || (next_want_i && job_for_next);
  assign other_miss = (cur_need && !job_for_cur) || (next_need && !job_for_next);
  assign abort_point = (job_q == JOB_HOLD) || (job_q == JOB_CALC) ||
      ((job_q == JOB_SEARCH) && (!guard_pending_q || !(cur_want_i && job_for_cur))) ||
      ((job_q == JOB_SNAP) && !snap_answer && (snap_wait_q || snap_take));
  assign job_abort = abort_point && (!job_wanted || (|job_match && other_miss));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q           <= JOB_IDLE;
      step_q          <= '0;
      issuing_q       <= 1'b0;
      sel_q           <= '0;
      bit_q           <= '0;
      guard_pending_q <= 1'b0;
      snap_pending_q  <= 1'b0;
      snap_wait_q     <= 1'b0;
      discard_q       <= '0;
      cancel_q        <= 1'b0;
      pic_known_q     <= 1'b0;
      partial_q       <= 1'b0;
    end else begin
      // Once the partial result is out, the job runs on until the guard QP
      // is in its slot while a decision of its picture may wait for it. A
      // job dropped before that takes its partial result with it.
      if (job_start) begin
        partial_q <= 1'b0;
      end else if (calc_early) begin
        partial_q <= write_partial;
      end
      if (calc_early && !job_abort) begin
        guard_pending_q <= 1'b1;
      end else if ((job_q != JOB_SEARCH) || !div_busy) begin
        guard_pending_q <= 1'b0;
      end

      // search rounds, from bit 6 only when the clip range has 64 QPs
      if (calc_early) begin
        issuing_q <= 1'b1;
        sel_q     <= '0;
        bit_q     <= (range == CountW'(64)) ? 3'd6 : 3'd5;
      end else if (issue) begin
        sel_q <= (sel_q == 2'(Searches - 1)) ? 2'd0 : sel_q + 2'd1;
        if (sel_q == 2'(Searches - 1)) begin
          bit_q <= bit_q - 3'd1;
          if (bit_q == 3'd0) begin
            issuing_q <= 1'b0;
          end
        end
      end

      unique case (job_q)
        JOB_IDLE: begin
          if (job_start && job_planned) begin
            job_q  <= JOB_CALC;
            step_q <= '0;
          end else if (job_start) begin
            job_q          <= JOB_SNAP;
            snap_pending_q <= 1'b1;
          end
        end
        JOB_SNAP: begin
          if (job_abort) begin
            job_q <= JOB_IDLE;
          end else if (snap_answer && pic_known_q) begin
            job_q  <= JOB_CALC;
            step_q <= '0;
          end else if (snap_answer) begin
            job_q <= JOB_HOLD;
          end
        end
        JOB_HOLD: begin
          if (job_abort) begin
            job_q <= JOB_IDLE;
          end else if (pic_known_q) begin
            job_q  <= JOB_CALC;
            step_q <= '0;
          end
        end
        JOB_CALC: begin
          if (job_abort || calc_done) begin
            job_q <= JOB_IDLE;
          end else if (calc_early) begin
            job_q <= JOB_SEARCH;
          end else if (!div_wait) begin
            step_q <= step_q + 2'd1;
          end
        end
        JOB_SEARCH: begin
          if (job_abort || search_done) begin
            job_q <= JOB_IDLE;
          end
        end
        default: job_q <= JOB_IDLE;
      endcase

      if (snap_take) begin
        snap_pending_q <= 1'b0;
        snap_wait_q    <= 1'b1;
      end
      if (snap_answer || (job_abort && job_q == JOB_SNAP)) begin
        snap_wait_q <= 1'b0;
      end

      // answers of dropped jobs, in the order their requests were taken
      discard_q <= discard_q + 2'((job_abort && job_q == JOB_SNAP) ? 1 : 0) -
          2'((snap_rvalid_i && discard_q != '0) ? 1 : 0);

      // a first slice of the job's stream makes its picture old
      if (job_start) begin
        cancel_q <= drop_i && (job_pic.stream == drop_stream_i) && (job_pic.pic_seq != drop_keep_i);
      end else if (job_drop) begin
        cancel_q <= 1'b1;
      end

      // A later slice's picture is known by stream and picture as soon as
      // it reaches the head, and its constants once its progress is read.
      if (job_start) begin
        pic_known_q <= !pick_next || next_known_i;
      end else if ((job_q != JOB_IDLE) && next_want_i && next_known_i && job_for_next) begin
        pic_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start || ((job_q != JOB_IDLE) && !pic_known_q && next_want_i && next_known_i && job_for_next)) begin
      pic_q <= job_start ? job_pic : next_i;
    end
  end

  // model rate and divider bias of the job's picture
  assign guard_alpha = BuGuardW'($signed({1'b0, pic_q.alpha}));

  always_ff @(posedge clk_i) begin
    rate_model_q <= BuGuardW'(pic_q.log_predicted) - BuGuardW'(pic_q.log_pic_mbs);
    guard_bias_q <= (guard_alpha <<< 7) + guard_alpha - BuGuardW'(1);
  end

  // snapshot handshake
  // The feedback unit answers one snapshot at a time, so a new request waits
  // for the answers of dropped jobs.
  assign snap_valid_o = snap_pending_q && (discard_q == '0);
  assign snap_take = snap_valid_o && snap_ready_i;
  assign snap_req_o = '{stream: pic_q.stream, pic_seq: pic_q.pic_seq};

  // The answer may come in the cycle the request is taken.
  assign snap_answer = snap_rvalid_i && (discard_q == '0) && (snap_wait_q || snap_take);

  // A picture had no record back at its plan's position, so a picture still
  // in its first slice takes the empty snapshot there as its first result,
  // without a request.
  always_ff @(posedge clk_i) begin
    if (job_start && job_planned) begin
      snap_bits_q <= '0;
      snap_pos_q  <= pick_next ? next_position_i : cur_position_i;
      snap_mbs_q  <= '0;
    end else if (snap_answer) begin
      snap_bits_q <= snap_i.bits;
      snap_pos_q  <= snap_i.position;
      snap_mbs_q  <= snap_i.mbs;
    end
  end

  // precompute
  // Every macroblock whose record has not come back is still to be paid for.
  assign rem_signed = $signed({1'b0, pic_q.pic_mbs}) - $signed({1'b0, snap_mbs_q});

  akb_rc_log2 #(
      .IN_W(MbW)
  ) u_log_rem (
      .x_i  (rem_q),
      .log_o(log_rem)
  );

  akb_rc_log2 #(
      .IN_W(CpbW)
  ) u_log_room (
      .x_i  (CpbW'(room_q)),
      .log_o(log_room)
  );

  akb_rc_log2 #(
      .IN_W(BitsW)
  ) u_log_bits (
      .x_i  (snap_bits_q),
      .log_o(log_bits)
  );

  akb_rc_log2 #(
      .IN_W(MbW)
  ) u_log_mbs (
      .x_i  (snap_mbs_q),
      .log_o(log_mbs)
  );

  // The guard takes the model's rate per macroblock, raised to the rate the
  // returned records show once a row of them is back.
  assign rate_seen = $signed(BuGuardW'(log_bits_q)) - $signed(BuGuardW'(log_mbs_q));

  always_ff @(posedge clk_i) begin
    rem_q      <= (rem_signed < 1) ? MbW'(1) : MbW'(rem_signed);
    room_q     <= (CpbW + 1)'(pic_q.upper_mb) - (CpbW + 1)'($signed({1'b0, snap_bits_q}));
    row_back_q <= snap_mbs_q >= MbW'(pic_q.width);
    log_bits_q <= log_bits;
    log_mbs_q  <= log_mbs;

    if (job_q == JOB_CALC && step_q == 2'd1) begin
      log_rem_q   <= log_rem;
      log_room_q  <= log_room;
      room_open_q <= room_q > 0;
      rate_q      <= (row_back_q && rate_seen > rate_model_q) ? rate_seen : rate_model_q;
    end

    if (job_q == JOB_CALC && step_q == 2'd2) begin
      base_q <= BuLogW'(pic_q.log_target_mb) + BuLogW'(log_rem_q) - BuLogW'(pic_q.log_pic_mbs);
      lg0_q  <= rate_q + $signed(BuGuardW'(log_rem_q));
    end
  end

  // guard QP
  // The divider gives DIVC(6 * y, alpha) + 128 as the floor of
  // (6 * y + 129 * alpha - 1) / alpha, so the clamp of DIVC becomes the
  // divider's own floor at zero and saturation at 255.
  // A dropped job may leave the divider busy, so a new one waits for it.
  assign div_wait  = (step_q == 2'd2) && rate_mode && div_busy;
  assign div_start = (job_q == JOB_CALC) && (step_q == 2'd2) && rate_mode && !div_busy;

  always_comb begin
    logic signed [BuGuardW-1:0] y;
    y = rate_q + $signed(BuGuardW'(log_rem_q)) - $signed(BuGuardW'(log_room_q));
    div_num = (y <<< 2) + (y <<< 1) + guard_bias_q;
  end

  akb_rc_div #(
      .DIV_NUM_W(BuGuardW),
      .DIV_DEN_W(10),
      .DIV_QUO_W(GuardQuoW)
  ) u_guard_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start),
      .long_i (1'b1),
      .num_i  (div_num),
      .den_i  (pic_q.alpha),
      .quot_o (div_quot),
      .busy_o (div_busy)
  );

  // tolerance bounds as projections
  // The tolerance steps compare LOG2(proj) with LOG2(Tbu) + tol and
  // LOG2(Tbu) - tol. LOG2 is monotonic, so each compare is the same as one
  // of proj with the least value whose LOG2 reaches the bound, and that
  // value less the snapshot's bits bounds EXP2 alone.
  assign tol_hi = (BuLogW + 1)'(pic_q.log_target_mb) + (BuLogW + 1)'($signed(
      {1'b0, pic_q.bu_tol}
  )) + (BuLogW + 1)'(1);
  assign tol_lo = (BuLogW + 1)'(pic_q.log_target_mb) - (BuLogW + 1)'($signed({1'b0, pic_q.bu_tol}));

  // Within one integer part, the fraction step is the first table entry
  // that reaches the bound's fraction (64 for none).
  function automatic logic [6:0] fraction_step(logic [7:0] fraction);
    logic [6:0] step;
    step = 7'd64;
    for (int j = 63; j >= 0; j--) begin
      if (Log2Table[j] >= fraction) begin
        step = 7'(j);
      end
    end
    return step;
  endfunction

  // 0 for a bound at or below zero, 1 for one no 40-bit value reaches
  function automatic logic [1:0] bound_edge(logic signed [BuLogW:0] bound);
    if (bound <= 0) begin
      return 2'd0;
    end else if (bound[BuLogW:8] >= (BuLogW - 7)'(40)) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  function automatic logic [InvW-1:0] least_value(logic [1:0] edge_kind, logic [6:0] step,
                                                  logic [5:0] whole);
    logic [47:0] scaled;
    scaled = ((48'd64 + 48'(step)) << whole) + 48'd63;
    if (edge_kind == 2'd0) begin
      return '0;
    end else if (edge_kind == 2'd1) begin
      return InvW'(1) << 40;
    end
    return InvW'(scaled >> 6);
  endfunction

  always_ff @(posedge clk_i) begin
    step_hi_q  <= fraction_step(tol_hi[7:0]);
    step_lo_q  <= fraction_step(tol_lo[7:0]);
    whole_hi_q <= tol_hi[13:8];
    whole_lo_q <= tol_lo[13:8];
    edge_hi_q  <= bound_edge(tol_hi);
    edge_lo_q  <= bound_edge(tol_lo);
    least_hi_q <= least_value(edge_hi_q, step_hi_q, whole_hi_q);
    least_lo_q <= least_value(edge_lo_q, step_lo_q, whole_lo_q);
  end

  // threshold search
  // Three bitwise searches count the QPs of the clip range, from its low
  // end, at which the tolerance steps up, does not step down and the guard
  // acts. Each count holds while the QP rises, because the projections only
  // fall with it. A probe takes three registered stages, so the searches
  // share one pipeline and each round takes three cycles.
  assign range = CountW'(pic_q.qp_hi - pic_q.qp_lo) + CountW'(1);

  // Each compare is brought to a 32-bit EXP2 reaching a 33-bit bound, zero
  // for one that always holds and 2^32 for one that never does.
  function automatic logic [BoundW-1:0] bound_of(logic signed [ThrW-1:0] least);
    if (least <= 0) begin
      return '0;
    end else if (least >= (ThrW'(1) <<< 32)) begin
      return BoundW'(1) << 32;
    end
    return BoundW'(least);
  endfunction

  always_ff @(posedge clk_i) begin
    if (calc_early) begin
      bound_q[0] <= bound_of($signed({2'b00, least_hi_q}) - $signed(ThrW'({1'b0, snap_bits_q})));
      bound_q[1] <= bound_of($signed({2'b00, least_lo_q}) - $signed(ThrW'({1'b0, snap_bits_q})));
      bound_q[2] <= bound_of(ThrW'(room_q) + ThrW'(1));
      range_q    <= range;
    end
  end

  // one of the three searches' values, by a two-bit select that never reads
  // past them
  function automatic logic [BoundW-1:0] pick_search(logic [BoundW-1:0] first,
                                                    logic [BoundW-1:0] second,
                                                    logic [BoundW-1:0] third, logic [1:0] sel);
    unique case (sel)
      2'd0: return first;
      2'd1: return second;
      default: return third;
    endcase
  endfunction

  // A search's next probe is issued in the cycle its last one is judged, so
  // both candidates are formed and the judgement picks one.
  assign issue = (job_q == JOB_SEARCH) && issuing_q;
  assign taken = p3_valid_q && p3_in_q && probe_true;
  assign bit_mask = CountW'(1) << bit_q;
  assign cand_kept = CountW'(pick_search(
      BoundW'(found_q[0]), BoundW'(found_q[1]), BoundW'(found_q[2]), sel_q
  )) | bit_mask;
  assign cand_taken = p3_cand_q | bit_mask;
  assign issue_cand = taken ? cand_taken : cand_kept;
  assign delta_kept = bu_delta(pic_q.qp_lo + QpW'(cand_kept - CountW'(1)), pic_q.qp_base);
  assign delta_taken = bu_delta(pic_q.qp_lo + QpW'(cand_taken - CountW'(1)), pic_q.qp_base);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= issue && !job_abort;
      p2_valid_q <= p1_valid_q && (job_q == JOB_SEARCH) && !job_abort;
      p3_valid_q <= p2_valid_q && (job_q == JOB_SEARCH) && !job_abort;
    end
  end

  akb_rc_exp2 u_probe_exp (
      .y_i    (LogW'(base_q - p2_slope_q)),
      .value_o(probe_exp)
  );

  akb_rc_exp2 u_probe_gexp (
      .y_i    (bu_guard_log(lg0_q, p2_slope_q)),
      .value_o(probe_gexp)
  );

  always_ff @(posedge clk_i) begin
    p1_sel_q   <= sel_q;
    p1_cand_q  <= issue_cand;
    p1_in_q    <= issue_cand <= range_q;
    p1_delta_q <= taken ? delta_taken : delta_kept;

    p2_sel_q   <= p1_sel_q;
    p2_cand_q  <= p1_cand_q;
    p2_in_q    <= p1_in_q;
    p2_slope_q <= bu_slope(p1_delta_q, pic_q.alpha);

    p3_sel_q   <= p2_sel_q;
    p3_cand_q  <= p2_cand_q;
    p3_in_q    <= p2_in_q;
    p3_exp_q   <= probe_exp;
    p3_gexp_q  <= probe_gexp;
    p3_bound_q <= BoundW'(pick_search(bound_q[0], bound_q[1], bound_q[2], p2_sel_q));
  end

  assign probe_true = {1'b0, (p3_sel_q == 2'd2) ? p3_gexp_q : p3_exp_q} >= p3_bound_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Searches; i++) begin
      if (calc_early) begin
        found_q[i] <= '0;
      end else if ((job_q == JOB_SEARCH) && p3_valid_q && p3_in_q && (p3_sel_q == 2'(i)) &&
                   probe_true) begin
        found_q[i] <= p3_cand_q;
      end
    end
  end

  always_comb begin
    result             = '0;
    result.position    = snap_pos_q;
    result.bits        = snap_bits_q;
    result.base        = base_q;
    result.lg0         = lg0_q;
    result.room_open   = room_open_q;
    result.guard_qp    = BuQpW'(pic_q.qp_base) + $signed({2'b00, div_quot}) - BuQpW'(128);
    result.up_below    = pic_q.qp_lo + QpW'(found_q[0]);
    result.down_from   = pic_q.qp_lo + QpW'(found_q[1]);
    result.guard_below = pic_q.qp_lo + QpW'(found_q[2]);
  end

  // slots
  // A partial result does not replace a full one of its picture, so
  // decisions keep the short path while a refresh is searched.
  assign job_drop = drop_i && (job_q != JOB_IDLE) && (pic_q.stream == drop_stream_i) &&
      (pic_q.pic_seq != drop_keep_i);
  assign write_partial = calc_early && rate_mode && !job_abort && !cancel_q && !job_drop &&
      !(|(job_match & slot_full_q));
  // A result of the picture being split, and its guard QP, also go straight
  // to a decision that waits for them.
  assign cur_write_o = (write_partial || write_full) && job_for_cur;
  assign cur_write_full_o = write_full;
  assign result_o = result;

  assign guard_now_o = write_guard && job_for_cur;
  assign guard_now_qp_o = result.guard_qp;

  assign forsake = job_abort && (job_q == JOB_SEARCH) && guard_pending_q && partial_q;
  assign write_guard = (job_q == JOB_SEARCH) && guard_pending_q && !div_busy && partial_q &&
      !cancel_q && !job_drop;
  assign write_full = (calc_done || search_done) && !job_abort && !cancel_q && !job_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_used_q  <= '0;
      slot_full_q  <= '0;
      slot_guard_q <= '0;
      recent_q     <= 1'b0;
    end else begin
      if (write_partial || write_full) begin
        recent_q <= dest;
      end else if (use_cur_i && cur_hit) begin
        recent_q <= cur_slot;
      end else if (use_next_i && next_hit) begin
        recent_q <= next_slot;
      end

      if (use_cur_i && cur_hit) begin
        slot_used_q[cur_slot] <= 1'b1;
      end
      if (use_next_i && next_hit) begin
        slot_used_q[next_slot] <= 1'b1;
      end
      slot_valid_q <= slot_valid_q & ~dropped & ~(forsake ? job_match : '0);
      if (write_partial || write_full) begin
        slot_valid_q[dest] <= 1'b1;
        slot_used_q[dest]  <= use_cur_i && job_for_cur;
        slot_full_q[dest]  <= write_full;
        slot_guard_q[dest] <= write_full;
      end
      if (write_guard) begin
        slot_guard_q[dest] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_partial || write_full) begin
      slot_stream_q[dest] <= pic_q.stream;
      slot_seq_q[dest]    <= pic_q.pic_seq;
      slot_data_q[dest]   <= result;
    end
    if (write_guard) begin
      slot_data_q[dest].guard_qp <= result.guard_qp;
    end
  end

  assign idle_o = (job_q == JOB_IDLE);

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(a_snap, snap_valid_o, snap_ready_i, snap_req_o, clk_i, rst_ni)
  `AKB_ASSERT(a_answer_expected, snap_rvalid_i |-> snap_answer || (discard_q != '0), clk_i, rst_ni)
  `AKB_ASSERT(a_discard_bound, discard_q != 2'd3, clk_i, rst_ni)
  `AKB_ASSERT(a_answer_awaited, snap_answer |-> (job_q == JOB_SNAP), clk_i, rst_ni)
  `AKB_ASSERT(a_one_slot_per_picture, !(cur_match[0] && cur_match[1]), clk_i, rst_ni)
  `AKB_ASSERT(a_guard_quotient_ready, search_done |-> !div_busy, clk_i, rst_ni)
  `AKB_ASSERT(a_guard_after_partial, calc_early |-> div_busy, clk_i, rst_ni)
  `AKB_ASSERT(a_probe_order, issue && taken |-> p3_sel_q == sel_q, clk_i, rst_ni)
  `AKB_ASSERT(a_guard_slot, write_guard |-> |job_match, clk_i, rst_ni)
  `AKB_ASSERT(a_known_before_calc, (job_q == JOB_CALC) |-> pic_known_q, clk_i, rst_ni)
  `AKB_ASSERT(a_search_range, (job_q == JOB_SEARCH) |-> (pic_q.qp_hi >= pic_q.qp_lo), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

`ifndef AKB_NO_SVA
  /* verilator lint_off SYNCASYNCNET */
  `AKB_COVER(c_bu_snap_next, job_start && pick_next, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_refresh, job_start && !pick_next && cur_hit, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_reuse, use_cur_i && cur_hit && cur_used, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_abort, job_abort, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_discard, snap_rvalid_i && (discard_q != '0), clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_search_abort, (job_q == JOB_SEARCH) && job_abort, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_keep_full, calc_early && |(job_match & slot_full_q), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
