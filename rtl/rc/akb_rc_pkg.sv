// Akebia-RC types, record layouts and shared constants
package akb_rc_pkg;

  // bus widths
  localparam int unsigned RcApbAddrW = 12;
  localparam int unsigned RcApbDataW = 32;
  localparam int unsigned ReqW = 128;
  localparam int unsigned ActW = 32;
  localparam int unsigned StatInW = 64;
  localparam int unsigned SqpW = 128;
  localparam int unsigned MbqpW = 64;
  localparam int unsigned RptW = 256;

  // field widths
  localparam int unsigned StreamW = 8;
  localparam int unsigned MbW = 18;
  localparam int unsigned WidthW = 10;
  localparam int unsigned ExtraW = 28;
  localparam int unsigned QpW = 7;
  localparam int unsigned LogW = 20;
  localparam int unsigned ActLogW = 13;
  localparam int unsigned BitsW = 32;
  localparam int unsigned PosW = 32;
  localparam int unsigned GenW = 16;
  localparam int unsigned CompW = 16;
  localparam int unsigned PicSeqW = 2;
  localparam int unsigned CpbW = 40;
  localparam int unsigned SumQpW = 24;
  localparam int unsigned SumActW = 28;
  localparam int unsigned BuSizeW = 16;
  localparam int unsigned TminW = 24;
  localparam int unsigned MeanQpW = 15;
  localparam int unsigned CmdOpW = 3;
  localparam int unsigned ErrCodeW = 4;
  localparam int unsigned NumErr = 13;
  localparam int unsigned CfgWords = 12;
  localparam int unsigned SliceBytesW = 32;
  localparam int unsigned MbBitsW = 20;

  typedef logic signed [QpW-1:0] qp_t;
  typedef logic signed [LogW-1:0] log_t;
  typedef logic [StreamW-1:0] stream_t;
  typedef logic [MbW-1:0] mb_count_t;
  typedef logic [PicSeqW-1:0] pic_seq_t;

  // log2 and exp2 tables
  `include "akb_rc_tables.svh"

  // ID and VERSION register values
  localparam logic [31:0] RcId = 32'h414B_5243;
  localparam logic [31:0] RcVersion = 32'h0001_0001;

  typedef enum logic [1:0] {
    PIC_I = 2'd0,
    PIC_P = 2'd1,
    PIC_B = 2'd2,
    PIC_RESERVED = 2'd3
  } pic_type_e;

  typedef enum logic [1:0] {
    MODE_CQP = 2'd0,
    MODE_CBR = 2'd1,
    MODE_VBR = 2'd2,
    MODE_RESERVED = 2'd3
  } rc_mode_e;

  typedef enum logic [1:0] {
    ROI_NONE = 2'd0,
    ROI_OFFSET = 2'd1,
    ROI_ABSOLUTE = 2'd2,
    ROI_RESERVED = 2'd3
  } roi_mode_e;

  // error bits of ERR; ERR_FIRST and the slice response give bit + 1
  typedef enum logic [3:0] {
    ERR_REQ_STREAM = 4'd0,
    ERR_REQ_DISABLED = 4'd1,
    ERR_REQ_TYPE = 4'd2,
    ERR_REQ_RANGE = 4'd3,
    ERR_REQ_ORDER = 4'd4,
    ERR_ACT_COUNT = 4'd5,
    ERR_STAT_LOST = 4'd6,
    ERR_STAT_STRAY = 4'd7,
    ERR_STAT_MBCOUNT = 4'd8,
    ERR_STAT_ABORTED = 4'd9,
    ERR_CMD_REFUSED = 4'd10,
    ERR_CPB_UNDERFLOW = 4'd11,
    ERR_BOUND_UNMET = 4'd12
  } rc_err_e;

  // one error event from a unit
  typedef struct packed {
    logic    valid;
    rc_err_e code;
    stream_t stream;
  } rc_err_event_t;

  typedef enum logic [2:0] {
    CMD_NONE = 3'd0,
    CMD_COMMIT = 3'd1,
    CMD_INIT = 3'd2,
    CMD_ABANDON = 3'd3,
    CMD_FLUSH_ALL = 3'd4,
    CMD_READ = 3'd5
  } rc_cmd_e;

  // register addresses
  localparam logic [RcApbAddrW-1:0] RC_REG_ID = 12'h000;
  localparam logic [RcApbAddrW-1:0] RC_REG_VERSION = 12'h004;
  localparam logic [RcApbAddrW-1:0] RC_REG_CTRL = 12'h008;
  localparam logic [RcApbAddrW-1:0] RC_REG_STATUS = 12'h00C;
  localparam logic [RcApbAddrW-1:0] RC_REG_ERR = 12'h010;
  localparam logic [RcApbAddrW-1:0] RC_REG_ERR_FIRST = 12'h014;
  localparam logic [RcApbAddrW-1:0] RC_REG_IRQ_EN = 12'h018;
  localparam logic [RcApbAddrW-1:0] RC_REG_PARAMS = 12'h01C;
  localparam logic [RcApbAddrW-1:0] RC_REG_CMD = 12'h020;
  localparam logic [RcApbAddrW-1:0] RC_REG_CFG_GEN = 12'h024;
  localparam logic [RcApbAddrW-1:0] RC_REG_CFG0 = 12'h040;
  localparam logic [RcApbAddrW-1:0] RC_REG_CNT_REQUESTS = 12'h080;
  localparam logic [RcApbAddrW-1:0] RC_REG_CNT_PICTURES = 12'h084;
  localparam logic [RcApbAddrW-1:0] RC_REG_CNT_RECORDS = 12'h088;
  localparam logic [RcApbAddrW-1:0] RC_REG_CNT_LOST = 12'h08C;
  localparam logic [RcApbAddrW-1:0] RC_REG_CNT_UNDERFLOWS = 12'h090;
  localparam logic [RcApbAddrW-1:0] RC_REG_CNT_OVERFLOWS = 12'h094;
  localparam logic [RcApbAddrW-1:0] RC_REG_CNT_STUFFING = 12'h098;

  // ---------------------------------------------------------------------
  // Port records. Declared MSB first, so each struct equals its beat.

  // req_axis beat
  typedef struct packed {
    logic [ExtraW-1:0]  extra_bits;     // [127:100]
    mb_count_t          slice_mbs;      // [99:82]
    mb_count_t          first_mb;       // [81:64]
    logic [3:0]         zero_1;         // [63:60]
    logic [WidthW-1:0]  width_mbs;      // [59:50]
    mb_count_t          pic_mbs;        // [49:32]
    logic [4:0]         zero_0;         // [31:27]
    logic [ActLogW-1:0] pic_act;        // [26:14]
    logic               pic_act_valid;  // [13]
    logic               last_slice;     // [12]
    logic               first_slice;    // [11]
    logic               idr;            // [10]
    pic_type_e          pic_type;       // [9:8]
    stream_t            stream;         // [7:0]
  } rc_req_t;

  // act_axis beat
  typedef struct packed {
    logic [6:0]  zero;      // [31:25]
    qp_t         roi_qp;    // [24:18]
    roi_mode_e   roi_mode;  // [17:16]
    logic [15:0] activity;  // [15:0]
  } rc_act_t;

  // sqp_axis beat
  typedef struct packed {
    logic [BitsW-1:0]    target;       // [127:96]
    logic [CompW-1:0]    completions;  // [95:80]
    logic [GenW-1:0]     cfg_gen;      // [79:64]
    logic [PosW-1:0]     position;     // [63:32]
    stream_t             stream;       // [31:24]
    logic [3:0]          zero_1;       // [23:20]
    pic_seq_t            pic_seq;      // [19:18]
    pic_type_e           pic_type;     // [17:16]
    logic                zero_0;       // [15]
    logic                unmet;        // [14]
    logic                planned;      // [13]
    logic                first_slice;  // [12]
    logic [ErrCodeW-1:0] err_code;     // [11:8]
    logic                error;        // [7]
    qp_t                 qp;           // [6:0]
  } rc_sqp_t;

  // mbqp_axis beat
  typedef struct packed {
    logic [5:0]      zero;         // [63:58]
    logic            guard_unmet;  // [57]
    logic            guard;        // [56]
    logic [PosW-1:0] position;     // [55:24]
    stream_t         stream;       // [23:16]
    qp_t             bu_qp;        // [15:9]
    logic            error;        // [8]
    logic            bu_start;     // [7]
    qp_t             qp;           // [6:0]
  } rc_mbqp_t;

  // stat_axis records of the encoder
  localparam logic [1:0] StatKindMb = 2'd1;
  localparam logic [1:0] StatKindSlice = 2'd2;

  typedef struct packed {
    logic [14:0]        zero;     // [63:49]
    logic               skipped;  // [48]
    logic [MbBitsW-1:0] bits;     // [47:28]
    mb_count_t          mb_addr;  // [27:10]
    stream_t            stream;   // [9:2]
    logic [1:0]         kind;     // [1:0]
  } rc_stat_mb_t;

  typedef struct packed {
    logic [1:0]             zero;      // [63:62]
    mb_count_t              mbs;       // [61:44]
    logic [SliceBytesW-1:0] bytes;     // [43:12]
    logic                   rejected;  // [11]
    logic                   aborted;   // [10]
    stream_t                stream;    // [9:2]
    logic [1:0]             kind;      // [1:0]
  } rc_stat_slice_t;

  // rpt_axis beat
  typedef struct packed {
    logic [8:0]                zero_1;     // [255:247]
    logic signed [MeanQpW-1:0] mean_qp;    // [246:232]
    logic signed [CpbW-1:0]    cpb;        // [231:192]
    logic [BitsW-1:0]          stuffing;   // [191:160]
    logic [BitsW-1:0]          target;     // [159:128]
    logic [BitsW-1:0]          mb_bits;    // [127:96]
    logic [BitsW-1:0]          pic_bits;   // [95:64]
    logic [PosW-1:0]           position;   // [63:32]
    logic [GenW-1:0]           cfg_gen;    // [31:16]
    logic                      zero_0;     // [15]
    logic                      updated;    // [14]
    logic                      underflow;  // [13]
    logic                      aborted;    // [12]
    logic                      invalid;    // [11]
    logic                      lost;       // [10]
    pic_type_e                 pic_type;   // [9:8]
    stream_t                   stream;     // [7:0]
  } rc_rpt_t;

  // ---------------------------------------------------------------------
  // Stream configuration, as the twelve CFG words hold it (CFG11 first)

  typedef struct packed {
    // CFG11, CFG10, CFG9: QP sets of B, P and I
    logic               zero_b3;
    qp_t                qp_init_b;
    logic               zero_b2;
    qp_t                qp_const_b;
    logic               zero_b1;
    qp_t                qp_max_b;
    logic               zero_b0;
    qp_t                qp_min_b;
    logic               zero_p3;
    qp_t                qp_init_p;
    logic               zero_p2;
    qp_t                qp_const_p;
    logic               zero_p1;
    qp_t                qp_max_p;
    logic               zero_p0;
    qp_t                qp_min_p;
    logic               zero_i3;
    qp_t                qp_init_i;
    logic               zero_i2;
    qp_t                qp_const_i;
    logic               zero_i1;
    qp_t                qp_max_i;
    logic               zero_i0;
    qp_t                qp_min_i;
    // CFG8
    logic [3:0]         vbr_decay;
    logic [3:0]         aq_limit;
    logic [5:0]         aq_strength;
    logic [8:0]         gain;
    logic [8:0]         act_weight;
    // CFG7
    logic               zero_7;
    logic [8:0]         smooth;
    logic [9:0]         alpha;
    logic signed [11:0] ratio_b;
    // CFG6
    logic [7:0]         zero_6;
    logic signed [11:0] ratio_p;
    logic signed [11:0] ratio_i;
    // CFG5
    logic [1:0]         zero_5;
    logic [5:0]         max_dqp;
    logic [TminW-1:0]   tmin;
    // CFG4 .. CFG1
    logic [31:0]        cpb_init;
    logic [31:0]        cpb_size;
    logic [31:0]        peak_bits;
    logic [31:0]        rate_bits;
    // CFG0
    logic [BuSizeW-1:0] bu_size;
    logic [7:0]         bu_tol;
    logic [2:0]         bu_step;
    logic [1:0]         bit_depth;
    rc_mode_e           mode;
    logic               enable;
  } rc_cfg_t;

  // a configuration table word: the words and their generation
  typedef struct packed {
    logic [GenW-1:0] gen;
    rc_cfg_t         cfg;
  } rc_cfg_entry_t;

  // ---------------------------------------------------------------------
  // Internal records between units

  typedef enum logic [1:0] {
    JOB_PLAN  = 2'd0,  // first slice of a picture
    JOB_CONST = 2'd1   // error slice: constant QP lookup only
  } rc_job_kind_e;

  // akb_rc_req -> akb_rc_ctx
  typedef struct packed {
    rc_job_kind_e       kind;
    stream_t            stream;
    pic_type_e          pic_type;
    logic               idr;
    logic               pic_act_valid;
    logic [ActLogW-1:0] pic_act;
    mb_count_t          pic_mbs;
    logic [ExtraW-1:0]  extra_bits;
    pic_seq_t           last_pic_seq;   // the stream's previous picture, for its snapshot
  } rc_plan_job_t;

  // the picture plan, akb_rc_ctx -> akb_rc_req -> akb_rc_bu
  typedef struct packed {
    logic                   disabled;       // the stream is not enabled
    qp_t                    qp;             // base QP, or the constant QP of a JOB_CONST
    logic                   unmet;
    rc_mode_e               mode;
    logic [PosW-1:0]        position;
    logic [GenW-1:0]        cfg_gen;
    logic [CompW-1:0]       completions;
    logic [BitsW-1:0]       target;         // T
    logic [BitsW-1:0]       target_mb;      // T_mb
    log_t                   log_target_mb;  // LOG2(T_bu), the share the issue side steers to
    log_t                   log_predicted;  // LP, the model's bits at the plan's QP
    log_t                   log_pic_mbs;    // LOG2(pic_mbs)
    logic signed [CpbW-1:0] upper_mb;       // U_mb
    logic [9:0]             alpha;          // max(alpha, 64)
    qp_t                    qp_lo;          // the type's clip range
    qp_t                    qp_hi;
    logic [BuSizeW-1:0]     bu_size;
    logic [2:0]             bu_step;
    logic [7:0]             bu_tol;
    logic [5:0]             aq_strength;
    logic [3:0]             aq_limit;
    logic                   init_toggle;    // the stream's INIT toggle seen by the plan
  } rc_plan_t;

  // a dispatched slice, akb_rc_req -> akb_rc_bu
  typedef struct packed {
    rc_req_t             req;
    logic                error;
    logic [ErrCodeW-1:0] err_code;
    pic_seq_t            pic_seq;
    rc_plan_t            plan;      // JOB_PLAN result, or the constant QP of an error slice
  } rc_slice_t;

  // in-flight queue entry, pushed by akb_rc_req at dispatch
  typedef struct packed {
    stream_t   stream;
    pic_seq_t  pic_seq;
    mb_count_t first_mb;
    mb_count_t slice_mbs;
    logic      first_slice;
    logic      last_slice;
    logic      error;        // error slice: records matched and dropped
    logic      synthetic;    // closes an abandoned open picture, has no records
    logic      abandoned;    // set by ABANDON and FLUSH_ALL
  } rc_inflight_t;

  // a basic unit, akb_rc_bu -> akb_rc_aq
  typedef struct packed {
    stream_t            stream;
    pic_seq_t           pic_seq;
    logic               error;
    logic               first_of_picture;  // the picture's first slice starts here
    logic               first_of_slice;
    logic               last_of_slice;
    logic               last_slice;        // the slice closes its picture
    mb_count_t          mbs;               // macroblocks of this basic unit
    mb_count_t          slice_mbs;
    qp_t                qp;                // basic-unit QP
    logic [PosW-1:0]    position;
    logic               guard;             // the CPB guard decided qp
    logic               guard_unmet;
    qp_t                qp_lo;
    qp_t                qp_hi;
    logic [5:0]         aq_strength;
    logic [3:0]         aq_limit;
    logic               mean_valid;        // request carried the picture activity
    logic [ActLogW-1:0] mean;
    logic               init_toggle;
  } rc_bu_t;

  // issue sums of a picture, pushed by akb_rc_aq after a non-error last slice
  typedef struct packed {
    stream_t                  stream;
    mb_count_t                mbs;
    logic signed [SumQpW-1:0] qp_sum;
    logic [SumActW-1:0]       act_sum;
  } rc_sums_t;

  // snapshot request and answer, akb_rc_bu <-> akb_rc_fb
  typedef struct packed {
    stream_t  stream;
    pic_seq_t pic_seq;
  } rc_snap_req_t;

  typedef struct packed {
    logic [BitsW-1:0] bits;
    mb_count_t        mbs;
    logic [PosW-1:0]  position;
  } rc_snap_t;

  // what a basic-unit decision needs of its picture's snapshot, and the
  // picture constants it is worked out with, inside akb_rc_bu
  localparam int unsigned BuLogW = LogW + 2;
  localparam int unsigned BuGuardW = 26;
  localparam int unsigned BuQpW = QpW + 3;
  localparam int unsigned BuSlots = 2;

  typedef struct packed {
    stream_t                stream;
    pic_seq_t               pic_seq;
    rc_mode_e               mode;
    mb_count_t              pic_mbs;
    logic [WidthW-1:0]      width;
    logic signed [CpbW-1:0] upper_mb;
    log_t                   log_target_mb;
    log_t                   log_predicted;
    log_t                   log_pic_mbs;
    logic [9:0]             alpha;
    qp_t                    qp_base;
    qp_t                    qp_lo;
    qp_t                    qp_hi;
    logic [7:0]             bu_tol;
  } rc_bu_pic_t;

  // A full result also holds the QPs at which its decision changes: for a
  // previous QP qc in the clip range, the tolerance steps up while qc is
  // below up_below, steps down from down_from on, and the guard acts while
  // qc is below guard_below.
  typedef struct packed {
    logic [PosW-1:0]            position;
    logic [BitsW-1:0]           bits;
    logic signed [BuLogW-1:0]   base;         // LOG2(Tbu) + LOG2(rem) - LOG2(pic_mbs)
    logic signed [BuGuardW-1:0] lg0;
    logic                       room_open;
    logic signed [BuQpW-1:0]    guard_qp;     // qb + DIVC(6 * (lg0 - LOG2(room)), alpha)
    qp_t                        up_below;
    qp_t                        down_from;
    qp_t                        guard_below;
  } rc_bu_snap_t;

  // QP slope of a decision, as ((qc - qb) * 683) >> 4 and then
  // (alpha * d) >> 8, and the guard's EXP2 argument clamped to where EXP2
  // is exact (8192 and up all saturate)
  localparam int unsigned BuDeltaW = 17;
  localparam int unsigned BuSlopeW = 28;

  function automatic logic signed [BuDeltaW-1:0] bu_delta(qp_t qc, qp_t qb);
    return (BuDeltaW'((QpW + 1)'(qc) - (QpW + 1)'(qb)) * $signed(BuDeltaW'(683))) >>> 4;
  endfunction

  function automatic logic signed [BuLogW-1:0] bu_slope(logic signed [BuDeltaW-1:0] delta,
                                                        logic [9:0] alpha);
    return BuLogW'((BuSlopeW'(delta) * $signed({1'b0, alpha})) >>> 8);
  endfunction

  function automatic log_t bu_guard_log(logic signed [BuGuardW-1:0] lg0,
                                        logic signed [BuLogW-1:0] slope);
    logic signed [BuGuardW-1:0] lgs;
    lgs = lg0 - BuGuardW'(slope);
    if (lgs < 0) begin
      return '1;
    end else if (|lgs[BuGuardW-2:13]) begin
      return LogW'(8192);
    end
    return LogW'(lgs);
  endfunction

  // completion job, akb_rc_fb -> akb_rc_ctx
  typedef struct packed {
    stream_t                  stream;
    logic                     lost;
    logic                     invalid;
    logic                     aborted;
    logic [BitsW-1:0]         bytes;
    logic [BitsW-1:0]         mb_bits;
    mb_count_t                mbs;
    logic signed [SumQpW-1:0] qp_sum;
    logic [PosW-1:0]          position;
  } rc_comp_job_t;

  // ---------------------------------------------------------------------
  // Model table word of akb_rc_ctx

  localparam int unsigned NmW = 32;
  localparam int unsigned OffsetW = 16;

  // rate model of one picture type
  typedef struct packed {
    log_t               complexity;        // L
    logic               complexity_valid;  // Lv
    logic [ActLogW-1:0] activity;          // A
    logic               activity_valid;    // Av
    qp_t                last_qp;
    logic               last_valid;
    logic [NmW-1:0]     nonmb;             // NM
    logic               nonmb_valid;       // NMv
  } rc_type_model_t;

  // offset of an I or B complexity to the P complexity
  typedef struct packed {
    logic signed [OffsetW-1:0] offset;        // D
    logic                      offset_valid;  // Dv
  } rc_offset_t;

  // a picture in flight between its plan and its completion
  typedef struct packed {
    logic [BitsW-1:0]   target;
    pic_type_e          pic_type;
    logic [ExtraW-1:0]  extra_bits;
    logic               pic_act_valid;
    logic [ActLogW-1:0] pic_act;
  } rc_slot_t;

  // the model of one stream; slot 0 is the oldest picture
  // A plan sees at most one slot, the newest, so only the newest picture
  // keeps the fields of its projection. They lead the word, so the rest
  // stays in two 256-bit macros.
  typedef struct packed {
    logic [13:0]            newest_log_target_mb;  // LOG2(T_bu), 0 in CQP
    mb_count_t              newest_pic_mbs;
    rc_offset_t [1:0]       offsets;               // I, B
    rc_type_model_t [2:0]   types;
    logic signed [CpbW-1:0] cpb;
    logic signed [CpbW-1:0] debt;
    logic [CompW-1:0]       completions;
    rc_slot_t [1:0]         slots;
    logic [1:0]             slot_count;
  } rc_model_t;

  // ---------------------------------------------------------------------
  // Fixed-point helpers shared by the units

  // QpBdOffsetY from the configured bit depth code
  function automatic qp_t qp_bd_offset(logic [1:0] bit_depth);
    unique case (bit_depth)
      2'd0: qp_bd_offset = QpW'(0);
      2'd1: qp_bd_offset = QpW'(6);
      default: qp_bd_offset = QpW'(12);
    endcase
  endfunction

endpackage
