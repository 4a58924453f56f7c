// Busy flags of entries released by two consumers
//
// An entry is taken with a one-cycle pulse and stays busy until the header
// path and the residual path have each released it, in either order. The store
// slots and the slice contexts both use it. A drop frees an entry at once, for
// a slice context whose descriptor failed and so will never be released.

`include "akb_assert.svh"

module akb_release_join #(
    parameter int unsigned ENTRIES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       take_i,
    input logic [$clog2(ENTRIES)-1:0] take_idx_i,
    input logic                       drop_i,
    input logic [$clog2(ENTRIES)-1:0] drop_idx_i,
    input logic                       hdr_release_i,
    input logic [$clog2(ENTRIES)-1:0] hdr_release_idx_i,
    input logic                       res_release_i,
    input logic [$clog2(ENTRIES)-1:0] res_release_idx_i,

    output logic [ENTRIES-1:0] busy_o,
    output logic [ENTRIES-1:0] freed_o,
    output logic [ENTRIES-1:0] hdr_done_o,
    output logic [ENTRIES-1:0] res_done_o
);

  localparam int unsigned IdxW = $clog2(ENTRIES);

  logic [ENTRIES-1:0] busy_q;
  logic [ENTRIES-1:0] busy_d;
  logic [ENTRIES-1:0] freed;
  logic [ENTRIES-1:0] hdr_done_q;
  logic [ENTRIES-1:0] hdr_done_d;
  logic [ENTRIES-1:0] res_done_q;
  logic [ENTRIES-1:0] res_done_d;

  // busy until both consumers have released
  always_comb begin
    busy_d     = busy_q;
    freed      = '0;
    hdr_done_d = hdr_done_q;
    res_done_d = res_done_q;
    for (int e = 0; e < ENTRIES; e++) begin
      if (hdr_release_i && (hdr_release_idx_i == IdxW'(e))) begin
        hdr_done_d[e] = 1'b1;
      end
      if (res_release_i && (res_release_idx_i == IdxW'(e))) begin
        res_done_d[e] = 1'b1;
      end
      freed[e] = hdr_done_d[e] && res_done_d[e];
      if (freed[e]) begin
        busy_d[e]     = 1'b0;
        hdr_done_d[e] = 1'b0;
        res_done_d[e] = 1'b0;
      end
      if (drop_i && (drop_idx_i == IdxW'(e))) begin
        busy_d[e] = 1'b0;
      end
      if (take_i && (take_idx_i == IdxW'(e))) begin
        busy_d[e]     = 1'b1;
        hdr_done_d[e] = 1'b0;
        res_done_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      hdr_done_q <= '0;
      res_done_q <= '0;
    end else begin
      busy_q     <= busy_d;
      hdr_done_q <= hdr_done_d;
      res_done_q <= res_done_d;
    end
  end

  assign busy_o     = busy_q;
  assign freed_o    = freed;
  assign hdr_done_o = hdr_done_q;
  assign res_done_o = res_done_q;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_hdr_release_busy, hdr_release_i |-> busy_q[hdr_release_idx_i], clk_i, rst_ni)
  `AKB_ASSERT(a_res_release_busy, res_release_i |-> busy_q[res_release_idx_i], clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_release_known, {hdr_release_i, res_release_i}, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
