// Bitstream assembler
//
// The front end follows the header writer's commands, splices in the coder's
// words and turns both into bit items, one a cycle, for the accumulator in
// akb_assembler_pack. Chunks of whole bytes then pass through emulation
// prevention and realignment in akb_ep on their way to m_axis. An abort in
// either stream closes the packet at once, and akb_assembler_discard then
// drops each stream up to the slice's own terminal token. Macroblock records
// leave at each mark, and the slice record once the packet's last beat has
// left. A descriptor that the ingress rejected reaches us as a mark between
// packets and makes its slice record there, with no packet.
module akb_assembler
  import akb_pkg::*;
  import akb_assembler_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     cmd_valid_i,
    output logic                     cmd_ready_o,
    input  hdr_cmd_t                 cmd_i,
    input  logic                     res_valid_i,
    output logic                     res_ready_o,
    input  res_word_t                res_i,
    input  logic                     stat_en_i,
    output logic      [OutBeatW-1:0] m_axis_tdata_o,
    output logic      [OutKeepW-1:0] m_axis_tkeep_o,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic                     m_axis_tlast_o,
    output logic      [  TuserW-1:0] m_axis_tuser_o,
    output logic      [   StatW-1:0] stat_axis_tdata_o,
    output logic                     stat_axis_tvalid_o,
    input  logic                     stat_axis_tready_i,
    output logic                     slice_done_o,
    output logic                     slice_closed_o,
    output logic                     mb_done_o,
    output logic                     idle_o
);

  `include "akb_assert.svh"

  localparam int unsigned KeepCountW = $clog2(OutKeepW);
  localparam int unsigned PacketBeatsW = StatBytesW - KeepCountW;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned ItemDepth = 2;
  localparam int unsigned BeatDepth = 2;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  logic item_push;
  logic item_ready;
  logic item_valid;
  logic item_empty;
  item_t item;
  item_t item_q;
  logic pack_ready;

  logic front_cmd_pop;
  logic front_res_pop;
  logic discard_cmd_pop;
  logic discard_res_pop;
  logic discard_cmd;
  logic discarding_res;
  logic discard_cmd_set;
  logic discard_res_add;
  logic front_idle;

  logic mb_record;
  logic mb_done;
  logic [MbAddrW-1:0] mark_addr;
  logic mark_skip;
  logic [MbBitsW-1:0] mark_bits;
  logic [TagW-1:0] tag;
  logic reject;
  logic reject_record;
  logic [TagW-1:0] reject_tag;

  logic info_push;
  logic info_ready;
  logic info_valid;
  logic info_pop;
  logic info_empty;
  packet_info_t info_in;
  packet_info_t info_head;

  logic stat_valid_q;
  logic [StatW-1:0] stat_data_q;

  logic bins_load;
  logic pad_start;
  logic pad_wait;
  logic pad_take;
  logic pad_ready;
  logic pad_more;
  logic [2:0] pad_words;
  logic ep_mark;
  logic [PadBytesW-1:0] ep_bytes;

  akb_assembler_front u_front (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .cmd_pop_o        (front_cmd_pop),
      .res_valid_i      (res_valid_i),
      .res_i            (res_i),
      .res_pop_o        (front_res_pop),
      .stat_en_i        (stat_en_i),
      .discard_cmd_i    (discard_cmd),
      .discarding_res_i (discarding_res),
      .discard_cmd_set_o(discard_cmd_set),
      .discard_res_add_o(discard_res_add),
      .bins_load_o      (bins_load),
      .pad_start_o      (pad_start),
      .pad_wait_o       (pad_wait),
      .pad_take_o       (pad_take),
      .pad_ready_i      (pad_ready),
      .pad_more_i       (pad_more),
      .pad_words_i      (pad_words),
      .item_valid_o     (item_push),
      .item_ready_i     (item_ready),
      .item_o           (item),
      .info_push_o      (info_push),
      .info_ready_i     (info_ready),
      .info_empty_i     (info_empty),
      .info_o           (info_in),
      .stat_valid_i     (stat_valid_q),
      .mb_record_o      (mb_record),
      .mb_done_o        (mb_done),
      .mark_addr_o      (mark_addr),
      .mark_skip_o      (mark_skip),
      .mark_bits_o      (mark_bits),
      .tag_o            (tag),
      .reject_record_o  (reject_record),
      .reject_o         (reject),
      .reject_tag_o     (reject_tag),
      .idle_o           (front_idle)
  );

  akb_assembler_discard u_discard (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_kind_i   (cmd_i.kind),
      .cmd_pop_o    (discard_cmd_pop),
      .res_valid_i  (res_valid_i),
      .res_kind_i   (res_i.kind),
      .res_pop_o    (discard_res_pop),
      .cmd_set_i    (discard_cmd_set),
      .res_add_i    (discard_res_add),
      .cmd_discard_o(discard_cmd),
      .res_discard_o(discarding_res)
  );

  assign cmd_ready_o = front_cmd_pop || discard_cmd_pop;
  assign res_ready_o = front_res_pop || discard_res_pop;

  akb_assembler_pad u_pad (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bins_load_i(bins_load),
      .bins_i     (res_i.data[BinCountW-1:0]),
      .start_i    (pad_start),
      .raw_bits_i (cmd_i.data[CmdEndRawBitsLo+:RawMbBitsW]),
      .slice_mbs_i(cmd_i.data[MbAddrW-1:0]),
      .wait_i     (pad_wait),
      .ep_mark_i  (ep_mark),
      .ep_bytes_i (ep_bytes),
      .take_i     (pad_take),
      .ready_o    (pad_ready),
      .more_o     (pad_more),
      .words_o    (pad_words)
  );

  // The item queue has a registered ready, which keeps the output's ready
  // chain out of the front end.
  akb_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ItemDepth)
  ) u_item_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(item_push),
      .push_ready_o(item_ready),
      .push_data_i (item),
      .pop_valid_o (item_valid),
      .pop_ready_i (pack_ready),
      .pop_data_o  (item_q),
      .empty_o     (item_empty)
  );

  // ---------------------------------------------------------------------------
  // Accumulator, emulation prevention, realignment
  // ---------------------------------------------------------------------------
  logic                chunk_valid;
  logic                chunk_ready;
  logic [OutBeatW-1:0] chunk_data;
  logic [         3:0] chunk_count;
  logic                chunk_raw;
  logic                chunk_last;
  logic                chunk_abort;
  logic [    TagW-1:0] chunk_tag;
  logic                pack_idle;

  akb_assembler_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .item_valid_i (item_valid),
      .item_ready_o (pack_ready),
      .item_data_i  (item_q.data),
      .item_len_i   (item_q.len),
      .item_start_i (item_q.start),
      .item_end_i   (item_q.last),
      .item_sync_i  (item_q.sync),
      .item_abort_i (item_q.aborted),
      .item_tag_i   (item_q.tag),
      .chunk_valid_o(chunk_valid),
      .chunk_ready_i(chunk_ready),
      .chunk_data_o (chunk_data),
      .chunk_count_o(chunk_count),
      .chunk_raw_o  (chunk_raw),
      .chunk_last_o (chunk_last),
      .chunk_abort_o(chunk_abort),
      .chunk_tag_o  (chunk_tag),
      .idle_o       (pack_idle)
  );

  logic                ep_valid;
  logic                ep_ready;
  logic [OutBeatW-1:0] ep_data;
  logic [OutKeepW-1:0] ep_keep;
  logic                ep_last;
  logic [  TuserW-1:0] ep_user;
  logic                ep_idle;

  akb_ep u_ep (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (chunk_valid),
      .in_ready_o (chunk_ready),
      .in_data_i  (chunk_data),
      .in_count_i (chunk_count),
      .in_raw_i   (chunk_raw),
      .in_last_i  (chunk_last),
      .in_abort_i (chunk_abort),
      .in_tag_i   (chunk_tag),
      .out_valid_o(ep_valid),
      .out_ready_i(ep_ready),
      .out_data_o (ep_data),
      .out_keep_o (ep_keep),
      .out_last_o (ep_last),
      .out_user_o (ep_user),
      .mark_o     (ep_mark),
      .bytes_o    (ep_bytes),
      .idle_o     (ep_idle)
  );

  // The beat queue gives the emulation prevention side a registered ready,
  // so m_axis_tready_i and the sideband hold stop at the queue.
  typedef struct packed {
    logic [OutBeatW-1:0] data;
    logic [OutKeepW-1:0] keep;
    logic                last;
    logic [TuserW-1:0]   user;
  } beat_t;

  beat_t beat_in;
  beat_t beat_out;
  logic  beat_valid;
  logic  beat_ready;
  logic  beat_empty;

  assign beat_in = '{data: ep_data, keep: ep_keep, last: ep_last, user: ep_user};

  akb_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BeatDepth)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ep_valid),
      .push_ready_o(ep_ready),
      .push_data_i (beat_in),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_ready),
      .pop_data_o  (beat_out),
      .empty_o     (beat_empty)
  );

  // ---------------------------------------------------------------------------
  // Packet ends in flight
  // ---------------------------------------------------------------------------
  akb_fifo #(
      .WIDTH($bits(packet_info_t)),
      .DEPTH(InfoDepth)
  ) u_info_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(info_push),
      .push_ready_o(info_ready),
      .push_data_i (info_in),
      .pop_valid_o (info_valid),
      .pop_ready_i (info_pop),
      .pop_data_o  (info_head),
      .empty_o     (info_empty)
  );

  // ---------------------------------------------------------------------------
  // Output and slice records
  // ---------------------------------------------------------------------------
  // The last beat of a slice waits while the sideband still holds a record.
  // Nothing else can fill the sideband meanwhile, because macroblock marks
  // and rejected descriptors wait for every packet end to leave, so the hold
  // never drops a valid.
  logic hold;
  logic beat_fire;
  logic slice_record;
  logic [PacketBeatsW-1:0] full_beats_q;
  logic [PacketBeatsW-1:0] full_beats_next_q;
  logic [KeepCountW-1:0] last_bytes;
  logic [StatBytesW-1:0] packet_bytes;
  stat_slice_t slice_stat;
  stat_slice_t reject_stat;
  logic slice_done_q;
  logic mb_done_q;

  assign hold = beat_valid && beat_out.last && info_head.stat && stat_valid_q;
  assign m_axis_tvalid_o = beat_valid && !hold;
  assign beat_ready = m_axis_tready_i && !hold;
  assign beat_fire = beat_valid && beat_ready;
  assign m_axis_tdata_o = beat_out.data;
  assign m_axis_tkeep_o = beat_out.keep;
  assign m_axis_tlast_o = beat_valid && beat_out.last;
  assign m_axis_tuser_o = beat_out.user;

  assign info_pop = beat_fire && beat_out.last;
  assign slice_record = info_pop && info_head.stat;

  // packet length
  // We count whole beats and read the last beat's bytes off its keep, which
  // keeps an adder out of the path from the beat queue into the record.
  // Every beat before the last is full and the last keep runs from bit 0, so
  // the edges of the keep give its count, and a full last beat takes the
  // beat count one on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_beats_q      <= '0;
      full_beats_next_q <= PacketBeatsW'(1);
    end else if (beat_fire) begin
      if (beat_out.last) begin
        full_beats_q      <= '0;
        full_beats_next_q <= PacketBeatsW'(1);
      end else begin
        full_beats_q      <= full_beats_next_q;
        full_beats_next_q <= full_beats_next_q + 1'b1;
      end
    end
  end

  always_comb begin
    last_bytes = '0;
    for (int i = 0; i < OutKeepW - 1; i++) begin
      if (beat_out.keep[i] && !beat_out.keep[i+1]) begin
        last_bytes |= KeepCountW'(i + 1);
      end
    end
  end

  assign packet_bytes = beat_out.keep[OutKeepW-1] ? {full_beats_next_q, KeepCountW'(0)} :
      {full_beats_q, last_bytes};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_done_q <= 1'b0;
      mb_done_q    <= 1'b0;
    end else begin
      slice_done_q <= info_pop && info_head.slice && !info_head.aborted;
      mb_done_q    <= mb_done;
    end
  end

  assign slice_done_o = slice_done_q;
  assign slice_closed_o = (info_pop && info_head.slice) || reject;
  assign mb_done_o = mb_done_q;

  // statistics sideband
  always_comb begin
    slice_stat           = '0;
    slice_stat.kind      = STAT_SLICE;
    slice_stat.tag       = info_head.tag;
    slice_stat.aborted   = info_head.aborted;
    slice_stat.bytes     = packet_bytes;
    slice_stat.mbs       = info_head.mb_count;

    // rejected, no bytes and no macroblocks
    reject_stat          = '0;
    reject_stat.kind     = STAT_SLICE;
    reject_stat.tag      = reject_tag;
    reject_stat.rejected = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
      stat_data_q  <= '0;
    end else begin
      if (stat_axis_tready_i) begin
        stat_valid_q <= 1'b0;
      end
      if (slice_record) begin
        stat_valid_q <= 1'b1;
        stat_data_q  <= slice_stat;
      end else if (reject_record) begin
        stat_valid_q <= 1'b1;
        stat_data_q  <= reject_stat;
      end else if (mb_record) begin
        stat_valid_q <= 1'b1;
        stat_data_q  <= {15'd0, mark_skip, mark_bits, mark_addr, tag, STAT_MB};
      end
    end
  end

  assign stat_axis_tvalid_o = stat_valid_q;
  assign stat_axis_tdata_o = stat_data_q;

  assign idle_o = item_empty && pack_idle && ep_idle && beat_empty && front_idle && !discard_cmd &&
                  !discarding_res && !stat_valid_q && info_empty;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_KNOWN(a_cmd_valid_known, cmd_valid_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_res_valid_known, res_valid_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_stat_ready_known, stat_axis_tready_i, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_cmd, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_res, res_valid_i, res_ready_o, res_i, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_m_axis, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o}, clk_i,
                        rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_stat, stat_axis_tvalid_o, stat_axis_tready_i, stat_axis_tdata_o, clk_i,
                        rst_ni)
  `AKB_ASSERT(a_cmd_pop_valid, cmd_ready_o |-> cmd_valid_i, clk_i, rst_ni)
  `AKB_ASSERT(a_res_pop_valid, res_ready_o |-> res_valid_i, clk_i, rst_ni)
  `AKB_ASSERT(a_bits_len, cmd_valid_i && cmd_i.kind == CMD_BITS |-> cmd_i.len <= 7'd64, clk_i,
              rst_ni)
  `AKB_ASSERT(a_res_len, res_valid_i && res_i.kind == RES_BITS |-> res_i.len <= 7'd64, clk_i,
              rst_ni)
  `AKB_ASSERT(a_last_has_info, beat_valid && beat_out.last |-> info_valid, clk_i, rst_ni)
  `AKB_ASSERT(a_beat_full, beat_valid && !beat_out.last |-> &beat_out.keep, clk_i, rst_ni)
  `AKB_ASSERT(a_last_keep_first, beat_valid && beat_out.last |-> beat_out.keep[0], clk_i, rst_ni)
  `AKB_ASSERT(a_last_keep_run,
              beat_valid && beat_out.last |-> (beat_out.keep & (beat_out.keep + 1'b1)) == '0,
              clk_i, rst_ni)
  `AKB_ASSERT(a_reject_not_discarded,
              discard_cmd_pop && cmd_i.kind == CMD_MB_MARK |-> !cmd_i.data[CmdMarkRejectBit],
              clk_i, rst_ni)
  `AKB_ASSERT(a_reject_record_alone,
              reject_record |-> !slice_record && !mb_record && info_empty && !stat_valid_q, clk_i,
              rst_ni)
  `AKB_COVER(c_hold, hold, clk_i, rst_ni)
  `AKB_COVER(c_stat_rejected, reject_record, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
