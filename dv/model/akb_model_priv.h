/* Akebia-EC model internals shared between its source files */
#ifndef AKB_MODEL_PRIV_H
#define AKB_MODEL_PRIV_H

#include <stddef.h>
#include <stdint.h>

#include "akb_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
    SLICE_P = 0,
    SLICE_B = 1,
    SLICE_I = 2
};

/* Prediction list use of a partition */
enum {
    USE_DIRECT = 0,
    USE_L0 = 1,
    USE_L1 = 2,
    USE_BI = 3
};

/* Role of a macroblock beat */
enum {
    BEAT_HEADER,
    BEAT_MOTION,
    BEAT_LUMA_DC,
    BEAT_LUMA_4X4,
    BEAT_LUMA_AC,
    BEAT_LUMA_8X8,
    BEAT_CHROMA_DC,
    BEAT_CHROMA_AC,
    BEAT_PCM_LUMA,
    BEAT_PCM_CHROMA
};

#define MAX_PIC_SIZE_MBS 139264
#define MAX_MB_BEATS 48

typedef struct {
    int tag;
    int nal_unit_type;
    int nal_ref_idc;
    int profile_idc;
    int chroma_format_idc;
    int bit_depth_luma;
    int bit_depth_chroma;
    int width;
    int height;
    int pic_size;
    int first_mb;
    int slice_type;
    int kind;
    int pps_id;
    uint32_t frame_num;
    int log2_max_frame_num;
    uint32_t idr_pic_id;
    int poc_type;
    uint32_t poc_lsb;
    int log2_max_poc_lsb;
    int bottom_field_pic_order;
    int delta_poc_always_zero;
    int direct_spatial;
    int override;
    int num_ref_minus1[2];
    int slice_qp_delta;
    int deblocking_present;
    int disable_deblocking;
    int alpha_offset;
    int beta_offset;
    int transform_8x8_mode;
    int direct_8x8_inference;
    int tail_count;
    int32_t delta_poc_bottom;
    int32_t delta_poc[2];
    int cabac;
    int cabac_init_idc;
    int slice_qp;
} slice_desc;

typedef struct {
    int skip;
    int mb_type;
    int transform_8x8;
    int cbp_luma;
    int cbp_chroma;
    int qp_delta;
    int sub_type[4];
    int prev_mode_flag[16];
    int rem_mode[16];
    int chroma_mode;
    int ref_idx[2][4];

    int intra;
    int pcm;
    int intra_16x16;
    int intra_nxn;
    int direct_16x16;
    int eight_by_eight;
    int ref0;
    int part_count;
    int part_shape;
    int part_use[4];
    int sub_direct[4];
    int sub_part_count[4];
    int sub_shape[4];
    int sub_use[4];
    int uses_list[2];
    int no_sub_below_8x8;
    int qp_delta_coded;

    int beat_total;
    uint8_t role[MAX_MB_BEATS];
} mb_record;

enum {
    SHAPE_16X16,
    SHAPE_16X8,
    SHAPE_8X16,
    SHAPE_8X8,
    SHAPE_8X4,
    SHAPE_4X8,
    SHAPE_4X4
};


/* RBSP bit writer */
typedef struct {
    uint8_t *data;
    size_t capacity;
    uint64_t bits;
} akb_bits;

void akb_bits_init(akb_bits *b);
void akb_bits_free(akb_bits *b);
void akb_bits_clear(akb_bits *b);
void akb_bits_put(akb_bits *b, uint64_t value, int count);
void akb_bits_ue(akb_bits *b, uint64_t value);
void akb_bits_se(akb_bits *b, int64_t value);
void akb_bits_trailing(akb_bits *b);

/* Residual block coding. The coefficients are in scan order, count is
   maxNumCoeff, nc is the predicted nC (-1 and -2 for chroma DC). Returns
   TotalCoeff; *long_prefix is set when a level needed level_prefix > 15. */
int akb_cavlc_block(akb_bits *b, const int *coeff, int count, int nc, int *long_prefix);

/* coded_block_pattern to me(v) codeNum, ITU-T H.264 table 9-4 */
int akb_cbp_code(int cbp, int chroma_array_type, int intra_nxn);

/* CABAC, clause 9.3 */
#define AKB_CABAC_CONTEXTS 460

extern const int8_t akb_cabac_init_mn[AKB_CABAC_CONTEXTS][4][2];
extern const uint8_t akb_cabac_range_lps[64][4];
extern const uint8_t akb_cabac_trans_lps[64];

/* What later macroblocks of the slice see of a coded macroblock */
typedef struct {
    uint8_t skip;
    uint8_t intra;
    uint8_t pcm;
    uint8_t intra_nxn;
    uint8_t direct_16x16;
    uint8_t chroma_mode;
    uint8_t cbp_luma;
    uint8_t cbp_chroma;
    uint8_t transform_8x8;
    uint8_t dc_coded;
    uint8_t luma_coded[16];
    uint8_t chroma_dc_coded[2];
    uint8_t chroma_ac_coded[2][8];
    int8_t ref_idx[2][16];
    int16_t mvd[2][16][2];
} akb_cabac_mb;

typedef struct {
    uint32_t low;
    uint32_t range;
    int first_bit;
    uint64_t outstanding;
    uint64_t longest_run;
    uint64_t bits_put;
    uint64_t bins;
    uint8_t state[AKB_CABAC_CONTEXTS];
    uint8_t mps[AKB_CABAC_CONTEXTS];
    int prev_qp_delta_nonzero;
    akb_cabac_mb *mbs;
    size_t mbs_capacity;

    /* bin trace for the generator */
    int tracing;
    akb_model_bin *trace;
    size_t trace_count;
    size_t trace_capacity;
} akb_cabac;

void akb_cabac_free(akb_cabac *c);
void akb_cabac_slice_start(akb_cabac *c, akb_bits *b, const slice_desc *d, int slice_qp);
uint64_t akb_cabac_position(const akb_cabac *c, const akb_bits *b);
void akb_cabac_mb_code(akb_cabac *c, akb_bits *b, const slice_desc *d, const mb_record *r,
                       const uint32_t beats[][8], int addr, int last);
int akb_cabac_zero_words(const akb_cabac *c, const slice_desc *d, int bytes, int slice_mbs);

#ifdef __cplusplus
}
#endif

#endif
