// Fixed-point widths and saturation of the context engine
package akb_rc_ctx_pkg;
  import akb_rc_pkg::*;

  // working widths
  localparam int unsigned WideW = 44;
  localparam int unsigned LongLogW = 24;
  localparam int unsigned QcalcW = 10;
  localparam int unsigned StepW = 6;

  // shared unit operands
  localparam int unsigned MulAW = 10;
  localparam int unsigned MulBW = 24;
  localparam int unsigned MulPW = 35;
  localparam int unsigned DivNumW = 36;
  localparam int unsigned DivDenW = 18;
  localparam int unsigned DivQuoW = 16;
  localparam int unsigned DivShortW = DivQuoW / 2;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [LongLogW-1:0] long_log_t;
  typedef logic signed [QcalcW-1:0] qcalc_t;
  typedef logic [StepW-1:0] step_t;

  // operands that a datapath gives LOG2, the multiplier and the divider
  typedef struct packed {
    logic [CpbW-1:0] log_x;
    logic mul_valid;
    logic [MulAW-1:0] mul_a;
    logic signed [MulBW-1:0] mul_b;
    logic div_start;
    logic signed [DivNumW-1:0] div_num;
    logic [DivDenW-1:0] div_den;
  } math_ops_t;

  // saturation limits
  localparam wide_t CpbMax = WideW'({1'b0, {(CpbW - 1) {1'b1}}});
  localparam wide_t CpbMin = -CpbMax - WideW'(1);
  localparam wide_t MagMax = WideW'({CpbW{1'b1}});
  localparam wide_t BitsMax = WideW'({BitsW{1'b1}});
  localparam long_log_t LogMax = LongLogW'({1'b0, {(LogW - 1) {1'b1}}});
  localparam long_log_t LogMin = -LogMax - LongLogW'(1);
  localparam long_log_t OffsetMax = LongLogW'({1'b0, {(OffsetW - 1) {1'b1}}});
  localparam long_log_t OffsetMin = -OffsetMax - LongLogW'(1);

  // model entries of a picture type
  function automatic logic [1:0] type_index(pic_type_e pic_type);
    unique case (pic_type)
      PIC_P:   return 2'd1;
      PIC_B:   return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic offset_index(pic_type_e pic_type);
    return pic_type == PIC_B;
  endfunction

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

  function automatic logic signed [OffsetW-1:0] sat_offset(long_log_t value);
    if (value > OffsetMax) begin
      return OffsetMax[OffsetW-1:0];
    end else if (value < OffsetMin) begin
      return OffsetMin[OffsetW-1:0];
    end
    return value[OffsetW-1:0];
  endfunction

endpackage
