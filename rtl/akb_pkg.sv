// Akebia-EC shared types, record layouts, inter-unit streams and tables
package akb_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned InBeatW = 256;
  localparam int unsigned OutBeatW = 64;
  localparam int unsigned OutKeepW = OutBeatW / 8;
  localparam int unsigned TagW = 8;
  localparam int unsigned TuserW = TagW + 2;
  localparam int unsigned StatW = 64;
  localparam int unsigned MbAddrW = 18;
  localparam int unsigned MbDimW = 10;
  localparam int unsigned EntryW = 64;
  localparam int unsigned EntryCountW = 10;
  localparam int unsigned FieldW = 64;
  localparam int unsigned FieldLenW = 7;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned NumSliceCtx = 2;
  localparam int unsigned SlotBeats = 64;
  localparam int unsigned BeatAddrW = 6;
  localparam int unsigned LevelW = 16;
  localparam int unsigned LevelsPerBeat = 16;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned TcW = 5;
  localparam int unsigned AbsMvdW = 6;
  localparam int unsigned AbsMvdSat = 33;

  // tuser fields of m_axis
  localparam int unsigned TuserSopBit = TagW;
  localparam int unsigned TuserAbortBit = TagW + 1;

  // ---------------------------------------------------------------------------
  // Record kinds (bits 3:0 of a record's first beat)
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    REC_PARAM_SET = 4'h1,
    REC_SLICE     = 4'h2,
    REC_MB        = 4'h3
  } rec_kind_e;

  // field-list entry coding
  typedef enum logic [1:0] {
    ENT_U = 2'd0,
    ENT_UE = 2'd1,
    ENT_SE = 2'd2,
    ENT_RESERVED = 2'd3
  } entry_coding_e;

  typedef struct packed {
    logic [21:0]   reserved;  // 63:42
    entry_coding_e coding;    // 41:40
    logic [1:0]    reserved1; // 39:38
    logic [5:0]    width;     // 37:32
    logic [31:0]   value;     // 31:0
  } entry_t;

  // ---------------------------------------------------------------------------
  // Parameter-set record, first beat
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [213:0]           reserved;       // 255:42
    logic [EntryCountW-1:0] entry_count;    // 41:32
    logic [12:0]            reserved1;      // 31:19
    logic [1:0]             nal_ref_idc;    // 18:17
    logic [4:0]             nal_unit_type;  // 16:12
    logic [TagW-1:0]        stream_tag;     // 11:4
    logic [3:0]             kind;           // 3:0
  } ps_hdr_beat_t;

  // ---------------------------------------------------------------------------
  // Slice descriptor, two fixed beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [56:0]            reserved;                                      // 255:199
    logic [EntryCountW-1:0] tail_entry_count;                              // 198:189
    logic                   direct_8x8_inference_flag;                     // 188
    logic                   transform_8x8_mode_flag;                       // 187
    logic signed [3:0]      slice_beta_offset_div2;                        // 186:183
    logic signed [3:0]      slice_alpha_c0_offset_div2;                    // 182:179
    logic [1:0]             disable_deblocking_filter_idc;                 // 178:177
    logic                   deblocking_filter_control_present_flag;        // 176
    logic signed [6:0]      slice_qp_delta;                                // 175:169
    logic signed [6:0]      pic_init_qp_minus26;                           // 168:162
    logic [1:0]             cabac_init_idc;                                // 161:160
    logic                   entropy_coding_mode_flag;                      // 159
    logic [4:0]             num_ref_idx_l1_active_minus1;                  // 158:154
    logic [4:0]             num_ref_idx_l0_active_minus1;                  // 153:149
    logic                   num_ref_idx_active_override_flag;              // 148
    logic                   direct_spatial_mv_pred_flag;                   // 147
    logic                   slice_group_flag;                              // 146
    logic                   redundant_pic_cnt_present_flag;                // 145
    logic                   delta_pic_order_always_zero_flag;              // 144
    logic                   bottom_field_pic_order_in_frame_present_flag;  // 143
    logic [3:0]             log2_max_pic_order_cnt_lsb_minus4;             // 142:139
    logic [15:0]            pic_order_cnt_lsb;                             // 138:123
    logic [1:0]             pic_order_cnt_type;                            // 122:121
    logic [15:0]            idr_pic_id;                                    // 120:105
    logic [3:0]             log2_max_frame_num_minus4;                     // 104:101
    logic [15:0]            frame_num;                                     // 100:85
    logic [7:0]             pic_parameter_set_id;                          // 84:77
    logic [3:0]             slice_type;                                    // 76:73
    logic [MbAddrW-1:0]     first_mb_in_slice;                             // 72:55
    logic [MbDimW-1:0]      pic_height_in_mbs_minus1;                      // 54:45
    logic [MbDimW-1:0]      pic_width_in_mbs_minus1;                       // 44:35
    logic [2:0]             bit_depth_chroma_minus8;                       // 34:32
    logic [2:0]             bit_depth_luma_minus8;                         // 31:29
    logic [1:0]             chroma_format_idc;                             // 28:27
    logic [7:0]             profile_idc;                                   // 26:19
    logic [1:0]             nal_ref_idc;                                   // 18:17
    logic [4:0]             nal_unit_type;                                 // 16:12
    logic [TagW-1:0]        stream_tag;                                    // 11:4
    logic [3:0]             kind;                                          // 3:0
  } slice_desc0_t;

  typedef struct packed {
    logic [159:0]       reserved;                    // 255:96
    logic signed [31:0] delta_pic_order_cnt_1;       // 95:64
    logic signed [31:0] delta_pic_order_cnt_0;       // 63:32
    logic signed [31:0] delta_pic_order_cnt_bottom;  // 31:0
  } slice_desc1_t;

  typedef enum logic [1:0] {
    SLICE_P = 2'd0,
    SLICE_B = 2'd1,
    SLICE_I = 2'd2
  } slice_kind_e;

  // Descriptor as held in a slice context, with the values derived at intake
  typedef struct packed {
    slice_desc1_t       d1;
    slice_desc0_t       d0;
    slice_kind_e        kind;
    logic               idr;
    logic               cabac;
    logic [MbAddrW-1:0] pic_size_in_mbs;
    logic signed [7:0]  slice_qp;         // SliceQPY
  } slice_ctx_t;

  // ---------------------------------------------------------------------------
  // Macroblock header beat
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [108:0]      reserved;                   // 255:147
    logic [3:0][4:0]   ref_idx_l1;                 // 146:127
    logic [3:0][4:0]   ref_idx_l0;                 // 126:107
    logic [1:0]        intra_chroma_pred_mode;     // 106:105
    logic [15:0][2:0]  rem_intra_pred_mode;        // 104:57
    logic [15:0]       prev_intra_pred_mode_flag;  // 56:41
    logic [3:0][3:0]   sub_mb_type;                // 40:25
    logic signed [6:0] mb_qp_delta;                // 24:18
    logic [5:0]        coded_block_pattern;        // 17:12
    logic              transform_size_8x8_flag;    // 11
    logic [5:0]        mb_type;                    // 10:5
    logic              mb_skip;                    // 4
    logic [3:0]        kind;                       // 3:0
  } mb_hdr_beat_t;

  // motion beat: sixteen (x, y) pairs, block n at bits [32n +: 32] of the pair of beats
  typedef logic signed [LevelW-1:0] mvd_comp_t;
  typedef struct packed {
    mvd_comp_t y;
    mvd_comp_t x;
  } mvd_t;

  // block beat: sixteen levels, entry n at bits [16n +: 16]
  typedef logic signed [LevelW-1:0] level_t;
  typedef level_t [LevelsPerBeat-1:0] block_beat_t;

  // ---------------------------------------------------------------------------
  // Macroblock types
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CLS_I_NXN    = 3'd0,
    CLS_I_16X16  = 3'd1,
    CLS_I_PCM    = 3'd2,
    CLS_P_SKIP   = 3'd3,
    CLS_B_SKIP   = 3'd4,
    CLS_B_DIRECT = 3'd5,  // B_Direct_16x16
    CLS_INTER    = 3'd6
  } mb_class_e;

  typedef enum logic [1:0] {
    PRED_L0     = 2'd0,
    PRED_L1     = 2'd1,
    PRED_BI     = 2'd2,
    PRED_DIRECT = 2'd3
  } pred_mode_e;

  typedef enum logic [1:0] {
    PART_16X16 = 2'd0,
    PART_16X8  = 2'd1,
    PART_8X16  = 2'd2,
    PART_8X8   = 2'd3
  } part_shape_e;

  typedef enum logic [1:0] {
    SUB_8X8 = 2'd0,
    SUB_8X4 = 2'd1,
    SUB_4X8 = 2'd2,
    SUB_4X4 = 2'd3
  } sub_shape_e;

  localparam logic [5:0] P_INTRA_BASE = 6'd5;
  localparam logic [5:0] B_INTRA_BASE = 6'd23;
  localparam logic [5:0] I_PCM_TYPE = 6'd25;
  localparam logic [5:0] P_8X8 = 6'd3;
  localparam logic [5:0] P_8X8REF0 = 6'd4;
  localparam logic [5:0] B_DIRECT_16X16 = 6'd0;
  localparam logic [5:0] B_8X8 = 6'd22;
  localparam logic [3:0] B_DIRECT_8X8 = 4'd0;

  // ---------------------------------------------------------------------------
  // Neighbor edge state: the bottom edge of the macroblock above or the right
  // edge of the macroblock to the left, indexed along the edge (left to right or
  // top to bottom). Chroma entries 2 and 3 are used in 4:2:2 left edges only.
  // An I_PCM macroblock stores TotalCoeff 16 and every coded-block flag set; a
  // skipped macroblock stores zeros.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    mb_class_e                         mb_class;
    logic [3:0][TcW-1:0]               luma_tc;
    logic [1:0][3:0][TcW-1:0]          chroma_tc;            // [Cr, Cb][edge index]
    logic [3:0]                        luma_cbf;
    logic                              luma_dc_cbf;
    logic [1:0]                        chroma_dc_cbf;        // [Cr, Cb]
    logic [1:0][3:0]                   chroma_ac_cbf;        // [Cr, Cb][edge index]
    logic [5:0]                        cbp;
    logic                              chroma_pred_nonzero;
    logic                              transform_8x8;
    logic [1:0][1:0]                   ref_gt0;              // [list][edge 8x8]
    logic [1:0][3:0][1:0][AbsMvdW-1:0] abs_mvd;              // [list][edge 4x4][y, x]
  } nbr_edge_t;

  localparam int unsigned NbrEdgeW = $bits(nbr_edge_t);

  // ---------------------------------------------------------------------------
  // Macroblock descriptor held in a store slot
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic ctx;  // slice context
    logic [MbAddrW-1:0] mb_addr;
    logic last_in_slice;
    mb_class_e mb_class;
    logic [5:0] mb_type;  // as coded for the slice type
    logic [4:0] i_type;  // I-slice numbering when intra
    logic intra;
    logic [3:0][3:0] sub_mb_type;
    logic transform_8x8;
    logic [5:0] cbp;  // effective, Intra 16x16 included
    logic signed [6:0] mb_qp_delta;
    logic [15:0] prev_intra_pred_mode_flag;
    logic [15:0][2:0] rem_intra_pred_mode;
    logic [1:0] intra_chroma_pred_mode;
    logic [1:0][3:0][4:0] ref_idx;  // [list][8x8 or partition]
    logic [1:0][15:0] mvd_valid;  // [list][4x4 block]: entry is coded
    logic [1:0][15:0][1:0][LevelW-1:0] mvd;  // [list][4x4 block][y, x]
    logic [BeatAddrW-1:0] first_block_beat;
    logic [BeatAddrW-1:0] num_beats;
    logic [15:0][TcW-1:0] luma_tc;  // by luma4x4BlkIdx
    logic [TcW-1:0] luma_dc_tc;
    logic [1:0][7:0][TcW-1:0] chroma_ac_tc;  // [Cr, Cb][chroma4x4BlkIdx]
    logic [1:0][TcW-1:0] chroma_dc_tc;  // [Cr, Cb]
    logic left_avail;
    logic top_avail;
    nbr_edge_t left;
    nbr_edge_t top;
  } mb_desc_t;

  // ---------------------------------------------------------------------------
  // Ingress token streams
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    HTOK_PS_START    = 3'd0,  // entry: [7:0] NAL header byte, [15:8] stream tag
    HTOK_ENTRY       = 3'd1,  // parameter-set or slice tail entry
    HTOK_SLICE_START = 3'd2,  // ctx names the slice context
    HTOK_MB          = 3'd3,  // coded macroblock in slot
    HTOK_SKIP        = 3'd4,  // skipped macroblock, no slot
    HTOK_END         = 3'd5,  // terminal token of a record; abort set when aborted
    HTOK_REJECT      = 3'd6   // descriptor rejected in its fixed beats: entry[15:8] stream tag
  } hdr_tok_kind_e;

  typedef struct packed {
    hdr_tok_kind_e      kind;
    logic               ctx;
    logic               slot;
    logic               last;     // last macroblock of the slice
    logic               abort;
    logic               ps;       // HTOK_END closes a parameter set
    logic [MbAddrW-1:0] mb_addr;
    logic [EntryW-1:0]  entry;
  } hdr_tok_t;

  typedef enum logic [1:0] {
    RTOK_SLICE_START = 2'd0,
    RTOK_MB          = 2'd1,
    RTOK_SKIP        = 2'd2,
    RTOK_END         = 2'd3   // terminal token of a slice; abort set when aborted
  } res_tok_kind_e;

  typedef struct packed {
    res_tok_kind_e      kind;
    logic               ctx;
    logic               slot;
    logic               last;
    logic               abort;
    logic [MbAddrW-1:0] mb_addr;
    logic [1:0]         skip_ctx;  // CABAC mb_skip_flag condTerm flags [B, A]
  } res_tok_t;

  // ---------------------------------------------------------------------------
  // Header writer command stream to the assembler
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CMD_NAL_START  = 3'd0,
    CMD_BITS       = 3'd1,
    CMD_ALIGN_ZERO = 3'd2,
    CMD_ALIGN_ONE  = 3'd3,
    CMD_SPLICE     = 3'd4,
    CMD_MB_MARK    = 3'd5,
    CMD_NAL_END    = 3'd6,
    CMD_NAL_ABORT  = 3'd7
  } cmd_kind_e;

  // CMD_BITS: len bits of data, right-aligned, sent MSB first (len 1 to 64)
  // CMD_NAL_START: data[7:0] NAL header byte, data[15:8] stream tag,
  //   data[16] slice NAL, data[17] CABAC slice, data[18] slice context
  // CMD_MB_MARK: data[17:0] macroblock address, data[18] skipped, data[19] last,
  //   data[20] end of the slice header (no macroblock, no statistics record);
  //   in a CABAC slice a macroblock mark waits in the queue during the splice
  //   and is taken with the coder's RES_MB_END of the same macroblock;
  //   data[21] a rejected descriptor outside any packet, data[15:8] its stream
  //   tag (slice record only)
  // CMD_NAL_END: data[17:0] macroblock count of the slice, data[44:32] RawMbBits
  //   (both for the CABAC padding)
  // CMD_BITS with splice set: after the bits, splice the coder's words up to its
  //   macroblock end, then, with mark set, make the macroblock mark of mark_addr
  //   (not skipped, mark_last as data[19] of CMD_MB_MARK); a short CAVLC
  //   macroblock is one such command
  typedef struct packed {
    cmd_kind_e            kind;
    logic [FieldLenW-1:0] len;
    logic [FieldW-1:0]    data;
    logic                 splice;
    logic                 mark;
    logic                 mark_last;
    logic [MbAddrW-1:0]   mark_addr;
  } hdr_cmd_t;

  localparam int unsigned CmdStartSliceBit = 16;
  localparam int unsigned CmdStartCabacBit = 17;
  localparam int unsigned CmdStartCtxBit = 18;
  localparam int unsigned CmdMarkSkipBit = 18;
  localparam int unsigned CmdMarkLastBit = 19;
  localparam int unsigned CmdMarkHeaderBit = 20;
  localparam int unsigned CmdMarkRejectBit = 21;

  // ---------------------------------------------------------------------------
  // Coder stream to the assembler (CAVLC coder or arithmetic coder)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RES_BITS      = 3'd0,  // len bits of data, right-aligned
    RES_MB_END    = 3'd1,  // end of one macroblock's bits; data[17:0] address,
                           // CABAC: data[41:18] the macroblock's coded bits
    RES_PCM_FLUSH = 3'd2,  // CABAC: flush before I_PCM samples; data[17:0] address,
                           // data[41:18] coded bits of its bins and the flush
    RES_SLICE_END = 3'd3,  // terminal marker of a slice; abort when aborted,
                           // CABAC: data[31:0] bins of the slice
    RES_ERROR     = 3'd4   // coder-detected error, not terminal; data[3:0] code
  } res_kind_e;

  typedef struct packed {
    res_kind_e            kind;
    logic                 abort;
    logic                 ctx;
    logic [FieldLenW-1:0] len;
    logic [FieldW-1:0]    data;
  } res_word_t;

  localparam int unsigned ResBitsLo = 18;
  localparam int unsigned ResBitsW = 24;
  localparam int unsigned CmdEndRawBitsLo = 32;
  localparam int unsigned RawMbBitsW = 13;

  // ---------------------------------------------------------------------------
  // CABAC bin streams
  // ---------------------------------------------------------------------------
  localparam int unsigned CtxIdxW = 9;
  localparam int unsigned NumCtx = 460;
  localparam int unsigned CtxStateW = 6;

  typedef enum logic [1:0] {
    BIN_REGULAR = 2'd0,
    BIN_BYPASS  = 2'd1,
    BIN_TERM    = 2'd2   // terminate bin (ctxIdx 276); value 1 flushes the coder
  } bin_kind_e;

  typedef struct packed {
    bin_kind_e          kind;
    logic [CtxIdxW-1:0] ctx_idx;  // regular bins
    logic               value;
  } bin_t;

  // Binarizer to context memory, and context memory to arithmetic coder.
  // BW_BINS carries count (1 or 2) bins in lane 0 then lane 1. A terminate bin of value
  // 1 is always alone in its word.
  typedef enum logic [2:0] {
    BW_BINS        = 3'd0,
    BW_SLICE_START = 3'd1,  // (re)initialize the contexts of slice context ctx
    BW_MB_END      = 3'd2,  // after the last bin of a macroblock (end_of_slice_flag included)
    BW_PCM         = 3'd3,  // after the I_PCM mb_type bins: the coder has flushed; reinitialize
    BW_SLICE_END   = 3'd4   // terminal marker of a slice; abort when aborted
  } bin_word_kind_e;

  typedef struct packed {
    bin_word_kind_e     kind;
    logic [1:0]         count;
    bin_t [1:0]         lane;
    logic               ctx;
    logic               abort;
    logic [MbAddrW-1:0] mb_addr;
  } bin_word_t;

  // a bin with its context state, as the arithmetic coder takes it
  typedef struct packed {
    bin_kind_e            kind;
    logic                 value;
    logic                 mps;
    logic [CtxStateW-1:0] state;      // pStateIdx
    logic [3:0][7:0]      range_lps;  // rangeTabLPS[pStateIdx][qRangeIdx 0..3]
  } coded_bin_t;

  typedef struct packed {
    bin_word_kind_e     kind;
    logic [1:0]         count;
    coded_bin_t [1:0]   lane;
    logic               ctx;
    logic               abort;
    logic [MbAddrW-1:0] mb_addr;
  } bae_word_t;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_KIND         = 4'd1,
    ERR_FRAMING      = 4'd2,
    ERR_UNSUPPORTED  = 4'd3,
    ERR_DESC_FIELD   = 4'd4,
    ERR_ENTRY        = 4'd5,
    ERR_MB_ADDR      = 4'd6,
    ERR_MB_TYPE      = 4'd7,
    ERR_MB_FIELD     = 4'd8,
    ERR_LEVEL        = 4'd9,
    ERR_PCM_SAMPLE   = 4'd10,
    ERR_EMPTY_8X8    = 4'd11,
    ERR_LEVEL_PREFIX = 4'd12,
    ERR_PS_HEADER    = 4'd13
  } err_code_e;

  typedef struct packed {
    logic               valid;
    err_code_e          code;
    logic [TagW-1:0]    tag;
    logic [MbAddrW-1:0] mb_addr;
  } err_event_t;

  // ---------------------------------------------------------------------------
  // Statistics records
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    STAT_MB    = 2'd1,
    STAT_SLICE = 2'd2
  } stat_kind_e;

  localparam int unsigned StatBytesW = 32;

  typedef struct packed {
    logic [1:0]            zero;      // [63:62]
    logic [MbAddrW-1:0]    mbs;       // [61:44]
    logic [StatBytesW-1:0] bytes;     // [43:12]
    logic                  rejected;  // [11]
    logic                  aborted;   // [10]
    logic [TagW-1:0]       tag;       // [9:2]
    stat_kind_e            kind;      // [1:0]
  } stat_slice_t;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam logic [ApbAddrW-1:0] REG_ID = 12'h000;
  localparam logic [ApbAddrW-1:0] REG_VERSION = 12'h004;
  localparam logic [ApbAddrW-1:0] REG_BUILD = 12'h008;
  localparam logic [ApbAddrW-1:0] REG_CTRL = 12'h010;
  localparam logic [ApbAddrW-1:0] REG_IRQ_EN = 12'h014;
  localparam logic [ApbAddrW-1:0] REG_STATUS = 12'h018;
  localparam logic [ApbAddrW-1:0] REG_ERR_STICKY = 12'h01C;
  localparam logic [ApbAddrW-1:0] REG_ERR_FIRST = 12'h020;
  localparam logic [ApbAddrW-1:0] REG_ERR_FIRST_MB = 12'h024;
  localparam logic [ApbAddrW-1:0] REG_CNT_ERRORS = 12'h028;
  localparam logic [ApbAddrW-1:0] REG_CNT_SLICES = 12'h040;
  localparam logic [ApbAddrW-1:0] REG_CNT_NALS = 12'h044;
  localparam logic [ApbAddrW-1:0] REG_CNT_MBS = 12'h048;
  localparam logic [ApbAddrW-1:0] REG_CNT_BINS = 12'h04C;
  localparam logic [ApbAddrW-1:0] REG_CNT_BYTES = 12'h050;
  localparam logic [ApbAddrW-1:0] REG_CNT_ABORTS = 12'h054;
  localparam logic [ApbAddrW-1:0] REG_CNT_IN_BEATS = 12'h058;
  localparam logic [ApbAddrW-1:0] REG_CNT_OUT_BEATS = 12'h05C;
  localparam logic [ApbAddrW-1:0] REG_CNT_BIN_CYCLES = 12'h060;
  localparam logic [ApbAddrW-1:0] REG_FIRST_BIN_LAST = 12'h064;

  localparam logic [31:0] ID_VALUE = 32'h414B_4543;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0101;

  // ---------------------------------------------------------------------------
  // Macroblock type tables (Recommendation tables 7-11, 7-13, 7-14, 7-17, 7-18)
  // ---------------------------------------------------------------------------

  function automatic logic is_intra_type(slice_kind_e kind, logic [5:0] mb_type);
    unique case (kind)
      SLICE_I: is_intra_type = 1'b1;
      SLICE_P: is_intra_type = (mb_type >= P_INTRA_BASE);
      default: is_intra_type = (mb_type >= B_INTRA_BASE);
    endcase
  endfunction

  // I-slice numbering of an intra type; only meaningful when is_intra_type holds
  function automatic logic [4:0] intra_type(slice_kind_e kind, logic [5:0] mb_type);
    unique case (kind)
      SLICE_I: intra_type = 5'(mb_type);
      SLICE_P: intra_type = 5'(mb_type - P_INTRA_BASE);
      default: intra_type = 5'(mb_type - B_INTRA_BASE);
    endcase
  endfunction

  function automatic logic mb_type_legal(slice_kind_e kind, logic [5:0] mb_type);
    unique case (kind)
      SLICE_I: mb_type_legal = (mb_type <= 6'd25);
      SLICE_P: mb_type_legal = (mb_type <= 6'd30);
      default: mb_type_legal = (mb_type <= 6'd48);
    endcase
  endfunction

  function automatic logic sub_mb_type_legal(slice_kind_e kind, logic [3:0] sub_type);
    sub_mb_type_legal = (kind == SLICE_P) ? (sub_type <= 4'd3) : (sub_type <= 4'd12);
  endfunction

  // Intra 16x16: prediction mode and coded block pattern from the I-slice type 1..24
  function automatic logic [1:0] i16_pred_mode(logic [4:0] i_type);
    i16_pred_mode = 2'(i_type - 5'd1);
  endfunction

  function automatic logic [5:0] i16_cbp(logic [4:0] i_type);
    logic [4:0] t;
    logic [1:0] chroma;
    t = i_type - 5'd1;
    if (t >= 5'd12) t = t - 5'd12;
    if (t >= 5'd8) chroma = 2'd2;
    else if (t >= 5'd4) chroma = 2'd1;
    else chroma = 2'd0;
    i16_cbp = {chroma, (i_type >= 5'd13) ? 4'hF : 4'h0};
  endfunction

  // Partition shape of an inter type (P 0..4, B 1..22)
  function automatic part_shape_e part_shape(slice_kind_e kind, logic [5:0] mb_type);
    if (kind == SLICE_P) begin
      unique case (mb_type)
        6'd0: part_shape = PART_16X16;
        6'd1: part_shape = PART_16X8;
        6'd2: part_shape = PART_8X16;
        default: part_shape = PART_8X8;
      endcase
    end else begin
      if (mb_type <= 6'd3) part_shape = PART_16X16;
      else if (mb_type == B_8X8) part_shape = PART_8X8;
      else if (mb_type[0] == 1'b0) part_shape = PART_16X8;
      else part_shape = PART_8X16;
    end
  endfunction

  // Prediction modes of partitions 0 and 1 of B types 0..22 (table 7-14)
  // verilog_format: off
  localparam pred_mode_e B_PART0_PRED[23] = '{
      PRED_DIRECT, PRED_L0, PRED_L1, PRED_BI, PRED_L0, PRED_L0,
      PRED_L1, PRED_L1, PRED_L0, PRED_L0, PRED_L1, PRED_L1,
      PRED_L0, PRED_L0, PRED_L1, PRED_L1, PRED_BI, PRED_BI,
      PRED_BI, PRED_BI, PRED_BI, PRED_BI, PRED_BI
  };
  localparam pred_mode_e B_PART1_PRED[23] = '{
      PRED_DIRECT, PRED_L0, PRED_L1, PRED_BI, PRED_L0, PRED_L0,
      PRED_L1, PRED_L1, PRED_L1, PRED_L1, PRED_L0, PRED_L0,
      PRED_BI, PRED_BI, PRED_BI, PRED_BI, PRED_L0, PRED_L0,
      PRED_L1, PRED_L1, PRED_BI, PRED_BI, PRED_BI
  };
  // verilog_format: on

  // Prediction mode of partition 0 or 1 of a non-8x8 inter type
  function automatic pred_mode_e part_pred_mode(slice_kind_e kind, logic [5:0] mb_type, logic part);
    if (kind == SLICE_P) begin
      part_pred_mode = PRED_L0;
    end else if (mb_type > B_8X8) begin
      part_pred_mode = PRED_BI;
    end else begin
      part_pred_mode = part ? B_PART1_PRED[mb_type[4:0]] : B_PART0_PRED[mb_type[4:0]];
    end
  endfunction

  function automatic sub_shape_e sub_shape(slice_kind_e kind, logic [3:0] sub_type);
    if (kind == SLICE_P) begin
      sub_shape = sub_shape_e'(sub_type[1:0]);
    end else begin
      unique case (sub_type)
        4'd0, 4'd1, 4'd2, 4'd3: sub_shape = SUB_8X8;
        4'd4, 4'd6, 4'd8: sub_shape = SUB_8X4;
        4'd5, 4'd7, 4'd9: sub_shape = SUB_4X8;
        default: sub_shape = SUB_4X4;
      endcase
    end
  endfunction

  function automatic pred_mode_e sub_pred_mode(slice_kind_e kind, logic [3:0] sub_type);
    if (kind == SLICE_P) begin
      sub_pred_mode = PRED_L0;
    end else begin
      unique case (sub_type)
        4'd0: sub_pred_mode = PRED_DIRECT;
        4'd1, 4'd4, 4'd5, 4'd10: sub_pred_mode = PRED_L0;
        4'd2, 4'd6, 4'd7, 4'd11: sub_pred_mode = PRED_L1;
        default: sub_pred_mode = PRED_BI;
      endcase
    end
  endfunction

  function automatic logic [2:0] sub_num_parts(sub_shape_e shape);
    unique case (shape)
      SUB_8X8: sub_num_parts = 3'd1;
      SUB_8X4, SUB_4X8: sub_num_parts = 3'd2;
      default: sub_num_parts = 3'd4;
    endcase
  endfunction

  // luma4x4BlkIdx of the first 4x4 block of sub-partition n of 8x8 block b
  function automatic logic [3:0] sub_part_block(logic [1:0] b, sub_shape_e shape, logic [1:0] n);
    logic [1:0] offset;
    unique case (shape)
      SUB_8X8: offset = 2'd0;
      SUB_8X4: offset = {n[0], 1'b0};
      SUB_4X8: offset = {1'b0, n[0]};
      default: offset = n;
    endcase
    sub_part_block = {b, offset};
  endfunction

  function automatic logic uses_list(pred_mode_e mode, logic list);
    uses_list = (mode == PRED_BI) || (!list && mode == PRED_L0) || (list && mode == PRED_L1);
  endfunction

  // codeNum of each coded_block_pattern value, Recommendation table 9-4; the
  // entries of chroma pattern 3 are padding
  // verilog_format: off
  localparam logic [5:0] CBP_CODE_INTRA[64] = '{
      6'd3, 6'd29, 6'd30, 6'd17, 6'd31, 6'd18, 6'd37, 6'd8,
      6'd32, 6'd38, 6'd19, 6'd9, 6'd20, 6'd10, 6'd11, 6'd2,
      6'd16, 6'd33, 6'd34, 6'd21, 6'd35, 6'd22, 6'd39, 6'd4,
      6'd36, 6'd40, 6'd23, 6'd5, 6'd24, 6'd6, 6'd7, 6'd1,
      6'd41, 6'd42, 6'd43, 6'd25, 6'd44, 6'd26, 6'd46, 6'd12,
      6'd45, 6'd47, 6'd27, 6'd13, 6'd28, 6'd14, 6'd15, 6'd0,
      6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0,
      6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0
  };
  localparam logic [5:0] CBP_CODE_INTER[64] = '{
      6'd0, 6'd2, 6'd3, 6'd7, 6'd4, 6'd8, 6'd17, 6'd13,
      6'd5, 6'd18, 6'd9, 6'd14, 6'd10, 6'd15, 6'd16, 6'd11,
      6'd1, 6'd32, 6'd33, 6'd36, 6'd34, 6'd37, 6'd44, 6'd40,
      6'd35, 6'd45, 6'd38, 6'd41, 6'd39, 6'd42, 6'd43, 6'd19,
      6'd6, 6'd24, 6'd25, 6'd20, 6'd26, 6'd21, 6'd46, 6'd28,
      6'd27, 6'd47, 6'd22, 6'd29, 6'd23, 6'd30, 6'd31, 6'd12,
      6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0,
      6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0, 6'd0
  };
  localparam logic [5:0] CBP_CODE_INTRA_MONO[16] = '{
      6'd1, 6'd10, 6'd11, 6'd6, 6'd12, 6'd7, 6'd14, 6'd2,
      6'd13, 6'd15, 6'd8, 6'd3, 6'd9, 6'd4, 6'd5, 6'd0
  };
  localparam logic [5:0] CBP_CODE_INTER_MONO[16] = '{
      6'd0, 6'd1, 6'd2, 6'd5, 6'd3, 6'd6, 6'd14, 6'd10,
      6'd4, 6'd15, 6'd7, 6'd11, 6'd8, 6'd12, 6'd13, 6'd9
  };
  // verilog_format: on

  function automatic logic [5:0] cbp_code_num(logic [5:0] cbp, logic chroma_present,
                                              logic intra_nxn);
    if (chroma_present) begin
      cbp_code_num = intra_nxn ? CBP_CODE_INTRA[cbp] : CBP_CODE_INTER[cbp];
    end else begin
      cbp_code_num = intra_nxn ? CBP_CODE_INTRA_MONO[cbp[3:0]] : CBP_CODE_INTER_MONO[cbp[3:0]];
    end
  endfunction

endpackage
