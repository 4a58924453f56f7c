// Akebia-RC request unit
//
// We hold one request at a time: check it, let a first slice wait while its
// stream has two pictures in flight, ask the context engine for the plan (or
// for the constant QP of an error slice), then dispatch the slice to the
// in-flight queue and the basic-unit control in the same cycle. ABANDON and
// FLUSH_ALL run beside the held request, so they can release its wait.

`include "akb_assert.svh"

module akb_rc_req
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS      = 256,
    parameter int unsigned SLICES_IN_FLIGHT = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // slice requests and slice QPs
    input  logic [ReqW-1:0] req_axis_tdata_i,
    input  logic            req_axis_tvalid_i,
    output logic            req_axis_tready_o,
    output logic [SqpW-1:0] sqp_axis_tdata_o,
    output logic            sqp_axis_tvalid_o,
    input  logic            sqp_axis_tready_i,

    // stream state from the register block and the feedback unit
    input logic [NUM_STREAMS-1:0]      cfg_valid_i,
    input logic [NUM_STREAMS-1:0][1:0] done_count_i,

    // plan jobs to the context engine
    output logic         job_valid_o,
    input  logic         job_ready_i,
    output rc_plan_job_t job_o,
    input  logic         plan_valid_i,
    output logic         plan_ready_o,
    input  rc_plan_t     plan_i,

    // dispatched slices and their responses
    output logic      slice_valid_o,
    input  logic      slice_ready_i,
    output rc_slice_t slice_o,
    input  logic      resp_valid_i,
    output logic      resp_ready_o,
    input  rc_sqp_t   resp_i,

    // in-flight queue, read and popped by the feedback unit
    output logic         [$clog2(SLICES_IN_FLIGHT+1)-1:0] ifq_count_o,
    output rc_inflight_t [          SLICES_IN_FLIGHT-1:0] ifq_entries_o,
    input  logic                                          ifq_pop_i,

    // commands
    input  logic    abandon_valid_i,
    input  logic    abandon_all_i,
    input  stream_t abandon_stream_i,
    output logic    abandon_done_o,
    input  stream_t query_stream_i,
    output logic    query_busy_o,
    // configuration write of a COMMIT, to the queried stream, for checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    commit_write_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output rc_err_event_t err_o,
    output logic          ev_request_o,
    output logic          idle_o
);

  localparam int unsigned SqpDepth = 2;
  localparam qp_t ErrorQp = QpW'(26);
  localparam logic [1:0] MaxInFlight = 2'd2;
  localparam stream_t LastStream = StreamW'(NUM_STREAMS - 1);
  // per-stream flops are indexed with the stream number cut to their size
  localparam int unsigned IdxW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_CHECK,
    REQ_WAIT,
    REQ_JOB,
    REQ_PLAN,
    REQ_DISPATCH
  } req_state_e;

  typedef enum logic [2:0] {
    ABANDON_IDLE,
    ABANDON_HOLD,
    ABANDON_MARK,
    ABANDON_CLOSE,
    ABANDON_DONE
  } abandon_state_e;

  req_state_e req_state_q;
  req_state_e req_state_d;
  abandon_state_e abandon_state_q;
  abandon_state_e abandon_state_d;

  // held request
  rc_req_t req_q;
  logic error_q;
  rc_err_e err_code_q;
  pic_seq_t pic_seq_q;
  rc_plan_t plan_q;

  // per-stream picture state
  logic [NUM_STREAMS-1:0] open_q;
  logic [NUM_STREAMS-1:0][1:0] issued_q;

  stream_t close_stream_q;
  logic busy_q;
  rc_err_event_t err_q;

  logic req_take;
  logic job_fire;
  logic plan_fire;
  logic dispatch_allowed;
  logic dispatch;
  logic close_open;
  logic synthetic_push;
  logic close_next;

  logic push_valid;
  logic push_ready;
  rc_inflight_t push_entry;
  rc_inflight_t slice_entry;
  rc_inflight_t synthetic_entry;
  logic mark_valid;
  logic sqp_empty;

  // ---------------------------------------------------------------------------
  // Request checks
  // ---------------------------------------------------------------------------
  logic stream_ok;
  logic committed;
  logic stream_open;
  logic [1:0] in_flight;
  logic [MbW:0] slice_end;
  logic range_bad;
  logic order_bad;
  logic check_error;
  rc_err_e check_code;
  logic const_error;

  assign stream_ok = 32'(req_q.stream) < NUM_STREAMS;
  assign committed = stream_ok && cfg_valid_i[IdxW'(req_q.stream)];
  assign stream_open = stream_ok && open_q[IdxW'(req_q.stream)];
  assign in_flight = stream_ok ? issued_q[IdxW'(req_q.stream)] - done_count_i[IdxW'(req_q.stream)] :
      '0;

  assign slice_end = {1'b0, req_q.first_mb} + {1'b0, req_q.slice_mbs};
  assign range_bad = (req_q.pic_mbs == '0) || (req_q.slice_mbs == '0) ||
      (req_q.width_mbs == '0) || (MbW'(req_q.width_mbs) > req_q.pic_mbs) ||
      (slice_end > {1'b0, req_q.pic_mbs});
  assign order_bad = req_q.first_slice ? stream_open : !stream_open;

  always_comb begin
    check_error = 1'b1;
    check_code  = ERR_REQ_STREAM;
    if (!stream_ok) begin
      check_code = ERR_REQ_STREAM;
    end else if (req_q.pic_type == PIC_RESERVED) begin
      check_code = ERR_REQ_TYPE;
    end else if (range_bad) begin
      check_code = ERR_REQ_RANGE;
    end else if (order_bad) begin
      check_code = ERR_REQ_ORDER;
    end else if (req_q.first_slice && !committed) begin
      check_code = ERR_REQ_DISABLED;
    end else begin
      check_error = 1'b0;
    end
  end

  // error slices we answer with QP 26 ourselves
  assign const_error = !stream_ok || (req_q.pic_type == PIC_RESERVED) || !committed;

  // ---------------------------------------------------------------------------
  // Request sequence
  // ---------------------------------------------------------------------------
  assign req_axis_tready_o = enable_i && (req_state_q == REQ_IDLE) &&
      (abandon_state_q == ABANDON_IDLE);
  assign req_take = req_axis_tvalid_i && req_axis_tready_o;

  assign job_valid_o = (req_state_q == REQ_JOB);
  assign job_fire = job_valid_o && job_ready_i;
  assign plan_ready_o = (req_state_q == REQ_PLAN);
  assign plan_fire = plan_valid_i && plan_ready_o;

  // A slice waiting in REQ_DISPATCH when a command starts is sent before
  // the command marks the queue, and no slice leaves while the command
  // marks and closes, so a dispatch never races a command on one stream.
  assign dispatch_allowed = (abandon_state_q == ABANDON_IDLE) || (abandon_state_q == ABANDON_HOLD);
  assign slice_valid_o = (req_state_q == REQ_DISPATCH) && dispatch_allowed && push_ready;
  assign dispatch = slice_valid_o && slice_ready_i;

  always_comb begin
    req_state_d = req_state_q;
    unique case (req_state_q)
      REQ_IDLE: begin
        if (req_take) begin
          req_state_d = REQ_CHECK;
        end
      end
      REQ_CHECK: begin
        if (!check_error) begin
          req_state_d = req_q.first_slice ? REQ_WAIT : REQ_DISPATCH;
        end else begin
          req_state_d = const_error ? REQ_DISPATCH : REQ_JOB;
        end
      end
      REQ_WAIT: begin
        if (in_flight < MaxInFlight) begin
          req_state_d = REQ_JOB;
        end
      end
      REQ_JOB: begin
        if (job_fire) begin
          req_state_d = REQ_PLAN;
        end
      end
      REQ_PLAN: begin
        if (plan_fire) begin
          req_state_d = REQ_DISPATCH;
        end
      end
      REQ_DISPATCH: begin
        if (dispatch) begin
          req_state_d = REQ_IDLE;
        end
      end
      default: req_state_d = REQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= REQ_IDLE;
      req_q       <= '0;
      error_q     <= 1'b0;
      err_code_q  <= ERR_REQ_STREAM;
      pic_seq_q   <= '0;
      plan_q      <= '0;
      err_q       <= '0;
    end else begin
      req_state_q <= req_state_d;
      err_q       <= '0;

      if (req_take) begin
        req_q <= rc_req_t'(req_axis_tdata_i);
      end

      // check result; a later slice takes the open picture's number
      if (req_state_q == REQ_CHECK) begin
        error_q    <= check_error;
        err_code_q <= check_code;
        plan_q     <= '0;
        pic_seq_q  <= '0;
        if (check_error) begin
          plan_q.qp <= ErrorQp;
          err_q     <= '{valid: 1'b1, code: check_code, stream: req_q.stream};
        end else if (req_q.first_slice) begin
          pic_seq_q <= issued_q[IdxW'(req_q.stream)];
        end else begin
          pic_seq_q <= issued_q[IdxW'(req_q.stream)] - 2'd1;
        end
      end

      // plan or constant QP; a disabled stream turns the slice into an error
      if (plan_fire) begin
        plan_q <= plan_i;
        if (!error_q && plan_i.disabled) begin
          error_q    <= 1'b1;
          err_code_q <= ERR_REQ_DISABLED;
          pic_seq_q  <= '0;
          err_q      <= '{valid: 1'b1, code: ERR_REQ_DISABLED, stream: req_q.stream};
        end
      end
    end
  end

  assign job_o = '{
          kind: error_q ? JOB_CONST : JOB_PLAN,
          stream: req_q.stream,
          pic_type: req_q.pic_type,
          idr: req_q.idr,
          pic_act_valid: req_q.pic_act_valid,
          pic_act: req_q.pic_act,
          pic_mbs: req_q.pic_mbs,
          extra_bits: req_q.extra_bits,
          last_pic_seq: pic_seq_q - 2'd1
      };

  assign slice_o = '{
          req: req_q,
          error: error_q,
          err_code: error_q ? ErrCodeW'(err_code_q) + ErrCodeW'(1) : '0,
          pic_seq: pic_seq_q,
          plan: plan_q
      };

  assign err_o = err_q;
  assign ev_request_o = req_take;

  // ---------------------------------------------------------------------------
  // ABANDON and FLUSH_ALL
  // ---------------------------------------------------------------------------
  assign close_open = (32'(close_stream_q) < NUM_STREAMS) && open_q[IdxW'(close_stream_q)];
  assign synthetic_push = (abandon_state_q == ABANDON_CLOSE) && close_open && push_ready;
  assign close_next = (abandon_state_q == ABANDON_CLOSE) && (!close_open || push_ready);
  assign mark_valid = (abandon_state_q == ABANDON_MARK);
  assign abandon_done_o = (abandon_state_q == ABANDON_DONE);

  always_comb begin
    abandon_state_d = abandon_state_q;
    unique case (abandon_state_q)
      ABANDON_IDLE: begin
        if (abandon_valid_i) begin
          abandon_state_d = ABANDON_HOLD;
        end
      end
      ABANDON_HOLD: begin
        if (req_state_q != REQ_CHECK && req_state_q != REQ_DISPATCH) begin
          abandon_state_d = ABANDON_MARK;
        end
      end
      ABANDON_MARK: abandon_state_d = ABANDON_CLOSE;
      ABANDON_CLOSE: begin
        if (close_next && !(abandon_all_i && close_stream_q != LastStream)) begin
          abandon_state_d = ABANDON_DONE;
        end
      end
      ABANDON_DONE: abandon_state_d = ABANDON_IDLE;
      default: abandon_state_d = ABANDON_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_state_q <= ABANDON_IDLE;
      close_stream_q  <= '0;
    end else begin
      abandon_state_q <= abandon_state_d;
      if (mark_valid) begin
        close_stream_q <= abandon_all_i ? '0 : abandon_stream_i;
      end else if (close_next) begin
        close_stream_q <= close_stream_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-stream pictures
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      issued_q <= '0;
    end else begin
      if (dispatch && !error_q) begin
        if (req_q.first_slice) begin
          open_q[IdxW'(req_q.stream)]   <= !req_q.last_slice;
          issued_q[IdxW'(req_q.stream)] <= issued_q[IdxW'(req_q.stream)] + 2'd1;
        end else if (req_q.last_slice) begin
          open_q[IdxW'(req_q.stream)] <= 1'b0;
        end
      end
      if (synthetic_push) begin
        open_q[IdxW'(close_stream_q)] <= 1'b0;
      end
    end
  end

  // busy answer for INIT, one cycle after the stream is presented
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= ((32'(query_stream_i) < NUM_STREAMS) &&
                 (open_q[IdxW'(query_stream_i)] || issued_q[IdxW'(query_stream_i)] != done_count_i[IdxW'(query_stream_i)])) ||
          (req_state_q != REQ_IDLE && req_q.stream == query_stream_i);
    end
  end

  assign query_busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // In-flight queue
  // ---------------------------------------------------------------------------
  assign slice_entry = '{
          stream: req_q.stream,
          pic_seq: pic_seq_q,
          first_mb: req_q.first_mb,
          slice_mbs: req_q.slice_mbs,
          first_slice: req_q.first_slice,
          last_slice: req_q.last_slice,
          error: error_q,
          synthetic: 1'b0,
          abandoned: 1'b0
      };

  assign synthetic_entry = '{
          stream: close_stream_q,
          pic_seq: issued_q[IdxW'(close_stream_q)] - 2'd1,
          first_mb: '0,
          slice_mbs: '0,
          first_slice: 1'b0,
          last_slice: 1'b1,
          error: 1'b0,
          synthetic: 1'b1,
          abandoned: 1'b1
      };

  // the two pushes never meet: no slice leaves while a command closes
  assign push_valid = synthetic_push || (req_state_q == REQ_DISPATCH && dispatch_allowed &&
      slice_ready_i);
  assign push_entry = (abandon_state_q == ABANDON_CLOSE) ? synthetic_entry : slice_entry;

  akb_rc_inflight #(
      .DEPTH(SLICES_IN_FLIGHT)
  ) u_inflight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid),
      .push_ready_o (push_ready),
      .push_i       (push_entry),
      .mark_valid_i (mark_valid),
      .mark_all_i   (abandon_all_i),
      .mark_stream_i(abandon_stream_i),
      .pop_i        (ifq_pop_i),
      .count_o      (ifq_count_o),
      .entries_o    (ifq_entries_o)
  );

  // ---------------------------------------------------------------------------
  // Slice QP responses
  // ---------------------------------------------------------------------------
  akb_fifo #(
      .WIDTH(SqpW),
      .DEPTH(SqpDepth)
  ) u_sqp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(resp_valid_i),
      .push_ready_o(resp_ready_o),
      .push_data_i (resp_i),
      .pop_valid_o (sqp_axis_tvalid_o),
      .pop_ready_i (sqp_axis_tready_i),
      .pop_data_o  (sqp_axis_tdata_o),
      .empty_o     (sqp_empty)
  );

  assign idle_o = (req_state_q == REQ_IDLE) && (abandon_state_q == ABANDON_IDLE) && sqp_empty;

  // checks
  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_KNOWN(a_req_valid_known, req_axis_tvalid_i, clk_i, rst_ni)
  `AKB_ASSERT(a_req_data_known, req_take |-> !$isunknown(req_axis_tdata_i), clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_req, req_axis_tvalid_i, req_axis_tready_o, req_axis_tdata_i, clk_i,
                        rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_job, job_valid_o, job_ready_i, job_o, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_slice, slice_valid_o, slice_ready_i, slice_o, clk_i, rst_ni)
  `AKB_ASSERT(a_plan_when_asked, plan_valid_i |-> req_state_q == REQ_PLAN, clk_i, rst_ni)
  `AKB_ASSERT(a_two_in_flight, req_state_q != REQ_IDLE && stream_ok |-> in_flight <= MaxInFlight,
              clk_i, rst_ni)
  `AKB_ASSERT(a_later_joins_open, dispatch && !error_q && !req_q.first_slice |-> stream_open,
              clk_i, rst_ni)
  `AKB_ASSERT(a_first_opens_closed, dispatch && !error_q && req_q.first_slice |-> !stream_open,
              clk_i, rst_ni)
  `AKB_ASSERT(a_one_push, !(synthetic_push && dispatch), clk_i, rst_ni)
  `AKB_ASSERT(a_command_held, abandon_state_q != ABANDON_IDLE |-> abandon_valid_i, clk_i, rst_ni)
  `AKB_ASSERT(a_command_stable, abandon_state_q != ABANDON_IDLE |-> $stable({abandon_all_i,
                                                                             abandon_stream_i}),
              clk_i, rst_ni)

  `AKB_COVER(c_inflight_full, req_state_q == REQ_DISPATCH && dispatch_allowed && !push_ready,
             clk_i, rst_ni)
  `AKB_COVER(c_two_picture_wait, req_state_q == REQ_WAIT && in_flight >= MaxInFlight, clk_i, rst_ni)
  `AKB_COVER(
      c_cmd_busy_commit,
      commit_write_i && (32'(query_stream_i) < NUM_STREAMS) && (open_q[IdxW'(query_stream_i)] || issued_q[IdxW'(query_stream_i)] != done_count_i[IdxW'(query_stream_i)]),
      clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
