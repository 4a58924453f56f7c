// Occupancy flags of the unit's input queue, bound in
module rc_fb_queue_check #(
    parameter  int unsigned DEPTH = 2,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  rst_ni,
    input logic [CountWidth-1:0] count_q,
    input logic                  full_q,
    input logic                  empty_q
);

  always_comb begin
    if (rst_ni) begin
      assert (count_q <= CountWidth'(DEPTH));
      assert (full_q == (count_q == CountWidth'(DEPTH)));
      assert (empty_q == (count_q == '0));
    end
  end

endmodule
