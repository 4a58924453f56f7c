// Proof harness of akb_rc_inflight: order, count, abandon marks and zero slots
module rc_inflight_fv
  import akb_rc_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned TAG_WIDTH = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 push_valid_i,
    input logic                 push_stream_i,
    input logic [TAG_WIDTH-1:0] push_tag_i,
    input logic                 push_abandoned_i,
    input logic                 mark_valid_i,
    input logic                 mark_all_i,
    input stream_t              mark_stream_i,
    input logic                 pop_i,
    input logic                 pick_i
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  // Entries carry a stream bit and a tag only. The queue moves every field
  // alike, so the other fields are held at zero.
  rc_inflight_t push_entry;

  always_comb begin
    push_entry           = '0;
    push_entry.stream    = StreamW'(push_stream_i);
    push_entry.first_mb  = MbW'(push_tag_i);
    push_entry.abandoned = push_abandoned_i;
  end

  logic                                push_ready;
  logic         [CountWidth-1:0]       count;
  rc_inflight_t [     DEPTH-1:0]       entries;

  akb_rc_inflight #(
      .DEPTH(DEPTH)
  ) u_inflight (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_ready_o (push_ready),
      .push_i       (push_entry),
      .mark_valid_i (mark_valid_i),
      .mark_all_i   (mark_all_i),
      .mark_stream_i(mark_stream_i),
      .pop_i        (pop_i),
      .count_o      (count),
      .entries_o    (entries)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic push;

  assign push = push_valid_i && push_ready;

  // Shadow occupancy, and one entry picked by pick_i with the count of
  // entries ahead of it. Any push can be the picked one, so the checks on it
  // cover every entry.
  logic [CountWidth-1:0] count_q;
  logic                  tracked_q;
  rc_inflight_t          entry_q;
  logic [CountWidth-1:0] ahead_q;

  // the picked entry's stream or every stream
  logic mark_hits;

  assign mark_hits = mark_valid_i && (mark_all_i || (mark_stream_i == entry_q.stream));

  always_comb begin
    if (rst_ni && pop_i) assume (count_q != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      tracked_q <= 1'b0;
      entry_q   <= '0;
      ahead_q   <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop_i);
      if (tracked_q && mark_hits) begin
        entry_q.abandoned <= 1'b1;
      end
      if (tracked_q && pop_i) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (!tracked_q && push && pick_i) begin
        tracked_q <= 1'b1;
        entry_q   <= push_entry;
        ahead_q   <= count_q - CountWidth'(pop_i);
      end
    end
  end

  // checks
  always_comb begin
    if (rst_ni) begin
      assert (count_q <= CountWidth'(DEPTH));
      assert (count == count_q);
      assert (push_ready == (count_q != CountWidth'(DEPTH)));
      for (int i = 0; i < DEPTH; i++) begin
        if (CountWidth'(i) >= count_q) assert (entries[i] == '0);
      end
      if (tracked_q) begin
        assert (ahead_q < count_q);
        assert (entries[ahead_q] == entry_q);
      end
    end
  end

endmodule
