// Feedback unit: statistics records against the in-flight slices
//
// A record waits in a two-entry input queue, where we compare it against every
// in-flight entry, and the fit vector moves with it into the decision stage,
// shifting along with the queue on each pop. The decision stage finishes one
// record and retires at most one slice per cycle. Picture sums live in a
// per-stream table that is read when a slice reaches the head and written when
// it retires, so macroblock records never touch it. A record counts into the
// position in the same cycle as the last of its effects, and its completion
// jobs leave through one output register that holds settled low. A plan's
// snapshot is taken in the cycle the engine takes the plan, from the state
// that the position of that cycle counts.

`include "akb_assert.svh"

module akb_rc_fb
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS      = 256,
    parameter int unsigned SLICES_IN_FLIGHT = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic [StatInW-1:0] stat_axis_tdata_i,
    input  logic               stat_axis_tvalid_i,
    output logic               stat_axis_tready_o,

    input  logic         [$clog2(SLICES_IN_FLIGHT+1)-1:0] ifq_count_i,
    input  rc_inflight_t [          SLICES_IN_FLIGHT-1:0] ifq_entries_i,
    output logic                                          ifq_pop_o,

    input  logic     sums_valid_i,
    output logic     sums_ready_o,
    // the activity sum stays on the issue side
    /* verilator lint_off UNUSEDSIGNAL */
    input  rc_sums_t sums_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic         comp_valid_o,
    input  logic         comp_ready_i,
    output rc_comp_job_t comp_o,
    input  logic         comp_pending_i,

    input  logic         snap_valid_i,
    output logic         snap_ready_o,
    input  rc_snap_req_t snap_req_i,
    output logic         snap_rvalid_o,
    output rc_snap_t     snap_o,

    output logic         plan_snap_ready_o,
    input  logic         plan_snap_take_i,
    input  rc_snap_req_t plan_snap_req_i,
    output rc_snap_t     plan_snap_o,
    output logic         plan_snap_lost_o,

    output logic [PosW-1:0] position_o,
    output logic            settled_o,

    output logic          [NUM_STREAMS-1:0][1:0] done_count_o,
    output rc_err_event_t [            1:0]      err_o,
    output logic                                 ev_lost_o,
    output logic                                 idle_o
);

  localparam int unsigned Depth = SLICES_IN_FLIGHT;
  localparam int unsigned CountW = $clog2(SLICES_IN_FLIGHT + 1);
  localparam int unsigned InDepth = 2;
  localparam int unsigned TableDepth = (NUM_STREAMS > 1) ? NUM_STREAMS : 2;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned AllStreams = 2 ** StreamW;

  // picture sums of one stream, as the table holds them
  typedef struct packed {
    pic_seq_t         pic_seq;
    logic             lost;
    logic             invalid;
    logic             aborted;
    logic [BitsW-1:0] bytes;
    logic [BitsW-1:0] bits;
    mb_count_t        mbs;
  } pic_sums_t;

  function automatic mb_count_t count_sat(mb_count_t a, mb_count_t b);
    logic [MbW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[MbW] ? '1 : sum[MbW-1:0];
  endfunction

  // The upper half is added for both carries, so the saturation select does
  // not wait for the whole carry chain.
  function automatic logic [BitsW-1:0] add_sat(logic [BitsW-1:0] a, logic [BitsW-1:0] b);
    localparam int unsigned HalfW = BitsW / 2;
    logic [HalfW:0] low;
    logic [HalfW:0] high;
    logic [HalfW:0] high_carry;
    low = {1'b0, a[HalfW-1:0]} + {1'b0, b[HalfW-1:0]};
    high = {1'b0, a[BitsW-1:HalfW]} + {1'b0, b[BitsW-1:HalfW]};
    high_carry = {1'b0, a[BitsW-1:HalfW]} + {1'b0, b[BitsW-1:HalfW]} + (HalfW + 1)'(1);
    if (low[HalfW] ? high_carry[HalfW] : high[HalfW]) begin
      return '1;
    end
    return {low[HalfW] ? high_carry[HalfW-1:0] : high[HalfW-1:0], low[HalfW-1:0]};
  endfunction

  logic run_q;

  // input queue and fit vector
  logic in_push;
  logic in_valid;
  logic in_ready;
  logic in_empty;
  logic [StatInW-1:0] in_data;
  // records and entries are read in part
  /* verilator lint_off UNUSEDSIGNAL */
  rc_stat_mb_t in_mb;
  rc_stat_mb_t d_mb;
  rc_stat_slice_t d_slice;
  rc_inflight_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  stream_t in_stream;
  logic [Depth-1:0] in_fit;
  logic [Depth-1:0] in_fit_aligned;

  // decision stage
  logic d_valid_q;
  logic [StatInW-1:0] d_data_q;
  logic [Depth-1:0] d_fit_q;
  logic [Depth-1:0] d_fit;
  logic d_partial_q;
  logic d_load;
  logic d_stray;
  logic fit_head;
  logic fit_later;
  logic record_done;

  // head of the in-flight queue
  logic head_valid;
  logic head_auto;
  logic [BitsW-1:0] head_bits_q;
  mb_count_t head_mbs_q;
  logic [AllStreams-1:0] stream_valid_all;

  // retirement
  logic retire_want;
  logic retire_lost;
  logic retire_skip;
  logic take_mb;
  logic take_slice;
  logic retire;
  logic retire_last;
  logic retire_write;
  logic need_base;
  logic need_sums;
  logic base_ready;
  logic load_hit;
  logic cache_hit;
  logic comp_free;
  logic slice_aborted;
  logic mb_count_bad;
  pic_sums_t base;
  pic_sums_t sums_new;
  logic [PosW-1:0] job_position;

  // sums table and its head cache
  logic [NUM_STREAMS-1:0] stream_valid_q;
  logic table_en;
  logic table_we;
  logic [TableAddrW-1:0] table_addr;
  pic_sums_t table_rdata;
  logic head_read;
  logic load_q;
  stream_t load_stream_q;
  logic cache_valid_q;
  stream_t cache_stream_q;
  pic_sums_t cache_q;

  // snapshots
  logic snap_take;
  logic snap_read_q;
  rc_snap_req_t snap_req_q;
  logic snap_stored_hit;
  logic snap_live_hit;
  logic snap_add_q;
  logic [BitsW-1:0] snap_stored_q;
  logic [BitsW-1:0] snap_live_q;
  mb_count_t snap_stored_mbs_q;
  mb_count_t snap_live_mbs_q;
  logic [PosW-1:0] snap_position_q;
  logic snap_rvalid_q;
  rc_snap_t snap_q;

  // plan snapshots
  logic plan_live_hit;
  logic plan_stored_hit;
  logic plan_read_q;
  logic plan_add_q;
  pic_seq_t plan_pic_seq_q;
  logic plan_stream_valid_q;
  logic plan_live_hit_q;
  logic [BitsW-1:0] plan_live_q;
  mb_count_t plan_live_mbs_q;
  logic [BitsW-1:0] plan_stored_q;
  mb_count_t plan_stored_mbs_q;
  logic [PosW-1:0] plan_position_q;
  logic [PosW-1:0] plan_read_position_q;
  rc_snap_t plan_snap_q;
  logic plan_lost_q;
  logic plan_snap_lost_q;

  // outputs
  logic comp_valid_q;
  rc_comp_job_t comp_q;
  logic [PosW-1:0] position_q;
  logic [NUM_STREAMS-1:0][1:0] done_count_q;
  rc_err_event_t [1:0] err_d;
  rc_err_event_t [1:0] err_q;
  logic ev_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // input queue
  assign stat_axis_tready_o = run_q && enable_i && in_ready;
  assign in_push = stat_axis_tvalid_i && stat_axis_tready_o;

  akb_fifo #(
      .WIDTH(StatInW),
      .DEPTH(InDepth)
  ) u_in_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_push),
      .push_ready_o(in_ready),
      .push_data_i (stat_axis_tdata_i),
      .pop_valid_o (in_valid),
      .pop_ready_i (d_load),
      .pop_data_o  (in_data),
      .empty_o     (in_empty)
  );

  // fit of the waiting record against every held entry
  assign in_mb = rc_stat_mb_t'(in_data);
  assign in_stream = in_mb.stream;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      logic [MbW:0] offset;
      logic in_range;
      offset = {1'b0, in_mb.mb_addr} - {1'b0, ifq_entries_i[i].first_mb};
      in_range = !offset[MbW] && (offset[MbW-1:0] < ifq_entries_i[i].slice_mbs);
      in_fit[i] = (CountW'(i) < ifq_count_i) && !ifq_entries_i[i].synthetic &&
          !ifq_entries_i[i].abandoned &&
          (ifq_entries_i[i].stream == in_stream) &&
          ((in_mb.kind == StatKindSlice) || ((in_mb.kind == StatKindMb) && in_range));
    end
  end

  assign in_fit_aligned = ifq_pop_o ? (in_fit >> 1) : in_fit;

  // head of the queue
  assign head = ifq_entries_i[0];
  assign head_valid = (ifq_count_i != '0);
  assign head_auto = head_valid && (head.abandoned || head.synthetic);
  assign stream_valid_all = AllStreams'(stream_valid_q);

  // what the record in the decision stage does
  assign d_mb = rc_stat_mb_t'(d_data_q);
  assign d_slice = rc_stat_slice_t'(d_data_q);
  // An entry marked abandoned after the record's fit was taken fits no more.
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      d_fit[i] = d_fit_q[i] && !ifq_entries_i[i].abandoned;
    end
  end

  assign fit_head  = d_fit[0];
  assign fit_later = (d_fit[Depth-1:1] != '0);
  assign d_stray   = d_valid_q && (d_fit == '0);

  // An abandoned or synthetic head goes first. The record then waits unless
  // it fits nothing at all, in which case it is dropped in the same cycle.
  always_comb begin
    retire_want = 1'b0;
    retire_lost = 1'b0;
    retire_skip = 1'b0;
    take_mb     = 1'b0;
    take_slice  = 1'b0;
    if (head_auto) begin
      retire_want = 1'b1;
      retire_lost = 1'b1;
    end else if (d_valid_q && fit_head) begin
      if (d_mb.kind == StatKindSlice) begin
        retire_want = 1'b1;
        take_slice  = 1'b1;
      end else begin
        take_mb = 1'b1;
      end
    end else if (d_valid_q && fit_later) begin
      retire_want = 1'b1;
      retire_lost = 1'b1;
      retire_skip = 1'b1;
    end
  end

  // resources of a retirement
  assign retire_last = head.last_slice && !head.error;
  assign retire_write = !head.last_slice && !head.error;
  assign need_base = head_valid && !head.error && !head.first_slice &&
      stream_valid_all[head.stream];
  assign need_sums = retire_last && !head.synthetic;
  assign load_hit = load_q && (load_stream_q == head.stream);
  assign cache_hit = cache_valid_q && (cache_stream_q == head.stream);
  assign base_ready = !need_base || load_hit || cache_hit;
  assign comp_free = !comp_valid_q || comp_ready_i;

  assign retire = retire_want && base_ready && !(retire_last && !comp_free) &&
      !(need_sums && !sums_valid_i);

  assign record_done = d_stray || take_mb || (take_slice && retire);
  assign d_load = !d_valid_q || record_done;

  assign ifq_pop_o = retire;
  assign sums_ready_o = retire && need_sums;

  // new picture sums of the retiring slice; a rejected slice counts as aborted
  assign slice_aborted = d_slice.aborted || d_slice.rejected;
  assign mb_count_bad = (d_slice.mbs != head.slice_mbs);

  // The sums are formed from the table word and from the cache beside each
  // other and picked afterwards, so that the head's stream compare does not
  // sit ahead of the adders.
  always_comb begin
    // only the three sums of these are used
    /* verilator lint_off UNUSEDSIGNAL */
    pic_sums_t from_table;
    pic_sums_t from_cache;
    /* verilator lint_on UNUSEDSIGNAL */
    base = '0;
    if (need_base) begin
      base = load_hit ? table_rdata : cache_q;
    end

    from_table = table_rdata;
    from_cache = cache_q;
    from_table.bytes = add_sat(table_rdata.bytes, d_slice.bytes);
    from_cache.bytes = add_sat(cache_q.bytes, d_slice.bytes);
    from_table.bits = add_sat(table_rdata.bits, head_bits_q);
    from_cache.bits = add_sat(cache_q.bits, head_bits_q);
    from_table.mbs = count_sat(table_rdata.mbs, head_mbs_q);
    from_cache.mbs = count_sat(cache_q.mbs, head_mbs_q);

    sums_new = base;
    sums_new.pic_seq = head.pic_seq;
    if (retire_lost) begin
      sums_new.lost = 1'b1;
    end else begin
      if (!need_base) begin
        sums_new.bytes = d_slice.bytes;
      end else begin
        sums_new.bytes = load_hit ? from_table.bytes : from_cache.bytes;
      end
      if (slice_aborted) begin
        sums_new.aborted = 1'b1;
      end else begin
        if (!need_base) begin
          sums_new.bits = head_bits_q;
          sums_new.mbs  = head_mbs_q;
        end else begin
          sums_new.bits = load_hit ? from_table.bits : from_cache.bits;
          sums_new.mbs  = load_hit ? from_table.mbs : from_cache.mbs;
        end
        sums_new.invalid = base.invalid || mb_count_bad;
      end
    end
  end

  // A record that has begun to retire entries counts in the position of
  // every job it makes, and so does an abandoned head retired meanwhile.
  assign job_position = position_q + PosW'(retire_skip || take_slice || d_partial_q);

  // decision stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q   <= 1'b0;
      d_fit_q     <= '0;
      d_partial_q <= 1'b0;
    end else begin
      if (d_load) begin
        d_valid_q <= in_valid;
        d_fit_q   <= in_valid ? in_fit_aligned : '0;
      end else if (retire) begin
        d_fit_q <= d_fit_q >> 1;
      end
      if (record_done) begin
        d_partial_q <= 1'b0;
      end else if (retire && retire_skip) begin
        d_partial_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_load && in_valid) begin
      d_data_q <= in_data;
    end
  end

  // macroblock bits and records of the head slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_bits_q <= '0;
      head_mbs_q  <= '0;
    end else if (retire) begin
      head_bits_q <= '0;
      head_mbs_q  <= '0;
    end else if (take_mb && !head.error) begin
      head_bits_q <= add_sat(head_bits_q, BitsW'(d_mb.bits));
      head_mbs_q  <= count_sat(head_mbs_q, MbW'(1));
    end
  end

  // sums table, one port shared by snapshots, head loads and retirements
  // A retirement that writes the table keeps the port, so that snapshots never
  // stall records. Snapshots also wait while a record is half done, from its
  // first lost retirement on, so that an answer shows all of it or none.
  assign snap_ready_o = run_q && !d_partial_q && !(retire && (retire_write || retire_skip));
  assign snap_take = snap_valid_i && snap_ready_o;
  assign head_read = need_base && !base_ready && !snap_take;

  // A plan gets the port last, so it never delays a record or a decision.
  // The retirement term leaves out the gates of retire, which only matter
  // when a head load already holds the port. An abandoned head changes the
  // sums without a record, so the plan also waits until it is gone.
  assign plan_snap_ready_o = run_q && !d_partial_q && !snap_valid_i &&
      !(need_base && !base_ready) && !(retire_want && retire_write) &&
      !(head_valid && head.abandoned);

  assign table_en = snap_take || plan_snap_take_i || head_read || (retire && retire_write);
  assign table_we = retire && retire_write;
  always_comb begin
    if (snap_take) begin
      table_addr = TableAddrW'(snap_req_i.stream);
    end else if (plan_snap_take_i) begin
      table_addr = TableAddrW'(plan_snap_req_i.stream);
    end else begin
      table_addr = TableAddrW'(head.stream);
    end
  end

  akb_ram_sp #(
      .DEPTH(TableDepth),
      .WIDTH($bits(pic_sums_t))
  ) u_table (
      .clk_i  (clk_i),
      .en_i   (table_en),
      .we_i   (table_we),
      .addr_i (table_addr),
      .wdata_i(sums_new),
      .rdata_o(table_rdata)
  );

  // The cache mirrors the table word of one stream, so that later slices of
  // the same stream retire without a read. Only this unit writes the table.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_valid_q <= '0;
      load_q         <= 1'b0;
      load_stream_q  <= '0;
      cache_valid_q  <= 1'b0;
      cache_stream_q <= '0;
    end else begin
      load_q <= head_read;
      if (head_read) begin
        load_stream_q <= head.stream;
      end
      if (retire && retire_write) begin
        cache_valid_q  <= 1'b1;
        cache_stream_q <= head.stream;
      end else if (load_q) begin
        cache_valid_q  <= 1'b1;
        cache_stream_q <= load_stream_q;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (retire && !head.error && (head.stream == StreamW'(s))) begin
          stream_valid_q[s] <= retire_write;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire && retire_write) begin
      cache_q <= sums_new;
    end else if (load_q) begin
      cache_q <= table_rdata;
    end
  end

  // snapshots: read in the cycle taken, answered from the next cycle's state
  assign snap_stored_hit = stream_valid_all[snap_req_q.stream] &&
      (table_rdata.pic_seq == snap_req_q.pic_seq);
  assign snap_live_hit = head_valid && !head.error && (head.stream == snap_req_q.stream) &&
      (head.pic_seq == snap_req_q.pic_seq);

  // The two parts and the position are caught in the read cycle and added in
  // the next one, so the stream compare and the saturating add do not share a
  // cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_read_q   <= 1'b0;
      snap_add_q    <= 1'b0;
      snap_rvalid_q <= 1'b0;
    end else begin
      snap_read_q   <= snap_take;
      snap_add_q    <= snap_read_q;
      snap_rvalid_q <= snap_add_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap_take) begin
      snap_req_q <= snap_req_i;
    end
    if (snap_read_q) begin
      snap_stored_q     <= snap_stored_hit ? table_rdata.bits : '0;
      snap_stored_mbs_q <= snap_stored_hit ? table_rdata.mbs : '0;
      snap_live_q       <= snap_live_hit ? head_bits_q : '0;
      snap_live_mbs_q   <= snap_live_hit ? head_mbs_q : '0;
      snap_position_q   <= position_q;
    end
    if (snap_add_q) begin
      snap_q.bits     <= add_sat(snap_stored_q, snap_live_q);
      snap_q.mbs      <= count_sat(snap_stored_mbs_q, snap_live_mbs_q);
      snap_q.position <= snap_position_q;
    end
  end

  assign snap_rvalid_o = snap_rvalid_q;
  assign snap_o = snap_q;

  // plan snapshots: the live part and the position are caught in the cycle
  // taken, the stored part when the read returns
  assign plan_live_hit = head_valid && !head.error && (head.stream == plan_snap_req_i.stream) &&
      (head.pic_seq == plan_snap_req_i.pic_seq);
  assign plan_stored_hit = plan_stream_valid_q && (table_rdata.pic_seq == plan_pic_seq_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_read_q <= 1'b0;
      plan_add_q  <= 1'b0;
    end else begin
      plan_read_q <= plan_snap_take_i;
      plan_add_q  <= plan_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_snap_take_i) begin
      plan_pic_seq_q      <= plan_snap_req_i.pic_seq;
      plan_stream_valid_q <= stream_valid_all[plan_snap_req_i.stream];
      plan_live_hit_q     <= plan_live_hit;
      plan_live_q         <= plan_live_hit ? head_bits_q : '0;
      plan_live_mbs_q     <= plan_live_hit ? head_mbs_q : '0;
      plan_position_q     <= position_q;
    end
    if (plan_read_q) begin
      plan_stored_q        <= plan_stored_hit ? table_rdata.bits : '0;
      plan_stored_mbs_q    <= plan_stored_hit ? table_rdata.mbs : '0;
      plan_lost_q          <= plan_stored_hit && table_rdata.lost;
      plan_read_position_q <= plan_position_q;
    end
    if (plan_add_q) begin
      plan_snap_q.bits     <= add_sat(plan_stored_q, plan_live_q);
      plan_snap_q.mbs      <= count_sat(plan_stored_mbs_q, plan_live_mbs_q);
      plan_snap_q.position <= plan_read_position_q;
      plan_snap_lost_q     <= plan_lost_q;
    end
  end

  assign plan_snap_o = plan_snap_q;
  assign plan_snap_lost_o = plan_snap_lost_q;

  // completion jobs, position and done counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_valid_q <= 1'b0;
      position_q   <= '0;
      done_count_q <= '0;
    end else begin
      if (retire && retire_last) begin
        comp_valid_q <= 1'b1;
      end else if (comp_ready_i) begin
        comp_valid_q <= 1'b0;
      end
      if (record_done) begin
        position_q <= position_q + 1'b1;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (retire && retire_last && (head.stream == StreamW'(s))) begin
          done_count_q[s] <= done_count_q[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire && retire_last) begin
      comp_q.stream   <= head.stream;
      comp_q.lost     <= sums_new.lost;
      comp_q.invalid  <= sums_new.invalid;
      comp_q.aborted  <= sums_new.aborted;
      comp_q.bytes    <= sums_new.bytes;
      comp_q.mb_bits  <= sums_new.bits;
      comp_q.mbs      <= need_sums ? sums_i.mbs : '0;
      comp_q.qp_sum   <= need_sums ? sums_i.qp_sum : '0;
      comp_q.position <= job_position;
    end
  end

  assign comp_valid_o = comp_valid_q;
  assign comp_o = comp_q;
  assign position_o = position_q;
  assign settled_o = !d_partial_q && !comp_valid_q && !comp_pending_i;
  assign done_count_o = done_count_q;

  // error events: a retirement in slot 0, a stray record in slot 1
  always_comb begin
    err_d = '0;
    if (retire && retire_lost && !head.synthetic) begin
      err_d[0] = '{valid: 1'b1, code: ERR_STAT_LOST, stream: head.stream};
    end else if (retire && take_slice && !head.error && slice_aborted) begin
      err_d[0] = '{valid: 1'b1, code: ERR_STAT_ABORTED, stream: head.stream};
    end else if (retire && take_slice && !head.error && mb_count_bad) begin
      err_d[0] = '{valid: 1'b1, code: ERR_STAT_MBCOUNT, stream: head.stream};
    end
    if (d_stray) begin
      err_d[1] = '{valid: 1'b1, code: ERR_STAT_STRAY, stream: d_mb.stream};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q     <= '0;
      ev_lost_q <= 1'b0;
    end else begin
      err_q     <= err_d;
      ev_lost_q <= retire && retire_lost && !head.synthetic;
    end
  end

  assign err_o = err_q;
  assign ev_lost_o = ev_lost_q;
  assign idle_o = in_empty && !d_valid_q && !comp_valid_q && !snap_read_q && !snap_add_q &&
      !snap_rvalid_q && !plan_read_q && !plan_add_q && !head_valid;

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(a_stat, stat_axis_tvalid_i, stat_axis_tready_o, stat_axis_tdata_i, clk_i,
                        rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_comp, comp_valid_o, comp_ready_i, comp_o, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_snap_valid_known, snap_valid_i, clk_i, rst_ni)
  `AKB_ASSERT(a_sums_pop_valid, sums_ready_o |-> sums_valid_i, clk_i, rst_ni)
  `AKB_ASSERT(a_sums_stream, sums_ready_o |-> (sums_i.stream == head.stream), clk_i, rst_ni)
  `AKB_ASSERT(a_pop_held, ifq_pop_o |-> head_valid, clk_i, rst_ni)
  `AKB_ASSERT(a_partial_held, d_partial_q |-> d_valid_q, clk_i, rst_ni)
  `AKB_ASSERT(a_snap_whole, snap_read_q |-> !d_partial_q, clk_i, rst_ni)
  `AKB_ASSERT(a_snap_one, snap_take |-> !(snap_read_q || snap_add_q || snap_rvalid_q), clk_i,
              rst_ni)
  `AKB_ASSERT(a_base_single_source, !(load_q && head_read), clk_i, rst_ni)
  `AKB_ASSERT(a_plan_snap_port, plan_snap_take_i |-> plan_snap_ready_o, clk_i, rst_ni)
  `AKB_ASSERT(a_plan_snap_alone, plan_snap_take_i |-> !snap_take && !head_read && !table_we, clk_i,
              rst_ni)
  `AKB_ASSERT(a_plan_snap_one, plan_snap_take_i |-> !(plan_read_q || plan_add_q), clk_i, rst_ni)

  `AKB_COVER(
      c_snap_stored_live,
      (snap_read_q && snap_stored_hit && snap_live_hit) || (plan_read_q && plan_stored_hit && plan_live_hit_q),
      clk_i, rst_ni)
  `AKB_COVER(c_retire_lost_head, retire && retire_skip && !d_partial_q, clk_i, rst_ni)
  `AKB_COVER(c_retire_skipped, retire && retire_skip && d_partial_q, clk_i, rst_ni)
  `AKB_COVER(c_retire_abandoned, retire && head.abandoned && !head.synthetic, clk_i, rst_ni)
  `AKB_COVER(c_retire_synthetic, retire && head.synthetic, clk_i, rst_ni)
  `AKB_COVER(c_record_stray, d_stray, clk_i, rst_ni)
  `AKB_COVER(c_retire_aborted,
             retire && take_slice && !head.error && d_slice.aborted && !d_slice.rejected, clk_i,
             rst_ni)
  `AKB_COVER(c_retire_rejected, retire && take_slice && !head.error && d_slice.rejected, clk_i,
             rst_ni)
  /* verilator lint_on SYNCASYNCNET */

`ifndef AKB_NO_SVA
  // Every record accepted is counted into the position exactly once, and
  // fits only entries that are held.
  logic [ PosW-1:0] accepted_q;
  logic [ PosW-1:0] held;
  logic [Depth-1:0] held_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= accepted_q + PosW'(in_push);
    end
  end

  assign held = accepted_q - position_q;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      held_mask[i] = (CountW'(i) < ifq_count_i);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_records_counted, held <= PosW'(InDepth + 1), clk_i, rst_ni)
  `AKB_ASSERT(a_records_idle, (held == '0) == (in_empty && !d_valid_q), clk_i, rst_ni)
  `AKB_ASSERT(a_fit_held, (d_fit_q & ~held_mask) == '0, clk_i, rst_ni)
  `AKB_ASSERT(a_fit_idle, !d_valid_q |-> (d_fit_q == '0), clk_i, rst_ni)
  `AKB_ASSERT(a_position_step, position_q - $past(position_q) <= PosW'(1), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

  // Job positions never go back, and the done counts move with the jobs:
  // their sum over the streams equals the jobs sent plus the one waiting.
  logic [PosW-1:0] last_job_position_q;
  logic [1:0] jobs_sent_q;
  logic [1:0] done_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_job_position_q <= '0;
      jobs_sent_q <= '0;
    end else if (comp_valid_o && comp_ready_i) begin
      last_job_position_q <= comp_o.position;
      jobs_sent_q <= jobs_sent_q + 2'd1;
    end
  end

  always_comb begin
    done_sum = '0;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      done_sum = done_sum + done_count_q[i];
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(
      a_job_position_order,
      comp_valid_o |-> (comp_o.position - last_job_position_q) <= (accepted_q - last_job_position_q),
      clk_i, rst_ni)
  `AKB_ASSERT(a_done_counts, done_sum == jobs_sent_q + 2'(comp_valid_o), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
