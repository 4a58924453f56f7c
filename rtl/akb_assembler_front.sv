// Assembler front end: commands, splices and bit items
//
// We follow the header writer's commands one a cycle and, inside a splice,
// take the coder's words instead, turning both into bit items for the
// accumulator. Each macroblock mark (in CABAC slices each coder macroblock
// end) makes a statistics record, and a NAL end or abort closes the packet.
// A descriptor rejected by the ingress arrives as a mark outside any packet
// and makes only its slice record.
// An abort in either stream sets the discard control going, and a CABAC slice
// end waits for the cabac_zero_word count before the packet closes.

`include "akb_assert.svh"

module akb_assembler_front
  import akb_pkg::*;
  import akb_assembler_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // commands and coder words
    input  logic      cmd_valid_i,
    // mark_last of a fused mark goes unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  hdr_cmd_t  cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      cmd_pop_o,
    input  logic      res_valid_i,
    input  res_word_t res_i,
    output logic      res_pop_o,
    input  logic      stat_en_i,

    // discard control
    input  logic discard_cmd_i,
    input  logic discarding_res_i,
    output logic discard_cmd_set_o,
    output logic discard_res_add_o,

    // cabac_zero_word count
    output logic       bins_load_o,
    output logic       pad_start_o,
    output logic       pad_wait_o,
    output logic       pad_take_o,
    input  logic       pad_ready_i,
    input  logic       pad_more_i,
    input  logic [2:0] pad_words_i,

    // bit items
    output logic  item_valid_o,
    input  logic  item_ready_i,
    output item_t item_o,

    // packet ends and macroblock records
    output logic                       info_push_o,
    input  logic                       info_ready_i,
    input  logic                       info_empty_i,
    output packet_info_t               info_o,
    input  logic                       stat_valid_i,
    output logic                       mb_record_o,
    output logic                       mb_done_o,
    output logic         [MbAddrW-1:0] mark_addr_o,
    output logic                       mark_skip_o,
    output logic         [MbBitsW-1:0] mark_bits_o,
    output logic         [   TagW-1:0] tag_o,
    output logic                       reject_record_o,
    output logic                       reject_o,
    output logic         [   TagW-1:0] reject_tag_o,

    output logic idle_o
);

  localparam int unsigned ZeroWordBits = 16;

  typedef enum logic [1:0] {
    PAD_IDLE = 2'd0,
    PAD_WAIT = 2'd1,
    PAD_EMIT = 2'd2
  } pad_state_e;

  logic in_packet_q, in_packet_d;
  logic packet_slice_q, packet_slice_d;
  logic packet_cabac_q, packet_cabac_d;
  logic packet_ctx_q, packet_ctx_d;
  logic packet_stat_q, packet_stat_d;
  logic [TagW-1:0] tag_q, tag_d;
  logic [2:0] bit_pos_q, bit_pos_d;
  logic splice_q, splice_d;
  logic end_phase_q, end_phase_d;
  logic res_done_q, res_done_d;
  logic [MbBitsW-1:0] mb_bits_q, mb_bits_d;
  logic [MbAddrW-1:0] mb_count_q, mb_count_d;
  logic marked_q, marked_d;
  logic fused_q, fused_d;
  logic pcm_q, pcm_d;
  pad_state_e pad_q, pad_d;

  logic emit;
  item_t item;
  logic cmd_pop;
  logic res_pop;
  logic mb_record;
  logic mb_done;
  logic reject;
  logic reject_record;
  logic header_end;
  logic mark_ok;
  logic [MbAddrW-1:0] mark_addr;
  logic mark_skip;
  logic [MbBitsW-1:0] mark_bits;
  logic pcm_flush;
  logic fused_mark;
  logic info_push;
  logic record_needed;
  logic [2:0] align_len;
  logic [FieldLenW-1:0] trailing_len;
  logic res_for_end;
  logic discard_cmd_set;
  logic discard_res_add;
  logic bins_load;
  logic pad_start;
  logic pad_take;

  assign record_needed = packet_stat_q && packet_slice_q;
  assign mark_ok = !record_needed || (!stat_valid_i && info_empty_i);
  assign align_len = 3'd0 - bit_pos_q;
  assign trailing_len = FieldLenW'(4'd8 - {1'b0, bit_pos_q});
  assign res_for_end = packet_slice_q && !packet_cabac_q && !res_done_q;

  always_comb begin
    in_packet_d = in_packet_q;
    packet_slice_d = packet_slice_q;
    packet_cabac_d = packet_cabac_q;
    packet_ctx_d = packet_ctx_q;
    packet_stat_d = packet_stat_q;
    tag_d = tag_q;
    bit_pos_d = bit_pos_q;
    splice_d = splice_q;
    end_phase_d = end_phase_q;
    discard_cmd_set = 1'b0;
    discard_res_add = 1'b0;
    res_done_d = res_done_q;
    mb_bits_d = mb_bits_q;
    mb_count_d = mb_count_q;
    marked_d = marked_q;
    fused_d = fused_q;
    pcm_d = pcm_q;
    pad_d = pad_q;

    cmd_pop = 1'b0;
    res_pop = 1'b0;
    emit = 1'b0;
    mb_record = 1'b0;
    mb_done = 1'b0;
    reject = 1'b0;
    reject_record = 1'b0;
    header_end = 1'b0;
    pcm_flush = 1'b0;
    info_push = 1'b0;
    bins_load = 1'b0;
    pad_start = 1'b0;
    pad_take = 1'b0;
    fused_mark = 1'b0;
    mark_addr = cmd_i.data[MbAddrW-1:0];
    mark_skip = cmd_i.data[CmdMarkSkipBit];
    mark_bits = mb_bits_q;
    item = '{
        data: '0,
        len: '0,
        start: 1'b0,
        last: 1'b0,
        sync: 1'b0,
        aborted: 1'b0,
        tag: tag_q
    };

    if (discard_cmd_i) begin
      // the discard control takes the commands
    end else if (splice_q) begin
      // splice: one coder word a cycle
      if (res_valid_i && item_ready_i && info_ready_i) begin
        unique case (res_i.kind)
          RES_BITS: begin
            res_pop = 1'b1;
            emit = (res_i.len != '0);
            item.data = res_i.data;
            item.len = res_i.len;
          end
          RES_MB_END: begin
            if (packet_cabac_q) begin
              // Inside a CABAC splice a macroblock end only makes its record,
              // together with the header writer's mark at the command head,
              // which gives the skipped flag.
              if (mark_ok && cmd_valid_i) begin
                res_pop = 1'b1;
                cmd_pop = 1'b1;
                mb_done = 1'b1;
                mb_record = record_needed;
                mark_addr = res_i.data[MbAddrW-1:0];
                mark_bits = (pcm_q ? mb_bits_q : '0) + MbBitsW'(res_i.data[ResBitsLo+:ResBitsW]);
                pcm_d = 1'b0;
              end
            end else begin
              res_pop = 1'b1;
              splice_d = 1'b0;
              // a macroblock command closes its splice and makes its mark at once
              fused_mark = fused_q && mark_ok;
            end
          end
          RES_PCM_FLUSH: begin
            res_pop = 1'b1;
            splice_d = 1'b0;
            pcm_flush = packet_cabac_q;
            pcm_d = packet_cabac_q;
          end
          RES_SLICE_END: begin
            res_pop = 1'b1;
            splice_d = 1'b0;
            res_done_d = 1'b1;
            bins_load = 1'b1;
            if (res_i.abort) begin
              emit = 1'b1;
              item.last = 1'b1;
              item.aborted = 1'b1;
              discard_cmd_set = 1'b1;
            end
          end
          default: begin
            res_pop = 1'b1;
            splice_d = 1'b0;
            emit = 1'b1;
            item.last = 1'b1;
            item.aborted = 1'b1;
            discard_cmd_set = 1'b1;
            discard_res_add = 1'b1;
          end
        endcase
      end
    end else if (pad_q == PAD_WAIT) begin
      if (pad_ready_i) pad_d = PAD_EMIT;
    end else if (pad_q == PAD_EMIT) begin
      // up to four cabac_zero_word a cycle
      if (pad_more_i) begin
        if (item_ready_i) begin
          emit = 1'b1;
          item.len = FieldLenW'(pad_words_i) * FieldLenW'(ZeroWordBits);
          pad_take = 1'b1;
        end
      end else begin
        pad_d = PAD_IDLE;
        end_phase_d = 1'b1;
      end
    end else if (end_phase_q) begin
      // second cycle of a NAL end: close the packet
      if (cmd_valid_i && item_ready_i && info_ready_i) begin
        cmd_pop = 1'b1;
        emit = 1'b1;
        item.last = 1'b1;
        end_phase_d = 1'b0;
      end
    end else if (fused_q) begin
      // the splice of a macroblock command has ended and its mark waited
      fused_mark = cmd_valid_i && mark_ok;
    end else if (cmd_valid_i) begin
      unique case (cmd_i.kind)
        CMD_NAL_START: begin
          if (item_ready_i) begin
            cmd_pop = 1'b1;
            emit = 1'b1;
            item.start = 1'b1;
            item.data = {{(FieldW - 8) {1'b0}}, cmd_i.data[7:0]};
            item.tag = cmd_i.data[15:8];
            in_packet_d = 1'b1;
            packet_slice_d = cmd_i.data[CmdStartSliceBit];
            packet_cabac_d = cmd_i.data[CmdStartCabacBit];
            packet_ctx_d = cmd_i.data[CmdStartCtxBit];
            packet_stat_d = stat_en_i;
            tag_d = cmd_i.data[15:8];
            bit_pos_d = 3'd0;
            res_done_d = !cmd_i.data[CmdStartSliceBit];
            mb_bits_d = '0;
            mb_count_d = '0;
            marked_d = 1'b0;
            pcm_d = 1'b0;
          end
        end
        CMD_BITS: begin
          // bits that open a splice wait while an older slice is discarded
          if (item_ready_i && !(cmd_i.splice && discarding_res_i)) begin
            emit = (cmd_i.len != '0);
            item.data = cmd_i.data;
            item.len = cmd_i.len;
            splice_d = cmd_i.splice;
            fused_d = cmd_i.splice && cmd_i.mark;
            cmd_pop = !fused_d;
          end
        end
        CMD_ALIGN_ZERO, CMD_ALIGN_ONE: begin
          if (item_ready_i) begin
            cmd_pop = 1'b1;
            emit = (align_len != 3'd0);
            item.data = (cmd_i.kind == CMD_ALIGN_ONE) ? FieldW'(8'hFF) : '0;
            item.len = FieldLenW'(align_len);
          end
        end
        CMD_SPLICE: begin
          if (!discarding_res_i) begin
            cmd_pop  = 1'b1;
            splice_d = 1'b1;
          end
        end
        CMD_MB_MARK: begin
          if (cmd_i.data[CmdMarkHeaderBit]) begin
            // end of the slice header: the count of the first macroblock starts here
            cmd_pop = 1'b1;
            header_end = 1'b1;
          end else if (cmd_i.data[CmdMarkRejectBit]) begin
            // Its record waits for every older record to leave, as a
            // macroblock record does.
            if (!stat_en_i || (!stat_valid_i && info_empty_i)) begin
              cmd_pop = 1'b1;
              reject = 1'b1;
              reject_record = stat_en_i;
            end
          end else if (mark_ok) begin
            cmd_pop   = 1'b1;
            mb_done   = 1'b1;
            mb_record = record_needed;
          end
        end
        CMD_NAL_END: begin
          if (packet_cabac_q) begin
            // The flush wrote the stop bit, so only zeros align the slice.
            // The sync item then sends the whole bytes through emulation
            // prevention, which reports the packet length the padding needs.
            if (item_ready_i && info_ready_i) begin
              emit = 1'b1;
              if (align_len != 3'd0) begin
                item.len = FieldLenW'(align_len);
              end else begin
                item.sync = 1'b1;
                pad_d = PAD_WAIT;
                pad_start = 1'b1;
              end
            end
          end else if (item_ready_i && info_ready_i && !(res_for_end && discarding_res_i)) begin
            if (!res_for_end) begin
              // rbsp_trailing_bits
              emit = 1'b1;
              item.len = trailing_len;
              item.data = FieldW'(1) << (trailing_len - 1'b1);
              end_phase_d = 1'b1;
            end else if (res_valid_i) begin
              res_pop = 1'b1;
              if (res_i.kind == RES_SLICE_END && !res_i.abort) begin
                res_done_d = 1'b1;
                emit = 1'b1;
                item.len = trailing_len;
                item.data = FieldW'(1) << (trailing_len - 1'b1);
                end_phase_d = 1'b1;
              end else if (res_i.kind == RES_SLICE_END || res_i.kind == RES_ERROR) begin
                cmd_pop = 1'b1;
                emit = 1'b1;
                item.last = 1'b1;
                item.aborted = 1'b1;
                res_done_d = (res_i.kind == RES_SLICE_END);
                discard_res_add = (res_i.kind == RES_ERROR);
              end
            end
          end
        end
        default: begin
          // NAL abort: a slice then drops its coder words up to the slice end
          if (item_ready_i && info_ready_i) begin
            cmd_pop = 1'b1;
            emit = 1'b1;
            item.last = 1'b1;
            item.aborted = 1'b1;
            discard_res_add = packet_slice_q && !res_done_q;
          end
        end
      endcase
    end

    // mark of a macroblock command
    if (fused_mark) begin
      cmd_pop   = 1'b1;
      fused_d   = 1'b0;
      mb_done   = 1'b1;
      mb_record = record_needed;
      mark_addr = cmd_i.mark_addr;
      mark_skip = 1'b0;
    end

    // bookkeeping shared by every path; a CABAC splice counts from its markers
    if (emit && !item.start && !item.last) begin
      bit_pos_d = bit_pos_q + item.len[2:0];
      if (!(splice_q && packet_cabac_q)) mb_bits_d = mb_bits_q + MbBitsW'(item.len);
    end
    if (header_end) begin
      mb_bits_d = '0;
    end
    if (pcm_flush) begin
      mb_bits_d = MbBitsW'(res_i.data[ResBitsLo+:ResBitsW]);
    end
    if (mb_done) begin
      mb_bits_d = '0;
      marked_d  = 1'b1;
      if (record_needed) begin
        mb_count_d = mb_count_q + 1'b1;
      end
    end
    if (emit && item.last) begin
      info_push = 1'b1;
      in_packet_d = 1'b0;
      splice_d = 1'b0;
      end_phase_d = 1'b0;
      fused_d = 1'b0;
      pcm_d = 1'b0;
      pad_d = PAD_IDLE;
    end
    // the count restarts after cabac_alignment_one_bit
    if (cmd_pop && cmd_i.kind == CMD_ALIGN_ONE && !discard_cmd_i && !marked_q) begin
      mb_bits_d = '0;
    end
  end

  assign cmd_pop_o = cmd_pop;
  assign res_pop_o = res_pop;
  assign discard_cmd_set_o = discard_cmd_set;
  assign discard_res_add_o = discard_res_add;
  assign bins_load_o = bins_load;
  assign pad_start_o = pad_start;
  assign pad_wait_o = (pad_q == PAD_WAIT);
  assign pad_take_o = pad_take;
  assign item_valid_o = emit;
  assign item_o = item;
  assign info_push_o = info_push;
  assign mb_record_o = mb_record;
  assign mb_done_o = mb_done;
  assign mark_addr_o = mark_addr;
  assign mark_skip_o = mark_skip;
  assign mark_bits_o = mark_bits;
  assign tag_o = tag_q;
  assign reject_o = reject;
  assign reject_record_o = reject_record;
  assign reject_tag_o = cmd_i.data[15:8];

  assign info_o = '{
          tag: tag_q,
          slice: packet_slice_q,
          stat: record_needed,
          aborted: item.aborted,
          mb_count: mb_count_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q    <= 1'b0;
      packet_slice_q <= 1'b0;
      packet_cabac_q <= 1'b0;
      packet_ctx_q   <= 1'b0;
      packet_stat_q  <= 1'b0;
      tag_q          <= '0;
      bit_pos_q      <= '0;
      splice_q       <= 1'b0;
      end_phase_q    <= 1'b0;
      res_done_q     <= 1'b0;
      mb_bits_q      <= '0;
      mb_count_q     <= '0;
      marked_q       <= 1'b0;
      fused_q        <= 1'b0;
      pcm_q          <= 1'b0;
      pad_q          <= PAD_IDLE;
    end else begin
      in_packet_q    <= in_packet_d;
      packet_slice_q <= packet_slice_d;
      packet_cabac_q <= packet_cabac_d;
      packet_ctx_q   <= packet_ctx_d;
      packet_stat_q  <= packet_stat_d;
      tag_q          <= tag_d;
      bit_pos_q      <= bit_pos_d;
      splice_q       <= splice_d;
      end_phase_q    <= end_phase_d;
      res_done_q     <= res_done_d;
      mb_bits_q      <= mb_bits_d;
      mb_count_q     <= mb_count_d;
      marked_q       <= marked_d;
      fused_q        <= fused_d;
      pcm_q          <= pcm_d;
      pad_q          <= pad_d;
    end
  end

  assign idle_o = !in_packet_q && !splice_q && !end_phase_q && !fused_q && pad_q == PAD_IDLE;

  // The disable iff of each property reads the reset synchronously.
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_start_outside_packet, cmd_pop && cmd_i.kind == CMD_NAL_START |-> !in_packet_q,
              clk_i, rst_ni)
  `AKB_ASSERT(
      a_end_word_normal,
      res_pop && !discarding_res_i && !splice_q && res_for_end |-> res_i.kind == RES_SLICE_END && !res_i.abort && res_i.ctx == packet_ctx_q,
      clk_i, rst_ni)
  `AKB_ASSERT(a_cavlc_splice_end,
              res_pop && splice_q && !packet_cabac_q && res_i.kind == RES_SLICE_END |-> res_i.abort,
              clk_i, rst_ni)
  `AKB_ASSERT(a_item_room, emit |-> item_ready_i, clk_i, rst_ni)
  `AKB_ASSERT(a_info_room, info_push |-> info_ready_i, clk_i, rst_ni)
  `AKB_ASSERT(a_no_mark_record_ahead, mb_record |-> info_empty_i && !stat_valid_i, clk_i, rst_ni)
  `AKB_ASSERT(a_no_reject_record_ahead, reject_record |-> info_empty_i && !stat_valid_i, clk_i,
              rst_ni)
  `AKB_ASSERT(a_reject_outside_packet, reject |-> !in_packet_q && !splice_q && !emit && !mb_done,
              clk_i, rst_ni)
  `AKB_ASSERT(
      a_cabac_mark_paired,
      res_pop && splice_q && packet_cabac_q && res_i.kind == RES_MB_END && !discarding_res_i |-> cmd_i.kind == CMD_MB_MARK && !cmd_i.data[CmdMarkHeaderBit] && cmd_i.data[MbAddrW-1:0] == res_i.data[MbAddrW-1:0],
      clk_i, rst_ni)
  `AKB_ASSERT(a_fused_head, fused_q |-> cmd_valid_i && cmd_i.kind == CMD_BITS && cmd_i.mark, clk_i,
              rst_ni)
  `AKB_ASSERT(a_cabac_end_after_coder, pad_start |-> res_done_q && !discarding_res_i, clk_i, rst_ni)
  `AKB_ASSERT(a_pad_words_fit, pad_take |-> !item.last && item.len <= 7'd64, clk_i, rst_ni)
  `AKB_COVER(c_fused_mark_with_end, res_pop && splice_q && fused_q && cmd_pop, clk_i, rst_ni)
  `AKB_COVER(c_abort_in_splice, res_pop && splice_q && res_i.kind == RES_ERROR, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
