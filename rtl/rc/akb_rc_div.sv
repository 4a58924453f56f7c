// Radix-4 sequential divider
//
// The operands are registered on the start cycle, the next cycle checks the
// range, and the quotient of DIV_QUO_W bits (long) or half that (short) then
// comes two bits per cycle. A numerator at or past the quotient's range
// saturates to all ones and a negative one gives zero.
module akb_rc_div #(
    parameter int unsigned DIV_NUM_W = 36,
    parameter int unsigned DIV_DEN_W = 18,
    parameter int unsigned DIV_QUO_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        start_i,
    input  logic                        long_i,
    input  logic signed [DIV_NUM_W-1:0] num_i,
    input  logic        [DIV_DEN_W-1:0] den_i,
    output logic        [DIV_QUO_W-1:0] quot_o,
    output logic                        busy_o
);

  `include "akb_assert.svh"

  localparam int unsigned RemW = DIV_DEN_W + 2;
  localparam int unsigned ShortW = DIV_QUO_W / 2;
  localparam int unsigned CountW = $clog2(DIV_QUO_W / 2 + 1);

  logic prep_q;
  logic [CountW-1:0] count_q;
  logic long_q;
  logic sat_q;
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
  assign limit = long_q ? (DIV_NUM_W'(den_q) << DIV_QUO_W) : (DIV_NUM_W'(den_q) << ShortW);
  assign num_over = !num_negative && (num_q >= limit);

  // four times the remainder plus the next two numerator bits
  assign partial = {rem_q[RemW-3:0], low_q[DIV_QUO_W-1-:2]};
  assign minus1 = {1'b0, partial} - {1'b0, den1_q};
  assign minus2 = {1'b0, partial} - {1'b0, den2_q};
  assign minus3 = {1'b0, partial} - {1'b0, den3_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q  <= 1'b0;
      count_q <= '0;
    end else begin
      prep_q <= start_i;
      if (prep_q) begin
        count_q <= long_q ? CountW'(DIV_QUO_W / 2) : CountW'(ShortW / 2);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      num_q  <= num_i;
      den_q  <= den_i;
      long_q <= long_i;
    end
    if (prep_q) begin
      sat_q  <= num_over;
      quot_q <= '0;
      den1_q <= RemW'(den_q);
      den2_q <= RemW'(den_q) << 1;
      den3_q <= RemW'(den_q) + (RemW'(den_q) << 1);
      if (num_negative || num_over) begin
        rem_q <= '0;
        low_q <= '0;
      end else if (long_q) begin
        rem_q <= RemW'(num_q >> DIV_QUO_W);
        low_q <= num_q[DIV_QUO_W-1:0];
      end else begin
        rem_q <= RemW'(num_q >> ShortW);
        low_q <= {num_q[ShortW-1:0], ShortW'(0)};
      end
    end else if (count_q != '0) begin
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
    if (!sat_q) begin
      quot_o = quot_q;
    end else if (long_q) begin
      quot_o = '1;
    end else begin
      quot_o = DIV_QUO_W'({ShortW{1'b1}});
    end
  end

  assign busy_o = prep_q || (count_q != '0);

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_start_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `AKB_ASSERT(a_rem_below_den, (count_q != '0) && (den1_q != '0) |-> rem_q < den1_q, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
