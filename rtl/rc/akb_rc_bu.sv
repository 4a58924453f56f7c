// Basic-unit control
//
// Dispatched slices are split into basic units one at a time, and the next
// slice is taken in the cycle the last unit of the one before leaves. A first
// slice takes its picture's plan, and a later slice takes the picture's
// progress from a per-stream table, read while the slice waits at the head
// of the slice queue, or straight from the flops when it follows a slice of
// the same stream. The snapshot side works out ahead what each decision needs
// of the feedback. From a full result a unit is decided in the cycle the
// unit before it leaves, so units of any size follow each other without a
// bubble, and without one a decision takes four steps in CBR and VBR.
module akb_rc_bu
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      slice_valid_i,
    output logic      slice_ready_o,
    input  rc_slice_t slice_i,

    output logic    resp_valid_o,
    input  logic    resp_ready_i,
    output rc_sqp_t resp_o,

    output logic         snap_valid_o,
    input  logic         snap_ready_i,
    output rc_snap_req_t snap_req_o,
    input  logic         snap_rvalid_i,
    input  rc_snap_t     snap_i,

    output logic   bu_valid_o,
    input  logic   bu_ready_i,
    output rc_bu_t bu_o,

    output rc_err_event_t err_o,
    output logic          idle_o
);

  `include "akb_assert.svh"

  localparam int unsigned AddrW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned ProjW = 40;
  localparam int unsigned WideLogW = BuLogW;
  localparam int unsigned StepQpW = BuQpW;
  localparam int unsigned SnapStep = 1;
  localparam int unsigned LastStep = 3;
  localparam logic [WidthW-1:0] GuardMin = WidthW'(32);

  // what later slices of an open picture need
  typedef struct packed {
    qp_t                    qp_base;
    qp_t                    qp_cur;
    mb_count_t              mbs_done;
    logic [BuSizeW-1:0]     to_boundary;
    log_t                   log_target_mb;  // LOG2(Tbu)
    log_t                   log_predicted;
    log_t                   log_pic_mbs;
    logic signed [CpbW-1:0] upper_mb;
    logic [9:0]             alpha;
    qp_t                    qp_lo;
    qp_t                    qp_hi;
    logic [BuSizeW-1:0]     bu_size;
    logic [WidthW-1:0]      width;
    logic [WidthW-1:0]      to_guard;
    logic [2:0]             bu_step;
    logic [7:0]             bu_tol;
    logic [5:0]             aq_strength;
    logic [3:0]             aq_limit;
    rc_mode_e               mode;
    mb_count_t              pic_mbs;
    pic_type_e              pic_type;
    pic_seq_t               pic_seq;
    logic                   pic_act_valid;
    logic [ActLogW-1:0]     pic_act;
    logic                   init_toggle;
    logic [GenW-1:0]        cfg_gen;
    logic [CompW-1:0]       completions;
    logic [BitsW-1:0]       target;
    logic                   unmet;
  } progress_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_START,
    ST_DECIDE,
    ST_PUSH
  } state_e;

  state_e state_q;
  // Later slices repeat picture fields that only the first slice's plan uses.
  /* verilator lint_off UNUSEDSIGNAL */
  rc_slice_t slice_q;
  /* verilator lint_on UNUSEDSIGNAL */
  progress_t prog_q;
  progress_t prog_rdata;
  progress_t prog_write;
  progress_t next_prog_q;
  progress_t next_prog;
  logic [$bits(progress_t)-1:0] ram_rdata;
  logic last_valid_q;
  stream_t last_stream_q;
  mb_count_t left_q;
  mb_count_t unit_mbs_q;
  logic first_unit_q;
  qp_t unit_qp_q;
  logic [PosW-1:0] unit_pos_q;
  logic unit_guard_start_q;
  logic unit_guard_q;
  logic unit_unmet_q;

  logic [WidthW-1:0] guard_period;
  mb_count_t unit_len;
  mb_count_t first_len;
  progress_t plan_prog;
  logic bu_boundary;

  logic take;
  logic handover;
  logic forward;
  logic read_needed;
  logic next_ready;
  logic next_read;
  logic next_read_q;
  logic next_valid_q;
  logic unit_last;
  logic resp_free;
  logic push;
  logic slice_end;
  logic ram_en;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;

  // snapshot side
  logic more_after;
  logic head_forward;
  logic cur_later;
  logic cur_want;
  logic next_want;
  logic next_first;
  rc_bu_pic_t cur_pic;
  rc_bu_pic_t next_pic;
  logic next_known;
  logic snap_hit;
  logic snap_full;
  logic snap_guard;
  logic guard_now;
  logic signed [BuQpW-1:0] guard_now_qp;
  logic cur_write;
  logic cur_write_full;
  // A result as it is written; its thresholds serve only the short path.
  /* verilator lint_off UNUSEDSIGNAL */
  rc_bu_snap_t cur_result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic capture;
  logic cap_q;
  logic next_full;
  logic snap_use;
  rc_bu_snap_t snap_slot;
  rc_bu_snap_t next_slot;
  logic signed [BuLogW-1:0] snap_base_q;
  logic signed [BuGuardW-1:0] snap_lg0_q;
  logic [PosW-1:0] snap_pos_q;
  logic [BitsW-1:0] snap_bits_q;
  logic snap_room_open_q;
  logic signed [StepQpW-1:0] snap_guard_qp_q;
  logic snap_guard_ok_q;
  logic idle_snap;

  // next unit
  logic load_take;
  logic load_read;
  progress_t load_prog;
  mb_count_t load_left;
  mb_count_t load_len;
  // The short path needs only the position, guard QP and thresholds.
  /* verilator lint_off UNUSEDSIGNAL */
  rc_bu_snap_t load_snap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic load_ready;
  logic load_rate;
  logic load_guard_start;
  logic fast_load;
  logic fast_over;
  logic fast_unmet;
  qp_t fast_qp;

  // decision datapath
  logic [1:0] step_q;
  logic signed [BuDeltaW-1:0] delta_q;
  logic signed [WideLogW-1:0] slope_q;
  log_t ls;
  log_t lgs_clamped;
  logic [31:0] exp_value;
  logic [31:0] exp_q;
  logic [31:0] guard_exp_value;
  logic [31:0] guard_exp_q;
  logic [ProjW-1:0] proj_q;
  logic [ProjW-1:0] gproj;
  logic [13:0] lp;
  logic over_q;
  logic signed [WideLogW-1:0] tol_hi;
  logic signed [WideLogW-1:0] tol_lo;
  logic lp_above;
  logic lp_below;
  logic signed [StepQpW-1:0] q_up;
  logic signed [StepQpW-1:0] q_down;
  logic signed [StepQpW-1:0] q_next;
  logic signed [StepQpW-1:0] q_pick;
  qp_t q_clip;
  logic rate_mode;
  logic decided;
  logic guard_wait;
  logic guard_ready;
  logic signed [StepQpW-1:0] guard_in;
  logic held;
  logic signed [StepQpW-1:0] guard_q;
  logic guard_unmet;
  rc_err_event_t err_q;

  // response slot
  logic resp_valid_q;
  rc_sqp_t resp_q;
  rc_sqp_t resp_next;

  // A first unit may go out in the cycle the previous response leaves.
  assign resp_free = !first_unit_q || !resp_valid_q || resp_ready_i;
  assign unit_last = slice_q.error || (left_q == unit_mbs_q);
  assign push = (state_q == ST_PUSH) && bu_ready_i && resp_free;
  assign slice_end = push && unit_last;

  // slice intake
  assign forward = last_valid_q && (last_stream_q == slice_i.req.stream);
  assign read_needed = slice_valid_i && !slice_i.error && !slice_i.req.first_slice && !forward;

  // A later slice of another stream has its progress read while it waits at
  // the head, in a cycle where the ending slice does not write the table.
  assign next_read = read_needed && !next_valid_q && !next_read_q && !(slice_end && !slice_q.error);
  assign next_ready = next_valid_q || next_read_q;
  assign next_prog = next_read_q ? prog_rdata : next_prog_q;

  assign slice_ready_o = ((state_q == ST_IDLE) || slice_end) && (!read_needed || next_ready);
  assign take = slice_valid_i && slice_ready_o;
  assign handover = take && (state_q == ST_PUSH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_read_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      next_read_q <= next_read;
      if (take) begin
        next_valid_q <= 1'b0;
      end else if (next_read_q) begin
        next_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_read_q) begin
      next_prog_q <= prog_rdata;
    end
  end

  // progress table
  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = AddrW'(slice_i.req.stream);
    if (slice_end && !slice_q.error) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = AddrW'(slice_q.req.stream);
    end else if (next_read) begin
      ram_en = 1'b1;
    end
  end

  akb_ram_sp #(
      .DEPTH(NUM_STREAMS),
      .WIDTH($bits(progress_t))
  ) u_progress (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(prog_write),
      .rdata_o(ram_rdata)
  );

  assign prog_rdata   = progress_t'(ram_rdata);

  // Units end at the next multiple of bu_size, and in CBR and VBR also at
  // the next multiple of the guard period.
  assign guard_period = (prog_q.width < GuardMin) ? GuardMin : prog_q.width;
  assign bu_boundary  = at_boundary(prog_q);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic at_boundary(progress_t p);
    return (p.bu_size != '0) && (p.to_boundary == p.bu_size);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mb_count_t unit_length(progress_t p, mb_count_t left);
    mb_count_t length;
    length = left;
    if (p.bu_size != '0 && MbW'(p.to_boundary) < length) begin
      length = MbW'(p.to_boundary);
    end
    if ((p.mode == MODE_CBR || p.mode == MODE_VBR) && MbW'(p.to_guard) < length) begin
      length = MbW'(p.to_guard);
    end
    return length;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign unit_len = unit_length(prog_q, left_q);

  // state after the pushed unit
  always_comb begin
    logic [BuSizeW-1:0] remaining;
    logic [ WidthW-1:0] guard_left;
    remaining = prog_q.to_boundary - BuSizeW'(unit_mbs_q);
    guard_left = prog_q.to_guard - WidthW'(unit_mbs_q);
    prog_write = prog_q;
    prog_write.qp_cur = unit_qp_q;
    prog_write.mbs_done = prog_q.mbs_done + unit_mbs_q;
    prog_write.to_boundary = (remaining == '0) ? prog_q.bu_size : remaining;
    prog_write.to_guard = (guard_left == '0) ? guard_period : guard_left;
  end

  // plan of a first slice
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic progress_t prog_from_plan(rc_slice_t s);
    progress_t p;
    p.qp_base       = s.plan.qp;
    p.qp_cur        = s.plan.qp;
    p.mbs_done      = '0;
    p.to_boundary   = s.plan.bu_size;
    p.bu_size       = s.plan.bu_size;
    p.width         = s.req.width_mbs;
    p.to_guard      = (s.req.width_mbs < GuardMin) ? GuardMin : s.req.width_mbs;
    p.log_target_mb = s.plan.log_target_mb;
    p.log_predicted = s.plan.log_predicted;
    p.log_pic_mbs   = s.plan.log_pic_mbs;
    p.upper_mb      = s.plan.upper_mb;
    p.alpha         = s.plan.alpha;
    p.qp_lo         = s.plan.qp_lo;
    p.qp_hi         = s.plan.qp_hi;
    p.bu_step       = s.plan.bu_step;
    p.bu_tol        = s.plan.bu_tol;
    p.aq_strength   = s.plan.aq_strength;
    p.aq_limit      = s.plan.aq_limit;
    p.mode          = s.plan.mode;
    p.pic_mbs       = s.req.pic_mbs;
    p.pic_type      = s.req.pic_type;
    p.pic_seq       = s.pic_seq;
    p.pic_act_valid = s.req.pic_act_valid;
    p.pic_act       = s.req.pic_act;
    p.init_toggle   = s.plan.init_toggle;
    p.cfg_gen       = s.plan.cfg_gen;
    p.completions   = s.plan.completions;
    p.target        = s.plan.target;
    p.unmet         = s.plan.unmet;
    return p;
  endfunction

  function automatic rc_bu_pic_t pic_of(progress_t p, stream_t stream);
    rc_bu_pic_t pic;
    pic.stream        = stream;
    pic.pic_seq       = p.pic_seq;
    pic.mode          = p.mode;
    pic.pic_mbs       = p.pic_mbs;
    pic.width         = p.width;
    pic.upper_mb      = p.upper_mb;
    pic.log_target_mb = p.log_target_mb;
    pic.log_predicted = p.log_predicted;
    pic.log_pic_mbs   = p.log_pic_mbs;
    pic.alpha         = p.alpha;
    pic.qp_base       = p.qp_base;
    pic.qp_lo         = p.qp_lo;
    pic.qp_hi         = p.qp_hi;
    pic.bu_tol        = p.bu_tol;
    return pic;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A first slice needs no decision, so its first unit is sized from the
  // plan as the slice is taken and goes out in the next cycle.
  assign plan_prog = prog_from_plan(slice_i);
  assign first_len = unit_length(plan_prog, slice_i.req.slice_mbs);

  // slice sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      last_valid_q  <= 1'b0;
      last_stream_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (take) begin
            state_q <= (slice_i.error || slice_i.req.first_slice || fast_load) ? ST_PUSH : ST_START;
          end
        end
        ST_START: begin
          if (held) begin
            state_q <= ST_PUSH;
          end else if (rate_mode) begin
            state_q <= ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          if (decided) begin
            state_q <= ST_PUSH;
          end
        end
        ST_PUSH: begin
          if (handover) begin
            state_q <= (slice_i.error || slice_i.req.first_slice || fast_load) ? ST_PUSH : ST_START;
          end else if (slice_end) begin
            state_q <= ST_IDLE;
          end else if (push && !fast_load) begin
            state_q <= ST_START;
          end
        end
        default: state_q <= ST_IDLE;
      endcase

      // newest slice without error, whose progress the flops hold or will hold
      if (take && !slice_i.error) begin
        last_valid_q  <= 1'b1;
        last_stream_q <= slice_i.req.stream;
      end
    end
  end

  // slice and progress registers
  always_ff @(posedge clk_i) begin
    if (take) begin
      slice_q <= slice_i;
      left_q <= slice_i.req.slice_mbs;
      first_unit_q <= 1'b1;
    end else if (push && !slice_q.error) begin
      left_q <= left_q - unit_mbs_q;
      first_unit_q <= 1'b0;
    end

    // An error slice leaves the forwarded state of its stream alone, and a
    // later slice of the same stream picks up the last unit's update.
    if (take && slice_i.req.first_slice && !slice_i.error) begin
      prog_q <= plan_prog;
    end else if (take && read_needed) begin
      prog_q <= next_prog;
    end else if (push && !slice_q.error) begin
      prog_q <= prog_write;
    end

    if (take && slice_i.req.first_slice && !slice_i.error) begin
      unit_mbs_q <= first_len;
      unit_qp_q <= slice_i.plan.qp;
      unit_pos_q <= slice_i.plan.position;
      unit_guard_start_q <= 1'b0;
      unit_guard_q <= 1'b0;
      unit_unmet_q <= 1'b0;
    end

    if (fast_load) begin
      unit_mbs_q <= load_len;
      unit_qp_q <= fast_qp;
      unit_pos_q <= load_snap.position;
      unit_guard_start_q <= load_guard_start;
      unit_guard_q <= fast_over;
      unit_unmet_q <= fast_over && fast_unmet;
    end

    if (state_q == ST_START) begin
      unit_mbs_q <= unit_len;
      unit_qp_q <= prog_q.qp_cur;
      unit_pos_q <= snap_slot.position;
      unit_guard_start_q <= rate_mode && !first_unit_q && !bu_boundary;
      unit_guard_q <= 1'b0;
      unit_unmet_q <= 1'b0;
    end

    if (decided) begin
      unit_qp_q <= q_clip;
      unit_pos_q <= snap_pos_q;
      unit_guard_q <= over_q;
      unit_unmet_q <= over_q && guard_unmet;
    end
  end

  // snapshot side
  // The picture being split wants a result while one of its decisions waits
  // or more of them are to come, and a later slice at the head that follows
  // a slice of another stream, or a first slice of a picture that will need
  // a decision, has its picture's result worked out before it is taken.
  assign more_after = (state_q == ST_START) ? (left_q != unit_len) : (left_q != unit_mbs_q);
  assign head_forward = slice_valid_i && !slice_i.error && !slice_i.req.first_slice && forward;
  assign cur_later = last_valid_q && ((state_q != ST_IDLE && !slice_q.error && more_after) || head_forward);
  assign cur_want = (state_q == ST_START) || (state_q == ST_DECIDE) || cur_later;
  assign next_first = slice_i.req.first_slice &&
      ((first_len != slice_i.req.slice_mbs) || !slice_i.req.last_slice);
  assign next_want = slice_valid_i && !slice_i.error && (next_first || read_needed);
  assign next_known = slice_i.req.first_slice || next_ready;

  // A later slice's picture is named by the slice itself, so its snapshot
  // can be taken before its progress is read.
  always_comb begin
    cur_pic = pic_of(prog_q, last_stream_q);
    next_pic = pic_of(slice_i.req.first_slice ? plan_prog : next_prog, slice_i.req.stream);
    next_pic.pic_seq = slice_i.pic_seq;
  end
  // A decision catches its picture's result, from the slot or as it is
  // written, before the step that uses it, so that no slot lookup sits
  // ahead of EXP2.
  assign capture = rate_mode && ((state_q == ST_START) || (state_q == ST_DECIDE)) && !cap_q &&
      (cur_write || snap_hit);
  assign snap_use = (snap_hit && (state_q == ST_START) && !rate_mode) || capture;

  akb_rc_bu_snap u_snap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cur_want_i      (cur_want),
      .cur_refresh_i   (cur_later),
      .cur_i           (cur_pic),
      .cur_first_i     ((state_q != ST_IDLE) && slice_q.req.first_slice && !slice_q.error),
      .cur_position_i  (slice_q.plan.position),
      .next_want_i     (next_want),
      .next_known_i    (next_known),
      .next_i          (next_pic),
      .next_first_i    (slice_i.req.first_slice),
      .next_position_i (slice_i.plan.position),
      .drop_i          (take && slice_i.req.first_slice),
      .drop_stream_i   (slice_i.req.stream),
      .drop_keep_i     (slice_i.pic_seq),
      .use_cur_i       (snap_use || (fast_load && !load_read)),
      .use_next_i      (fast_load && load_read),
      .cur_hit_o       (snap_hit),
      .cur_full_o      (snap_full),
      .cur_guard_o     (snap_guard),
      .guard_now_o     (guard_now),
      .guard_now_qp_o  (guard_now_qp),
      .cur_write_o     (cur_write),
      .cur_write_full_o(cur_write_full),
      .result_o        (cur_result),
      .next_full_o     (next_full),
      .cur_snap_o      (snap_slot),
      .next_snap_o     (next_slot),
      .snap_valid_o    (snap_valid_o),
      .snap_ready_i    (snap_ready_i),
      .snap_req_o      (snap_req_o),
      .snap_rvalid_i   (snap_rvalid_i),
      .snap_i          (snap_i),
      .idle_o          (idle_snap)
  );

  // next unit
  // A unit that follows in the same slice chains from the unit leaving now,
  // and a later slice's first unit from the progress it takes over. Either
  // is decided here when its picture has a full result, and a later slice
  // of another stream only once its progress read has settled.
  assign load_take = take && !slice_i.error && !slice_i.req.first_slice;
  assign load_read = load_take && read_needed;

  always_comb begin
    if (!load_take) begin
      load_prog = prog_write;
      load_left = left_q - unit_mbs_q;
    end else if (read_needed) begin
      load_prog = next_prog_q;
      load_left = slice_i.req.slice_mbs;
    end else begin
      load_prog = (state_q == ST_PUSH && !slice_q.error) ? prog_write : prog_q;
      load_left = slice_i.req.slice_mbs;
    end
  end

  assign load_len = unit_length(load_prog, load_left);
  assign load_snap = load_read ? next_slot : snap_slot;
  assign load_ready = load_read ? (next_valid_q && next_full) : snap_full;
  assign load_rate = (load_prog.mode == MODE_CBR) || (load_prog.mode == MODE_VBR);
  assign load_guard_start = load_rate && !load_take && !at_boundary(load_prog);
  assign fast_load = load_ready && ((push && !unit_last) || load_take);

  // The snapshot side solved for the guard QP, so a decision only raises it
  // to at least qc + 1.
  function automatic logic signed [StepQpW-1:0] guard_of(
      logic room_open, logic signed [StepQpW-1:0] solved, qp_t qc);
    logic signed [StepQpW-1:0] floor_qp;
    floor_qp = StepQpW'(qc) + StepQpW'(1);
    if (!room_open) begin
      return StepQpW'(51);
    end else if (solved < floor_qp) begin
      return floor_qp;
    end
    return solved;
  endfunction

  function automatic qp_t clip_of(logic signed [StepQpW-1:0] q, qp_t lo, qp_t hi);
    if (q < StepQpW'(lo)) begin
      return lo;
    end else if (q > StepQpW'(hi)) begin
      return hi;
    end
    return QpW'(q);
  endfunction

  // decision from a full result
  always_comb begin
    logic signed [StepQpW-1:0] qc;
    logic signed [StepQpW-1:0] guard_qp;
    logic signed [StepQpW-1:0] pick;
    qc = StepQpW'(load_prog.qp_cur);
    guard_qp = guard_of(load_snap.room_open, load_snap.guard_qp, load_prog.qp_cur);
    fast_over = load_rate && (load_prog.qp_cur < load_snap.guard_below);
    fast_unmet = !load_snap.room_open || (guard_qp > StepQpW'(load_prog.qp_hi));

    if (!load_rate || (!fast_over && load_guard_start)) begin
      pick = qc;
    end else if (fast_over) begin
      pick = guard_qp;
    end else if (load_prog.qp_cur < load_snap.up_below) begin
      pick = qc + StepQpW'($signed({1'b0, load_prog.bu_step}));
    end else if (load_prog.qp_cur >= load_snap.down_from) begin
      pick = qc - StepQpW'($signed({1'b0, load_prog.bu_step}));
    end else begin
      pick = qc;
    end
    fast_qp = clip_of(pick, load_prog.qp_lo, load_prog.qp_hi);
  end

  // decision steps
  // In constant QP the unit keeps qc and takes the snapshot's position as it
  // leaves START. In CBR and VBR the slope does not need the snapshot, so a
  // decision waits for its picture's result only in the step that uses it.
  // A result may come before its guard QP, which the last step then waits
  // for only when the guard acts.
  assign rate_mode = (prog_q.mode == MODE_CBR) || (prog_q.mode == MODE_VBR);
  assign held = snap_use && !rate_mode;
  assign guard_ready = snap_guard_ok_q || guard_now || snap_guard;
  assign guard_wait = (state_q == ST_DECIDE) && (step_q == 2'(LastStep)) && over_q && !guard_ready;
  assign decided = (state_q == ST_DECIDE) && (step_q == 2'(LastStep)) && !guard_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (state_q == ST_START) begin
      step_q <= '0;
    end else if ((state_q == ST_DECIDE) && (step_q != 2'(SnapStep) || cap_q) && !guard_wait) begin
      step_q <= step_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= 1'b0;
    end else if ((state_q == ST_PUSH) || (state_q == ST_IDLE)) begin
      cap_q <= 1'b0;
    end else if (capture) begin
      cap_q <= 1'b1;
    end
  end

  akb_rc_exp2 u_exp (
      .y_i    (ls),
      .value_o(exp_value)
  );

  akb_rc_exp2 u_guard_exp (
      .y_i    (lgs_clamped),
      .value_o(guard_exp_value)
  );

  akb_rc_log2 #(
      .IN_W(ProjW)
  ) u_log_proj (
      .x_i  (proj_q),
      .log_o(lp)
  );

  assign ls = LogW'(snap_base_q - slope_q);
  assign lgs_clamped = bu_guard_log(snap_lg0_q, slope_q);

  assign gproj = ProjW'(snap_bits_q) + ProjW'(guard_exp_q);

  always_ff @(posedge clk_i) begin
    if (state_q == ST_START) begin
      delta_q <= bu_delta(prog_q.qp_cur, prog_q.qp_base);
    end
    if (capture) begin
      snap_base_q      <= cur_write ? cur_result.base : snap_slot.base;
      snap_lg0_q       <= cur_write ? cur_result.lg0 : snap_slot.lg0;
      snap_pos_q       <= cur_write ? cur_result.position : snap_slot.position;
      snap_bits_q      <= cur_write ? cur_result.bits : snap_slot.bits;
      snap_room_open_q <= cur_write ? cur_result.room_open : snap_slot.room_open;
      snap_guard_qp_q  <= cur_write ? cur_result.guard_qp : snap_slot.guard_qp;
      snap_guard_ok_q  <= cur_write ? cur_write_full : snap_guard;
    end
    if (state_q == ST_DECIDE) begin
      unique case (step_q)
        2'd0:    slope_q <= bu_slope(delta_q, prog_q.alpha);
        2'd1: begin
          exp_q       <= exp_value;
          guard_exp_q <= guard_exp_value;
        end
        2'd2: begin
          proj_q <= ProjW'(snap_bits_q) + ProjW'(exp_q);
          over_q <= $signed({1'b0, gproj}) > (ProjW + 1)'(prog_q.upper_mb);
        end
        default: ;
      endcase
    end
  end

  assign tol_hi = WideLogW'(prog_q.log_target_mb) + WideLogW'($signed({1'b0, prog_q.bu_tol}));
  assign tol_lo = WideLogW'(prog_q.log_target_mb) - WideLogW'($signed({1'b0, prog_q.bu_tol}));
  assign lp_above = $signed({8'd0, lp}) > tol_hi;
  assign lp_below = $signed({8'd0, lp}) < tol_lo;
  assign q_up = StepQpW'(prog_q.qp_cur) + StepQpW'($signed({1'b0, prog_q.bu_step}));
  assign q_down = StepQpW'(prog_q.qp_cur) - StepQpW'($signed({1'b0, prog_q.bu_step}));

  always_comb begin
    if (unit_guard_start_q) begin
      q_next = StepQpW'(prog_q.qp_cur);
    end else if (lp_above) begin
      q_next = q_up;
    end else if (lp_below) begin
      q_next = q_down;
    end else begin
      q_next = StepQpW'(prog_q.qp_cur);
    end
  end

  // CPB guard QP
  // A guard QP that was not in the result at the second step is taken as it
  // reaches the slot, or from the snapshot side in the cycle it comes.
  always_comb begin
    if (snap_guard_ok_q) begin
      guard_in = snap_guard_qp_q;
    end else if (guard_now) begin
      guard_in = guard_now_qp;
    end else begin
      guard_in = snap_slot.guard_qp;
    end
  end

  assign guard_q = guard_of(snap_room_open_q, guard_in, prog_q.qp_cur);
  assign guard_unmet = !snap_room_open_q || (guard_q > StepQpW'(prog_q.qp_hi));

  assign q_pick = over_q ? guard_q : q_next;
  assign q_clip = clip_of(q_pick, prog_q.qp_lo, prog_q.qp_hi);

  // unmet guard error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid  <= (decided && over_q && guard_unmet) || (fast_load && fast_over && fast_unmet);
      err_q.code   <= ERR_BOUND_UNMET;
      err_q.stream <= load_take ? slice_i.req.stream : slice_q.req.stream;
    end
  end

  assign err_o = err_q;

  // basic-unit entry
  always_comb begin
    bu_o = '0;
    bu_o.stream = slice_q.req.stream;
    bu_o.first_of_slice = first_unit_q;
    bu_o.slice_mbs = slice_q.req.slice_mbs;
    if (slice_q.error) begin
      bu_o.error = 1'b1;
      bu_o.last_of_slice = 1'b1;
      bu_o.mbs = slice_q.req.slice_mbs;
      bu_o.qp = slice_q.plan.qp;
    end else begin
      bu_o.pic_seq = prog_q.pic_seq;
      bu_o.first_of_picture = (prog_q.mbs_done == '0);
      bu_o.last_of_slice = (left_q == unit_mbs_q);
      bu_o.last_slice = slice_q.req.last_slice;
      bu_o.mbs = unit_mbs_q;
      bu_o.qp = unit_qp_q;
      bu_o.position = unit_pos_q;
      bu_o.guard = unit_guard_q;
      bu_o.guard_unmet = unit_unmet_q;
      bu_o.qp_lo = prog_q.qp_lo;
      bu_o.qp_hi = prog_q.qp_hi;
      bu_o.aq_strength = prog_q.aq_strength;
      bu_o.aq_limit = prog_q.aq_limit;
      bu_o.mean_valid = prog_q.pic_act_valid;
      bu_o.mean = prog_q.pic_act;
      bu_o.init_toggle = prog_q.init_toggle;
    end
  end

  assign bu_valid_o = (state_q == ST_PUSH) && resp_free;

  // slice QP response
  always_comb begin
    resp_next = '0;
    resp_next.stream = slice_q.req.stream;
    resp_next.first_slice = slice_q.req.first_slice;
    if (slice_q.error) begin
      resp_next.qp = slice_q.plan.qp;
      resp_next.error = 1'b1;
      resp_next.err_code = slice_q.err_code;
      resp_next.pic_type = slice_q.req.pic_type;
    end else begin
      resp_next.qp = unit_qp_q;
      resp_next.planned = slice_q.req.first_slice;
      resp_next.unmet = prog_q.unmet;
      resp_next.pic_type = prog_q.pic_type;
      resp_next.pic_seq = prog_q.pic_seq;
      resp_next.position = unit_pos_q;
      resp_next.cfg_gen = prog_q.cfg_gen;
      resp_next.completions = prog_q.completions;
      resp_next.target = prog_q.target;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else if (push && first_unit_q) begin
      resp_valid_q <= 1'b1;
    end else if (resp_ready_i) begin
      resp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && first_unit_q) begin
      resp_q <= resp_next;
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_o = resp_q;

  assign idle_o = (state_q == ST_IDLE) && !resp_valid_q && idle_snap;

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(a_bu, bu_valid_o, bu_ready_i, bu_o, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_resp, resp_valid_o, resp_ready_i, resp_o, clk_i, rst_ni)
  `AKB_ASSERT(
      a_unit_fits,
      (state_q == ST_PUSH) && !slice_q.error |-> (unit_mbs_q != '0) && (unit_mbs_q <= left_q),
      clk_i, rst_ni)
  `AKB_ASSERT(a_decision_rate_mode, (state_q == ST_DECIDE) |-> rate_mode, clk_i, rst_ni)
  `AKB_ASSERT(a_decision_picture,
              snap_use |-> (slice_q.req.stream == last_stream_q) && !slice_q.error, clk_i, rst_ni)
  `AKB_ASSERT(
      a_unit_qp_range,
      bu_valid_o && !slice_q.error && rate_mode |-> (bu_o.qp >= prog_q.qp_lo) && (bu_o.qp <= prog_q.qp_hi),
      clk_i, rst_ni)

  // slice handover
  `AKB_ASSERT(a_take_at_slice_end, take && (state_q != ST_IDLE) |-> slice_end, clk_i, rst_ni)
  `AKB_ASSERT(a_take_after_read, take && read_needed |-> next_ready, clk_i, rst_ni)
  `AKB_ASSERT(a_read_alone, next_read |-> !ram_we, clk_i, rst_ni)
  `AKB_ASSERT(a_resp_not_lost, push && first_unit_q && resp_valid_q |-> resp_ready_i, clk_i, rst_ni)
  `AKB_ASSERT(
      a_next_picture,
      next_valid_q && slice_valid_i && read_needed |-> next_prog_q.pic_seq == slice_i.pic_seq,
      clk_i, rst_ni)
  `AKB_ASSERT(
      a_fast_in_range,
      fast_load && load_rate |-> (load_prog.qp_cur >= load_prog.qp_lo) && (load_prog.qp_cur <= load_prog.qp_hi),
      clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

`ifndef AKB_NO_SVA
  // outcome of each decision
  logic tolerance;
  logic guarded;
  assign tolerance = decided && !over_q && !unit_guard_start_q;
  assign guarded   = decided && over_q;

  /* verilator lint_off SYNCASYNCNET */
  `AKB_COVER(c_bu_hold, tolerance && !lp_above && !lp_below, clk_i, rst_ni)
  `AKB_COVER(c_bu_up, tolerance && lp_above, clk_i, rst_ni)
  `AKB_COVER(c_bu_down, tolerance && lp_below, clk_i, rst_ni)
  `AKB_COVER(c_bu_guard, guarded, clk_i, rst_ni)
  `AKB_COVER(c_bu_guard_unmet, guarded && guard_unmet, clk_i, rst_ni)
  `AKB_COVER(c_bu_guard_start, decided && unit_guard_start_q, clk_i, rst_ni)
  `AKB_COVER(c_bu_held, held, clk_i, rst_ni)
  `AKB_COVER(c_bu_snap_wait, (state_q == ST_DECIDE) && (step_q == 2'(SnapStep)) && !cap_q, clk_i,
             rst_ni)
  `AKB_COVER(c_bu_guard_wait, guard_wait, clk_i, rst_ni)

  // slices that follow without a bubble
  logic after_one;
  assign after_one = handover && !slice_q.error && (unit_mbs_q == MbW'(1)) && !slice_i.error;

  `AKB_COVER(c_bu_handover, handover, clk_i, rst_ni)
  `AKB_COVER(c_bu_handover_read, handover && read_needed, clk_i, rst_ni)
  `AKB_COVER(c_bu_first_after_one, after_one && slice_i.req.first_slice, clk_i, rst_ni)
  `AKB_COVER(c_bu_later_after_one, after_one && !slice_i.req.first_slice, clk_i, rst_ni)
  `AKB_COVER(c_bu_resp_reuse, push && first_unit_q && resp_valid_q, clk_i, rst_ni)

  // units decided in the cycle the unit before leaves
  `AKB_COVER(c_bu_fast_unit, fast_load && !load_take && load_rate, clk_i, rst_ni)
  `AKB_COVER(c_bu_fast_forward, fast_load && load_take && !load_read && load_rate, clk_i, rst_ni)
  `AKB_COVER(c_bu_fast_read, fast_load && load_read && load_rate, clk_i, rst_ni)
  `AKB_COVER(c_bu_fast_guard, fast_load && fast_over && !fast_unmet, clk_i, rst_ni)
  `AKB_COVER(c_bu_fast_unmet, fast_load && fast_over && fast_unmet, clk_i, rst_ni)
  `AKB_COVER(c_bu_fast_cqp, fast_load && !load_rate, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
