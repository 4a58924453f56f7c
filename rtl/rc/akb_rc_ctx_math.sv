// Shared arithmetic of the context engine
//
// LOG2 and EXP2 are combinational here, and the engine registers around
// them. The multiplier takes a new pair every cycle and gives the product
// three cycles later. The divider (akb_rc_div) gives a rounded-down quotient
// of 8 bits for plans and 16 bits for completions.
module akb_rc_ctx_math
  import akb_rc_pkg::*;
#(
    parameter int unsigned MUL_A_W   = 10,
    parameter int unsigned MUL_B_W   = 24,
    parameter int unsigned MUL_P_W   = 35,
    parameter int unsigned DIV_NUM_W = 36,
    parameter int unsigned DIV_DEN_W = 18,
    parameter int unsigned DIV_QUO_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // LOG2 and EXP2
    input  logic [CpbW-1:0] log_x_i,
    output logic [    13:0] log_o,
    input  log_t            exp_y_i,
    output logic [    31:0] exp_o,

    // multiplier
    input  logic                      mul_valid_i,
    input  logic        [MUL_A_W-1:0] mul_a_i,
    input  logic signed [MUL_B_W-1:0] mul_b_i,
    output logic signed [MUL_P_W-1:0] mul_p_o,

    // divider
    input  logic                        div_start_i,
    input  logic                        div_long_i,
    input  logic signed [DIV_NUM_W-1:0] div_num_i,
    input  logic        [DIV_DEN_W-1:0] div_den_i,
    output logic        [DIV_QUO_W-1:0] div_quot_o,
    output logic                        div_busy_o
);

  `include "akb_assert.svh"

  localparam int unsigned HalfW = MUL_A_W / 2;
  localparam int unsigned PartW = MUL_B_W + HalfW + 1;

  akb_rc_log2 #(
      .IN_W(CpbW)
  ) u_log2 (
      .x_i  (log_x_i),
      .log_o(log_o)
  );

  akb_rc_exp2 u_exp2 (
      .y_i    (exp_y_i),
      .value_o(exp_o)
  );

  // multiplier: operands, two half products, sum
  logic mul_stage1_q;
  logic mul_stage2_q;
  logic [MUL_A_W-1:0] mul_a_q;
  logic signed [MUL_B_W-1:0] mul_b_q;
  logic signed [PartW-1:0] part_lo_q;
  logic signed [PartW-1:0] part_hi_q;
  logic signed [MUL_P_W-1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_stage1_q <= 1'b0;
      mul_stage2_q <= 1'b0;
    end else begin
      mul_stage1_q <= mul_valid_i;
      mul_stage2_q <= mul_stage1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_i) begin
      mul_a_q <= mul_a_i;
      mul_b_q <= mul_b_i;
    end
    if (mul_stage1_q) begin
      part_lo_q <= PartW'($signed({1'b0, mul_a_q[HalfW-1:0]})) * PartW'(mul_b_q);
      part_hi_q <= PartW'($signed({1'b0, mul_a_q[MUL_A_W-1:HalfW]})) * PartW'(mul_b_q);
    end
    if (mul_stage2_q) begin
      product_q <= MUL_P_W'(part_lo_q) + (MUL_P_W'(part_hi_q) <<< HalfW);
    end
  end

  assign mul_p_o = product_q;

  // divider
  akb_rc_div #(
      .DIV_NUM_W(DIV_NUM_W),
      .DIV_DEN_W(DIV_DEN_W),
      .DIV_QUO_W(DIV_QUO_W)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start_i),
      .long_i (div_long_i),
      .num_i  (div_num_i),
      .den_i  (div_den_i),
      .quot_o (div_quot_o),
      .busy_o (div_busy_o)
  );

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_KNOWN(a_mul_valid_known, mul_valid_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
