// Plan and completion engine of the rate model
//
// We run one job at a time as a fixed sequence of registered steps: a job
// reads its configuration and model words, works on private copies with the
// shared LOG2, EXP2, multiplier and divider, writes the model word back, and
// only then hands out its plan or report. Completion jobs win over plans, and
// a plan is only taken while the feedback side is settled, so its position
// matches the completions in the model it reads.
module akb_rc_ctx_engine
  import akb_rc_pkg::*;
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

  localparam int unsigned WideW = 44;
  localparam int unsigned LongLogW = 24;
  localparam int unsigned QcalcW = 10;
  localparam int unsigned MulAW = 10;
  localparam int unsigned MulBW = 24;
  localparam int unsigned MulPW = 35;
  localparam int unsigned DivNumW = 36;
  localparam int unsigned DivDenW = 18;
  localparam int unsigned DivQuoW = 16;
  localparam int unsigned MeanW = 17;
  localparam int unsigned StepW = 5;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [LongLogW-1:0] long_log_t;
  typedef logic signed [QcalcW-1:0] qcalc_t;
  typedef logic [StepW-1:0] step_t;

  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,
    PH_READ  = 3'd1,
    PH_LOAD  = 3'd2,
    PH_PLAN  = 3'd3,
    PH_COMP  = 3'd4,
    PH_WRITE = 3'd5
  } phase_e;

  // plan steps
  localparam step_t PlanSums = 5'd0;
  localparam step_t PlanFill = 5'd1;
  localparam step_t PlanDev = 5'd2;
  localparam step_t PlanBounds = 5'd3;
  localparam step_t PlanLogDev = 5'd4;
  localparam step_t PlanScale = 5'd5;
  localparam step_t PlanRel = 5'd6;
  localparam step_t PlanDivUpper = 5'd7;
  localparam step_t PlanTargetLog = 5'd9;
  localparam step_t PlanTarget = 5'd10;
  localparam step_t PlanShare = 5'd11;
  localparam step_t PlanDivLower = 5'd13;
  localparam step_t PlanLogShare = 5'd14;
  localparam step_t PlanDiffShare = 5'd15;
  localparam step_t PlanDivShare = 5'd19;
  localparam step_t PlanLimit = 5'd25;
  localparam step_t PlanBound = 5'd26;
  localparam step_t PlanClip = 5'd27;

  // completion steps
  localparam step_t CompSums = 5'd0;
  localparam step_t CompStart = 5'd1;
  localparam step_t CompFill = 5'd2;
  localparam step_t CompOver = 5'd3;
  localparam step_t CompCpb = 5'd4;
  localparam step_t CompMean = 5'd11;
  localparam step_t CompSlope = 5'd14;
  localparam step_t CompObserve = 5'd17;
  localparam step_t CompSmooth = 5'd18;
  localparam step_t CompModel = 5'd21;

  // fixed-point constants of the model
  localparam wide_t CpbMax = WideW'({1'b0, {(CpbW - 1) {1'b1}}});
  localparam wide_t CpbMin = -CpbMax - WideW'(1);
  localparam wide_t MagMax = WideW'({CpbW{1'b1}});
  localparam wide_t BitsMax = WideW'({BitsW{1'b1}});
  localparam long_log_t LogMax = LongLogW'({1'b0, {(LogW - 1) {1'b1}}});
  localparam long_log_t LogMin = -LogMax - LongLogW'(1);
  localparam qcalc_t QpCeiling = QcalcW'(51);
  localparam qcalc_t QforBias = QcalcW'(124);
  localparam log_t ExpBias = LogW'(2048);
  localparam logic [31:0] RelMax = 32'd256;
  localparam logic [MulAW-1:0] QpToLog = MulAW'(683);
  localparam logic signed [MeanW-1:0] MeanBias = MeanW'(3072);
  localparam logic signed [MeanW-1:0] SlopeBias = MeanW'(4096);
  localparam logic [9:0] AlphaFloor = 10'd64;

  // QP settings of one picture type
  typedef struct packed {
    qp_t min;
    qp_t max;
    qp_t constant;
    qp_t init;
  } qp_set_t;

  function automatic logic signed [CpbW-1:0] sat_cpb(wide_t value);
    if (value > CpbMax) begin
      return CpbMax[CpbW-1:0];
    end else if (value < CpbMin) begin
      return CpbMin[CpbW-1:0];
    end
    return value[CpbW-1:0];
  endfunction

  function automatic logic [CpbW-1:0] sat_mag(wide_t value);
    if (value < 0) begin
      return '0;
    end else if (value > MagMax) begin
      return '1;
    end
    return value[CpbW-1:0];
  endfunction

  function automatic logic [BitsW-1:0] sat_bits(wide_t value);
    if (value < 0) begin
      return '0;
    end else if (value > BitsMax) begin
      return '1;
    end
    return value[BitsW-1:0];
  endfunction

  function automatic log_t sat_log(long_log_t value);
    if (value > LogMax) begin
      return LogMax[LogW-1:0];
    end else if (value < LogMin) begin
      return LogMin[LogW-1:0];
    end
    return value[LogW-1:0];
  endfunction

  function automatic qp_t clip(qcalc_t value, qp_t lo, qp_t hi);
    if (value < qcalc_t'(lo)) begin
      return lo;
    end else if (value > qcalc_t'(hi)) begin
      return hi;
    end
    return value[QpW-1:0];
  endfunction

  function automatic logic [1:0] type_index(pic_type_e pic_type);
    unique case (pic_type)
      PIC_P:   return 2'd1;
      PIC_B:   return 2'd2;
      default: return 2'd0;
    endcase
  endfunction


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

  // words read for the job; the zero fields of the configuration stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  rc_cfg_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GenW-1:0] gen_q;
  logic toggle_q;
  rc_model_t model_q;
  rc_slot_t slot_q;
  rc_model_t loaded;
  rc_slot_t loaded_slot;
  rc_type_model_t current;
  qp_set_t qps;
  logic signed [11:0] ratio;
  logic [31:0] arrival_bits;
  logic [31:0] refill_bits;
  logic [9:0] alpha;
  logic rate_mode;
  logic cbr;
  logic vbr;

  // plan datapath
  qp_t qp_lo_q;
  qp_t qp_hi_q;
  qcalc_t change_lo_q;
  qcalc_t change_hi_q;
  wide_t in_flight_q;
  wide_t cpb_arrivals_q;
  wide_t debt_rate_q;
  wide_t rate_less_size_q;
  wide_t side_bits_q;
  wide_t tmin_q;
  logic [DivDenW-1:0] round_q;
  logic signed [ActLogW:0] act_diff_q;
  logic [13:0] log_mbs_q;
  logic [13:0] log_size_q;
  logic [13:0] log_rate_q;
  wide_t fill_q;
  wide_t vbr_dev_q;
  wide_t above_q;
  wide_t below_q;
  wide_t fill_capped_q;
  wide_t dev_q;
  logic [CpbW-1:0] dev_mag_q;
  logic dev_negative_q;
  logic dev_zero_q;
  wide_t upper_wide_q;
  wide_t lower_wide_q;
  logic signed [CpbW-1:0] upper_q;
  logic upper_positive_q;
  logic [CpbW-1:0] lower_q;
  logic lower_positive_q;
  long_log_t complexity_q;
  logic [13:0] log_dev_q;
  log_t exp_in_q;
  logic [13:0] log_upper_q;
  logic [13:0] log_lower_q;
  long_log_t diff_upper_q;
  long_log_t diff_lower_q;
  long_log_t diff_share_q;
  log_t log_target_q;
  logic [BitsW-1:0] target_q;
  wide_t share_wide_q;
  logic [BitsW-1:0] share_q;
  logic [13:0] log_share_q;
  qcalc_t qfor_upper_q;
  qcalc_t qfor_lower_q;
  qcalc_t q_q;
  qcalc_t qlo_q;
  qp_t qp_q;
  logic unmet_q;
  logic [31:0] rel_exp;
  logic [8:0] rel_mag;
  logic signed [9:0] rel;
  qcalc_t qfor;
  qp_t range_lo;
  qp_t range_hi;
  qcalc_t q_bounded;
  qp_t q_clipped;

  // completion datapath
  wide_t size_q;
  wide_t qp_level_q;
  wide_t nonmb_q;
  logic [13:0] log_mb_q;
  wide_t debt_decay_q;
  logic updated_q;
  wide_t cpb_left_q;
  wide_t size_less_rate_q;
  wide_t debt_kept_q;
  wide_t nonmb_diff_q;
  wide_t cpb_full_q;
  wide_t debt_wide_q;
  wide_t nonmb_wide_q;
  logic underflow_q;
  wide_t over_q;
  logic signed [CpbW-1:0] debt_new_q;
  logic [NmW-1:0] nonmb_new_q;
  logic signed [CpbW-1:0] cpb_new_q;
  logic [BitsW-1:0] stuffing_q;
  long_log_t base_q;
  logic signed [MeanQpW-1:0] mean_q;
  long_log_t observed_q;
  log_t complexity_new_q;

  // shared units
  logic [CpbW-1:0] log_x;
  logic [13:0] log_y;
  log_t exp_y;
  logic [31:0] exp_value;
  logic mul_valid;
  logic [MulAW-1:0] mul_a;
  logic signed [MulBW-1:0] mul_b;
  logic signed [MulPW-1:0] product;
  logic div_start;
  logic signed [DivNumW-1:0] div_num;
  logic [DivDenW-1:0] div_den;
  logic [DivQuoW-1:0] quotient;
  logic div_busy;
  long_log_t div_diff;

  rc_model_t model_next;
  rc_type_model_t type_next;

  // job intake
  assign comp_ready_o = phase_q == PH_IDLE;
  assign job_ready_o = (phase_q == PH_IDLE) && !comp_valid_i && fb_settled_i;
  assign comp_take = comp_valid_i && comp_ready_o;
  assign job_take = job_valid_i && job_ready_o;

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
  assign arrival_bits = vbr ? cfg_q.peak_bits : cfg_q.rate_bits;
  assign refill_bits = cbr ? cfg_q.rate_bits : cfg_q.peak_bits;

  // settings of the picture type
  always_comb begin
    unique case (type_q)
      PIC_P: begin
        qps   = '{cfg_q.qp_min_p, cfg_q.qp_max_p, cfg_q.qp_const_p, cfg_q.qp_init_p};
        ratio = cfg_q.ratio_p;
      end
      PIC_B: begin
        qps   = '{cfg_q.qp_min_b, cfg_q.qp_max_b, cfg_q.qp_const_b, cfg_q.qp_init_b};
        ratio = cfg_q.ratio_b;
      end
      default: begin
        qps   = '{cfg_q.qp_min_i, cfg_q.qp_max_i, cfg_q.qp_const_i, cfg_q.qp_init_i};
        ratio = cfg_q.ratio_i;
      end
    endcase
  end
  assign alpha = (cfg_q.alpha < AlphaFloor) ? AlphaFloor : cfg_q.alpha;
  assign cbr = cfg_q.mode == MODE_CBR;
  assign vbr = cfg_q.mode == MODE_VBR;
  assign rate_mode = cbr || vbr;

  // shared unit operands
  always_comb begin
    log_x = '0;
    exp_y = '0;
    mul_valid = 1'b0;
    mul_a = '0;
    mul_b = '0;
    div_start = 1'b0;
    div_diff = '0;
    if (phase_q == PH_PLAN) begin
      unique case (step_q)
        PlanSums: log_x = CpbW'(pic_mbs_q);
        PlanFill: begin
          log_x = CpbW'(cfg_q.cpb_size);
          mul_valid = 1'b1;
          mul_a = MulAW'(cfg_q.act_weight);
          mul_b = MulBW'(act_diff_q);
        end
        PlanDev: log_x = CpbW'(cfg_q.rate_bits);
        PlanLogDev: log_x = dev_mag_q;
        PlanScale: log_x = upper_q;
        PlanRel: begin
          log_x = lower_q;
          exp_y = exp_in_q;
          mul_valid = 1'b1;
          mul_a = MulAW'(cfg_q.gain);
          mul_b = MulBW'(rel);
        end
        PlanDivUpper: begin
          div_start = 1'b1;
          div_diff  = diff_upper_q;
        end
        PlanTarget: exp_y = log_target_q;
        PlanDivLower: begin
          div_start = 1'b1;
          div_diff  = diff_lower_q;
        end
        PlanLogShare: log_x = CpbW'(share_q);
        PlanDivShare: begin
          div_start = 1'b1;
          div_diff  = diff_share_q;
        end
        default: ;
      endcase
    end else if (phase_q == PH_COMP) begin
      log_x = CpbW'(mb_bits_q);
      unique case (step_q)
        CompStart: begin
          div_start = 1'b1;
          mul_valid = 1'b1;
          mul_a = MulAW'(cfg_q.act_weight);
          mul_b = MulBW'(act_diff_q);
        end
        CompMean: begin
          mul_valid = 1'b1;
          mul_a = QpToLog;
          mul_b = MulBW'($signed({1'b0, quotient}) - SlopeBias);
        end
        CompSlope: begin
          mul_valid = 1'b1;
          mul_a = alpha;
          mul_b = MulBW'(product >>> 12);
        end
        CompSmooth: begin
          mul_valid = 1'b1;
          mul_a = MulAW'(cfg_q.smooth);
          mul_b = MulBW'(observed_q - base_q);
        end
        default: ;
      endcase
    end
  end

  // DIVR numerator 12 * (Lc - LOG2(X)) + 257 * alpha, and the mean QP sum
  always_comb begin
    if (phase_q == PH_COMP) begin
      div_num = DivNumW'(qp_level_q <<< 8);
      div_den = DivDenW'(mbs_q);
    end else begin
      div_num = DivNumW'((wide_t'(div_diff) <<< 3) + (wide_t'(div_diff) <<< 2) + wide_t'(round_q));
      div_den = DivDenW'({alpha, 1'b0});
    end
  end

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
      .log_x_i    (log_x),
      .log_o      (log_y),
      .exp_y_i    (exp_y),
      .exp_o      (exp_value),
      .mul_valid_i(mul_valid),
      .mul_a_i    (mul_a),
      .mul_b_i    (mul_b),
      .mul_p_o    (product),
      .div_start_i(div_start),
      .div_long_i (phase_q == PH_COMP),
      .div_num_i  (div_num),
      .div_den_i  (div_den),
      .div_quot_o (quotient),
      .div_busy_o (div_busy)
  );

  // rel from EXP2, and QPFOR from the quotient
  assign rel_exp = exp_value;
  assign rel_mag = (rel_exp > RelMax) ? 9'(RelMax) : rel_exp[8:0];
  always_comb begin
    if (dev_zero_q) begin
      rel = '0;
    end else if (dev_negative_q) begin
      rel = -$signed({1'b0, rel_mag});
    end else begin
      rel = $signed({1'b0, rel_mag});
    end
  end
  assign qfor = $signed({2'b00, quotient[7:0]}) - QforBias;

  // clip range of the picture type
  always_comb begin
    range_lo = qps.min;
    if (qps.min < -qp_bd_offset(cfg_q.bit_depth)) begin
      range_lo = -qp_bd_offset(cfg_q.bit_depth);
    end
    range_hi = (qps.max > QpW'(51)) ? QpW'(51) : qps.max;
    if (range_hi < range_lo) begin
      range_hi = range_lo;
    end
  end

  // QP bounds after the change limit
  always_comb begin
    q_bounded = q_q;
    if (cbr && lower_positive_q && (qfor_lower_q < q_bounded)) begin
      q_bounded = qfor_lower_q;
    end
    if (q_bounded < (upper_positive_q ? qfor_upper_q : QpCeiling)) begin
      q_bounded = upper_positive_q ? qfor_upper_q : QpCeiling;
    end
  end
  assign q_clipped = clip(q_q, qp_lo_q, qp_hi_q);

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
          if ((step_q == PlanFill && quick_q) || step_q == PlanClip) begin
            phase_q <= PH_WRITE;
          end
        end
        PH_COMP: begin
          step_q <= step_q + 1'b1;
          if (step_q == CompModel) begin
            phase_q <= PH_WRITE;
          end
        end
        PH_WRITE: begin
          if (out_free) begin
            phase_q <= PH_IDLE;
            if (comp_job_q) begin
              rpt_valid_q <= 1'b1;
              ev_underflow_q <= underflow_q;
              ev_overflow_q <= stuffing_q != '0;
              ev_stuffing_q <= stuffing_q;
              err_q <= '{valid: underflow_q, code: ERR_CPB_UNDERFLOW, stream: stream_q};
            end else begin
              plan_valid_q <= 1'b1;
              err_q <= '{valid: unmet_q, code: ERR_BOUND_UNMET, stream: stream_q};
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

  // plan steps
  always_ff @(posedge clk_i) begin
    if (phase_q == PH_PLAN) begin
      unique case (step_q)
        PlanSums: begin
          qp_lo_q <= range_lo;
          qp_hi_q <= range_hi;
          change_lo_q <= qcalc_t'(current.last_qp) - qcalc_t'(cfg_q.max_dqp);
          change_hi_q <= qcalc_t'(current.last_qp) + qcalc_t'(cfg_q.max_dqp);
          unique case (model_q.slot_count)
            2'd0: begin
              in_flight_q <= '0;
              cpb_arrivals_q <= wide_t'(model_q.cpb);
              debt_rate_q <= wide_t'(model_q.debt);
            end
            2'd1: begin
              in_flight_q <= wide_t'(model_q.slots[0].target);
              cpb_arrivals_q <= wide_t'(model_q.cpb) + wide_t'(arrival_bits);
              debt_rate_q <= wide_t'(model_q.debt) - wide_t'(cfg_q.rate_bits);
            end
            default: begin
              in_flight_q <= wide_t'(model_q.slots[0].target) + wide_t'(model_q.slots[1].target);
              cpb_arrivals_q <= wide_t'(model_q.cpb) + (wide_t'(arrival_bits) <<< 1);
              debt_rate_q <= wide_t'(model_q.debt) - (wide_t'(cfg_q.rate_bits) <<< 1);
            end
          endcase
          rate_less_size_q <= wide_t'(cfg_q.rate_bits) - wide_t'(cfg_q.cpb_size);
          side_bits_q <= wide_t'(extra_q) + (current.nonmb_valid ? wide_t'(current.nonmb) : '0);
          tmin_q <= (cfg_q.tmin == '0) ? wide_t'(1) : wide_t'(cfg_q.tmin);
          round_q <= DivDenW'(alpha) + (DivDenW'(alpha) << 8);
          log_mbs_q <= log_y;
        end
        PlanFill: begin
          qp_q <= clip(qcalc_t'(qps.constant), qp_lo_q, qp_hi_q);
          unmet_q <= 1'b0;
          fill_q <= cpb_arrivals_q - in_flight_q;
          vbr_dev_q <= debt_rate_q + in_flight_q;
          above_q <= (wide_t'(cfg_q.cpb_size) >>> 3) + side_bits_q;
          below_q <= rate_less_size_q - side_bits_q;
          log_size_q <= log_y;
        end
        PlanDev: begin
          fill_capped_q <= (vbr && fill_q > wide_t'(cfg_q.cpb_size)) ?
              wide_t'(cfg_q.cpb_size) : fill_q;
          dev_q <= cbr ? fill_q - (wide_t'(cfg_q.cpb_size) >>> 1) : -vbr_dev_q;
          log_rate_q <= log_y;
        end
        PlanBounds: begin
          dev_mag_q <= sat_mag((dev_q < 0) ? -dev_q : dev_q);
          dev_negative_q <= dev_q < 0;
          dev_zero_q <= dev_q == '0;
          upper_wide_q <= fill_capped_q - above_q;
          lower_wide_q <= fill_capped_q + below_q;
        end
        PlanLogDev: begin
          log_dev_q <= log_y;
          complexity_q <= long_log_t'(current.complexity) +
              ((pic_act_valid_q && current.activity_valid) ? long_log_t'(product >>> 8) : '0);
          upper_q <= sat_cpb(upper_wide_q);
          upper_positive_q <= upper_wide_q > 0;
          lower_q <= sat_mag(lower_wide_q);
          lower_positive_q <= lower_wide_q > 0;
        end
        PlanScale: begin
          exp_in_q <= log_t'(log_dev_q) - log_t'(log_size_q) + ExpBias;
          log_upper_q <= log_y;
        end
        PlanRel: begin
          log_lower_q  <= log_y;
          diff_upper_q <= complexity_q - long_log_t'(log_upper_q);
        end
        PlanDivUpper: begin
          diff_lower_q <= complexity_q - long_log_t'(log_lower_q);
        end
        PlanTargetLog: begin
          log_target_q <= log_t'(log_rate_q) + log_t'(ratio) + log_t'(product >>> 8);
        end
        PlanTarget: target_q <= exp_value;
        PlanShare: share_wide_q <= wide_t'(target_q) - side_bits_q;
        PlanDivLower: begin
          qfor_upper_q <= qfor;
          share_q <= BitsW'((share_wide_q > tmin_q) ? share_wide_q : tmin_q);
        end
        PlanLogShare: log_share_q <= log_y;
        PlanDiffShare: diff_share_q <= complexity_q - long_log_t'(log_share_q);
        PlanDivShare: qfor_lower_q <= qfor;
        PlanLimit: begin
          if (!idr_q && current.last_valid && qfor < change_lo_q) begin
            q_q <= change_lo_q;
          end else if (!idr_q && current.last_valid && qfor > change_hi_q) begin
            q_q <= change_hi_q;
          end else begin
            q_q <= qfor;
          end
        end
        PlanBound: begin
          q_q   <= q_bounded;
          qlo_q <= upper_positive_q ? qfor_upper_q : QpCeiling;
        end
        PlanClip: begin
          if (current.complexity_valid) begin
            qp_q <= q_clipped;
            unmet_q <= (qcalc_t'(q_clipped) < qlo_q) ||
                (cbr && lower_positive_q && qcalc_t'(q_clipped) > qfor_lower_q);
          end else begin
            qp_q <= clip(qcalc_t'(qps.init), qp_lo_q, qp_hi_q);
            unmet_q <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  // completion steps
  always_ff @(posedge clk_i) begin
    if (phase_q == PH_COMP) begin
      unique case (step_q)
        CompSums: begin
          size_q <= lost_q ? wide_t'(slot_q.target) :
              (wide_t'(bytes_q) <<< 3) + wide_t'(slot_q.extra_bits);
          qp_level_q <= wide_t'(qp_sum_q) + (wide_t'(mbs_q) <<< 3) + (wide_t'(mbs_q) <<< 2);
          nonmb_q <= ((wide_t'(bytes_q) <<< 3) > wide_t'(mb_bits_q)) ?
              (wide_t'(bytes_q) <<< 3) - wide_t'(mb_bits_q) : '0;
          log_mb_q <= log_y;
          debt_decay_q <= wide_t'(model_q.debt) >>> cfg_q.vbr_decay;
          updated_q <= rate_mode && !lost_q && !invalid_q && !aborted_q && (mbs_q != '0);
        end
        CompStart: begin
          cpb_left_q <= wide_t'(model_q.cpb) - size_q;
          size_less_rate_q <= size_q - wide_t'(cfg_q.rate_bits);
          debt_kept_q <= wide_t'(model_q.debt) - debt_decay_q;
          nonmb_diff_q <= nonmb_q - wide_t'(current.nonmb);
        end
        CompFill: begin
          cpb_full_q <= cpb_left_q + wide_t'(refill_bits);
          debt_wide_q <= debt_kept_q + size_less_rate_q;
          nonmb_wide_q <= current.nonmb_valid ?
              wide_t'(current.nonmb) + (nonmb_diff_q >>> 2) : nonmb_q;
          underflow_q <= rate_mode && (cpb_left_q < 0);
        end
        CompOver: begin
          over_q <= cpb_full_q - wide_t'(cfg_q.cpb_size);
          debt_new_q <= sat_cpb(debt_wide_q);
          nonmb_new_q <= sat_bits(nonmb_wide_q);
        end
        CompCpb: begin
          cpb_new_q <= sat_cpb((over_q > 0) ? wide_t'(cfg_q.cpb_size) : cpb_full_q);
          stuffing_q <= (cbr && over_q > 0) ? sat_bits(over_q) : '0;
          base_q <= long_log_t'(current.complexity) +
              ((slot_q.pic_act_valid && current.activity_valid) ?
              long_log_t'(product >>> 8) : '0);
        end
        CompMean: mean_q <= MeanQpW'($signed({1'b0, quotient}) - MeanBias);
        CompObserve: observed_q <= long_log_t'(log_mb_q) + long_log_t'(product >>> 8);
        CompModel: begin
          complexity_new_q <= current.complexity_valid ?
              sat_log(base_q + long_log_t'(product >>> 8)) : sat_log(observed_q);
        end
        default: ;
      endcase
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
        model_next.cpb = cpb_new_q;
      end
      if (vbr) begin
        model_next.debt = debt_new_q;
      end
      if (updated_q) begin
        type_next.nonmb = nonmb_new_q;
        type_next.nonmb_valid = 1'b1;
        type_next.complexity = complexity_new_q;
        type_next.complexity_valid = 1'b1;
        if (slot_q.pic_act_valid) begin
          type_next.activity = slot_q.pic_act;
          type_next.activity_valid = 1'b1;
        end
      end
    end else begin
      type_next.last_qp = qp_q;
      type_next.last_valid = 1'b1;
      if (model_q.slot_count == '0) begin
        model_next.slots[0] = '{
            target: quick_q ? '0 : target_q,
            pic_type: type_q,
            extra_bits: extra_q,
            pic_act_valid: pic_act_valid_q,
            pic_act: pic_act_q
        };
        model_next.slot_count = 2'd1;
      end else begin
        model_next.slots[1] = '{
            target: quick_q ? '0 : target_q,
            pic_type: type_q,
            extra_bits: extra_q,
            pic_act_valid: pic_act_valid_q,
            pic_act: pic_act_q
        };
        model_next.slot_count = 2'd2;
      end
    end
    model_next.types[type_index(type_q)] = type_next;
  end

  // plan and report registers
  always_ff @(posedge clk_i) begin
    if (finish && !comp_job_q) begin
      plan_o.disabled <= !cfg_q.enable;
      plan_o.qp <= qp_q;
      plan_o.unmet <= unmet_q;
      plan_o.mode <= cfg_q.mode;
      plan_o.position <= position_q;
      plan_o.cfg_gen <= gen_q;
      plan_o.completions <= (kind_q == JOB_CONST) ? '0 : model_q.completions;
      plan_o.target <= quick_q ? '0 : target_q;
      plan_o.target_mb <= quick_q ? BitsW'(1) : share_q;
      plan_o.log_target_mb <= quick_q ? '0 : log_t'(log_share_q);
      plan_o.log_pic_mbs <= log_t'(log_mbs_q);
      plan_o.upper_mb <= quick_q ? '0 : upper_q;
      plan_o.alpha <= alpha;
      plan_o.qp_lo <= qp_lo_q;
      plan_o.qp_hi <= qp_hi_q;
      plan_o.bu_size <= cfg_q.bu_size;
      plan_o.bu_step <= cfg_q.bu_step;
      plan_o.bu_tol <= cfg_q.bu_tol;
      plan_o.aq_strength <= cfg_q.aq_strength;
      plan_o.aq_limit <= cfg_q.aq_limit;
      plan_o.init_toggle <= toggle_q;
    end
    if (finish && comp_job_q) begin
      rpt_o.zero_1 <= '0;
      rpt_o.mean_qp <= (mbs_q != '0) ? mean_q : '0;
      rpt_o.cpb <= rate_mode ? cpb_new_q : model_q.cpb;
      rpt_o.stuffing <= stuffing_q;
      rpt_o.target <= slot_q.target;
      rpt_o.mb_bits <= mb_bits_q;
      rpt_o.pic_bits <= sat_bits(size_q);
      rpt_o.position <= position_q;
      rpt_o.cfg_gen <= gen_q;
      rpt_o.zero_0 <= 1'b0;
      rpt_o.updated <= updated_q;
      rpt_o.underflow <= underflow_q;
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
  `AKB_ASSERT(a_slot_free, model_write_o && !comp_job_q |-> model_q.slot_count < 2'd2, clk_i,
              rst_ni)
  `AKB_ASSERT(a_div_done, (phase_q == PH_PLAN) && (step_q == PlanLimit) |-> !div_busy, clk_i,
              rst_ni)
  `AKB_ASSERT(a_mean_done, (phase_q == PH_COMP) && (step_q == CompMean) |-> !div_busy, clk_i,
              rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
