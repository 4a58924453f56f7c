// Miter of akb_ep and its M26 mutant, from reset
module akb_ep_miter
  import akb_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                in_valid_i,
    input logic [OutBeatW-1:0] in_data_i,
    input logic [         3:0] in_count_i,
    input logic                in_raw_i,
    input logic                in_last_i,
    input logic                in_abort_i,
    input logic [    TagW-1:0] in_tag_i,
    input logic                out_ready_i
);

  typedef struct packed {
    logic                in_ready;
    logic                out_valid;
    logic [OutBeatW-1:0] out_data;
    logic [OutKeepW-1:0] out_keep;
    logic                out_last;
    logic [TuserW-1:0]   out_user;
    logic                mark;
    logic [31:0]         bytes;
    logic                idle;
  } ep_out_t;

  ep_out_t gold;
  ep_out_t gate;

  akb_ep u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (gold.in_ready),
      .in_data_i  (in_data_i),
      .in_count_i (in_count_i),
      .in_raw_i   (in_raw_i),
      .in_last_i  (in_last_i),
      .in_abort_i (in_abort_i),
      .in_tag_i   (in_tag_i),
      .out_valid_o(gold.out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (gold.out_data),
      .out_keep_o (gold.out_keep),
      .out_last_o (gold.out_last),
      .out_user_o (gold.out_user),
      .mark_o     (gold.mark),
      .bytes_o    (gold.bytes),
      .idle_o     (gold.idle)
  );

  akb_ep_gate u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (gate.in_ready),
      .in_data_i  (in_data_i),
      .in_count_i (in_count_i),
      .in_raw_i   (in_raw_i),
      .in_last_i  (in_last_i),
      .in_abort_i (in_abort_i),
      .in_tag_i   (in_tag_i),
      .out_valid_o(gate.out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (gate.out_data),
      .out_keep_o (gate.out_keep),
      .out_last_o (gate.out_last),
      .out_user_o (gate.out_user),
      .mark_o     (gate.mark),
      .bytes_o    (gate.bytes),
      .idle_o     (gate.idle)
  );

  // Both start in reset and may be reset again at any time. Registers
  // without a reset start free in each copy.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assert (gold == gate);
  end
endmodule
