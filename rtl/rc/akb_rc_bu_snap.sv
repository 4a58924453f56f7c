// Snapshot side of the basic-unit decisions
//
// We take feedback snapshots ahead of the decisions and work out everything
// a decision needs that does not depend on the previous unit's QP: the
// remaining-macroblock log, the projection base, the guard rate and the
// guard QP from its own divider. Two result slots, tagged with stream and
// picture, hold the picture being split and the one the next slice belongs
// to. A decision takes the newest result of its picture, and a taken result
// is refreshed while later decisions of the picture remain, so decisions
// never wait for a snapshot round trip once their picture has a result.
module akb_rc_bu_snap
  import akb_rc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  cur_want_i,
    input logic                  cur_refresh_i,
    input rc_bu_pic_t            cur_i,
    input logic                  next_want_i,
    input rc_bu_pic_t            next_i,
    input logic                  next_first_i,
    input logic       [PosW-1:0] next_position_i,

    input logic     drop_i,
    input stream_t  drop_stream_i,
    input pic_seq_t drop_keep_i,

    input  logic        use_i,
    output logic        hit_o,
    output rc_bu_snap_t snap_o,

    output logic         snap_valid_o,
    input  logic         snap_ready_i,
    output rc_snap_req_t snap_req_o,
    input  logic         snap_rvalid_i,
    input  rc_snap_t     snap_i,

    output logic idle_o
);

  `include "akb_assert.svh"

  localparam int unsigned Slots = 2;
  localparam int unsigned GuardQuoW = 8;
  localparam int unsigned LastCalc = 3;

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_SNAP,
    JOB_CALC
  } job_state_e;

  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_used_q;
  stream_t slot_stream_q[Slots];
  pic_seq_t slot_seq_q[Slots];
  rc_bu_snap_t slot_data_q[Slots];
  logic [Slots-1:0] cur_match;
  logic [Slots-1:0] next_match;
  logic [Slots-1:0] job_match;
  logic [Slots-1:0] dropped;
  logic cur_hit;
  logic next_hit;
  logic cur_used;
  logic [$clog2(Slots)-1:0] cur_slot;
  logic [$clog2(Slots)-1:0] dest;

  // job
  job_state_e job_q;
  // The model rate is worked out as the job starts.
  /* verilator lint_off UNUSEDSIGNAL */
  rc_bu_pic_t pic_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cancel_q;
  logic [1:0] step_q;
  logic start_cur;
  logic start_next;
  logic job_start;
  logic job_done;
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
  logic job_write;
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

  assign cur_hit  = |cur_match;
  assign next_hit = |next_match;
  assign cur_slot = cur_match[1] ? 1'b1 : 1'b0;
  assign cur_used = slot_used_q[cur_slot];

  assign hit_o    = cur_hit;
  assign snap_o   = slot_data_q[cur_slot];

  // A result goes to its picture's slot, else to one that holds neither the
  // current picture nor the next one.
  always_comb begin
    if (|job_match) begin
      dest = job_match[1] ? 1'b1 : 1'b0;
    end else if (!slot_valid_q[0]) begin
      dest = 1'b0;
    end else if (!slot_valid_q[1]) begin
      dest = 1'b1;
    end else if (cur_match[0] || (next_want_i && next_match[0])) begin
      dest = 1'b1;
    end else begin
      dest = 1'b0;
    end
  end

  // job choice
  // A picture without a result comes first, then the next slice's picture,
  // then a refresh of a result that a decision has taken.
  assign start_cur = cur_want_i && (!cur_hit || (cur_used && cur_refresh_i));
  assign start_next = next_want_i && !next_hit;
  assign job_start = (job_q == JOB_IDLE) && (start_cur || start_next);
  assign job_pic = (cur_want_i && !cur_hit) || !start_next ? cur_i : next_i;
  assign job_planned = !((cur_want_i && !cur_hit) || !start_next) && next_first_i;

  assign rate_mode = (pic_q.mode == MODE_CBR) || (pic_q.mode == MODE_VBR);
  assign job_done = (job_q == JOB_CALC) && (step_q == 2'(LastCalc)) && (!rate_mode || !div_busy);

  // Work that no decision waits for gives way. A job is dropped when its
  // picture is no longer wanted, or when it only refreshes a result while
  // another wanted picture has none. A snapshot already taken by the
  // feedback unit still comes back and is thrown away, so the next job's
  // request need not wait for it.
  assign job_for_cur = (pic_q.stream == cur_i.stream) && (pic_q.pic_seq == cur_i.pic_seq);
  assign job_for_next = (pic_q.stream == next_i.stream) && (pic_q.pic_seq == next_i.pic_seq);
  assign job_wanted = (cur_want_i && job_for_cur) || (next_want_i && job_for_next);
  assign other_miss = (cur_want_i && !cur_hit && !job_for_cur) ||
      (next_want_i && !next_hit && !job_for_next);
  assign abort_point = (job_q == JOB_CALC) ||
      ((job_q == JOB_SNAP) && !snap_answer && (snap_wait_q || snap_take));
  assign job_abort = abort_point && (!job_wanted || (|job_match && other_miss));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q          <= JOB_IDLE;
      step_q         <= '0;
      snap_pending_q <= 1'b0;
      snap_wait_q    <= 1'b0;
      discard_q      <= '0;
      cancel_q       <= 1'b0;
    end else begin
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
          end else if (snap_answer) begin
            job_q  <= JOB_CALC;
            step_q <= '0;
          end
        end
        JOB_CALC: begin
          if (job_done || job_abort) begin
            job_q <= JOB_IDLE;
          end else if (step_q != 2'(LastCalc) && !div_wait) begin
            step_q <= step_q + 2'd1;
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
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      pic_q        <= job_pic;
      rate_model_q <= BuGuardW'(job_pic.log_predicted) - BuGuardW'(job_pic.log_pic_mbs);
      guard_bias_q <= (guard_alpha <<< 7) + guard_alpha - BuGuardW'(1);
    end
  end

  assign guard_alpha  = BuGuardW'($signed({1'b0, job_pic.alpha}));

  // snapshot handshake
  // The feedback unit answers one snapshot at a time, so a new request waits
  // for the answers of dropped jobs.
  assign snap_valid_o = snap_pending_q && (discard_q == '0);
  assign snap_take    = snap_valid_o && snap_ready_i;
  assign snap_req_o   = '{stream: pic_q.stream, pic_seq: pic_q.pic_seq};

  // The answer may come in the cycle the request is taken.
  assign snap_answer  = snap_rvalid_i && (discard_q == '0) && (snap_wait_q || snap_take);

  // A picture whose first slice has not yet issued has no record back, so
  // its first snapshot is the empty one at the plan's position.
  always_ff @(posedge clk_i) begin
    if (job_start && job_planned) begin
      snap_bits_q <= '0;
      snap_pos_q  <= next_position_i;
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

  always_comb begin
    result           = '0;
    result.position  = snap_pos_q;
    result.bits      = snap_bits_q;
    result.base      = base_q;
    result.lg0       = lg0_q;
    result.room_open = room_open_q;
    result.guard_qp  = BuQpW'(pic_q.qp_base) + $signed({2'b00, div_quot}) - BuQpW'(128);
  end

  // slots
  assign job_drop = drop_i && (job_q != JOB_IDLE) && (pic_q.stream == drop_stream_i) &&
      (pic_q.pic_seq != drop_keep_i);
  assign job_write = job_done && !cancel_q && !job_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_used_q  <= '0;
    end else begin
      if (use_i && cur_hit) begin
        slot_used_q[cur_slot] <= 1'b1;
      end
      slot_valid_q <= slot_valid_q & ~dropped;
      if (job_write) begin
        slot_valid_q[dest] <= 1'b1;
        slot_used_q[dest]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_write) begin
      slot_stream_q[dest] <= pic_q.stream;
      slot_seq_q[dest]    <= pic_q.pic_seq;
      slot_data_q[dest]   <= result;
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
  `AKB_ASSERT(a_guard_quotient_ready, job_done && rate_mode |-> !div_busy, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

`ifndef AKB_NO_SVA
  /* verilator lint_off SYNCASYNCNET */
  `AKB_COVER(c_bu_snap_next, job_start && !(cur_want_i && !cur_hit) && start_next, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_refresh, job_start && cur_hit && !start_next, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_reuse, use_i && cur_hit && cur_used, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_abort, job_abort, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_discard, snap_rvalid_i && (discard_q != '0), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
