// Fixed-point log2 with 8 fraction bits
//
// The integer part is the position of the leading one, and the fraction is
// looked up from the six bits that follow it. Zero reads as one, so its log
// is zero. Purely combinational; callers register around it.
module akb_rc_log2
  import akb_rc_pkg::*;
#(
    parameter int unsigned IN_W = 40
) (
    input  logic [IN_W-1:0] x_i,
    output logic [    13:0] log_o
);

  localparam int unsigned MsbW = 6;
  localparam int unsigned PadW = IN_W + 6;

  logic [MsbW-1:0] msb;
  logic [PadW-1:0] padded;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PadW-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] index;

  // leading one
  always_comb begin
    msb = '0;
    for (int unsigned i = 0; i < IN_W; i++) begin
      if (x_i[i]) begin
        msb = MsbW'(i);
      end
    end
  end

  // six bits below the leading one
  assign padded = {x_i, 6'd0};
  assign aligned = padded >> msb;
  assign index = aligned[5:0];

  assign log_o = {msb[5:0], Log2Table[index]};

endmodule
