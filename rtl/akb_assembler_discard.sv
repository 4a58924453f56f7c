// Assembler abort and discard control
//
// After an abort the front end hands both streams of the slice to us. We drop
// commands up to the next NAL end or NAL abort, and coder words up to the
// slice end of every slice still owed. Several slices can be owed, because a
// header abort does not wait for the coder, so the coder side is a count.

`include "akb_assert.svh"

module akb_assembler_discard
  import akb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      cmd_valid_i,
    input  cmd_kind_e cmd_kind_i,
    output logic      cmd_pop_o,
    input  logic      res_valid_i,
    input  res_kind_e res_kind_i,
    output logic      res_pop_o,

    input  logic cmd_set_i,
    input  logic res_add_i,
    output logic cmd_discard_o,
    output logic res_discard_o
);

  localparam int unsigned DiscardW = 4;

  logic discard_cmd_q, discard_cmd_d;
  logic [DiscardW-1:0] discard_res_q, discard_res_d;
  logic discarding_res;
  logic discard_res_done;

  assign discarding_res = (discard_res_q != '0);

  // commands up to the terminal one
  always_comb begin
    discard_cmd_d = discard_cmd_q;
    cmd_pop_o = 1'b0;
    if (discard_cmd_q) begin
      if (cmd_valid_i) begin
        cmd_pop_o = 1'b1;
        if (cmd_kind_i == CMD_NAL_END || cmd_kind_i == CMD_NAL_ABORT) begin
          discard_cmd_d = 1'b0;
        end
      end
    end
    if (cmd_set_i) begin
      discard_cmd_d = 1'b1;
    end
  end

  // coder words beside the command stream
  assign res_pop_o = discarding_res && res_valid_i;
  assign discard_res_done = res_pop_o && (res_kind_i == RES_SLICE_END);
  assign discard_res_d = discard_res_q + DiscardW'(res_add_i) - DiscardW'(discard_res_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_cmd_q <= 1'b0;
      discard_res_q <= '0;
    end else begin
      discard_cmd_q <= discard_cmd_d;
      discard_res_q <= discard_res_d;
    end
  end

  assign cmd_discard_o = discard_cmd_q;
  assign res_discard_o = discarding_res;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_discard_count, !(&discard_res_q), clk_i, rst_ni)
  `AKB_ASSERT(a_set_outside_discard, cmd_set_i |-> !discard_cmd_q, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
