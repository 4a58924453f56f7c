// Insertion stages of akb_ep, bound in: each chunk, decoded, is the chunk
// that came in
module ep_insert_check
  import akb_pkg::*;
#(
    localparam int unsigned SpreadBytes = OutKeepW + OutKeepW / 2 + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        in_valid_i,
    input logic                        in_ready_o,
    input logic [   OutBeatW-1:0]      in_data_i,
    input logic [            3:0]      in_count_i,
    input logic                        in_raw_i,
    input logic                        in_last_i,
    input logic                        in_abort_i,
    input logic [       TagW-1:0]      in_tag_i,
    input logic                        b_valid_q,
    input logic                        b_ready,
    input logic [   OutKeepW-1:0][7:0] b_data_q,
    input logic [            3:0]      b_count_q,
    input logic                        b_raw_q,
    input logic                        b_last_q,
    input logic                        b_abort_q,
    input logic [       TagW-1:0]      b_tag_q,
    input logic [SpreadBytes-1:0][7:0] spread,
    input logic [            3:0]      spread_count,
    input logic                        accept,
    input logic                        c_valid_q,
    input logic [SpreadBytes-1:0][7:0] c_data_q,
    input logic [            3:0]      c_count_q,
    input logic                        c_last_q,
    input logic                        c_abort_q,
    input logic [       TagW-1:0]      c_tag_q
);

  localparam int unsigned Lanes = OutKeepW;

  typedef logic [7:0] byte_t;

  logic in_fire;

  assign in_fire = in_valid_i && in_ready_o;

  // ---------------------------------------------------------------------------
  // Chunk leaving the spread stage
  // ---------------------------------------------------------------------------
  logic spread_fire;

  assign spread_fire = b_valid_q && b_ready;

  // The decoder of clause 7.3.1 on the spread bytes, carried from chunk to
  // chunk of a packet
  logic [1:0] zeros_q;
  logic       after_ep_q;

  logic [1:0] zeros;
  logic       after_ep;
  logic [3:0] decoded_count;
  logic       start_code_seen;
  logic       large_after_ep;
  logic       byte_mismatch;

  always_comb begin
    zeros           = zeros_q;
    after_ep        = after_ep_q;
    decoded_count   = '0;
    start_code_seen = 1'b0;
    large_after_ep  = 1'b0;
    byte_mismatch   = 1'b0;
    for (int j = 0; j < SpreadBytes; j++) begin
      byte_t value;
      logic  keep;
      value = spread[j];
      keep  = 1'b0;
      if (j < int'(spread_count)) begin
        if (b_raw_q) begin
          keep  = 1'b1;
          zeros = 2'd0;
        end else begin
          if (zeros == 2'd2 && value <= 8'h02) start_code_seen = 1'b1;
          if (after_ep && value > 8'h03) large_after_ep = 1'b1;
          if (zeros == 2'd2 && value == 8'h03) begin
            zeros    = 2'd0;
            after_ep = 1'b1;
          end else begin
            keep     = 1'b1;
            after_ep = 1'b0;
            if (value != 8'h00) begin
              zeros = 2'd0;
            end else if (zeros != 2'd2) begin
              zeros = zeros + 2'd1;
            end
          end
        end
      end
      if (keep) begin
        for (int k = 0; k < Lanes; k++) begin
          if (int'(decoded_count) == k && value != b_data_q[k]) byte_mismatch = 1'b1;
        end
        decoded_count = decoded_count + 4'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      zeros_q    <= '0;
      after_ep_q <= 1'b0;
    end else if (spread_fire) begin
      zeros_q    <= b_last_q ? 2'd0 : zeros;
      after_ep_q <= !b_last_q && after_ep;
    end
  end

  // The chunk in the spread stage is the next one accepted at the input
  logic [3:0] taken_count_q;
  logic [OutBeatW-1:0] taken_data_q;
  logic taken_raw_q;
  logic taken_last_q;
  logic taken_abort_q;
  logic [TagW-1:0] taken_tag_q;
  logic taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else begin
      if (spread_fire) taken_q <= 1'b0;
      if (in_fire) taken_q <= 1'b1;
    end
    if (in_fire) begin
      taken_count_q <= in_count_i;
      taken_data_q  <= in_data_i;
      taken_raw_q   <= in_raw_i;
      taken_last_q  <= in_last_i;
      taken_abort_q <= in_abort_i;
      taken_tag_q   <= in_tag_i;
    end
  end

  // The chunk in the realignment stage is the last one spread
  byte_t [SpreadBytes-1:0] held_data_q;
  logic [3:0] held_count_q;
  logic held_last_q;
  logic held_abort_q;
  logic [TagW-1:0] held_tag_q;
  logic held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      if (accept) held_q <= 1'b0;
      if (spread_fire) held_q <= 1'b1;
    end
    if (spread_fire) begin
      held_data_q  <= spread;
      held_count_q <= spread_count;
      held_last_q  <= b_last_q;
      held_abort_q <= b_abort_q;
      held_tag_q   <= b_tag_q;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (b_valid_q == taken_q);
      assert (c_valid_q == held_q);
    end
    if (rst_ni && accept) begin
      assert (c_count_q == held_count_q && c_last_q == held_last_q);
      assert (c_abort_q == held_abort_q && c_tag_q == held_tag_q);
      for (int j = 0; j < SpreadBytes; j++) begin
        if (j < int'(held_count_q)) assert (c_data_q[j] == held_data_q[j]);
      end
    end
    if (rst_ni && spread_fire) begin
      assert (taken_q);
      assert (b_tag_q == taken_tag_q);
      assert (b_count_q == taken_count_q && b_raw_q == taken_raw_q);
      assert (b_last_q == taken_last_q && b_abort_q == taken_abort_q);
      for (int k = 0; k < Lanes; k++) begin
        if (k < int'(taken_count_q)) assert (b_data_q[k] == taken_data_q[8*k+:8]);
      end

      // removing the 0x03 bytes returns the chunk
      assert (decoded_count == b_count_q);
      assert (!byte_mismatch);

      // no start code and no 00 00 03 xx with xx above 3
      assert (!start_code_seen);
      assert (!large_after_ep);

      // final 0x03: a packet that is not aborted never ends in a zero byte
      if (b_last_q && !b_abort_q) assert (zeros == 2'd0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (spread_fire && b_last_q && !b_abort_q && after_ep);
      cover (spread_fire && spread_count == 4'(SpreadBytes));
    end
  end

endmodule
