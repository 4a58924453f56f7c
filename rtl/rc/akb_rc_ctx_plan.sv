// Plan datapath of the context engine
//
// The engine steps this datapath through a plan job, one step a cycle. We
// first project the picture in flight from its snapshot, then work out the
// buffer fill and the bounds on private copies of the model, turn them into
// a target with LOG2 and EXP2, and get the QP of the target and of both
// bounds from the divider before limiting the change from the last picture
// of the type. Last comes the model's prediction of the bits at that QP. A
// quick plan stops at its second step with the constant QP of the type.
module akb_rc_ctx_plan
  import akb_rc_pkg::*;
  import akb_rc_ctx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // sequencer
    input  logic  active_i,
    input  step_t step_i,
    input  logic  quick_i,
    output logic  last_o,

    // job and table words, read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input rc_cfg_t                     cfg_i,
    input rc_model_t                   model_i,
    input rc_type_model_t              type_model_i,
    input rc_snap_t                    snap_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        snap_lost_i,
    input pic_type_e                   pic_type_i,
    input logic                        idr_i,
    input logic                        pic_act_valid_i,
    input mb_count_t                   pic_mbs_i,
    input logic           [ExtraW-1:0] extra_bits_i,
    input log_t                        base_i,
    input logic signed    [ ActLogW:0] act_diff_i,
    input logic           [       9:0] alpha_i,
    input logic                        cbr_i,
    input logic                        vbr_i,

    // shared units
    output math_ops_t                   math_o,
    output log_t                        exp_y_o,
    input  logic        [         13:0] log_i,
    input  logic        [         31:0] exp_i,
    // product read from bit 8 up
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic signed [    MulPW-1:0] product_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [DivShortW-1:0] quotient_i,
    input  logic                        div_busy_i,

    // plan fields
    output qp_t                     qp_o,
    output logic                    unmet_o,
    output logic        [BitsW-1:0] target_o,
    output logic        [BitsW-1:0] target_mb_o,
    output logic        [     13:0] log_target_mb_o,
    output log_t                    log_predicted_o,
    output logic        [     13:0] log_pic_mbs_o,
    output logic signed [ CpbW-1:0] upper_mb_o,
    output qp_t                     qp_lo_o,
    output qp_t                     qp_hi_o
);

  `include "akb_assert.svh"

  // steps
  localparam step_t PlanSums = 6'd0;
  localparam step_t PlanProjMbs = 6'd1;
  localparam step_t PlanProjRem = 6'd2;
  localparam step_t PlanProjLog = 6'd3;
  localparam step_t PlanProjShare = 6'd4;
  localparam step_t PlanFill = 6'd5;
  localparam step_t PlanDev = 6'd6;
  localparam step_t PlanBounds = 6'd7;
  localparam step_t PlanLogDev = 6'd8;
  localparam step_t PlanScale = 6'd9;
  localparam step_t PlanRel = 6'd10;
  localparam step_t PlanDivUpper = 6'd11;
  localparam step_t PlanTargetLog = 6'd13;
  localparam step_t PlanTarget = 6'd14;
  localparam step_t PlanShare = 6'd15;
  localparam step_t PlanDivLower = 6'd17;
  localparam step_t PlanLogShare = 6'd18;
  localparam step_t PlanDiffShare = 6'd19;
  localparam step_t PlanLogSteer = 6'd20;
  localparam step_t PlanDivShare = 6'd23;
  localparam step_t PlanLimit = 6'd29;
  localparam step_t PlanBound = 6'd30;
  localparam step_t PlanClip = 6'd31;
  localparam step_t PlanPredict = 6'd32;
  localparam step_t PlanPredicted = 6'd35;

  // fixed-point constants
  localparam qcalc_t QpCeiling = QcalcW'(51);
  localparam qcalc_t QforBias = QcalcW'(124);
  localparam qcalc_t QpOffset = QcalcW'(4);
  localparam log_t ExpBias = LogW'(2048);
  localparam logic [31:0] RelMax = 32'd256;

  // QP settings of one picture type
  typedef struct packed {
    qp_t min;
    qp_t max;
    qp_t constant;
    qp_t init;
  } qp_set_t;

  function automatic qp_t clip(qcalc_t value, qp_t lo, qp_t hi);
    if (value < qcalc_t'(lo)) begin
      return lo;
    end else if (value > qcalc_t'(hi)) begin
      return hi;
    end
    return value[QpW-1:0];
  endfunction

  // settings of the job
  qp_set_t qps;
  logic signed [11:0] ratio;
  logic [31:0] arrival_bits;

  // picture in flight, read in part
  /* verilator lint_off UNUSEDSIGNAL */
  rc_slot_t slot;
  rc_type_model_t slot_model;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [MbW:0] remaining;
  wide_t in_flight_base;

  // step registers
  logic signed [11:0] ratio_q;
  logic [NmW-1:0] type_nonmb_q;
  logic signed [MbW:0] remaining_q;
  wide_t proj_base_q;
  logic proj_lost_q;
  logic snap_mbs_q;
  logic [13:0] log_slot_mbs_q;
  logic [13:0] log_remaining_q;
  log_t proj_exp_q;
  qp_t qp_lo_q;
  qp_t qp_hi_q;
  qcalc_t change_lo_q;
  qcalc_t change_hi_q;
  wide_t cpb_arrivals_q;
  wide_t debt_rate_q;
  wide_t cpb_less_q;
  wide_t debt_more_q;
  logic [BitsW-1:0] proj_share_q;
  wide_t rate_less_size_q;
  wide_t side_bits_q;
  wide_t tmin_q;
  logic [DivDenW-1:0] round_q;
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
  logic [BitsW-1:0] steer_q;
  logic [13:0] log_steer_q;
  log_t predicted_q;
  qcalc_t qfor_upper_q;
  qcalc_t qfor_lower_q;
  qcalc_t q_q;
  qcalc_t qlo_q;
  qp_t qp_q;
  logic unmet_q;
  logic limit_moved_q;
  logic lower_moved_q;
  logic upper_moved_q;

  // step logic
  long_log_t div_diff;
  qcalc_t qp_excess;
  logic signed [MulBW-1:0] qp_scaled;
  logic [8:0] rel_mag;
  logic signed [9:0] rel;
  qcalc_t qfor;
  qp_t range_lo;
  qp_t range_hi;
  logic change_low;
  logic change_high;
  qcalc_t qlo;
  logic lower_moves;
  qcalc_t q_lowered;
  qcalc_t q_bounded;
  qp_t q_clipped;
  logic clip_unmet;

  // settings of the picture type
  always_comb begin
    unique case (pic_type_i)
      PIC_P: begin
        qps   = '{cfg_i.qp_min_p, cfg_i.qp_max_p, cfg_i.qp_const_p, cfg_i.qp_init_p};
        ratio = cfg_i.ratio_p;
      end
      PIC_B: begin
        qps   = '{cfg_i.qp_min_b, cfg_i.qp_max_b, cfg_i.qp_const_b, cfg_i.qp_init_b};
        ratio = cfg_i.ratio_b;
      end
      default: begin
        qps   = '{cfg_i.qp_min_i, cfg_i.qp_max_i, cfg_i.qp_const_i, cfg_i.qp_init_i};
        ratio = cfg_i.ratio_i;
      end
    endcase
  end
  assign arrival_bits = vbr_i ? cfg_i.peak_bits : cfg_i.rate_bits;

  // with one slot at most, slot 0 is the newest picture
  assign slot = model_i.slots[0];
  assign slot_model = model_i.types[type_index(slot.pic_type)];
  assign remaining = $signed({1'b0, model_i.newest_pic_mbs}) - $signed({1'b0, snap_i.mbs});

  // A lost picture will be charged its target. Otherwise the share of the
  // macroblocks still out is added a step later, after EXP2.
  always_comb begin
    if (model_i.slot_count == '0) begin
      in_flight_base = '0;
    end else if (proj_lost_q) begin
      in_flight_base = wide_t'(slot.target);
    end else begin
      in_flight_base = proj_base_q;
    end
  end

  // shared unit operands
  always_comb begin
    math_o   = '0;
    exp_y_o  = '0;
    div_diff = '0;
    if (active_i) begin
      unique case (step_i)
        PlanSums: math_o.log_x = CpbW'(pic_mbs_i);
        PlanProjMbs: math_o.log_x = CpbW'(model_i.newest_pic_mbs);
        PlanProjRem: math_o.log_x = (remaining_q > 0) ? CpbW'(remaining_q[MbW-1:0]) : '0;
        PlanProjShare: exp_y_o = proj_exp_q;
        PlanFill: begin
          math_o.log_x = CpbW'(cfg_i.cpb_size);
          math_o.mul_valid = 1'b1;
          math_o.mul_a = MulAW'(cfg_i.act_weight);
          math_o.mul_b = MulBW'(act_diff_i);
        end
        PlanDev: math_o.log_x = CpbW'(cfg_i.rate_bits);
        PlanLogDev: math_o.log_x = dev_mag_q;
        PlanScale: math_o.log_x = upper_q;
        PlanRel: begin
          math_o.log_x = lower_q;
          exp_y_o = exp_in_q;
          math_o.mul_valid = 1'b1;
          math_o.mul_a = MulAW'(cfg_i.gain);
          math_o.mul_b = MulBW'(rel);
        end
        PlanDivUpper: begin
          math_o.div_start = 1'b1;
          div_diff = diff_upper_q;
        end
        PlanTarget: exp_y_o = log_target_q;
        PlanDivLower: begin
          math_o.div_start = 1'b1;
          div_diff = diff_lower_q;
        end
        PlanLogShare: math_o.log_x = CpbW'(share_q);
        PlanLogSteer: math_o.log_x = CpbW'(steer_q);
        PlanDivShare: begin
          math_o.div_start = 1'b1;
          div_diff = diff_share_q;
        end
        PlanPredict: begin
          math_o.mul_valid = 1'b1;
          math_o.mul_a = MulAW'(alpha_i);
          math_o.mul_b = qp_scaled;
        end
        default: ;
      endcase
    end

    // DIVR numerator 12 * (Lc - LOG2(X)) + 257 * alpha
    math_o.div_num = DivNumW'((wide_t'(div_diff) <<< 3) + (wide_t'(div_diff) <<< 2) +
                              wide_t'(round_q));
    math_o.div_den = DivDenW'({alpha_i, 1'b0});
  end

  // rel from EXP2, and QPFOR from the quotient
  assign rel_mag = (exp_i > RelMax) ? 9'(RelMax) : exp_i[8:0];
  always_comb begin
    if (dev_zero_q) begin
      rel = '0;
    end else if (dev_negative_q) begin
      rel = -$signed({1'b0, rel_mag});
    end else begin
      rel = $signed({1'b0, rel_mag});
    end
  end
  assign qfor = $signed({2'b00, quotient_i}) - QforBias;

  // ((qp - 4) * 683) >> 4 of the final QP, for the prediction
  assign qp_excess = qcalc_t'(qp_q) - QpOffset;
  assign qp_scaled = MulBW'((wide_t'(qp_excess) * wide_t'(683)) >>> 4);

  // clip range of the picture type
  always_comb begin
    range_lo = qps.min;
    if (qps.min < -qp_bd_offset(cfg_i.bit_depth)) begin
      range_lo = -qp_bd_offset(cfg_i.bit_depth);
    end
    range_hi = (qps.max > QpW'(51)) ? QpW'(51) : qps.max;
    if (range_hi < range_lo) begin
      range_hi = range_lo;
    end
  end

  // change limit
  assign change_low = !idr_i && type_model_i.last_valid && (qfor < change_lo_q);
  assign change_high = !idr_i && type_model_i.last_valid && (qfor > change_hi_q);

  // QP bounds after the change limit
  assign qlo = upper_positive_q ? qfor_upper_q : QpCeiling;
  assign lower_moves = cbr_i && lower_positive_q && (qfor_lower_q < q_q);
  assign q_lowered = lower_moves ? qfor_lower_q : q_q;
  assign q_bounded = (q_lowered < qlo) ? qlo : q_lowered;

  // QP range
  assign q_clipped = clip(q_q, qp_lo_q, qp_hi_q);
  assign clip_unmet = (qcalc_t'(q_clipped) < qlo_q) ||
      (cbr_i && lower_positive_q && qcalc_t'(q_clipped) > qfor_lower_q);

  // steps
  always_ff @(posedge clk_i) begin
    if (active_i) begin
      unique case (step_i)
        PlanSums: begin
          qp_lo_q <= range_lo;
          qp_hi_q <= range_hi;
          change_lo_q <= qcalc_t'(type_model_i.last_qp) - qcalc_t'(cfg_i.max_dqp);
          change_hi_q <= qcalc_t'(type_model_i.last_qp) + qcalc_t'(cfg_i.max_dqp);
          unique case (model_i.slot_count)
            2'd0: begin
              cpb_arrivals_q <= wide_t'(model_i.cpb);
              debt_rate_q <= wide_t'(model_i.debt);
            end
            2'd1: begin
              cpb_arrivals_q <= wide_t'(model_i.cpb) + wide_t'(arrival_bits);
              debt_rate_q <= wide_t'(model_i.debt) - wide_t'(cfg_i.rate_bits);
            end
            default: begin
              cpb_arrivals_q <= wide_t'(model_i.cpb) + (wide_t'(arrival_bits) <<< 1);
              debt_rate_q <= wide_t'(model_i.debt) - (wide_t'(cfg_i.rate_bits) <<< 1);
            end
          endcase
          remaining_q <= remaining;
          proj_base_q <= wide_t'(snap_i.bits) + wide_t'(slot.extra_bits) +
              (slot_model.nonmb_valid ? wide_t'(slot_model.nonmb) : '0);
          proj_lost_q <= snap_lost_i;
          snap_mbs_q <= snap_i.mbs != '0;
          rate_less_size_q <= wide_t'(cfg_i.rate_bits) - wide_t'(cfg_i.cpb_size);
          // The type's NM and ratio are caught here and added a step or more
          // later, to keep the type select out of the wide adds.
          type_nonmb_q <= type_model_i.nonmb_valid ? type_model_i.nonmb : '0;
          ratio_q <= ratio;
          tmin_q <= (cfg_i.tmin == '0) ? wide_t'(1) : wide_t'(cfg_i.tmin);
          round_q <= DivDenW'(alpha_i) + (DivDenW'(alpha_i) << 8);
          log_mbs_q <= log_i;
        end
        PlanProjMbs: begin
          qp_q <= clip(qcalc_t'(qps.constant), qp_lo_q, qp_hi_q);
          unmet_q <= 1'b0;
          log_slot_mbs_q <= log_i;
          side_bits_q <= wide_t'(extra_bits_i) + wide_t'(type_nonmb_q);
        end
        PlanProjRem: log_remaining_q <= log_i;
        PlanProjLog: begin
          proj_exp_q <= log_t'(model_i.newest_log_target_mb) + log_t'(log_remaining_q) -
              log_t'(log_slot_mbs_q);
          cpb_less_q <= cpb_arrivals_q - in_flight_base;
          debt_more_q <= debt_rate_q + in_flight_base;
        end
        PlanProjShare: begin
          if (model_i.slot_count != '0 && !proj_lost_q && remaining_q > 0) begin
            proj_share_q <= exp_i;
          end else begin
            proj_share_q <= '0;
          end
        end
        PlanFill: begin
          fill_q <= cpb_less_q - wide_t'(proj_share_q);
          vbr_dev_q <= debt_more_q + wide_t'(proj_share_q);
          above_q <= (wide_t'(cfg_i.cpb_size) >>> 3) + side_bits_q;
          below_q <= rate_less_size_q - side_bits_q;
          log_size_q <= log_i;
        end
        PlanDev: begin
          fill_capped_q <= (vbr_i && fill_q > wide_t'(cfg_i.cpb_size)) ?
              wide_t'(cfg_i.cpb_size) : fill_q;
          dev_q <= cbr_i ? fill_q - (wide_t'(cfg_i.cpb_size) >>> 1) : -vbr_dev_q;
          log_rate_q <= log_i;
        end
        PlanBounds: begin
          dev_mag_q <= sat_mag((dev_q < 0) ? -dev_q : dev_q);
          dev_negative_q <= dev_q < 0;
          dev_zero_q <= dev_q == '0;
          upper_wide_q <= fill_capped_q - above_q;
          lower_wide_q <= fill_capped_q + below_q;
        end
        PlanLogDev: begin
          log_dev_q <= log_i;
          complexity_q <= long_log_t'(base_i) +
              ((pic_act_valid_i && type_model_i.activity_valid) ?
              long_log_t'(product_i >>> 8) : '0);
          upper_q <= sat_cpb(upper_wide_q);
          upper_positive_q <= upper_wide_q > 0;
          lower_q <= sat_mag(lower_wide_q);
          lower_positive_q <= lower_wide_q > 0;
        end
        PlanScale: begin
          exp_in_q <= log_t'(log_dev_q) - log_t'(log_size_q) + ExpBias;
          log_upper_q <= log_i;
        end
        PlanRel: begin
          log_lower_q  <= log_i;
          diff_upper_q <= complexity_q - long_log_t'(log_upper_q);
        end
        PlanDivUpper: begin
          diff_lower_q <= complexity_q - long_log_t'(log_lower_q);
        end
        PlanTargetLog: begin
          log_target_q <= log_t'(log_rate_q) + log_t'(ratio_q) + log_t'(product_i >>> 8);
        end
        PlanTarget: target_q <= exp_i;
        PlanShare: share_wide_q <= wide_t'(target_q) - side_bits_q;
        PlanDivLower: begin
          qfor_upper_q <= qfor;
          share_q <= BitsW'((share_wide_q > tmin_q) ? share_wide_q : tmin_q);
        end
        PlanLogShare: begin
          log_share_q <= log_i;
          steer_q <= (upper_positive_q && (wide_t'(upper_q) < wide_t'(share_q))) ?
              BitsW'(upper_q) : share_q;
        end
        PlanLogSteer: log_steer_q <= log_i;
        PlanDiffShare: diff_share_q <= complexity_q - long_log_t'(log_share_q);
        PlanDivShare: qfor_lower_q <= qfor;
        PlanLimit: begin
          if (change_low) begin
            q_q <= change_lo_q;
          end else if (change_high) begin
            q_q <= change_hi_q;
          end else begin
            q_q <= qfor;
          end
          limit_moved_q <= change_low || change_high;
        end
        PlanBound: begin
          q_q <= q_bounded;
          qlo_q <= qlo;
          lower_moved_q <= lower_moves;
          upper_moved_q <= q_lowered < qlo;
        end
        PlanClip: begin
          if (type_model_i.complexity_valid) begin
            qp_q <= q_clipped;
            unmet_q <= clip_unmet;
          end else begin
            qp_q <= clip(qcalc_t'(qps.init), qp_lo_q, qp_hi_q);
            unmet_q <= 1'b0;
          end
        end
        PlanPredicted: begin
          if (type_model_i.complexity_valid) begin
            predicted_q <= sat_log(complexity_q - long_log_t'(product_i >>> 8));
          end else begin
            predicted_q <= log_t'(log_steer_q);
          end
        end
        default: ;
      endcase
    end
  end

  assign last_o = (step_i == PlanProjMbs && quick_i) || step_i == PlanPredicted;
  assign qp_o = qp_q;
  assign unmet_o = unmet_q;
  assign target_o = target_q;
  assign target_mb_o = share_q;
  assign log_target_mb_o = log_steer_q;
  assign log_predicted_o = predicted_q;
  assign log_pic_mbs_o = log_mbs_q;
  assign upper_mb_o = upper_q;
  assign qp_lo_o = qp_lo_q;
  assign qp_hi_o = qp_hi_q;

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_div_done, active_i && (step_i == PlanLimit) |-> !div_busy_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

`ifndef AKB_NO_SVA
  // which step decided the QP of a modelled plan
  logic decided;
  assign decided = active_i && !quick_i && (step_i == PlanClip) && type_model_i.complexity_valid;

  /* verilator lint_off SYNCASYNCNET */
  `AKB_COVER(
      c_plan_model,
      decided && !limit_moved_q && !lower_moved_q && !upper_moved_q && (qcalc_t'(q_clipped) == q_q),
      clk_i, rst_ni)
  `AKB_COVER(c_plan_change_limit, decided && limit_moved_q, clk_i, rst_ni)
  `AKB_COVER(c_plan_lower_bound, decided && lower_moved_q, clk_i, rst_ni)
  `AKB_COVER(c_plan_upper_bound, decided && upper_moved_q, clk_i, rst_ni)
  `AKB_COVER(c_plan_qp_range, decided && (qcalc_t'(q_clipped) != q_q), clk_i, rst_ni)
  `AKB_COVER(c_plan_unmet, decided && clip_unmet, clk_i, rst_ni)
  `AKB_COVER(
      c_plan_projection,
      active_i && !quick_i && (step_i == PlanProjShare) && (model_i.slot_count != '0) && snap_mbs_q,
      clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
