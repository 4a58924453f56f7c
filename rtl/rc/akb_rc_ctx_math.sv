// Shared arithmetic of the context engine
//
// LOG2 and EXP2 are combinational here, and the engine registers around
// them. The multiplier takes a new pair every cycle and gives the product
// three cycles later. The divider registers its operands, spends one cycle
// on the range check and then gives a rounded-down quotient of 8 or 16 bits
// two bits per cycle, saturating to all ones and giving zero for a negative
// numerator.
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
  localparam int unsigned RemW = DIV_DEN_W + 2;
  localparam int unsigned ShortW = DIV_QUO_W / 2;
  localparam int unsigned CountW = $clog2(DIV_QUO_W / 2 + 1);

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
  logic div_prep_q;
  logic [CountW-1:0] div_count_q;
  logic div_long_q;
  logic div_sat_q;
  logic [DIV_NUM_W-1:0] num_q;
  logic [DIV_DEN_W-1:0] den_q;
  logic [RemW-1:0] rem_q;
  logic [DIV_QUO_W-1:0] low_q;
  logic [DIV_QUO_W-1:0] quot_q;
  logic [RemW-1:0] den1_q;
  logic [RemW-1:0] den2_q;
  logic [RemW-1:0] den3_q;
  logic [DIV_NUM_W-1:0] limit;
  logic num_negative;
  logic num_over;
  logic [RemW-1:0] partial;
  logic [RemW:0] minus1;
  logic [RemW:0] minus2;
  logic [RemW:0] minus3;

  // range check of the registered operands
  assign num_negative = num_q[DIV_NUM_W-1];
  assign limit = div_long_q ? (DIV_NUM_W'(den_q) << DIV_QUO_W) : (DIV_NUM_W'(den_q) << ShortW);
  assign num_over = !num_negative && (num_q >= limit);

  // four times the remainder plus the next two numerator bits
  assign partial = {rem_q[RemW-3:0], low_q[DIV_QUO_W-1-:2]};
  assign minus1 = {1'b0, partial} - {1'b0, den1_q};
  assign minus2 = {1'b0, partial} - {1'b0, den2_q};
  assign minus3 = {1'b0, partial} - {1'b0, den3_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_prep_q  <= 1'b0;
      div_count_q <= '0;
    end else begin
      div_prep_q <= div_start_i;
      if (div_prep_q) begin
        div_count_q <= div_long_q ? CountW'(DIV_QUO_W / 2) : CountW'(ShortW / 2);
      end else if (div_count_q != '0) begin
        div_count_q <= div_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_start_i) begin
      num_q <= div_num_i;
      den_q <= div_den_i;
      div_long_q <= div_long_i;
    end
    if (div_prep_q) begin
      div_sat_q <= num_over;
      quot_q <= '0;
      den1_q <= RemW'(den_q);
      den2_q <= RemW'(den_q) << 1;
      den3_q <= RemW'(den_q) + (RemW'(den_q) << 1);
      if (num_negative || num_over) begin
        rem_q <= '0;
        low_q <= '0;
      end else if (div_long_q) begin
        rem_q <= RemW'(num_q >> DIV_QUO_W);
        low_q <= num_q[DIV_QUO_W-1:0];
      end else begin
        rem_q <= RemW'(num_q >> ShortW);
        low_q <= {num_q[ShortW-1:0], ShortW'(0)};
      end
    end else if (div_count_q != '0) begin
      low_q <= low_q << 2;
      if (!minus3[RemW]) begin
        rem_q  <= minus3[RemW-1:0];
        quot_q <= {quot_q[DIV_QUO_W-3:0], 2'd3};
      end else if (!minus2[RemW]) begin
        rem_q  <= minus2[RemW-1:0];
        quot_q <= {quot_q[DIV_QUO_W-3:0], 2'd2};
      end else if (!minus1[RemW]) begin
        rem_q  <= minus1[RemW-1:0];
        quot_q <= {quot_q[DIV_QUO_W-3:0], 2'd1};
      end else begin
        rem_q  <= partial;
        quot_q <= {quot_q[DIV_QUO_W-3:0], 2'd0};
      end
    end
  end

  always_comb begin
    if (!div_sat_q) begin
      div_quot_o = quot_q;
    end else if (div_long_q) begin
      div_quot_o = '1;
    end else begin
      div_quot_o = DIV_QUO_W'({ShortW{1'b1}});
    end
  end

  assign div_busy_o = div_prep_q || (div_count_q != '0);

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_div_start_idle, div_start_i |-> !div_busy_o, clk_i, rst_ni)
  `AKB_ASSERT(a_rem_below_den, (div_count_q != '0) && (den1_q != '0) |-> rem_q < den1_q, clk_i,
              rst_ni)
  `AKB_ASSERT_KNOWN(a_mul_valid_known, mul_valid_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_div_start_known, div_start_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
