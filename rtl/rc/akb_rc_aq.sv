// AQ unit: macroblock QPs from activity beats
//
// Basic-unit entries are staged in a look-ahead slot, where a slice's first
// entry reads its picture's running sums or the previous picture's mean, so
// that the slice can start on the beat after the last one of the slice before.
// Each beat then runs through a four-stage pipeline: LOG2 of the activity and
// the activity sum, the log of the picture mean, the AQ product and the final
// QP with its sum. Consecutive slices of one stream take their sums and mean
// from the previous beat instead of the tables, and a read of a stream with
// a slice still in the pipeline waits until its sums are written.
module akb_rc_aq
  import akb_rc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic [ActW-1:0] act_axis_tdata_i,
    input  logic            act_axis_tlast_i,
    input  logic            act_axis_tvalid_i,
    output logic            act_axis_tready_o,

    output logic [MbqpW-1:0] mbqp_axis_tdata_o,
    output logic             mbqp_axis_tlast_o,
    output logic             mbqp_axis_tvalid_o,
    input  logic             mbqp_axis_tready_i,

    input  logic   bu_valid_i,
    output logic   bu_ready_o,
    input  rc_bu_t bu_i,

    output logic     sums_valid_o,
    input  logic     sums_ready_i,
    output rc_sums_t sums_o,

    output rc_err_event_t err_o,
    output logic          idle_o
);

  `include "akb_assert.svh"

  localparam int unsigned AddrW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned TableDepth = 2 ** (AddrW + 1);
  localparam int unsigned ActLaW = 14;
  localparam int unsigned DiffW = ActLogW + 2;
  localparam int unsigned ProdW = DiffW + 6;
  localparam int unsigned OffW = ProdW - 12;
  localparam int unsigned SumQW = QpW + 3;
  localparam logic [ActLogW-1:0] MeanMax = '1;

  // running sums of an open picture, and the mean its first slice resolved
  typedef struct packed {
    logic [SumActW-1:0]       act_sum;
    mb_count_t                count;
    logic signed [SumQpW-1:0] qp_sum;
    logic                     mean_on;
    logic [ActLogW-1:0]       mean;
  } sums_word_t;

  // mean of the stream's last complete picture
  typedef struct packed {
    logic [ActLogW-1:0] mean;
    logic               toggle;
  } mean_word_t;

  typedef enum logic [1:0] {
    SUMS_ZERO,
    SUMS_TABLE,
    SUMS_RUN
  } sums_src_e;

  typedef enum logic [1:0] {
    MEAN_NONE,
    MEAN_VALUE,
    MEAN_CHAIN,
    MEAN_RUN
  } mean_src_e;

  // what a slice starts from
  typedef struct packed {
    sums_src_e                sums_src;
    logic [SumActW-1:0]       act_base;
    mb_count_t                count_base;
    logic signed [SumQpW-1:0] qp_base;
    mean_src_e                mean_src;
    logic [ActLogW-1:0]       mean;
  } slice_ctx_t;

  // a beat in the pipeline
  typedef struct packed {
    logic                    last;
    rc_act_t                 act;
    qp_t                     bu_qp;
    logic                    bu_start;
    logic                    error;
    stream_t                 stream;
    logic [PosW-1:0]         position;
    logic                    guard;
    logic                    guard_unmet;
    qp_t                     qp_lo;
    qp_t                     qp_hi;
    logic [5:0]              aq_strength;
    logic [3:0]              aq_limit;
    logic                    slice_first;
    logic                    pic_last;
    logic                    toggle;
    slice_ctx_t              ctx;
    logic [ActLaW-1:0]       la;
    logic [SumActW-1:0]      act_after;
    mb_count_t               count_after;
    log_t                    log_mean;
    logic                    mean_on;
    logic [ActLogW-1:0]      mean;
    logic [ActLogW-1:0]      mean_new;
    logic signed [ProdW-1:0] product;
  } beat_t;

  // look-ahead slot
  logic nxt_valid_q;
  rc_bu_t nxt_q;
  slice_ctx_t nxt_ctx_q;
  slice_ctx_t nxt_ctx;
  logic nxt_sums_live_q;
  logic nxt_mean_live_q;
  logic nxt_mean_flag_q;
  logic nxt_drop;
  logic nxt_leave;
  logic pop;
  logic prev_valid_q;
  logic prev_error_q;
  logic prev_last_q;
  logic prev_toggle_q;
  stream_t prev_stream_q;
  logic prev_same;
  logic need_sums_read;
  logic need_mean_read;
  logic busy;
  slice_ctx_t pop_ctx;

  // table
  logic ram_en;
  logic ram_we;
  logic [AddrW:0] ram_addr;
  logic [$bits(sums_word_t)-1:0] ram_rdata;
  sums_word_t sums_rdata;
  mean_word_t mean_rdata;
  logic [NUM_STREAMS-1:0] mean_valid_q;
  logic wr_valid_q;
  logic wr_mean_q;
  stream_t wr_stream_q;
  logic [$bits(sums_word_t)-1:0] wr_data_q;

  // current basic unit
  logic cur_valid_q;
  // The slice and picture flags of an entry are read from the look-ahead slot.
  /* verilator lint_off UNUSEDSIGNAL */
  rc_bu_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  slice_ctx_t cur_ctx_q;
  mb_count_t bu_left_q;
  logic unit_started_q;
  mb_count_t slice_count_q;
  logic drop_q;
  logic accept;
  logic cur_done;
  logic drop_start;
  logic load_cur;
  logic early_last;
  logic late_last;
  rc_act_t act;
  beat_t beat_in;

  // pipeline
  logic advance;
  logic s4_end;
  logic s4_ok;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  beat_t s1_q;
  beat_t s2_q;
  beat_t s3_q;
  beat_t s4_q;
  beat_t s2_next;
  beat_t s3_next;
  beat_t s4_next;
  logic [ActLaW-1:0] la;
  logic [SumActW-1:0] act_prev;
  mb_count_t count_prev;
  logic [SumActW-1:0] act_run_q;
  mb_count_t count_run_q;
  logic [13:0] log_act_sum;
  logic [13:0] log_count;
  logic [31:0] mean_exp;
  logic mean_on;
  logic [ActLogW-1:0] mean;
  logic run_mean_on_q;
  logic [ActLogW-1:0] run_mean_q;
  logic [ActLogW-1:0] chain_mean_q;
  logic signed [DiffW-1:0] act_diff;
  logic signed [OffW-1:0] limit;
  logic signed [OffW-1:0] off_raw;
  logic signed [OffW-1:0] off;
  logic signed [SumQW-1:0] q_sum;
  qp_t qp;
  logic signed [SumQpW-1:0] qp_prev;
  logic signed [SumQpW-1:0] qp_after;
  logic signed [SumQpW-1:0] qp_run_q;

  // output and sums
  logic out_valid_q;
  logic out_last_q;
  rc_mbqp_t out_q;
  logic sums_valid_q;
  rc_sums_t sums_q;
  rc_err_event_t err_q;

  // -------------------------------------------------------------------------
  // look-ahead slot

  assign prev_same = prev_valid_q && !prev_error_q && (prev_stream_q == bu_i.stream);

  always_comb begin
    need_sums_read = 1'b0;
    need_mean_read = 1'b0;
    pop_ctx = '0;
    pop_ctx.mean = bu_i.mean;
    if (bu_i.first_of_slice && !bu_i.error) begin
      if (bu_i.first_of_picture) begin
        pop_ctx.sums_src = SUMS_ZERO;
        if (bu_i.mean_valid) begin
          pop_ctx.mean_src = MEAN_VALUE;
        end else if (prev_same && prev_last_q) begin
          pop_ctx.mean_src = (prev_toggle_q == bu_i.init_toggle) ? MEAN_CHAIN : MEAN_NONE;
        end else begin
          need_mean_read = 1'b1;
        end
      end else if (prev_same) begin
        pop_ctx.sums_src = SUMS_RUN;
        pop_ctx.mean_src = MEAN_RUN;
      end else begin
        pop_ctx.sums_src = SUMS_TABLE;
        need_sums_read   = 1'b1;
      end
    end
  end

  // a slice of the stream that has not written its sums yet
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic holds(logic valid, beat_t stage, stream_t stream);
    return valid && !stage.error && (stage.stream == stream);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = (wr_valid_q && wr_stream_q == bu_i.stream) ||
      (cur_valid_q && !cur_q.error && cur_q.stream == bu_i.stream) ||
      holds(
      s1_valid_q, s1_q, bu_i.stream
  ) || holds(
      s2_valid_q, s2_q, bu_i.stream
  ) || holds(
      s3_valid_q, s3_q, bu_i.stream
  ) || holds(
      s4_valid_q, s4_q, bu_i.stream
  );

  assign nxt_drop = drop_q && nxt_valid_q;
  assign nxt_leave = load_cur || nxt_drop;
  assign pop = bu_valid_i && (!nxt_valid_q || nxt_leave) &&
      !((need_sums_read || need_mean_read) && busy);
  assign bu_ready_o = pop;

  // table data arrives in the cycle after the read
  always_comb begin
    nxt_ctx = nxt_ctx_q;
    if (nxt_sums_live_q) begin
      nxt_ctx.act_base = sums_rdata.act_sum;
      nxt_ctx.count_base = sums_rdata.count;
      nxt_ctx.qp_base = sums_rdata.qp_sum;
      nxt_ctx.mean_src = sums_rdata.mean_on ? MEAN_VALUE : MEAN_NONE;
      nxt_ctx.mean = sums_rdata.mean;
    end
    if (nxt_mean_live_q) begin
      nxt_ctx.mean_src = (nxt_mean_flag_q && mean_rdata.toggle == nxt_q.init_toggle) ?
          MEAN_VALUE : MEAN_NONE;
      nxt_ctx.mean = mean_rdata.mean;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_valid_q     <= 1'b0;
      nxt_sums_live_q <= 1'b0;
      nxt_mean_live_q <= 1'b0;
      prev_valid_q    <= 1'b0;
    end else begin
      if (pop) begin
        nxt_valid_q <= 1'b1;
      end else if (nxt_leave) begin
        nxt_valid_q <= 1'b0;
      end
      nxt_sums_live_q <= pop && need_sums_read;
      nxt_mean_live_q <= pop && need_mean_read;
      if (pop) begin
        prev_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      nxt_q           <= bu_i;
      nxt_ctx_q       <= pop_ctx;
      nxt_mean_flag_q <= (32'(bu_i.stream) < NUM_STREAMS) && mean_valid_q[AddrW'(bu_i.stream)];
      prev_error_q    <= bu_i.error;
      prev_last_q     <= bu_i.last_slice;
      prev_toggle_q   <= bu_i.init_toggle;
      prev_stream_q   <= bu_i.stream;
    end else begin
      nxt_ctx_q <= nxt_ctx;
    end
  end

  // -------------------------------------------------------------------------
  // table, with reads ahead of the buffered write

  // The lower half of the table holds the running sums of each stream's open
  // picture and the upper half the mean of its last complete picture. Both
  // share one macro column because a flop array of the means alone costs more
  // than the extra row of macros.
  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = {need_mean_read, AddrW'(bu_i.stream)};
    if (pop && (need_sums_read || need_mean_read)) begin
      ram_en = 1'b1;
    end else if (wr_valid_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = {wr_mean_q, AddrW'(wr_stream_q)};
    end
  end

  akb_ram_sp #(
      .DEPTH(TableDepth),
      .WIDTH($bits(sums_word_t))
  ) u_table (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(wr_data_q),
      .rdata_o(ram_rdata)
  );

  assign sums_rdata = sums_word_t'(ram_rdata);
  assign mean_rdata = mean_word_t'(ram_rdata[$bits(mean_word_t)-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q   <= 1'b0;
      mean_valid_q <= '0;
    end else begin
      if (advance && s4_end) begin
        wr_valid_q <= 1'b1;
      end else if (ram_we) begin
        wr_valid_q <= 1'b0;
      end
      if (ram_we && wr_mean_q) begin
        mean_valid_q[AddrW'(wr_stream_q)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s4_end) begin
      wr_mean_q   <= s4_q.pic_last;
      wr_stream_q <= s4_q.stream;
      if (s4_q.pic_last) begin
        wr_data_q <= $bits(sums_word_t)'(mean_word_t'{mean: s4_q.mean_new, toggle: s4_q.toggle});
      end else begin
        wr_data_q <= sums_word_t'{
            act_sum: s4_q.act_after,
            count: s4_q.count_after,
            qp_sum: qp_after,
            mean_on: s4_q.mean_on,
            mean: s4_q.mean
        };
      end
    end
  end

  // -------------------------------------------------------------------------
  // current basic unit and beat intake

  assign act = rc_act_t'(act_axis_tdata_i);
  assign act_axis_tready_o = enable_i && cur_valid_q && advance;
  assign accept = act_axis_tvalid_i && act_axis_tready_o;

  assign cur_done = accept && (act_axis_tlast_i || (bu_left_q == MbW'(1) && !cur_q.last_of_slice));
  assign drop_start = accept && act_axis_tlast_i && !cur_q.last_of_slice;
  assign load_cur = nxt_valid_q && !drop_q && !drop_start && (!cur_valid_q || cur_done);
  assign early_last = act_axis_tlast_i && (slice_count_q + MbW'(1) < cur_q.slice_mbs);
  assign late_last = !act_axis_tlast_i && (slice_count_q + MbW'(1) == cur_q.slice_mbs);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      drop_q      <= 1'b0;
      err_q       <= '0;
    end else begin
      if (load_cur) begin
        cur_valid_q <= 1'b1;
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end

      if (drop_start) begin
        drop_q <= 1'b1;
      end else if (nxt_drop && nxt_q.last_of_slice) begin
        drop_q <= 1'b0;
      end

      err_q.valid  <= accept && (early_last || late_last);
      err_q.code   <= ERR_ACT_COUNT;
      err_q.stream <= cur_q.stream;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slice_count_q <= slice_count_q + MbW'(1);
    end

    if (load_cur) begin
      cur_q          <= nxt_q;
      bu_left_q      <= nxt_q.mbs;
      unit_started_q <= 1'b0;
      if (nxt_q.first_of_slice) begin
        cur_ctx_q     <= nxt_ctx;
        slice_count_q <= '0;
      end
    end else if (accept) begin
      unit_started_q <= 1'b1;
      if (bu_left_q != '0) begin
        bu_left_q <= bu_left_q - MbW'(1);
      end
    end
  end

  always_comb begin
    beat_in             = '0;
    beat_in.last        = act_axis_tlast_i;
    beat_in.act         = act;
    beat_in.bu_qp       = cur_q.qp;
    beat_in.bu_start    = !unit_started_q;
    beat_in.error       = cur_q.error;
    beat_in.stream      = cur_q.stream;
    beat_in.position    = cur_q.position;
    beat_in.guard       = cur_q.guard;
    beat_in.guard_unmet = cur_q.guard_unmet;
    beat_in.qp_lo       = cur_q.qp_lo;
    beat_in.qp_hi       = cur_q.qp_hi;
    beat_in.aq_strength = cur_q.aq_strength;
    beat_in.aq_limit    = cur_q.aq_limit;
    beat_in.slice_first = (slice_count_q == '0);
    beat_in.pic_last    = cur_q.last_slice;
    beat_in.toggle      = cur_q.init_toggle;
    beat_in.ctx         = cur_ctx_q;
  end

  // -------------------------------------------------------------------------
  // pipeline

  assign s4_end  = s4_valid_q && s4_q.last && !s4_q.error;
  assign s4_ok   = !s4_end || (!wr_valid_q && (!s4_q.pic_last || !sums_valid_q || sums_ready_i));
  assign advance = (!out_valid_q || mbqp_axis_tready_i) && s4_ok;

  // stage 1: activity log and sums
  akb_rc_log2 #(
      .IN_W(16)
  ) u_log_act (
      .x_i  (s1_q.act.activity),
      .log_o(la)
  );

  always_comb begin
    act_prev   = act_run_q;
    count_prev = count_run_q;
    if (s1_q.slice_first && s1_q.ctx.sums_src != SUMS_RUN) begin
      act_prev   = (s1_q.ctx.sums_src == SUMS_TABLE) ? s1_q.ctx.act_base : '0;
      count_prev = (s1_q.ctx.sums_src == SUMS_TABLE) ? s1_q.ctx.count_base : '0;
    end
    s2_next = s1_q;
    s2_next.la = la;
    s2_next.act_after = act_prev + SumActW'(la);
    s2_next.count_after = count_prev + MbW'(1);
  end

  // stage 2: log of the picture mean
  akb_rc_log2 #(
      .IN_W(SumActW)
  ) u_log_sum (
      .x_i  (s2_q.act_after),
      .log_o(log_act_sum)
  );

  akb_rc_log2 #(
      .IN_W(MbW)
  ) u_log_count (
      .x_i  (s2_q.count_after),
      .log_o(log_count)
  );

  always_comb begin
    s3_next = s2_q;
    s3_next.log_mean = LogW'(log_act_sum) - LogW'(log_count);
  end

  // stage 3: picture mean and AQ product
  akb_rc_exp2 u_exp_mean (
      .y_i    (s3_q.log_mean),
      .value_o(mean_exp)
  );

  always_comb begin
    unique case (s3_q.ctx.mean_src)
      MEAN_VALUE: begin
        mean_on = 1'b1;
        mean    = s3_q.ctx.mean;
      end
      MEAN_CHAIN: begin
        mean_on = 1'b1;
        mean    = chain_mean_q;
      end
      MEAN_RUN: begin
        mean_on = run_mean_on_q;
        mean    = run_mean_q;
      end
      default: begin
        mean_on = 1'b0;
        mean    = s3_q.ctx.mean;
      end
    endcase
    s4_next = s3_q;
    s4_next.mean_on = mean_on;
    s4_next.mean = mean;
    s4_next.mean_new = (mean_exp > 32'(MeanMax)) ? MeanMax : ActLogW'(mean_exp);
    act_diff = $signed(DiffW'(s3_q.la)) - $signed(DiffW'(mean));
    s4_next.product = ProdW'($signed({1'b0, s3_q.aq_strength})) * ProdW'(act_diff);
  end

  // stage 4: offset, final QP and its sum
  assign off_raw = OffW'((s4_q.product + ProdW'(2048)) >>> 12);
  assign limit   = OffW'($signed({1'b0, s4_q.aq_limit}));

  always_comb begin
    if (!s4_q.mean_on || s4_q.aq_strength == '0) begin
      off = '0;
    end else if (off_raw > limit) begin
      off = limit;
    end else if (off_raw < -limit) begin
      off = -limit;
    end else begin
      off = off_raw;
    end

    unique case (s4_q.act.roi_mode)
      ROI_ABSOLUTE: q_sum = SumQW'(s4_q.act.roi_qp);
      ROI_OFFSET: q_sum = SumQW'(s4_q.bu_qp) + SumQW'(off) + SumQW'(s4_q.act.roi_qp);
      default: q_sum = SumQW'(s4_q.bu_qp) + SumQW'(off);
    endcase

    if (s4_q.error) begin
      qp = s4_q.bu_qp;
    end else if (q_sum < SumQW'(s4_q.qp_lo)) begin
      qp = s4_q.qp_lo;
    end else if (q_sum > SumQW'(s4_q.qp_hi)) begin
      qp = s4_q.qp_hi;
    end else begin
      qp = QpW'(q_sum);
    end

    qp_prev = qp_run_q;
    if (s4_q.slice_first && s4_q.ctx.sums_src != SUMS_RUN) begin
      qp_prev = (s4_q.ctx.sums_src == SUMS_TABLE) ? s4_q.ctx.qp_base : '0;
    end
    qp_after = qp_prev + SumQpW'(qp);
  end

  // Only the valid bits are reset. Every use of a stage's fields is
  // qualified by its valid bit, so the datapath may start from any value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q  <= accept;
      s2_valid_q  <= s1_valid_q;
      s3_valid_q  <= s2_valid_q;
      s4_valid_q  <= s3_valid_q;
      out_valid_q <= s4_valid_q;
    end else if (mbqp_axis_tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_q <= beat_in;
      s2_q <= s2_next;
      s3_q <= s3_next;
      s4_q <= s4_next;
    end
  end

  // running values, each taken from the beat before
  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (s1_valid_q && !s1_q.error) begin
        act_run_q   <= s2_next.act_after;
        count_run_q <= s2_next.count_after;
      end
      if (s3_valid_q && !s3_q.error) begin
        run_mean_on_q <= mean_on;
        run_mean_q    <= mean;
        if (s3_q.last && s3_q.pic_last) begin
          chain_mean_q <= s4_next.mean_new;
        end
      end
      if (s4_valid_q && !s4_q.error) begin
        qp_run_q <= qp_after;
      end
      if (s4_valid_q) begin
        out_last_q <= s4_q.last;
        out_q <= '{
            zero: '0,
            guard_unmet: s4_q.guard_unmet,
            guard: s4_q.guard,
            position: s4_q.position,
            stream: s4_q.stream,
            bu_qp: s4_q.bu_qp,
            error: s4_q.error,
            bu_start: s4_q.bu_start,
            qp: qp
        };
      end
    end
  end

  assign mbqp_axis_tvalid_o = out_valid_q;
  assign mbqp_axis_tdata_o  = out_q;
  assign mbqp_axis_tlast_o  = out_last_q;

  // -------------------------------------------------------------------------
  // picture sums

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
    end else if (advance && s4_end && s4_q.pic_last) begin
      sums_valid_q <= 1'b1;
    end else if (sums_ready_i) begin
      sums_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s4_end && s4_q.pic_last) begin
      sums_q <= '{
          stream: s4_q.stream,
          mbs: s4_q.count_after,
          qp_sum: qp_after,
          act_sum: s4_q.act_after
      };
    end
  end

  assign sums_valid_o = sums_valid_q;
  assign sums_o = sums_q;
  assign err_o = err_q;

  assign idle_o = !nxt_valid_q && !cur_valid_q && !drop_q && !s1_valid_q && !s2_valid_q &&
      !s3_valid_q && !s4_valid_q && !out_valid_q && !wr_valid_q && !sums_valid_q;

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(a_mbqp, mbqp_axis_tvalid_o, mbqp_axis_tready_i, {
                        mbqp_axis_tlast_o, mbqp_axis_tdata_o}, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_sums, sums_valid_o, sums_ready_i, sums_o, clk_i, rst_ni)
  `AKB_ASSERT(a_no_act_while_disabled, !enable_i |-> !act_axis_tready_o, clk_i, rst_ni)
  `AKB_ASSERT(a_unit_not_empty, bu_valid_i |-> bu_i.mbs != '0, clk_i, rst_ni)
  `AKB_ASSERT(a_read_after_write, pop && (need_sums_read || need_mean_read) |-> !busy, clk_i,
              rst_ni)
  `AKB_ASSERT(a_drop_same_slice, nxt_drop |-> !nxt_q.first_of_slice, clk_i, rst_ni)
  `AKB_ASSERT(a_unit_follows, load_cur && !nxt_q.first_of_slice |-> nxt_q.stream == cur_q.stream,
              clk_i, rst_ni)
  `AKB_ASSERT(a_slice_follows,
              load_cur && nxt_q.first_of_slice && cur_valid_q |-> accept && act_axis_tlast_i,
              clk_i, rst_ni)
  `AKB_ASSERT(a_guard_flags, s4_valid_q && s4_q.guard_unmet |-> s4_q.guard, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

`ifndef AKB_NO_SVA
  // a beat leaving stage 4, and one with AQ on
  logic beat_out;
  logic aq_on;
  assign beat_out = advance && s4_valid_q && !s4_q.error;
  assign aq_on = beat_out && s4_q.mean_on && (s4_q.aq_strength != '0);

  /* verilator lint_off SYNCASYNCNET */
  `AKB_COVER(c_aq_limit_high, aq_on && (off_raw > limit), clk_i, rst_ni)
  `AKB_COVER(c_aq_limit_low, aq_on && (off_raw < -limit), clk_i, rst_ni)
  `AKB_COVER(c_roi_offset, beat_out && (s4_q.act.roi_mode == ROI_OFFSET), clk_i, rst_ni)
  `AKB_COVER(c_roi_absolute, beat_out && (s4_q.act.roi_mode == ROI_ABSOLUTE), clk_i, rst_ni)
  `AKB_COVER(c_act_count_error, accept && (early_last || late_last), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
