// Proof top of the arithmetic coder core; the checker is bound in
module bae_core_fv
  import akb_pkg::*;
  import akb_cabac_bae_pkg::*;
#(
    parameter int unsigned OutW = OutCountW
) (
    input logic      clk_i,
    input logic      advance_i,
    input logic      word_valid_i,
    input bae_word_t word_i
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic      item_valid;
  bae_item_t item;
  logic      busy;

  akb_cabac_bae_core #(
      .OutW(OutW)
  ) u_core (
      .clk_i       (clk_i),
      .rst_ni      (started_q),
      .advance_i   (advance_i),
      .word_valid_i(word_valid_i),
      .word_i      (word_i),
      .item_valid_o(item_valid),
      .item_o      (item),
      .busy_o      (busy)
  );

endmodule
