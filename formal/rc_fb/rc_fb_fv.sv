// Proof top of akb_rc_fb: a small in-flight queue around the unit; the
// checkers are bound in
module rc_fb_fv
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS      = 2,
    parameter int unsigned SLICES_IN_FLIGHT = 2
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic [StatInW-1:0] stat_axis_tdata_i,
    input logic               stat_axis_tvalid_i,
    input logic               push_valid_i,
    input logic               push_stream_i,
    input logic [        1:0] push_first_mb_i,
    input logic [        1:0] push_slice_mbs_i,
    input logic               push_first_slice_i,
    input logic               push_last_slice_i,
    input logic               push_error_i,
    input logic               push_synthetic_i,
    input logic               mark_valid_i,
    input logic               mark_all_i,
    input logic               mark_stream_i,
    input logic               sums_valid_i,
    input rc_sums_t           sums_i,
    input logic               comp_ready_i,
    input logic               comp_pending_i,
    input logic               snap_valid_i,
    input rc_snap_req_t       snap_req_i,
    input logic               plan_snap_take_i,
    input rc_snap_req_t       plan_snap_req_i
);

  localparam int unsigned Depth = SLICES_IN_FLIGHT;
  localparam int unsigned CountW = $clog2(SLICES_IN_FLIGHT + 1);

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // ---------------------------------------------------------------------------
  // In-flight queue
  // ---------------------------------------------------------------------------
  // Head-aligned as in akb_rc_inflight. Entries are pushed with small
  // macroblock ranges, and a synthetic entry comes abandoned, as the request
  // unit pushes it.
  rc_inflight_t [Depth-1:0] entries_q;
  logic [CountW-1:0] count_q;
  rc_inflight_t push_entry;
  logic push;
  logic pop;

  always_comb begin
    push_entry             = '0;
    push_entry.stream      = StreamW'(push_stream_i);
    push_entry.first_mb    = MbW'(push_first_mb_i);
    push_entry.slice_mbs   = MbW'(push_slice_mbs_i);
    push_entry.first_slice = push_first_slice_i;
    push_entry.last_slice  = push_last_slice_i || push_synthetic_i;
    push_entry.error       = push_error_i && !push_synthetic_i;
    push_entry.synthetic   = push_synthetic_i;
    push_entry.abandoned   = push_synthetic_i;
  end

  assign push = push_valid_i && (count_q != CountW'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      count_q   <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        rc_inflight_t entry;
        entry = entries_q[i];
        if (mark_valid_i && (CountW'(i) < count_q) &&
            (mark_all_i || (entry.stream == StreamW'(mark_stream_i)))) begin
          entry.abandoned = 1'b1;
        end
        if (pop) begin
          if (i > 0) entries_q[i-1] <= entry;
          if (i == Depth - 1) entries_q[i] <= '0;
        end else begin
          entries_q[i] <= entry;
        end
      end
      if (push) begin
        entries_q[count_q-CountW'(pop)] <= push_entry;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Feedback unit
  // ---------------------------------------------------------------------------
  logic                        stat_axis_tready;
  logic                        sums_ready;
  logic                        comp_valid;
  rc_comp_job_t                comp;
  logic                        snap_ready;
  logic                        snap_rvalid;
  rc_snap_t                    snap;
  logic                        plan_snap_ready;
  rc_snap_t                    plan_snap;
  logic                        plan_snap_lost;
  logic [PosW-1:0]             position;
  logic                        settled;
  logic [NUM_STREAMS-1:0][1:0] done_count;
  rc_err_event_t [1:0]         err;
  logic                        ev_lost;
  logic                        idle;

  akb_rc_fb #(
      .NUM_STREAMS     (NUM_STREAMS),
      .SLICES_IN_FLIGHT(SLICES_IN_FLIGHT)
  ) u_fb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .stat_axis_tdata_i (stat_axis_tdata_i),
      .stat_axis_tvalid_i(stat_axis_tvalid_i),
      .stat_axis_tready_o(stat_axis_tready),
      .ifq_count_i       (count_q),
      .ifq_entries_i     (entries_q),
      .ifq_pop_o         (pop),
      .sums_valid_i      (sums_valid_i),
      .sums_ready_o      (sums_ready),
      .sums_i            (sums_i),
      .comp_valid_o      (comp_valid),
      .comp_ready_i      (comp_ready_i),
      .comp_o            (comp),
      .comp_pending_i    (comp_pending_i),
      .snap_valid_i      (snap_valid_i),
      .snap_ready_o      (snap_ready),
      .snap_req_i        (snap_req_i),
      .snap_rvalid_o     (snap_rvalid),
      .snap_o            (snap),
      .plan_snap_ready_o (plan_snap_ready),
      .plan_snap_take_i  (plan_snap_take_i),
      .plan_snap_req_i   (plan_snap_req_i),
      .plan_snap_o       (plan_snap),
      .plan_snap_lost_o  (plan_snap_lost),
      .position_o        (position),
      .settled_o         (settled),
      .done_count_o      (done_count),
      .err_o             (err),
      .ev_lost_o         (ev_lost),
      .idle_o            (idle)
  );

  // the engine takes a plan's snapshot only when the port is free
  always_comb begin
    if (rst_ni) assume (!plan_snap_take_i || plan_snap_ready);
  end

  // queue model: slots past the count stay zero
  always_comb begin
    if (rst_ni) begin
      assert (count_q <= CountW'(Depth));
      for (int i = 0; i < Depth; i++) begin
        if (CountW'(i) >= count_q) assert (entries_q[i] == '0);
      end
    end
  end

endmodule
