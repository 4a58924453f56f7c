// In-flight slice queue, head-aligned
//
// Entries move one place toward index 0 on every pop, so the oldest slice is
// always at index 0 and the feedback unit can compare a record against every
// slot without pointers. Slots at or past the count hold zero. A mark sets the
// abandoned flag of every held entry of one stream, or of all of them.

`include "akb_assert.svh"

module akb_rc_inflight
  import akb_rc_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         push_valid_i,
    output logic         push_ready_o,
    input  rc_inflight_t push_i,

    input logic    mark_valid_i,
    input logic    mark_all_i,
    input stream_t mark_stream_i,

    input  logic                               pop_i,
    output logic         [$clog2(DEPTH+1)-1:0] count_o,
    output rc_inflight_t [          DEPTH-1:0] entries_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(DEPTH);

  rc_inflight_t [DEPTH-1:0] entries_q;
  rc_inflight_t [DEPTH-1:0] entries_d;
  rc_inflight_t [DEPTH:0] marked;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] tail;
  logic push;

  assign push_ready_o = (count_q != FullCount);
  assign push = push_valid_i && push_ready_o;
  assign tail = count_q - CountW'(pop_i);

  assign count_o = count_q;
  assign entries_o = entries_q;

  // abandon marks, with a zero slot above the top for the shift
  always_comb begin
    marked = {rc_inflight_t'('0), entries_q};
    for (int i = 0; i < DEPTH; i++) begin
      if (mark_valid_i && (CountW'(i) < count_q) &&
          (mark_all_i || (entries_q[i].stream == mark_stream_i))) begin
        marked[i].abandoned = 1'b1;
      end
    end
  end

  // shift on pop, then place the push at the tail
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entries_d[i] = pop_i ? marked[i+1] : marked[i];
      if (push && (tail == CountW'(i))) begin
        entries_d[i] = push_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      count_q   <= '0;
    end else begin
      entries_q <= entries_d;
      count_q   <= count_q + CountW'(push) - CountW'(pop_i);
    end
  end

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_KNOWN(a_push_valid_known, push_valid_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_mark_known, mark_valid_i, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_push, push_valid_i, push_ready_o, push_i, clk_i, rst_ni)
  `AKB_ASSERT(a_no_pop_when_empty, pop_i |-> (count_q != '0), clk_i, rst_ni)
  `AKB_ASSERT(a_count_range, count_q <= FullCount, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

`ifndef AKB_NO_SVA
  // slots past the count stay zero
  logic [DEPTH-1:0] stray_slot;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      stray_slot[i] = (CountW'(i) >= count_q) && (entries_q[i] != '0);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_empty_slots_zero, stray_slot == '0, clk_i, rst_ni)
  `AKB_ASSERT(a_push_lands, push |=> entries_q[$past(tail)] == $past(push_i), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

  // A mark reaches every entry of its stream that was held when it came. The
  // slots it must show in after the shift are kept in flops and checked a
  // cycle later.
  logic [DEPTH-1:0] mark_due_q;
  logic [DEPTH-1:0] mark_due_d;
  logic [DEPTH-1:0] abandoned_now;

  always_comb begin
    mark_due_d = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (mark_valid_i && (CountW'(i) < count_q) &&
          (mark_all_i || (entries_q[i].stream == mark_stream_i)) && !(pop_i && (i == 0))) begin
        mark_due_d[pop_i?i-1 : i] = 1'b1;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      abandoned_now[i] = entries_q[i].abandoned;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_due_q <= '0;
    end else begin
      mark_due_q <= mark_due_d;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_mark_lands, (mark_due_q & ~abandoned_now) == '0, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
