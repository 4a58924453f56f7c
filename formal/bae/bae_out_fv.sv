// Proof top of the arithmetic coder's bit packing; the checker is bound in
module bae_out_fv
  import akb_pkg::*;
  import akb_cabac_bae_pkg::*;
(
    input logic      clk_i,
    input logic      item_valid_i,
    input bae_item_t item_i,
    input logic      res_ready_i
);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic      advance;
  logic      res_valid;
  res_word_t res;
  logic      busy;

  akb_cabac_bae_out u_out (
      .clk_i       (clk_i),
      .rst_ni      (started_q),
      .item_valid_i(item_valid_i),
      .item_i      (item_i),
      .advance_o   (advance),
      .res_valid_o (res_valid),
      .res_ready_i (res_ready_i),
      .res_o       (res),
      .busy_o      (busy)
  );

endmodule
