// Slice contexts and macroblock position for the ingress
//
// Holds the two slice contexts, allocates one for each descriptor and frees it
// once both consumers have released it, or at once when the descriptor fails
// its checks. It also tracks the address and column of the next macroblock;
// the column of first_mb_in_slice comes from a restoring division by the
// width, one quotient bit a cycle, which is skipped when the slice starts in
// the first row.

`include "akb_assert.svh"

module akb_ingress_slice
  import akb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // allocation and release
    input  logic alloc_i,
    output logic alloc_idx_o,
    output logic free_o,
    input  logic cancel_i,
    input  logic cancel_idx_i,
    input  logic hdr_release_i,
    input  logic hdr_release_idx_i,
    input  logic res_release_i,
    input  logic res_release_idx_i,

    // descriptor beats that passed stage 0
    input logic                       desc0_i,
    input logic                       desc0_idx_i,
    input slice_desc0_t               desc0_data_i,
    input slice_kind_e                kind_i,
    input logic                       idr_i,
    input logic                       cabac_i,
    input logic signed  [        7:0] slice_qp_i,
    input logic         [MbAddrW-1:0] pic_size_i,
    input logic                       desc1_i,
    input logic                       desc1_idx_i,
    input slice_desc1_t               desc1_data_i,

    // macroblock position
    input  logic               mb_next_i,
    output logic [MbAddrW-1:0] mb_addr_o,
    output logic [ MbDimW-1:0] col_o,
    output logic [MbAddrW-1:0] first_mb_o,
    output logic [MbAddrW-1:0] top_first_mb_o,
    output logic               ready_o,
    output logic               busy_o,

    output slice_ctx_t [NumSliceCtx-1:0] slice_ctx_o
);

  localparam int unsigned DivSteps = MbAddrW;
  localparam int unsigned DivCountW = $clog2(DivSteps + 1);

  slice_ctx_t [NumSliceCtx-1:0] ctx_q;
  logic       [NumSliceCtx-1:0] busy;
  // the slice contexts read only the busy flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumSliceCtx-1:0] freed;
  logic       [NumSliceCtx-1:0] hdr_done;
  logic       [NumSliceCtx-1:0] res_done;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                         desc_ok_q;
  logic                         ready_q;
  logic       [    MbAddrW-1:0] mb_addr_q;
  logic       [     MbDimW-1:0] col_q;
  logic       [     MbDimW-1:0] width_minus1_q;
  logic       [    MbAddrW-1:0] first_mb_q;
  logic       [    MbAddrW-1:0] top_first_mb_q;
  logic                         div_busy_q;
  logic       [  DivCountW-1:0] div_count_q;
  logic       [    MbAddrW-1:0] div_num_q;
  logic       [       MbDimW:0] div_den_q;
  logic       [     MbDimW-1:0] div_rem_q;
  logic       [       MbDimW:0] div_trial;
  logic       [     MbDimW-1:0] div_diff;
  logic       [       MbDimW:0] width;

  assign free_o      = !(&busy);
  assign alloc_idx_o = busy[0];

  // context state
  akb_release_join #(
      .ENTRIES(NumSliceCtx)
  ) u_release (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_i           (alloc_i),
      .take_idx_i       (alloc_idx_o),
      // a descriptor that fails its checks sends nothing, so nothing releases it
      .drop_i           (cancel_i),
      .drop_idx_i       (cancel_idx_i),
      .hdr_release_i    (hdr_release_i),
      .hdr_release_idx_i(hdr_release_idx_i),
      .res_release_i    (res_release_i),
      .res_release_idx_i(res_release_idx_i),
      .busy_o           (busy),
      .freed_o          (freed),
      .hdr_done_o       (hdr_done),
      .res_done_o       (res_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else begin
      if (desc0_i) begin
        ctx_q[desc0_idx_i].d0              <= desc0_data_i;
        ctx_q[desc0_idx_i].kind            <= kind_i;
        ctx_q[desc0_idx_i].idr             <= idr_i;
        ctx_q[desc0_idx_i].cabac           <= cabac_i;
        ctx_q[desc0_idx_i].slice_qp        <= slice_qp_i;
        ctx_q[desc0_idx_i].pic_size_in_mbs <= pic_size_i;
      end
      if (desc1_i) begin
        ctx_q[desc1_idx_i].d1 <= desc1_data_i;
      end
    end
  end

  assign slice_ctx_o = ctx_q;

  // macroblock position
  assign width       = {1'b0, desc0_data_i.pic_width_in_mbs_minus1} + 11'd1;
  assign div_trial   = {div_rem_q, div_num_q[MbAddrW-1]};
  assign div_diff    = MbDimW'(div_trial - div_den_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q     <= 1'b0;
      div_count_q    <= '0;
      div_num_q      <= '0;
      div_den_q      <= '0;
      div_rem_q      <= '0;
      mb_addr_q      <= '0;
      col_q          <= '0;
      width_minus1_q <= '0;
      first_mb_q     <= '0;
      top_first_mb_q <= '0;
    end else if (desc0_i) begin
      first_mb_q     <= desc0_data_i.first_mb_in_slice;
      top_first_mb_q <= desc0_data_i.first_mb_in_slice + MbAddrW'(width);
      mb_addr_q      <= desc0_data_i.first_mb_in_slice;
      width_minus1_q <= desc0_data_i.pic_width_in_mbs_minus1;
      div_den_q      <= width;
      div_num_q      <= desc0_data_i.first_mb_in_slice;
      div_rem_q      <= '0;
      div_count_q    <= DivCountW'(DivSteps);
      // first row: the column is the address
      div_busy_q     <= (desc0_data_i.first_mb_in_slice >= MbAddrW'(width));
      col_q          <= MbDimW'(desc0_data_i.first_mb_in_slice);
    end else if (div_busy_q) begin
      div_num_q   <= div_num_q << 1;
      div_count_q <= div_count_q - DivCountW'(1);
      div_rem_q   <= (div_trial >= div_den_q) ? div_diff : MbDimW'(div_trial);
      if (div_count_q == DivCountW'(1)) begin
        div_busy_q <= 1'b0;
        col_q      <= (div_trial >= div_den_q) ? div_diff : MbDimW'(div_trial);
      end
    end else if (mb_next_i) begin
      mb_addr_q <= mb_addr_q + MbAddrW'(1);
      col_q     <= (col_q == width_minus1_q) ? '0 : col_q + MbDimW'(1);
    end
  end

  // the first macroblock waits for the second descriptor beat and the column
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ok_q <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      if (alloc_i) begin
        desc_ok_q <= 1'b0;
      end else if (desc1_i) begin
        desc_ok_q <= 1'b1;
      end
      ready_q <= !alloc_i && desc_ok_q && !div_busy_q;
    end
  end

  assign mb_addr_o      = mb_addr_q;
  assign col_o          = col_q;
  assign first_mb_o     = first_mb_q;
  assign top_first_mb_o = top_first_mb_q;
  assign ready_o        = ready_q;
  assign busy_o         = div_busy_q;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_alloc_free, alloc_i |-> free_o, clk_i, rst_ni)
  `AKB_ASSERT(a_no_step_while_dividing, mb_next_i |-> !div_busy_q && !desc0_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
