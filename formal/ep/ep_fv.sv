// Proof top of akb_ep: chunks as the assembler sends them; the checker of each task is bound in
module ep_fv
  import akb_pkg::*;
(
    input logic                clk_i,
    input logic                in_valid_i,
    input logic [OutBeatW-1:0] in_data_i,
    input logic [         3:0] in_count_i,
    input logic                in_raw_i,
    input logic                in_last_i,
    input logic                in_abort_i,
    input logic [    TagW-1:0] in_tag_i,
    input logic                out_ready_i
);

  localparam int unsigned Lanes = OutKeepW;

  // reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  logic                in_ready;
  logic                out_valid;
  logic [OutBeatW-1:0] out_data;
  logic [OutKeepW-1:0] out_keep;
  logic                out_last;
  logic [  TuserW-1:0] out_user;
  logic                mark;
  logic [        31:0] bytes;
  logic                idle;

  akb_ep u_ep (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .in_count_i (in_count_i),
      .in_raw_i   (in_raw_i),
      .in_last_i  (in_last_i),
      .in_abort_i (in_abort_i),
      .in_tag_i   (in_tag_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .out_keep_o (out_keep),
      .out_last_o (out_last),
      .out_user_o (out_user),
      .mark_o     (mark),
      .bytes_o    (bytes),
      .idle_o     (idle)
  );

  logic in_fire;

  assign in_fire = in_valid_i && in_ready;

  // ---------------------------------------------------------------------------
  // Input side
  // ---------------------------------------------------------------------------
  // A packet opens with at most one raw chunk of 1 to 8 bytes and keeps one
  // tag. A packet that is not aborted ends in an even run of zero payload
  // bytes (none, or cabac_zero_word pairs), because its RBSP ends in the stop
  // bit or in cabac_zero_word.
  logic in_open_q;
  logic in_any_q;
  logic in_zero_odd_q;
  logic [TagW-1:0] in_tag_q;

  logic zero_odd;

  always_comb begin
    zero_odd = in_open_q && in_zero_odd_q;
    for (int i = 0; i < Lanes; i++) begin
      if (i < int'(in_count_i) && !in_raw_i) begin
        zero_odd = (in_data_i[8*i+:8] == 8'h00) ? !zero_odd : 1'b0;
      end
    end
  end

  always_comb begin
    if (started_q && in_fire) begin
      assume (in_count_i <= 4'(Lanes));
      assume (!(in_raw_i && in_last_i));
      if (in_raw_i) begin
        assume (!in_open_q);
        assume (in_count_i != '0);
      end
      if (in_open_q) begin
        assume (in_tag_i == in_tag_q);
      end
      if (in_last_i && !in_abort_i) begin
        assume (!zero_odd);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      in_open_q     <= 1'b0;
      in_any_q      <= 1'b0;
      in_zero_odd_q <= 1'b0;
      in_tag_q      <= '0;
    end else if (in_fire) begin
      in_open_q     <= !in_last_i;
      in_any_q      <= !in_last_i && (in_any_q || (in_count_i != '0));
      in_zero_odd_q <= zero_odd;
      in_tag_q      <= in_tag_i;
    end
  end

endmodule
