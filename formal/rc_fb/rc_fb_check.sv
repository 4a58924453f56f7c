// Record accounting of akb_rc_fb, bound in
module rc_fb_check
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS      = 2,
    parameter int unsigned SLICES_IN_FLIGHT = 2,
    localparam int unsigned CountW = $clog2(SLICES_IN_FLIGHT + 1)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        stat_axis_tvalid_i,
    input logic                        stat_axis_tready_o,
    input logic                        in_valid,
    input logic                        in_ready,
    input logic                        d_load,
    input logic                        d_valid_q,
    input logic                        d_partial_q,
    input logic [SLICES_IN_FLIGHT-1:0] d_fit_q,
    input logic                        record_done,
    input logic                        retire,
    input logic                        retire_skip,
    input logic                        take_slice,
    input rc_stat_slice_t              d_slice,
    input logic                        ifq_pop_o,
    input logic [CountW-1:0]           ifq_count_i,
    input rc_inflight_t                head,
    input logic                        comp_valid_o,
    input logic                        comp_ready_i,
    input rc_comp_job_t                comp_o,
    input logic [PosW-1:0]             position_o,
    input logic                        settled_o,
    input logic [NUM_STREAMS-1:0][1:0] done_count_o
);

  typedef logic [PosW-1:0] pos_t;

  logic taken;
  logic job_out;
  logic head_last;

  assign taken = stat_axis_tvalid_i && stat_axis_tready_o;
  assign job_out = comp_valid_o && comp_ready_i;
  assign head_last = head.last_slice && !head.error;

  // ---------------------------------------------------------------------------
  // Records taken and counted
  // ---------------------------------------------------------------------------
  pos_t       taken_q;
  logic [1:0] queued_q;
  pos_t       in_unit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q  <= '0;
      queued_q <= '0;
    end else begin
      taken_q  <= taken_q + PosW'(taken);
      queued_q <= queued_q + 2'(taken) - 2'(d_load && in_valid);
    end
  end

  assign in_unit = PosW'(queued_q) + PosW'(d_valid_q);

  always_comb begin
    if (rst_ni) begin
      assert (queued_q <= 2'd2);
      assert (in_valid == (queued_q != '0));
      assert (in_ready == (queued_q != 2'd2));
      assert (taken_q - position_o == in_unit);
      assert (taken_q - position_o <= PosW'(3));
    end
  end

  // ---------------------------------------------------------------------------
  // Position of the completion jobs
  // ---------------------------------------------------------------------------
  // Positions wrap, so "not below" is taken along the way from the last job's
  // position to the records taken. We assume fewer than 2**PosW - 4 records
  // between two jobs, because past that the position repeats.
  pos_t last_job_q;
  pos_t counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_job_q <= '0;
    end else if (job_out) begin
      last_job_q <= comp_o.position;
    end
  end

  assign counted = position_o + PosW'(d_partial_q);

  always_comb begin
    if (rst_ni) begin
      assume (!(taken && (taken_q - last_job_q >= ~PosW'(4))));
    end
  end

  always_comb begin
    if (rst_ni && job_out) begin
      assert (comp_o.position - last_job_q <= taken_q - last_job_q);
    end
  end

  // invariants that make the induction go through
  always_comb begin
    if (rst_ni) begin
      assert (!d_partial_q || d_valid_q);
      assert (counted - last_job_q <= taken_q - last_job_q);
      if (comp_valid_o) begin
        assert (comp_o.position - last_job_q <= counted - last_job_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion jobs against last-slice retirements
  // ---------------------------------------------------------------------------
  logic [NUM_STREAMS-1:0][1:0] retired_q;
  logic [NUM_STREAMS-1:0][1:0] left_q;
  logic fresh_q;
  stream_t fresh_stream_q;
  logic comp_valid_q;
  logic job_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q      <= '0;
      left_q         <= '0;
      fresh_q        <= 1'b0;
      fresh_stream_q <= '0;
      comp_valid_q   <= 1'b0;
      job_out_q      <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (ifq_pop_o && head_last && (head.stream == StreamW'(s))) begin
          retired_q[s] <= retired_q[s] + 2'd1;
        end
        if (job_out && (comp_o.stream == StreamW'(s))) begin
          left_q[s] <= left_q[s] + 2'd1;
        end
      end
      fresh_q        <= ifq_pop_o && head_last;
      fresh_stream_q <= head.stream;
      comp_valid_q   <= comp_valid_o;
      job_out_q      <= job_out;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a new job in the output register came from a last-slice retirement
      if (comp_valid_o && (!comp_valid_q || job_out_q)) begin
        assert (fresh_q);
        assert (comp_o.stream == fresh_stream_q);
      end
      if (fresh_q) assert (comp_valid_o);
      if (ifq_pop_o) assert (ifq_count_i != '0);
      if (!d_valid_q) assert (d_fit_q == '0);
      for (int i = 0; i < SLICES_IN_FLIGHT; i++) begin
        if (CountW'(i) >= ifq_count_i) assert (!d_fit_q[i]);
      end
      if (ifq_pop_o && head_last) assert (!comp_valid_o || comp_ready_i);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        assert (done_count_o[s] == retired_q[s]);
        assert (done_count_o[s] ==
                left_q[s] + 2'(comp_valid_o && (comp_o.stream == StreamW'(s))));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rejected slices
  // ---------------------------------------------------------------------------
  // A rejected record closing its picture makes an aborted job, whatever its
  // aborted bit.
  logic rejected_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rejected_last_q <= 1'b0;
    end else begin
      rejected_last_q <= retire && take_slice && head_last && d_slice.rejected;
    end
  end

  always_comb begin
    if (rst_ni && rejected_last_q) begin
      assert (comp_valid_o);
      assert (comp_o.aborted);
    end
  end

  // ---------------------------------------------------------------------------
  // Settled
  // ---------------------------------------------------------------------------
  // A record is partly processed from its first retirement that does not
  // finish it until it counts into the position.
  logic begun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begun_q <= 1'b0;
    end else if (record_done) begin
      begun_q <= 1'b0;
    end else if (retire && retire_skip) begin
      begun_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (begun_q == d_partial_q);
      if (settled_o) begin
        assert (!begun_q);
        assert (!comp_valid_o);
        assert (position_o - last_job_q <= taken_q - last_job_q);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (retire && begun_q);
      cover (rejected_last_q && !d_slice.aborted);
      cover (job_out && (comp_o.position == position_o + PosW'(1)));
      cover (settled_o && (last_job_q == PosW'(2)) && (done_count_o[1] == 2'd2));
    end
  end

endmodule
