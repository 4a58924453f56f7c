// Realignment stage of akb_ep, bound in: the bytes that enter the buffer
// leave in order, each once, with their packet flags
module ep_align_check
  import akb_pkg::*;
#(
    parameter  int unsigned INDEX_WIDTH = 8,
    localparam int unsigned SpreadBytes = OutKeepW + OutKeepW / 2 + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        out_valid_o,
    input logic                        out_ready_i,
    input logic [   OutBeatW-1:0]      out_data_o,
    input logic [   OutKeepW-1:0]      out_keep_o,
    input logic                        out_last_o,
    input logic [     TuserW-1:0]      out_user_o,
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
  typedef logic [INDEX_WIDTH-1:0] index_t;

  logic out_fire;

  assign out_fire = out_valid_o && out_ready_i;

  // ---------------------------------------------------------------------------
  // Bytes entering the buffer
  // ---------------------------------------------------------------------------
  // The byte index followed through the stage. The register is never
  // written, so the prover picks its value.
  index_t pick_q;

  always_ff @(posedge clk_i) pick_q <= pick_q;

  index_t c_bytes_q;
  logic c_any_q;
  logic [7:0] c_packets_q;
  logic [7:0] out_packets_q;


  logic seen_q;
  logic pick_open_q;
  byte_t pick_value_q;
  logic pick_first_q;
  logic pick_last_q;
  logic pick_abort_q;
  logic [TagW-1:0] pick_tag_q;

  logic seen_now;
  byte_t value_now;
  logic first_now;
  logic last_now;

  always_comb begin
    seen_now  = 1'b0;
    value_now = '0;
    first_now = 1'b0;
    last_now  = 1'b0;
    for (int i = 0; i < SpreadBytes; i++) begin
      if (accept && i < int'(c_count_q) && (c_bytes_q + index_t'(i) == pick_q)) begin
        seen_now  = 1'b1;
        value_now = c_data_q[i];
        first_now = !c_any_q && (i == 0);
        last_now  = c_last_q && (i + 1 == int'(c_count_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_bytes_q    <= '0;
      c_any_q      <= 1'b0;
      c_packets_q  <= '0;
      seen_q       <= 1'b0;
      pick_open_q  <= 1'b0;
      pick_value_q <= '0;
      pick_first_q <= 1'b0;
      pick_last_q  <= 1'b0;
      pick_abort_q <= 1'b0;
      pick_tag_q   <= '0;
    end else if (accept) begin
      c_bytes_q   <= c_bytes_q + index_t'(c_count_q);
      c_any_q     <= !c_last_q && (c_any_q || (c_count_q != '0));
      c_packets_q <= c_packets_q + 8'(c_last_q);
      if (seen_now) begin
        seen_q       <= 1'b1;
        pick_open_q  <= !c_last_q;
        pick_value_q <= value_now;
        pick_first_q <= first_now;
        pick_last_q  <= last_now;
        pick_tag_q   <= c_tag_q;
        pick_abort_q <= c_last_q && c_abort_q;
      end else if (pick_open_q && c_last_q) begin
        // a last chunk without bytes closes the packet after the picked byte
        pick_open_q  <= 1'b0;
        pick_last_q  <= (c_count_q == '0) && (c_bytes_q == pick_q + 1'b1);
        pick_abort_q <= c_abort_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------
  index_t out_bytes_q;
  index_t [Lanes-1:0] lane_index;
  index_t out_bytes;

  always_comb begin
    out_bytes = out_bytes_q;
    for (int i = 0; i < Lanes; i++) begin
      lane_index[i] = out_bytes;
      if (out_keep_o[i]) out_bytes = out_bytes + 1'b1;
    end
  end

  logic [Lanes-1:0] later_kept;
  logic             pick_hit;
  logic             pick_followed;
  logic             out_pick_q;
  logic             out_followed_q;

  always_comb begin
    later_kept = '0;
    for (int i = Lanes - 2; i >= 0; i--) begin
      later_kept[i] = later_kept[i+1] || out_keep_o[i+1];
    end
    pick_hit = 1'b0;
    pick_followed = out_followed_q || (out_pick_q && (out_keep_o != '0));
    for (int i = 0; i < Lanes; i++) begin
      if (out_keep_o[i] && lane_index[i] == pick_q) begin
        pick_hit = 1'b1;
        if (later_kept[i]) pick_followed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_bytes_q    <= '0;
      out_packets_q  <= '0;
      out_pick_q     <= 1'b0;
      out_followed_q <= 1'b0;
    end else if (out_fire) begin
      out_bytes_q    <= out_bytes;
      out_packets_q  <= out_packets_q + 8'(out_last_o);
      out_pick_q     <= (out_pick_q || pick_hit) && !out_last_o;
      out_followed_q <= pick_followed && !out_last_o;
    end
  end

  // Progress: once a packet has closed in the buffer and the output stays
  // ready, its last beat leaves within WaitLimit cycles.
  localparam int unsigned WaitLimit = 3;

  logic [2:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !out_ready_i || (out_fire && out_last_o) || c_packets_q == out_packets_q) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (wait_q <= 3'(WaitLimit));
      assert (c_count_q <= 4'(SpreadBytes) || !c_valid_q);
      if (out_valid_o) begin
        assert (!out_user_o[TuserAbortBit] || out_last_o);
        // keep is contiguous from lane 0, and full unless last
        assert ((out_keep_o & (out_keep_o + 1'b1)) == '0);
        assert (out_last_o || (&out_keep_o));
      end

      if (out_fire) begin
        // no packet ends before its last chunk came in
        if (out_last_o) assert (c_packets_q != out_packets_q);

        // the picked byte: same value, tag and start flag
        for (int i = 0; i < Lanes; i++) begin
          if (out_keep_o[i] && lane_index[i] == pick_q) begin
            assert (seen_q);
            assert (out_data_o[8*i+:8] == pick_value_q);
            assert (out_user_o[TagW-1:0] == pick_tag_q);
            if (pick_first_q) begin
              assert (i == 0 && out_user_o[TuserSopBit]);
            end else if (i == 0) begin
              assert (!out_user_o[TuserSopBit]);
            end
          end
        end

        // its packet ends after it exactly when it ended in the buffer
        if (out_last_o && (out_pick_q || pick_hit)) begin
          assert (pick_followed != pick_last_q);
          assert (out_user_o[TuserAbortBit] == pick_abort_q);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (out_fire && out_last_o && pick_hit && pick_last_q && !out_user_o[TuserSopBit]);
      cover (out_fire && out_last_o && out_user_o[TuserSopBit] && pick_hit && pick_last_q);
    end
  end

endmodule
