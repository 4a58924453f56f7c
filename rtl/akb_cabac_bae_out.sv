// Bit packing of the arithmetic coder
//
// Each resolved word becomes one chunk of up to 64 bits (head, run, tail),
// except a run too long for one chunk, which is sent 64 bits a cycle while
// the coder in front of it waits. The packer gathers chunks into dense 64-bit
// RES_BITS words, sends the partial word ahead of every marker, and queues
// both in a four-entry FIFO that takes two words a cycle.
module akb_cabac_bae_out
  import akb_pkg::*;
  import akb_cabac_bae_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      item_valid_i,
    input  bae_item_t item_i,
    output logic      advance_o,
    output logic      res_valid_o,
    input  logic      res_ready_i,
    output res_word_t res_o,
    output logic      busy_o
);

  `include "akb_assert.svh"

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = 2;
  localparam int unsigned FifoCountW = 3;
  localparam int unsigned AccLenW = 6;

  // ---------------------------------------------------------------------------
  // Run drain and chunk building
  // ---------------------------------------------------------------------------
  logic                 fifo_ok;
  logic                 drain_q;
  logic                 drain_d;
  logic [     RunW-1:0] rem_q;
  logic [     RunW-1:0] rem_d;
  logic                 rem_fits;
  logic                 item_done;

  logic                 part_head;
  logic [ChunkLenW-1:0] part_run;
  logic                 part_tail;
  logic [   ChunkW-1:0] run_field;
  logic [   ChunkW-1:0] tail_field;
  logic [   ChunkW-1:0] chunk_d;
  logic [ChunkLenW-1:0] chunk_len_d;

  logic                 run_short;
  logic                 rem_short;

  // The last part of a run takes only what is left of it, because a run can
  // fit one chunk without its tail, which then goes out in a chunk of its own.
  assign rem_fits  = rem_q <= RunW'(ChunkW - 32'(item_i.tail_len));
  assign run_short = item_i.run_len <= RunW'(ChunkW - 32'(item_i.head));
  assign rem_short = rem_q < RunW'(ChunkW);

  always_comb begin
    drain_d = drain_q;
    rem_d = rem_q;
    item_done = 1'b1;
    part_head = 1'b0;
    part_run = '0;
    part_tail = 1'b0;
    if (!item_i.marker) begin
      if (!drain_q) begin
        part_head = item_i.head;
        if (item_i.fits) begin
          part_run  = ChunkLenW'(item_i.run_len);
          part_tail = 1'b1;
        end else begin
          part_run = run_short ? ChunkLenW'(item_i.run_len)
              : ChunkLenW'(ChunkW) - ChunkLenW'(item_i.head);
          rem_d = item_i.run_len - RunW'(part_run);
          drain_d = 1'b1;
          item_done = 1'b0;
        end
      end else if (rem_fits) begin
        part_run  = ChunkLenW'(rem_q);
        part_tail = 1'b1;
        drain_d   = 1'b0;
      end else begin
        part_run = rem_short ? ChunkLenW'(rem_q) : ChunkLenW'(ChunkW);
        rem_d = rem_q - RunW'(part_run);
        item_done = 1'b0;
      end
    end
  end

  // left-aligned: head bit, then the run, then the tail
  always_comb begin
    run_field = item_i.run_bit ? ~({ChunkW{1'b1}} >> part_run) : '0;
    tail_field = part_tail ? {item_i.tail, {(ChunkW - MaxPos) {1'b0}}} : '0;
    chunk_d = ({part_head && item_i.head_bit, {(ChunkW - 1) {1'b0}}})
        | (run_field >> part_head) | (tail_field >> (ChunkLenW'(part_head) + part_run));
    chunk_len_d = ChunkLenW'(part_head) + part_run + (part_tail ? ChunkLenW'(item_i.tail_len) : '0);
  end

  assign advance_o = fifo_ok && (!item_valid_i || item_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      rem_q   <= '0;
    end else if (fifo_ok && item_valid_i) begin
      drain_q <= drain_d;
      rem_q   <= rem_d;
    end
  end

  logic                      chunk_valid_q;
  logic                      chunk_marker_q;
  logic      [   ChunkW-1:0] chunk_q;
  logic      [ChunkLenW-1:0] chunk_len_q;
  res_kind_e                 chunk_kind_q;
  logic                      chunk_abort_q;
  logic                      chunk_ctx_q;
  logic      [   FieldW-1:0] chunk_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else if (fifo_ok) begin
      chunk_valid_q <= item_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_ok && item_valid_i) begin
      chunk_marker_q <= item_i.marker;
      chunk_q <= chunk_d;
      chunk_len_q <= chunk_len_d;
      chunk_kind_q <= item_i.kind;
      chunk_abort_q <= item_i.aborted;
      chunk_ctx_q <= item_i.ctx;
      chunk_data_q <= item_i.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  logic      [   ChunkW-1:0] acc_q;
  logic      [  AccLenW-1:0] acc_len_q;
  logic      [   ChunkW-1:0] acc_d;
  logic      [  AccLenW-1:0] acc_len_d;
  logic      [ 2*ChunkW-1:0] merged;
  logic      [ChunkLenW-1:0] merged_len;
  logic      [          1:0] push_count;
  res_word_t [          1:0] push_word;
  res_word_t                 partial_word;
  res_word_t                 marker_word;

  assign merged = {acc_q, {ChunkW{1'b0}}} | ({chunk_q, {ChunkW{1'b0}}} >> acc_len_q);
  assign merged_len = ChunkLenW'(acc_len_q) + chunk_len_q;

  always_comb begin
    partial_word = '0;
    partial_word.kind = RES_BITS;
    partial_word.ctx = chunk_ctx_q;
    partial_word.len = FieldLenW'(acc_len_q);
    partial_word.data = acc_q >> (ChunkLenW'(ChunkW) - ChunkLenW'(acc_len_q));

    marker_word = '0;
    marker_word.kind = chunk_kind_q;
    marker_word.abort = chunk_abort_q;
    marker_word.ctx = chunk_ctx_q;
    marker_word.data = chunk_data_q;
  end

  always_comb begin
    acc_d = acc_q;
    acc_len_d = acc_len_q;
    push_count = '0;
    push_word = '0;
    if (chunk_valid_q) begin
      if (chunk_marker_q) begin
        acc_d = '0;
        acc_len_d = '0;
        if (acc_len_q != '0) begin
          push_count   = 2'd2;
          push_word[0] = partial_word;
          push_word[1] = marker_word;
        end else begin
          push_count   = 2'd1;
          push_word[0] = marker_word;
        end
      end else if (merged_len >= ChunkLenW'(ChunkW)) begin
        push_count = 2'd1;
        push_word[0].kind = RES_BITS;
        push_word[0].ctx = chunk_ctx_q;
        push_word[0].len = FieldLenW'(ChunkW);
        push_word[0].data = merged[2*ChunkW-1-:ChunkW];
        acc_d = merged[ChunkW-1:0];
        acc_len_d = AccLenW'(merged_len - ChunkLenW'(ChunkW));
      end else begin
        acc_d = merged[2*ChunkW-1-:ChunkW];
        acc_len_d = AccLenW'(merged_len);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      acc_len_q <= '0;
    end else if (fifo_ok) begin
      acc_q <= acc_d;
      acc_len_q <= acc_len_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO, two writes and one read a cycle
  // ---------------------------------------------------------------------------
  res_word_t [ FifoDepth-1:0] fifo_q;
  logic      [  FifoPtrW-1:0] wr_ptr_q;
  logic      [  FifoPtrW-1:0] rd_ptr_q;
  logic      [FifoCountW-1:0] count_q;
  logic      [           1:0] push;
  logic                       pop;

  assign fifo_ok = count_q <= FifoCountW'(FifoDepth - 2);
  assign push = fifo_ok ? push_count : '0;
  assign pop = res_valid_o && res_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + FifoPtrW'(push);
      rd_ptr_q <= rd_ptr_q + FifoPtrW'(pop);
      count_q  <= count_q + FifoCountW'(push) - FifoCountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push != '0) begin
      fifo_q[wr_ptr_q] <= push_word[0];
    end
    if (push == 2'd2) begin
      fifo_q[wr_ptr_q+1'b1] <= push_word[1];
    end
  end

  assign res_valid_o = count_q != '0;
  assign res_o = fifo_q[rd_ptr_q];
  assign busy_o = drain_q || chunk_valid_q || (acc_len_q != '0) || (count_q != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `AKB_ASSERT_KNOWN(a_res_ready_known, res_ready_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_item_valid_known, item_valid_i, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_res, res_valid_o, res_ready_i, res_o, clk_i, rst_ni)
  `AKB_ASSERT(a_fifo_bound, count_q <= FifoCountW'(FifoDepth), clk_i, rst_ni)
  `AKB_ASSERT(a_chunk_len, item_valid_i && fifo_ok |-> chunk_len_d <= ChunkLenW'(ChunkW), clk_i,
              rst_ni)
  `AKB_ASSERT(a_rem_entry,
              item_valid_i && fifo_ok && !drain_q && !item_done |-> rem_d < item_i.run_len, clk_i,
              rst_ni)
  `AKB_ASSERT(a_rem_drain, item_valid_i && fifo_ok && drain_q && !item_done |-> rem_d < rem_q,
              clk_i, rst_ni)
  `AKB_ASSERT(a_drain_bits_only, drain_q && item_valid_i |-> !item_i.marker, clk_i, rst_ni)
  `AKB_ASSERT(a_bits_len, res_valid_o && res_o.kind == RES_BITS |-> res_o.len != '0, clk_i, rst_ni)

endmodule
