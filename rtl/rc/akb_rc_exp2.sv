// Fixed-point exp2 of a log with 8 fraction bits
//
// The fraction picks a 15-bit mantissa from the table and the integer part
// shifts it. Negative logs give zero, and an integer part of 32 or more
// saturates.
// Purely combinational; callers register around it.
module akb_rc_exp2
  import akb_rc_pkg::*;
(
    input  log_t        y_i,
    output logic [31:0] value_o
);

  localparam int unsigned WideW = 15 + 31;

  logic [LogW-9:0] whole;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WideW-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] value;

  assign whole = y_i[LogW-1:8];
  assign shifted = WideW'(Exp2Table[y_i[7:2]]) << whole[4:0];
  assign value = shifted[45:14];

  always_comb begin
    if (y_i[LogW-1]) begin
      value_o = '0;
    end else if (whole >= (LogW - 8)'(32)) begin
      value_o = '1;
    end else begin
      value_o = value;
    end
  end

endmodule
