// Completion datapath of the context engine
//
// The engine steps this datapath through a completion job, one step a cycle.
// We size the picture, settle the buffer and the VBR debt with it, take the
// mean QP from the divider and fold the observed complexity into the type
// model with the smoothing weight, one octave at most, then take an I or B
// complexity's new offset to the P model. A lost, invalid or aborted picture
// moves the buffer but leaves the type model alone.
module akb_rc_ctx_comp
  import akb_rc_pkg::*;
  import akb_rc_ctx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // sequencer
    input  logic  active_i,
    input  step_t step_i,
    output logic  last_o,

    // job and table words, read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input rc_cfg_t                     cfg_i,
    input rc_model_t                   model_i,
    input rc_type_model_t              type_model_i,
    input rc_slot_t                    slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        lost_i,
    input logic                        invalid_i,
    input logic                        aborted_i,
    input logic           [ BitsW-1:0] bytes_i,
    input logic           [ BitsW-1:0] mb_bits_i,
    input mb_count_t                   mbs_i,
    input logic signed    [SumQpW-1:0] qp_sum_i,
    input log_t                        base_i,
    input logic signed    [ ActLogW:0] act_diff_i,
    input logic           [       9:0] alpha_i,
    input logic                        cbr_i,
    input logic                        rate_mode_i,

    // shared units
    output math_ops_t                 math_o,
    input  logic        [       13:0] log_i,
    // product read from bit 8 up
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic signed [  MulPW-1:0] product_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [DivQuoW-1:0] quotient_i,
    input  logic                      div_busy_i,

    // model and report fields
    output wide_t                     size_o,
    output logic                      updated_o,
    output logic                      underflow_o,
    output logic signed [   CpbW-1:0] cpb_o,
    output logic signed [   CpbW-1:0] debt_o,
    output logic        [    NmW-1:0] nonmb_o,
    output logic        [  BitsW-1:0] stuffing_o,
    output logic signed [MeanQpW-1:0] mean_qp_o,
    output log_t                      complexity_o,
    output logic signed [OffsetW-1:0] offset_o
);

  `include "akb_assert.svh"

  localparam int unsigned MeanW = 17;

  // steps
  localparam step_t CompSums = 6'd0;
  localparam step_t CompStart = 6'd1;
  localparam step_t CompFill = 6'd2;
  localparam step_t CompOver = 6'd3;
  localparam step_t CompCpb = 6'd4;
  localparam step_t CompMean = 6'd11;
  localparam step_t CompSlope = 6'd14;
  localparam step_t CompObserve = 6'd17;
  localparam step_t CompLimit = 6'd18;
  localparam step_t CompSmooth = 6'd19;
  localparam step_t CompModel = 6'd22;
  localparam step_t CompOffset = 6'd23;

  // fixed-point constants
  localparam logic [MulAW-1:0] QpToLog = MulAW'(683);
  localparam logic signed [MeanW-1:0] MeanBias = MeanW'(3072);
  localparam logic signed [MeanW-1:0] SlopeBias = MeanW'(4096);
  localparam int unsigned StepLimitW = 10;
  localparam logic signed [StepLimitW-1:0] StepLimit = StepLimitW'(256);

  logic [31:0] refill_bits;
  log_t p_complexity;

  // step registers
  logic [31:0] refill_q;
  logic [NmW-1:0] type_nonmb_q;
  logic type_nonmb_valid_q;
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
  long_log_t model_step;
  logic signed [StepLimitW-1:0] model_step_q;
  log_t complexity_new_q;
  logic signed [OffsetW-1:0] offset_new_q;

  assign refill_bits  = cbr_i ? cfg_i.rate_bits : cfg_i.peak_bits;
  assign model_step   = observed_q - base_q;
  assign p_complexity = model_i.types[type_index(PIC_P)].complexity;

  // shared unit operands
  always_comb begin
    math_o = '0;
    if (active_i) begin
      math_o.log_x = CpbW'(mb_bits_i);
      unique case (step_i)
        CompStart: begin
          math_o.div_start = 1'b1;
          math_o.mul_valid = 1'b1;
          math_o.mul_a = MulAW'(cfg_i.act_weight);
          math_o.mul_b = MulBW'(act_diff_i);
        end
        CompMean: begin
          math_o.mul_valid = 1'b1;
          math_o.mul_a = QpToLog;
          math_o.mul_b = MulBW'($signed({1'b0, quotient_i}) - SlopeBias);
        end
        CompSlope: begin
          math_o.mul_valid = 1'b1;
          math_o.mul_a = alpha_i;
          math_o.mul_b = MulBW'(product_i >>> 12);
        end
        CompSmooth: begin
          math_o.mul_valid = 1'b1;
          math_o.mul_a = MulAW'(cfg_i.smooth);
          math_o.mul_b = MulBW'(model_step_q);
        end
        default: ;
      endcase
    end

    // mean QP sum over the macroblock count
    math_o.div_num = DivNumW'(qp_level_q <<< 8);
    math_o.div_den = DivDenW'(mbs_i);
  end

  // steps
  always_ff @(posedge clk_i) begin
    if (active_i) begin
      unique case (step_i)
        CompSums: begin
          size_q <= lost_i ? wide_t'(slot_i.target) :
              (wide_t'(bytes_i) <<< 3) + wide_t'(slot_i.extra_bits);
          qp_level_q <= wide_t'(qp_sum_i) + (wide_t'(mbs_i) <<< 3) + (wide_t'(mbs_i) <<< 2);
          nonmb_q <= ((wide_t'(bytes_i) <<< 3) > wide_t'(mb_bits_i)) ?
              (wide_t'(bytes_i) <<< 3) - wide_t'(mb_bits_i) : '0;
          log_mb_q <= log_i;
          debt_decay_q <= wide_t'(model_i.debt) >>> cfg_i.vbr_decay;
          updated_q <= rate_mode_i && !lost_i && !invalid_i && !aborted_i && (mbs_i != '0);
          // The type's NM and the refill are caught a step early to keep the
          // type and mode selects out of the wide adds that follow.
          refill_q <= refill_bits;
          type_nonmb_q <= type_model_i.nonmb;
          type_nonmb_valid_q <= type_model_i.nonmb_valid;
        end
        CompStart: begin
          cpb_left_q <= wide_t'(model_i.cpb) - size_q;
          size_less_rate_q <= size_q - wide_t'(cfg_i.rate_bits);
          debt_kept_q <= wide_t'(model_i.debt) - debt_decay_q;
          nonmb_diff_q <= nonmb_q - wide_t'(type_nonmb_q);
        end
        CompFill: begin
          cpb_full_q <= cpb_left_q + wide_t'(refill_q);
          debt_wide_q <= debt_kept_q + size_less_rate_q;
          nonmb_wide_q <= type_nonmb_valid_q ?
              wide_t'(type_nonmb_q) + (nonmb_diff_q >>> 2) : nonmb_q;
          underflow_q <= rate_mode_i && (cpb_left_q < 0);
        end
        CompOver: begin
          over_q <= cpb_full_q - wide_t'(cfg_i.cpb_size);
          debt_new_q <= sat_cpb(debt_wide_q);
          nonmb_new_q <= sat_bits(nonmb_wide_q);
        end
        CompCpb: begin
          cpb_new_q <= sat_cpb((over_q > 0) ? wide_t'(cfg_i.cpb_size) : cpb_full_q);
          stuffing_q <= (cbr_i && over_q > 0) ? sat_bits(over_q) : '0;
          base_q <= long_log_t'(base_i) +
              ((slot_i.pic_act_valid && type_model_i.activity_valid) ?
              long_log_t'(product_i >>> 8) : '0);
        end
        CompMean: mean_q <= MeanQpW'($signed({1'b0, quotient_i}) - MeanBias);
        CompObserve: observed_q <= long_log_t'(log_mb_q) + long_log_t'(product_i >>> 8);
        CompLimit: begin
          if (model_step > long_log_t'(StepLimit)) begin
            model_step_q <= StepLimit;
          end else if (model_step < -long_log_t'(StepLimit)) begin
            model_step_q <= -StepLimit;
          end else begin
            model_step_q <= StepLimitW'(model_step);
          end
        end
        CompModel: begin
          complexity_new_q <= type_model_i.complexity_valid ?
              sat_log(base_q + long_log_t'(product_i >>> 8)) : sat_log(observed_q);
        end
        CompOffset: begin
          offset_new_q <= sat_offset(long_log_t'(complexity_new_q) - long_log_t'(p_complexity));
        end
        default: ;
      endcase
    end
  end

  assign last_o = step_i == CompOffset;
  assign size_o = size_q;
  assign updated_o = updated_q;
  assign underflow_o = underflow_q;
  assign cpb_o = cpb_new_q;
  assign debt_o = debt_new_q;
  assign nonmb_o = nonmb_new_q;
  assign stuffing_o = stuffing_q;
  assign mean_qp_o = mean_q;
  assign complexity_o = complexity_new_q;
  assign offset_o = offset_new_q;

  // checks
  /* verilator lint_off SYNCASYNCNET */
  `AKB_ASSERT(a_mean_done, active_i && (step_i == CompMean) |-> !div_busy_i, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
