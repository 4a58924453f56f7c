// cabac_zero_word count of a CABAC slice
//
// The bound 96 x BinCount <= 1024 x Bytes + 3 x RawMbBits x SliceMbs is
// worked out over four registered steps while the sync item travels to
// emulation prevention: two half products, their sum, the allowance and the
// difference. Once the packet length is known we hand out up to four words a
// cycle, and each word takes 3 x 1024 off what is left.

`include "akb_assert.svh"

module akb_assembler_pad
  import akb_pkg::*;
  import akb_assembler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // bin count from the coder's slice end
    input logic                 bins_load_i,
    input logic [BinCountW-1:0] bins_i,

    // slice facts from the NAL end command
    input logic                  start_i,
    input logic [RawMbBitsW-1:0] raw_bits_i,
    input logic [   MbAddrW-1:0] slice_mbs_i,

    // packet length from emulation prevention
    input logic                 wait_i,
    input logic                 ep_mark_i,
    input logic [PadBytesW-1:0] ep_bytes_i,

    input  logic       take_i,
    output logic       ready_o,
    output logic       more_o,
    output logic [2:0] words_o
);

  localparam int unsigned PadW = 44;
  localparam int unsigned PadSteps = 4;
  localparam int unsigned HalfMbsW = MbAddrW / 2;
  // a cabac_zero_word is three bytes after emulation prevention, in units of
  // 1/1024 byte as the bin bound counts them
  localparam logic signed [PadW-1:0] ZeroWordWeight = PadW'(3 * 1024);

  logic pad_ready;
  logic [2:0] pad_words;
  logic [BinCountW-1:0] bins_q;
  logic [RawMbBitsW-1:0] pad_raw_q;
  logic [MbAddrW-1:0] pad_mbs_q;
  logic [RawMbBitsW+HalfMbsW-1:0] prod_lo_q;
  logic [RawMbBitsW+HalfMbsW-1:0] prod_hi_q;
  logic [RawMbBitsW+MbAddrW-1:0] prod_q;
  logic [RawMbBitsW+MbAddrW+1:0] allow_q;
  logic [BinCountW+6:0] bins96_q;
  logic signed [PadW-1:0] need_q;
  logic [2:0] pad_step_q;
  logic pad_marked_q;
  logic [PadBytesW-1:0] pad_bytes_q;
  logic signed [PadW-1:0] pad_left_q;

  assign pad_ready = pad_marked_q && (pad_step_q == 3'(PadSteps));

  always_comb begin
    if (pad_left_q > 3 * ZeroWordWeight) pad_words = 3'd4;
    else if (pad_left_q > 2 * ZeroWordWeight) pad_words = 3'd3;
    else if (pad_left_q > ZeroWordWeight) pad_words = 3'd2;
    else pad_words = 3'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_step_q   <= '0;
      pad_marked_q <= 1'b0;
      pad_left_q   <= '0;
    end else begin
      if (start_i) begin
        pad_step_q   <= '0;
        pad_marked_q <= 1'b0;
      end else if (wait_i) begin
        if (pad_step_q != 3'(PadSteps)) pad_step_q <= pad_step_q + 3'd1;
        if (ep_mark_i) pad_marked_q <= 1'b1;
      end
      if (wait_i && pad_ready) begin
        pad_left_q <= need_q - signed'(PadW'(pad_bytes_q) << 10);
      end else if (take_i) begin
        pad_left_q <= pad_left_q - signed'(PadW'(pad_words)) * ZeroWordWeight;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bins_load_i) bins_q <= bins_i;
    if (start_i) begin
      pad_raw_q <= raw_bits_i;
      pad_mbs_q <= slice_mbs_i;
    end
    if (wait_i && ep_mark_i) pad_bytes_q <= ep_bytes_i;
    prod_lo_q <= pad_raw_q * pad_mbs_q[HalfMbsW-1:0];
    prod_hi_q <= pad_raw_q * pad_mbs_q[MbAddrW-1:HalfMbsW];
    prod_q <= (($bits(prod_q))'(prod_hi_q) << HalfMbsW) + ($bits(prod_q))'(prod_lo_q);
    allow_q <= ($bits(allow_q))'(prod_q) + (($bits(allow_q))'(prod_q) << 1);
    bins96_q <= (($bits(bins96_q))'(bins_q) << 6) + (($bits(bins96_q))'(bins_q) << 5);
    need_q <= signed'(PadW'(bins96_q)) - signed'(PadW'(allow_q));
  end

  assign ready_o = pad_ready;
  assign more_o  = (pad_left_q > 0);
  assign words_o = pad_words;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_COVER(c_zero_words, take_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
