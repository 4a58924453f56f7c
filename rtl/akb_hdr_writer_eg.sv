// Header writer Exp-Golomb coder
//
// Fields arrive as commands with a coding. A u(n) field is masked to its
// width, and a ue(v) or se(v) field becomes codeNum + 1 in the first stage and
// its code length in the second, so the add and the leading-zero count each
// get a stage. The code is codeNum + 1 right-aligned with 2p + 1 bits, where p
// is the position of its leading one. A field may bring up to two fixed bits,
// which follow its code in the same command.

`include "akb_assert.svh"

module akb_hdr_writer_eg
  import akb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                advance_i,
    input  logic                fld_valid_i,
    input  hdr_cmd_t            fld_i,
    input  entry_coding_e       fld_coding_i,
    input  logic          [1:0] fld_suffix_i,
    input  logic          [1:0] fld_suffix_len_i,
    output logic                code_valid_o,
    output hdr_cmd_t            code_o,
    output logic                busy_o
);

  localparam int unsigned NumW = 33;
  localparam int unsigned ValueW = 32;

  logic                     num_valid_q;
  logic                     num_golomb_q;
  hdr_cmd_t                 num_q;
  logic     [          1:0] num_suffix_q;
  logic     [          1:0] num_suffix_len_q;
  logic                     code_valid_q;
  hdr_cmd_t                 code_q;

  logic                     golomb;
  logic     [   ValueW-1:0] value;
  logic                     negative;
  logic     [     NumW-1:0] num_base;
  logic     [          1:0] num_add;
  logic     [   FieldW-1:0] width_mask;
  hdr_cmd_t                 num_d;

  logic     [          5:0] lead_pos;
  logic     [FieldLenW-1:0] golomb_len;
  hdr_cmd_t                 code_d;

  // codeNum + 1
  always_comb begin
    value = fld_i.data[ValueW-1:0];
    golomb = (fld_i.kind == CMD_BITS) && (fld_coding_i == ENT_UE || fld_coding_i == ENT_SE);
    negative = value[ValueW-1];

    // se(v) takes one add: codeNum + 1 is 2v for v > 0, 1 for v = 0 and
    // 2|v| + 1 = 2(~v) + 3 for v < 0, so the negation needs no adder of its own.
    if (fld_coding_i == ENT_SE) begin
      num_base = {value ^ {ValueW{negative}}, 1'b0};
      if (negative) num_add = 2'd3;
      else num_add = {1'b0, value == '0};
    end else begin
      num_base = {1'b0, value};
      num_add  = 2'd1;
    end

    width_mask = ~({FieldW{1'b1}} << fld_i.len);

    num_d = fld_i;
    if (golomb) begin
      num_d.data = FieldW'(num_base + NumW'(num_add));
    end else if (fld_i.kind == CMD_BITS) begin
      num_d.data = fld_i.data & width_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_valid_q <= 1'b0;
    end else if (advance_i) begin
      num_valid_q <= fld_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      num_golomb_q <= golomb;
      num_q <= num_d;
      num_suffix_q <= fld_suffix_i;
      num_suffix_len_q <= fld_suffix_len_i;
    end
  end

  // code length
  always_comb begin
    lead_pos = '0;
    for (int i = 0; i < NumW; i++) begin
      if (num_q.data[i]) lead_pos = 6'(i);
    end
    golomb_len = FieldLenW'({lead_pos, 1'b1});

    code_d = num_q;
    if (num_golomb_q) code_d.len = golomb_len;
    code_d.data = (code_d.data << num_suffix_len_q) | FieldW'(num_suffix_q);
    code_d.len  = code_d.len + FieldLenW'(num_suffix_len_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q <= 1'b0;
    end else if (advance_i) begin
      code_valid_q <= num_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) code_q <= code_d;
  end

  assign code_valid_o = code_valid_q;
  assign code_o = code_q;
  assign busy_o = num_valid_q || code_valid_q;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  // Values outside the entry ranges (ue 2^32 - 1, se -2^31) would need 65 bits.
  `AKB_ASSERT(golomb_fits, num_valid_q && num_golomb_q |-> num_q.data[NumW-1:0] < {1'b1, 32'd0},
              clk_i, rst_ni)
  `AKB_ASSERT(bits_len_legal,
              code_valid_q && code_q.kind == CMD_BITS |-> code_q.len != '0 && code_q.len <= 7'd64,
              clk_i, rst_ni)
  `AKB_ASSERT(
      suffix_fits,
      num_valid_q && num_suffix_len_q != '0 |-> num_golomb_q && num_q.data[NumW-1:NumW-2] == '0,
      clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(code_valid_known, code_valid_q, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
