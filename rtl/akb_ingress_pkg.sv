// Types shared by the ingress and its stages
package akb_ingress_pkg;
  import akb_pkg::*;

  // what a beat is, told from the record state
  typedef enum logic [2:0] {
    BEAT_BAD,
    BEAT_PS_HDR,
    BEAT_PS_ENTRY,
    BEAT_DESC0,
    BEAT_DESC1,
    BEAT_TAIL,
    BEAT_MB_HDR,
    BEAT_MB_BODY
  } beat_e;

  typedef enum logic [2:0] {
    REGION_MOTION,
    REGION_DC,
    REGION_LUMA,
    REGION_CHROMA_DC,
    REGION_CHROMA_AC,
    REGION_PCM
  } region_e;

  // decoded macroblock header
  typedef struct packed {
    logic                 skip;
    mb_class_e            mb_class;
    logic                 intra;
    logic [4:0]           i_type;
    logic                 pcm;
    logic                 i16;
    logic                 transform_8x8;
    logic [5:0]           cbp;
    logic signed [6:0]    mb_qp_delta;
    logic [1:0][3:0][4:0] ref_idx;
    logic [1:0][3:0]      uses_b8;
    logic [1:0][3:0]      ref_gt0_b8;
    logic [15:0][3:0]     mvd_cover;
    logic [1:0][15:0]     mvd_valid;
    logic                 chroma_pred_nonzero;
    logic                 uses_l0;
    logic [BeatAddrW-1:0] num_beats;
    logic [BeatAddrW-1:0] first_block_beat;
    logic [BeatAddrW-1:0] luma_beat;
    logic [BeatAddrW-1:0] chroma_dc_beat;
    logic [BeatAddrW-1:0] chroma_ac_beat;
    logic [3:0][1:0]      quadrant_order;
    logic                 type_err;
    logic                 field_err;
  } mb_dec_t;

  // position of a body beat within its macroblock
  typedef struct packed {
    region_e    region;
    logic       list;
    logic       half;
    logic [1:0] quadrant;
    logic [1:0] sub;
    logic       comp;
    logic [2:0] chroma_blk;
    logic       pcm_chroma;
    logic       i16;
    logic       transform_8x8;
  } body_pos_t;

  // beat handed from stage 0 to stage 1, with its class, checks and position
  typedef struct packed {
    logic [InBeatW-1:0]   data;
    logic                 last;
    beat_e                cls;
    logic                 framing;
    logic                 addr_err;
    logic [2:0]           nent;
    logic                 ent_last;
    logic                 mb_last;
    logic                 in_slice;
    logic                 ps_bad;
    logic                 entry_bad;
    logic [2:0]           good;
    slice_kind_e          kind;
    logic                 idr;
    logic                 cabac;
    logic signed [7:0]    slice_qp;
    logic [MbAddrW-1:0]   pic_size;
    err_code_e            desc_err;
    mb_dec_t              dec;
    body_pos_t            pos;
    logic [BeatAddrW-1:0] beat_idx;
    logic                 slot;
    logic                 ctx;
    logic [TagW-1:0]      tag;
  } stage0_beat_t;

endpackage
