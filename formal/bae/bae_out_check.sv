// Bit packing of the arithmetic coder against the items it takes, bound into akb_cabac_bae_out
//
// The bits of the RES_BITS words, in order, must be the bits of the items,
// in order, and each marker must follow exactly the bits of the items before
// it. We follow one bit number and one marker number through the chunk,
// the packer and the FIFO. In the proof both are chosen once by the prover.
// In simulation each moves on to a later bit or marker once it has left.
module bae_out_check
  import akb_pkg::*;
  import akb_cabac_bae_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      item_valid_i,
    input bae_item_t                 item_i,
    input logic                      advance_o,
    input logic                      res_valid_o,
    input logic                      res_ready_i,
    input res_word_t                 res_o,
    input logic                      fifo_ok,
    input logic                      item_done,
    input logic                      drain_q,
    input logic      [     RunW-1:0] rem_q,
    input logic                      chunk_valid_q,
    input logic                      chunk_marker_q,
    input logic      [   ChunkW-1:0] chunk_q,
    input logic      [ChunkLenW-1:0] chunk_len_q,
    input res_kind_e                 chunk_kind_q,
    input logic                      chunk_abort_q,
    input logic                      chunk_ctx_q,
    input logic      [   FieldW-1:0] chunk_data_q,
    input logic      [   ChunkW-1:0] acc_q,
    input logic      [          5:0] acc_len_q,
    input res_word_t [          3:0] fifo_q,
    input logic      [          1:0] wr_ptr_q,
    input logic      [          1:0] rd_ptr_q,
    input logic      [          2:0] count_q
);

  `include "akb_fv.svh"

  localparam int unsigned CountW = 40;
  localparam int unsigned MarkW = 16;

  typedef logic [CountW-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Items taken
  // ---------------------------------------------------------------------------
  count_t item_len;
  logic   item_bits;
  logic   item_marker;
  logic   take;
  logic   pop;

  assign item_len = CountW'(item_i.head) + CountW'(item_i.run_len) + CountW'(item_i.tail_len);
  assign item_bits = item_valid_i && !item_i.marker;
  assign item_marker = item_valid_i && item_i.marker;
  assign take = item_valid_i && fifo_ok && item_done;
  assign pop = res_valid_o && res_ready_i;

  function automatic logic item_bit(bae_item_t item, count_t pick);
    count_t tail_pos;
    tail_pos = pick - CountW'(item.head) - CountW'(item.run_len);
    if (item.head && pick == '0) item_bit = item.head_bit;
    else if (pick < CountW'(item.head) + CountW'(item.run_len)) item_bit = item.run_bit;
    else item_bit = item.tail[MaxPos-1-tail_pos[PosCountW-1:0]];
  endfunction

  logic [MaxPos-1:0] tail_mask;

  assign tail_mask = ~({MaxPos{1'b1}} >> item_i.tail_len);

  // the item as the core holds it while the packer waits
  logic      hold_q;
  logic      hold_valid_q;
  bae_item_t hold_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= !advance_o;
  end

  always_ff @(posedge clk_i) begin
    hold_valid_q <= item_valid_i;
    hold_item_q  <= item_i;
  end

  // bits and markers in and out
  count_t             in_bits_q;
  count_t             out_bits_q;
  logic   [MarkW-1:0] marks_in_q;
  logic   [MarkW-1:0] marks_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_bits_q   <= '0;
      out_bits_q  <= '0;
      marks_in_q  <= '0;
      marks_out_q <= '0;
    end else begin
      if (take && item_bits) in_bits_q <= in_bits_q + item_len;
      if (take && item_marker) marks_in_q <= marks_in_q + 1'b1;
      if (pop && res_o.kind == RES_BITS) out_bits_q <= out_bits_q + CountW'(res_o.len);
      if (pop && res_o.kind != RES_BITS) marks_out_q <= marks_out_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // The bit and the marker followed
  // ---------------------------------------------------------------------------
  count_t             pick_q;
  logic   [MarkW-1:0] mark_pick_q;

`ifdef FORMAL
  // never written, so the prover chooses them
  always_ff @(posedge clk_i) begin
    pick_q <= pick_q;
    mark_pick_q <= mark_pick_q;
  end
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= CountW'($urandom_range(40));
      mark_pick_q <= '0;
    end else begin
      if (pop && res_o.kind == RES_BITS && pick_q - out_bits_q < CountW'(res_o.len)) begin
        pick_q <= in_bits_q + (take && item_bits ? item_len : '0) + CountW'($urandom_range(40));
      end
      if (pop && res_o.kind != RES_BITS && marks_out_q == mark_pick_q) begin
        mark_pick_q <= marks_in_q + MarkW'(take && item_marker) + MarkW'($urandom_range(2));
      end
    end
  end
`endif

  // the picked bit as it came in, and the picked marker with its bit position
  logic      rec_q;
  logic      mark_seen_q;
  res_word_t mark_q;
  count_t    mark_pos_q;
  res_word_t mark_word;
  logic      pick_in_item;
  logic      expected;

  assign pick_in_item = item_bits && (pick_q - in_bits_q < item_len);
  assign expected = pick_in_item ? item_bit(item_i, pick_q - in_bits_q) : rec_q;

  always_comb begin
    mark_word = '0;
    mark_word.kind = item_i.kind;
    mark_word.abort = item_i.aborted;
    mark_word.ctx = item_i.ctx;
    mark_word.data = item_i.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_seen_q <= 1'b0;
    end else begin
      if (take && item_marker && marks_in_q == mark_pick_q) mark_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && pick_in_item) rec_q <= expected;
    if (take && item_marker && marks_in_q == mark_pick_q) begin
      mark_q <= mark_word;
      mark_pos_q <= in_bits_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Bits in flight: FIFO, packer, chunk, then the part of a long run drained
  // ---------------------------------------------------------------------------
  // Offsets into the bits held (at most 383) take ten bits.
  typedef logic [9:0] offset_t;

  count_t                drained;
  offset_t               fifo_bits;
  logic      [MarkW-1:0] fifo_marks;
  logic                  fifo_shape_ok;
  logic                  fifo_pick_ok;
  logic                  fifo_mark_ok;
  res_word_t             entry;
  logic                  entry_partial;
  count_t                pick_off;
  logic                  pick_held;
  offset_t               off;
  logic      [MarkW-1:0] mark_off;

  assign drained = drain_q ? CountW'(item_i.head) + CountW'(item_i.run_len) - CountW'(rem_q) : '0;
  assign pick_off = pick_q - out_bits_q;
  assign pick_held = pick_off < CountW'(1024);
  assign off = offset_t'(pick_off);
  assign mark_off = mark_pick_q - marks_out_q;

  always_comb begin
    fifo_bits = '0;
    fifo_marks = '0;
    fifo_shape_ok = 1'b1;
    fifo_pick_ok = 1'b1;
    fifo_mark_ok = 1'b1;
    entry_partial = 1'b0;
    for (int i = 0; i < 4; i++) begin
      entry = fifo_q[rd_ptr_q+2'(i)];
      if (3'(i) < count_q) begin
        if (entry.kind == RES_BITS) begin
          if (entry.len == '0 || entry.len > 7'(ChunkW) || (entry.data >> entry.len) != '0
              || entry_partial)
            fifo_shape_ok = 1'b0;
          if (pick_held && off >= fifo_bits && off - fifo_bits < offset_t'(entry.len)
              && entry.data[7'(entry.len-1'b1)-7'(off-fifo_bits)] != expected) begin
            fifo_pick_ok = 1'b0;
          end
          entry_partial = entry.len != 7'(ChunkW);
          fifo_bits = fifo_bits + offset_t'(entry.len);
        end else begin
          if (!(entry.kind inside {RES_MB_END, RES_PCM_FLUSH, RES_SLICE_END})) fifo_shape_ok = 1'b0;
          if (fifo_marks == mark_off && (entry != mark_q || !mark_seen_q
                                         || out_bits_q + CountW'(fifo_bits) != mark_pos_q)) begin
            fifo_mark_ok = 1'b0;
          end
          entry_partial = 1'b0;
          fifo_marks = fifo_marks + 1'b1;
        end
      end
    end
    // a partial word never waits alone: its marker was pushed with it
    if (entry_partial) fifo_shape_ok = 1'b0;
  end

  offset_t   acc_base;
  offset_t   chunk_base;
  logic      chunk_bits;
  res_word_t chunk_mark;

  assign acc_base   = fifo_bits;
  assign chunk_base = fifo_bits + offset_t'(acc_len_q);
  assign chunk_bits = chunk_valid_q && !chunk_marker_q;

  always_comb begin
    chunk_mark = '0;
    chunk_mark.kind = chunk_kind_q;
    chunk_mark.abort = chunk_abort_q;
    chunk_mark.ctx = chunk_ctx_q;
    chunk_mark.data = chunk_data_q;
  end

  logic acc_pick_ok;
  logic chunk_pick_ok;

  assign acc_pick_ok = !(pick_held && off >= acc_base && off - acc_base < offset_t'(acc_len_q))
      || acc_q[6'(ChunkW-1)-6'(off-acc_base)] == expected;
  assign chunk_pick_ok = !(pick_held && chunk_bits && off >= chunk_base
                           && off - chunk_base < offset_t'(chunk_len_q))
      || chunk_q[6'(ChunkW-1)-6'(off-chunk_base)] == expected;

  logic       res_pick_ok;
  logic [2:0] pick_ok;

  assign res_pick_ok = !(pop && res_o.kind == RES_BITS && pick_off < CountW'(res_o.len))
      || res_o.data[7'(res_o.len-1'b1)-7'(pick_off)] == expected;
  assign pick_ok = {fifo_pick_ok && res_pick_ok, acc_pick_ok, chunk_pick_ok};

  // the words popped since the last marker: a partial one must be followed by a marker
  logic partial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) partial_q <= 1'b0;
    else if (pop) partial_q <= res_o.kind == RES_BITS && res_o.len != 7'(ChunkW);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // the properties below, named
  logic item_shape_ok;
  logic res_bits_ok;
  logic res_marker_ok;
  logic fifo_all_ok;
  logic drain_ok;
  logic packer_ok;
  logic bits_kept_ok;
  logic marks_kept_ok;
  logic chunk_mark_ok;

  always_comb begin
    item_shape_ok = item_i.tail_len < PosCountW'(MaxPos) && (item_i.tail & ~tail_mask) == '0
        && item_i.fits == (item_len <= CountW'(ChunkW));
    res_bits_ok = res_o.len != '0 && res_o.len <= 7'(ChunkW) && (res_o.data >> res_o.len) == '0
        && !partial_q;
    res_marker_ok = marks_out_q != marks_in_q
        && (marks_out_q != mark_pick_q || (res_o == mark_q && out_bits_q == mark_pos_q));
    fifo_all_ok = count_q <= 3'd4 && wr_ptr_q == rd_ptr_q + 2'(count_q) && fifo_shape_ok
        && (!partial_q || (count_q != '0 && fifo_q[rd_ptr_q].kind != RES_BITS));
    // a run goes out in whole chunks until what is left of it is short
    drain_ok = item_bits && !item_i.fits && chunk_bits && rem_q <= item_i.run_len
        && (rem_q == '0 || 6'(item_i.run_len + RunW'(item_i.head) - rem_q) == '0);
    packer_ok = (acc_q & ~({ChunkW{1'b1}} >> acc_len_q)) == acc_q
        && (!(chunk_valid_q && chunk_marker_q)
            || chunk_kind_q inside {RES_MB_END, RES_PCM_FLUSH, RES_SLICE_END})
        && (!chunk_bits
            || (chunk_len_q <= 7'(ChunkW) && (chunk_q & ~({ChunkW{1'b1}} >> chunk_len_q)) == chunk_q));
    bits_kept_ok = out_bits_q + CountW'(fifo_bits) + CountW'(acc_len_q)
        + (chunk_bits ? CountW'(chunk_len_q) : '0) == in_bits_q + drained;
    chunk_mark_ok = !(chunk_valid_q && chunk_marker_q && mark_off == fifo_marks)
        || (mark_seen_q && chunk_mark == mark_q && out_bits_q + CountW'(chunk_base) == mark_pos_q);
    marks_kept_ok = marks_in_q - marks_out_q == fifo_marks + MarkW'(chunk_valid_q && chunk_marker_q)
        && fifo_mark_ok && chunk_mark_ok;
  end

  // items as the core hands them over
  `AKB_FV_ASSUME(a_item_held, hold_q, item_valid_i == hold_valid_q && item_i == hold_item_q, clk_i,
                 rst_ni)
  `AKB_FV_ASSUME(a_item_shape, item_bits, item_shape_ok, clk_i, rst_ni)
  `AKB_FV_ASSUME(a_item_marker, item_marker,
                 item_i.kind inside {RES_MB_END, RES_PCM_FLUSH, RES_SLICE_END}, clk_i, rst_ni)

  // The picked bit is proved in three tasks, one for each place it can be
  // held (BAE_OUT_PICK 0 the chunk, 1 the packer, 2 the FIFO and the word
  // popped). Each assumes all three for the cycle before, which is sound by
  // induction over time, and the other properties, which BAE_OUT_SHAPE proves.
`ifdef BAE_OUT_PICK
  `define BAE_SHAPE(name, en, prop) `AKB_FV_ASSUME(name, en, prop, clk_i, rst_ni)
`else
  `define BAE_SHAPE(name, en, prop) `AKB_FV_ASSERT(name, en, prop, clk_i, rst_ni)
`endif

  // output words
  `BAE_SHAPE(a_res_bits, pop && res_o.kind == RES_BITS, res_bits_ok)
  `BAE_SHAPE(a_res_marker, pop && res_o.kind != RES_BITS, res_marker_ok)

  // in flight
  `BAE_SHAPE(a_fifo, 1'b1, fifo_all_ok)
  `BAE_SHAPE(a_drain, drain_q, drain_ok)
  `BAE_SHAPE(a_packer, 1'b1, packer_ok)
  `BAE_SHAPE(a_bits_kept, 1'b1, bits_kept_ok)
  `BAE_SHAPE(a_marks_kept, 1'b1, marks_kept_ok)

  // the picked bit, wherever it is, and in the word popped
`ifdef BAE_OUT_PICK
  logic [2:0] pick_ok_q;

  always_ff @(posedge clk_i) pick_ok_q <= rst_ni ? pick_ok : '1;

  `AKB_FV_ASSUME(a_pick_before, 1'b1, pick_ok_q == '1, clk_i, rst_ni)
  `AKB_FV_ASSERT(a_pick_kept, 1'b1, pick_ok[`BAE_OUT_PICK], clk_i, rst_ni)
`elsif BAE_OUT_SHAPE
`else
  `AKB_FV_ASSERT(a_pick_kept, 1'b1, pick_ok == '1, clk_i, rst_ni)
`endif

  `undef BAE_SHAPE

  // reached in the cover task
  `AKB_FV_COVER(c_long_run_done, drain_q && take, clk_i, rst_ni)
  `AKB_FV_COVER(c_marker_after_partial, pop && partial_q, clk_i, rst_ni)
  `AKB_FV_COVER(c_pick_in_word, pop && res_o.kind == RES_BITS && pick_off < CountW'(res_o.len),
                clk_i, rst_ni)

endmodule
