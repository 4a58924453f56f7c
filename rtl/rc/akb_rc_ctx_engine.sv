// Plan and completion engine of the rate model
//
// We run one job at a time as a fixed sequence of registered steps: a job
// reads its configuration and model words, steps the plan or completion
// datapath over private copies with the shared LOG2, EXP2, multiplier and
// divider, writes the model word back, and only then hands out its plan or
// report. Completion jobs win over plans, and a plan is only taken while the
// feedback side is settled and can read its picture table in the same cycle,
// so the plan's position and the snapshot of the picture in flight both
// match the completions in the model it reads.
module akb_rc_ctx_engine
  import akb_rc_pkg::*;
  import akb_rc_ctx_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // jobs
    input  logic                    job_valid_i,
    output logic                    job_ready_o,
    input  rc_plan_job_t            job_i,
    input  logic                    comp_valid_i,
    output logic                    comp_ready_o,
    input  rc_comp_job_t            comp_i,
    input  logic         [PosW-1:0] fb_position_i,
    input  logic                    fb_settled_i,
    input  logic                    snap_ready_i,
    output logic                    snap_take_o,
    output rc_snap_req_t            snap_req_o,
    input  rc_snap_t                snap_i,
    input  logic                    snap_lost_i,

    // stream tables
    output stream_t       stream_o,
    output logic          cfg_read_o,
    input  rc_cfg_entry_t cfg_rdata_i,
    output logic          model_read_o,
    output logic          model_write_o,
    output rc_model_t     model_wdata_o,
    input  rc_model_t     model_rdata_i,
    input  logic          toggle_i,
    input  logic          fresh_i,
    output logic          ack_write_o,
    output logic          ack_value_o,

    // plans and reports
    output logic     plan_valid_o,
    input  logic     plan_ready_i,
    output rc_plan_t plan_o,
    output logic     rpt_valid_o,
    input  logic     rpt_ready_i,
    output rc_rpt_t  rpt_o,

    // errors, events and status
    output rc_err_event_t             err_o,
    output logic                      ev_underflow_o,
    output logic                      ev_overflow_o,
    output logic          [BitsW-1:0] ev_stuffing_bits_o,
    output logic                      idle_o
);

  `include "akb_assert.svh"

  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,
    PH_READ  = 3'd1,
    PH_LOAD  = 3'd2,
    PH_PLAN  = 3'd3,
    PH_COMP  = 3'd4,
    PH_WRITE = 3'd5
  } phase_e;

  localparam logic [9:0] AlphaFloor = 10'd64;

  // control
  phase_e phase_q;
  step_t step_q;
  logic comp_job_q;
  logic quick_q;
  logic write_model_q;
  logic plan_valid_q;
  logic rpt_valid_q;
  rc_err_event_t err_q;
  logic ev_underflow_q;
  logic ev_overflow_q;
  logic [BitsW-1:0] ev_stuffing_q;
  logic comp_take;
  logic job_take;
  logic out_free;
  logic finish;
  logic plan_last;
  logic comp_last;

  // job
  rc_job_kind_e kind_q;
  stream_t stream_q;
  pic_type_e type_q;
  logic idr_q;
  logic pic_act_valid_q;
  logic [ActLogW-1:0] pic_act_q;
  mb_count_t pic_mbs_q;
  logic [ExtraW-1:0] extra_q;
  logic [PosW-1:0] position_q;
  logic lost_q;
  logic invalid_q;
  logic aborted_q;
  logic [BitsW-1:0] bytes_q;
  logic [BitsW-1:0] mb_bits_q;
  mb_count_t mbs_q;
  logic signed [SumQpW-1:0] qp_sum_q;
  logic signed [ActLogW:0] act_diff_q;
  log_t base_q;

  // words read for the job
  rc_cfg_t cfg_q;
  logic [GenW-1:0] gen_q;
  logic toggle_q;
  rc_model_t model_q;
  rc_slot_t slot_q;
  rc_model_t loaded;
  rc_slot_t loaded_slot;
  rc_type_model_t current;
  log_t p_complexity;
  logic p_valid;
  rc_offset_t offset;
  logic follow_p;
  log_t p_base;
  logic [9:0] alpha;
  logic rate_mode;
  logic cbr;
  logic vbr;

  // plan results
  qp_t plan_qp;
  logic plan_unmet;
  logic [BitsW-1:0] plan_target;
  logic [BitsW-1:0] plan_target_mb;
  logic [13:0] plan_log_target_mb;
  log_t plan_log_predicted;
  logic [13:0] plan_log_pic_mbs;
  logic signed [CpbW-1:0] plan_upper_mb;
  qp_t plan_qp_lo;
  qp_t plan_qp_hi;

  // completion results
  wide_t comp_size;
  logic comp_updated;
  logic comp_underflow;
  logic signed [CpbW-1:0] comp_cpb;
  logic signed [CpbW-1:0] comp_debt;
  logic [NmW-1:0] comp_nonmb;
  logic [BitsW-1:0] comp_stuffing;
  logic signed [MeanQpW-1:0] comp_mean_qp;
  log_t comp_complexity;
  logic signed [OffsetW-1:0] comp_offset;

  // shared units
  math_ops_t plan_math;
  log_t plan_exp_y;
  math_ops_t comp_math;
  math_ops_t math;
  logic [13:0] log_y;
  logic [31:0] exp_value;
  logic signed [MulPW-1:0] product;
  logic [DivQuoW-1:0] quotient;
  logic div_busy;

  rc_model_t model_next;
  rc_type_model_t type_next;
  logic offset_i_valid;
  logic offset_b_valid;
  logic complexity_i_valid;
  logic complexity_b_valid;

  // job intake
  assign comp_ready_o = phase_q == PH_IDLE;
  assign job_ready_o = (phase_q == PH_IDLE) && !comp_valid_i && fb_settled_i &&
      ((job_i.kind != JOB_PLAN) || snap_ready_i);
  assign comp_take = comp_valid_i && comp_ready_o;
  assign job_take = job_valid_i && job_ready_o;

  // The snapshot is taken in the plan's own cycle, from the same state as
  // the position, and is ready when the plan steps begin.
  assign snap_take_o = job_take && (job_i.kind == JOB_PLAN);
  assign snap_req_o = '{stream: job_i.stream, pic_seq: job_i.last_pic_seq};

  // table access
  assign stream_o = stream_q;
  assign cfg_read_o = phase_q == PH_READ;
  assign model_read_o = phase_q == PH_READ;
  assign out_free = comp_job_q ? (!rpt_valid_q || rpt_ready_i) : (!plan_valid_q || plan_ready_i);
  assign finish = (phase_q == PH_WRITE) && out_free;
  assign model_write_o = finish && write_model_q;
  assign model_wdata_o = model_next;
  assign ack_write_o = finish && write_model_q;
  assign ack_value_o = toggle_q;

  // fresh state and the slot a completion pops
  always_comb begin
    if (fresh_i) begin
      loaded = '0;
      loaded.cpb = CpbW'(cfg_rdata_i.cfg.cpb_init);
    end else begin
      loaded = model_rdata_i;
    end
    loaded_slot = (loaded.slot_count != '0) ? loaded.slots[0] : '0;
  end

  // job fields
  assign current = model_q.types[type_index(type_q)];
  assign p_complexity = model_q.types[type_index(PIC_P)].complexity;
  assign p_valid = model_q.types[type_index(PIC_P)].complexity_valid;
  assign offset = model_q.offsets[offset_index(type_q)];
  assign follow_p = (type_q == PIC_I || type_q == PIC_B) && offset.offset_valid && p_valid;
  assign p_base = sat_log(long_log_t'(p_complexity) + long_log_t'(offset.offset));
  assign alpha = (cfg_q.alpha < AlphaFloor) ? AlphaFloor : cfg_q.alpha;
  assign cbr = cfg_q.mode == MODE_CBR;
  assign vbr = cfg_q.mode == MODE_VBR;
  assign rate_mode = cbr || vbr;

  // datapaths
  akb_rc_ctx_plan u_plan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (phase_q == PH_PLAN),
      .step_i         (step_q),
      .quick_i        (quick_q),
      .last_o         (plan_last),
      .cfg_i          (cfg_q),
      .model_i        (model_q),
      .type_model_i   (current),
      .pic_type_i     (type_q),
      .idr_i          (idr_q),
      .pic_act_valid_i(pic_act_valid_q),
      .pic_mbs_i      (pic_mbs_q),
      .extra_bits_i   (extra_q),
      .snap_i         (snap_i),
      .snap_lost_i    (snap_lost_i),
      .base_i         (base_q),
      .act_diff_i     (act_diff_q),
      .alpha_i        (alpha),
      .cbr_i          (cbr),
      .vbr_i          (vbr),
      .math_o         (plan_math),
      .exp_y_o        (plan_exp_y),
      .log_i          (log_y),
      .exp_i          (exp_value),
      .product_i      (product),
      .quotient_i     (quotient[DivShortW-1:0]),
      .div_busy_i     (div_busy),
      .qp_o           (plan_qp),
      .unmet_o        (plan_unmet),
      .target_o       (plan_target),
      .target_mb_o    (plan_target_mb),
      .log_target_mb_o(plan_log_target_mb),
      .log_predicted_o(plan_log_predicted),
      .log_pic_mbs_o  (plan_log_pic_mbs),
      .upper_mb_o     (plan_upper_mb),
      .qp_lo_o        (plan_qp_lo),
      .qp_hi_o        (plan_qp_hi)
  );

  akb_rc_ctx_comp u_comp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (phase_q == PH_COMP),
      .step_i      (step_q),
      .last_o      (comp_last),
      .cfg_i       (cfg_q),
      .model_i     (model_q),
      .type_model_i(current),
      .slot_i      (slot_q),
      .lost_i      (lost_q),
      .invalid_i   (invalid_q),
      .aborted_i   (aborted_q),
      .bytes_i     (bytes_q),
      .mb_bits_i   (mb_bits_q),
      .mbs_i       (mbs_q),
      .qp_sum_i    (qp_sum_q),
      .base_i      (base_q),
      .act_diff_i  (act_diff_q),
      .alpha_i     (alpha),
      .cbr_i       (cbr),
      .rate_mode_i (rate_mode),
      .math_o      (comp_math),
      .log_i       (log_y),
      .product_i   (product),
      .quotient_i  (quotient),
      .div_busy_i  (div_busy),
      .size_o      (comp_size),
      .updated_o   (comp_updated),
      .underflow_o (comp_underflow),
      .cpb_o       (comp_cpb),
      .debt_o      (comp_debt),
      .nonmb_o     (comp_nonmb),
      .stuffing_o  (comp_stuffing),
      .mean_qp_o   (comp_mean_qp),
      .complexity_o(comp_complexity),
      .offset_o    (comp_offset)
  );

  // shared units, held by the running job
  assign math = (phase_q == PH_COMP) ? comp_math : plan_math;

  akb_rc_ctx_math #(
      .MUL_A_W  (MulAW),
      .MUL_B_W  (MulBW),
      .MUL_P_W  (MulPW),
      .DIV_NUM_W(DivNumW),
      .DIV_DEN_W(DivDenW),
      .DIV_QUO_W(DivQuoW)
  ) u_math (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .log_x_i    (math.log_x),
      .log_o      (log_y),
      .exp_y_i    (plan_exp_y),
      .exp_o      (exp_value),
      .mul_valid_i(math.mul_valid),
      .mul_a_i    (math.mul_a),
      .mul_b_i    (math.mul_b),
      .mul_p_o    (product),
      .div_start_i(math.div_start),
      .div_long_i (phase_q == PH_COMP),
      .div_num_i  (math.div_num),
      .div_den_i  (math.div_den),
      .div_quot_o (quotient),
      .div_busy_o (div_busy)
  );

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      step_q <= '0;
      comp_job_q <= 1'b0;
      quick_q <= 1'b0;
      write_model_q <= 1'b0;
      plan_valid_q <= 1'b0;
      rpt_valid_q <= 1'b0;
      err_q <= '0;
      ev_underflow_q <= 1'b0;
      ev_overflow_q <= 1'b0;
      ev_stuffing_q <= '0;
    end else begin
      err_q <= '0;
      ev_underflow_q <= 1'b0;
      ev_overflow_q <= 1'b0;
      ev_stuffing_q <= '0;
      if (plan_ready_i) begin
        plan_valid_q <= 1'b0;
      end
      if (rpt_ready_i) begin
        rpt_valid_q <= 1'b0;
      end
      unique case (phase_q)
        PH_IDLE: begin
          if (comp_take || job_take) begin
            phase_q <= PH_READ;
            comp_job_q <= comp_take;
          end
        end
        PH_READ: phase_q <= PH_LOAD;
        PH_LOAD: begin
          phase_q <= comp_job_q ? PH_COMP : PH_PLAN;
          step_q <= '0;
          quick_q <= (kind_q == JOB_CONST) || !cfg_rdata_i.cfg.enable ||
              (cfg_rdata_i.cfg.mode == MODE_CQP) || (cfg_rdata_i.cfg.mode == MODE_RESERVED);
          write_model_q <= comp_job_q || ((kind_q == JOB_PLAN) && cfg_rdata_i.cfg.enable);
        end
        PH_PLAN: begin
          step_q <= step_q + 1'b1;
          if (plan_last) begin
            phase_q <= PH_WRITE;
          end
        end
        PH_COMP: begin
          step_q <= step_q + 1'b1;
          if (comp_last) begin
            phase_q <= PH_WRITE;
          end
        end
        PH_WRITE: begin
          if (out_free) begin
            phase_q <= PH_IDLE;
            if (comp_job_q) begin
              rpt_valid_q <= 1'b1;
              ev_underflow_q <= comp_underflow;
              ev_overflow_q <= comp_stuffing != '0;
              ev_stuffing_q <= comp_stuffing;
              err_q <= '{valid: comp_underflow, code: ERR_CPB_UNDERFLOW, stream: stream_q};
            end else begin
              plan_valid_q <= 1'b1;
              err_q <= '{valid: plan_unmet, code: ERR_BOUND_UNMET, stream: stream_q};
            end
          end
        end
        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  // job capture and table words
  always_ff @(posedge clk_i) begin
    if (comp_take) begin
      stream_q <= comp_i.stream;
      lost_q <= comp_i.lost;
      invalid_q <= comp_i.invalid;
      aborted_q <= comp_i.aborted;
      bytes_q <= comp_i.bytes;
      mb_bits_q <= comp_i.mb_bits;
      mbs_q <= comp_i.mbs;
      qp_sum_q <= comp_i.qp_sum;
      position_q <= comp_i.position;
    end else if (job_take) begin
      kind_q <= job_i.kind;
      stream_q <= job_i.stream;
      type_q <= job_i.pic_type;
      idr_q <= job_i.idr;
      pic_act_valid_q <= job_i.pic_act_valid;
      pic_act_q <= job_i.pic_act;
      pic_mbs_q <= job_i.pic_mbs;
      extra_q <= job_i.extra_bits;
      position_q <= (job_i.kind == JOB_PLAN) ? fb_position_i : '0;
    end
    if (phase_q == PH_LOAD) begin
      cfg_q <= cfg_rdata_i.cfg;
      gen_q <= cfg_rdata_i.gen;
      toggle_q <= toggle_i;
      model_q <= loaded;
      if (comp_job_q) begin
        slot_q <= loaded_slot;
        type_q <= loaded_slot.pic_type;
      end
    end
  end

  // activity against the model, for both job kinds
  always_ff @(posedge clk_i) begin
    if ((phase_q == PH_PLAN || phase_q == PH_COMP) && step_q == '0) begin
      act_diff_q <= $signed({1'b0, comp_job_q ? slot_q.pic_act : pic_act_q}) -
          $signed({1'b0, current.activity});
    end
  end

  // complexity base, for both job kinds
  always_ff @(posedge clk_i) begin
    if ((phase_q == PH_PLAN || phase_q == PH_COMP) && step_q == '0) begin
      base_q <= follow_p ? p_base : current.complexity;
    end
  end

  // model word written back
  always_comb begin
    model_next = model_q;
    type_next  = current;
    if (comp_job_q) begin
      model_next.completions = model_q.completions + 1'b1;
      model_next.slots[0] = model_q.slots[1];
      model_next.slots[1] = '0;
      if (model_q.slot_count != '0) begin
        model_next.slot_count = model_q.slot_count - 1'b1;
      end
      if (rate_mode) begin
        model_next.cpb = comp_cpb;
      end
      if (vbr) begin
        model_next.debt = comp_debt;
      end
      if (comp_updated) begin
        type_next.nonmb = comp_nonmb;
        type_next.nonmb_valid = 1'b1;
        type_next.complexity = comp_complexity;
        type_next.complexity_valid = 1'b1;
        if (slot_q.pic_act_valid) begin
          type_next.activity = slot_q.pic_act;
          type_next.activity_valid = 1'b1;
        end
        if ((type_q == PIC_I || type_q == PIC_B) && p_valid) begin
          model_next.offsets[offset_index(type_q)] = '{offset: comp_offset, offset_valid: 1'b1};
        end
      end
    end else begin
      type_next.last_qp = plan_qp;
      type_next.last_valid = 1'b1;
      if (model_q.slot_count == '0) begin
        model_next.slots[0] = '{
            target: quick_q ? '0 : plan_target,
            pic_type: type_q,
            extra_bits: extra_q,
            pic_act_valid: pic_act_valid_q,
            pic_act: pic_act_q
        };
        model_next.slot_count = 2'd1;
      end else begin
        model_next.slots[1] = '{
            target: quick_q ? '0 : plan_target,
            pic_type: type_q,
            extra_bits: extra_q,
            pic_act_valid: pic_act_valid_q,
            pic_act: pic_act_q
        };
        model_next.slot_count = 2'd2;
      end
      model_next.newest_log_target_mb = quick_q ? '0 : plan_log_target_mb;
      model_next.newest_pic_mbs = pic_mbs_q;
    end
    model_next.types[type_index(type_q)] = type_next;
  end

  // plan and report registers
  always_ff @(posedge clk_i) begin
    if (finish && !comp_job_q) begin
      plan_o.disabled <= !cfg_q.enable;
      plan_o.qp <= plan_qp;
      plan_o.unmet <= plan_unmet;
      plan_o.mode <= cfg_q.mode;
      plan_o.position <= position_q;
      plan_o.cfg_gen <= gen_q;
      plan_o.completions <= (kind_q == JOB_CONST) ? '0 : model_q.completions;
      plan_o.target <= quick_q ? '0 : plan_target;
      plan_o.target_mb <= quick_q ? BitsW'(1) : plan_target_mb;
      plan_o.log_target_mb <= quick_q ? '0 : log_t'(plan_log_target_mb);
      plan_o.log_predicted <= quick_q ? '0 : plan_log_predicted;
      plan_o.log_pic_mbs <= log_t'(plan_log_pic_mbs);
      plan_o.upper_mb <= quick_q ? '0 : plan_upper_mb;
      plan_o.alpha <= alpha;
      plan_o.qp_lo <= plan_qp_lo;
      plan_o.qp_hi <= plan_qp_hi;
      plan_o.bu_size <= cfg_q.bu_size;
      plan_o.bu_step <= cfg_q.bu_step;
      plan_o.bu_tol <= cfg_q.bu_tol;
      plan_o.aq_strength <= cfg_q.aq_strength;
      plan_o.aq_limit <= cfg_q.aq_limit;
      plan_o.init_toggle <= toggle_q;
    end
    if (finish && comp_job_q) begin
      rpt_o.zero_1 <= '0;
      rpt_o.mean_qp <= (mbs_q != '0) ? comp_mean_qp : '0;
      rpt_o.cpb <= rate_mode ? comp_cpb : model_q.cpb;
      rpt_o.stuffing <= comp_stuffing;
      rpt_o.target <= slot_q.target;
      rpt_o.mb_bits <= mb_bits_q;
      rpt_o.pic_bits <= sat_bits(comp_size);
      rpt_o.position <= position_q;
      rpt_o.cfg_gen <= gen_q;
      rpt_o.zero_0 <= 1'b0;
      rpt_o.updated <= comp_updated;
      rpt_o.underflow <= comp_underflow;
      rpt_o.aborted <= aborted_q;
      rpt_o.invalid <= invalid_q;
      rpt_o.lost <= lost_q;
      rpt_o.pic_type <= slot_q.pic_type;
      rpt_o.stream <= stream_q;
    end
  end

  assign plan_valid_o = plan_valid_q;
  assign rpt_valid_o = rpt_valid_q;
  assign err_o = err_q;
  assign ev_underflow_o = ev_underflow_q;
  assign ev_overflow_o = ev_overflow_q;
  assign ev_stuffing_bits_o = ev_stuffing_q;
  assign idle_o = (phase_q == PH_IDLE) && !plan_valid_q && !rpt_valid_q;

  // checks
  assign offset_i_valid = loaded.offsets[offset_index(PIC_I)].offset_valid;
  assign offset_b_valid = loaded.offsets[offset_index(PIC_B)].offset_valid;
  assign complexity_i_valid = loaded.types[type_index(PIC_I)].complexity_valid;
  assign complexity_b_valid = loaded.types[type_index(PIC_B)].complexity_valid;

  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT_HANDSHAKE(a_plan, plan_valid_o, plan_ready_i, plan_o, clk_i, rst_ni)
  `AKB_ASSERT_HANDSHAKE(a_rpt, rpt_valid_o, rpt_ready_i, rpt_o, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_plan_valid_known, plan_valid_o, clk_i, rst_ni)
  `AKB_ASSERT_KNOWN(a_rpt_valid_known, rpt_valid_o, clk_i, rst_ni)
  `AKB_ASSERT(a_plan_after_completions, job_take |-> !comp_valid_i && fb_settled_i, clk_i, rst_ni)
  `AKB_ASSERT(a_one_job, !(comp_take && job_take), clk_i, rst_ni)
  `AKB_ASSERT(a_job_stream, job_take |-> 32'(job_i.stream) < NUM_STREAMS, clk_i, rst_ni)
  `AKB_ASSERT(a_comp_stream, comp_take |-> 32'(comp_i.stream) < NUM_STREAMS, clk_i, rst_ni)
  `AKB_ASSERT(a_job_type, job_take |-> job_i.pic_type != PIC_RESERVED, clk_i, rst_ni)
  `AKB_ASSERT(a_slot_type, phase_q == PH_COMP |-> slot_q.pic_type != PIC_RESERVED, clk_i, rst_ni)
  `AKB_ASSERT(a_slot_count, phase_q == PH_LOAD |-> loaded.slot_count <= 2'd2, clk_i, rst_ni)
  `AKB_ASSERT(a_offset_i, phase_q == PH_LOAD && offset_i_valid |-> complexity_i_valid, clk_i,
              rst_ni)
  `AKB_ASSERT(a_offset_b, phase_q == PH_LOAD && offset_b_valid |-> complexity_b_valid, clk_i,
              rst_ni)
  `AKB_ASSERT(a_slot_free, model_write_o && !comp_job_q |-> model_q.slot_count < 2'd2, clk_i,
              rst_ni)
  `AKB_ASSERT(a_plan_one_slot,
              phase_q == PH_PLAN && kind_q == JOB_PLAN |-> model_q.slot_count <= 2'd1, clk_i,
              rst_ni)
  `AKB_ASSERT(
      a_plan_snapshot,
      phase_q == PH_PLAN && step_q == '0 && kind_q == JOB_PLAN |-> snap_i.position == position_q,
      clk_i, rst_ni)

  `AKB_COVER(
      c_plan_while_comp,
      job_valid_i && (job_i.kind == JOB_PLAN) && (comp_valid_i || (phase_q != PH_IDLE && comp_job_q)),
      clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
