/* Generator internals shared by its source files */
#ifndef AKB_GEN_PRIV_H
#define AKB_GEN_PRIV_H

#include <stdint.h>

#include "akb_gen.h"
#include "../recon/akb_recon.h"

#define AKB_MAX_STREAMS 16
#define AKB_MAX_DPB 16
#define AKB_MAX_ERRORS 64

enum akb_slice_kind { SLICE_P = 0, SLICE_B = 1, SLICE_I = 2 };

enum akb_error_code {
  ERR_NONE = 0,
  ERR_KIND = 1,
  ERR_FRAMING,
  ERR_UNSUPPORTED,
  ERR_DESC_FIELD,
  ERR_ENTRY,
  ERR_MB_ADDR,
  ERR_MB_TYPE,
  ERR_MB_FIELD,
  ERR_LEVEL,
  ERR_PCM_SAMPLE,
  ERR_EMPTY_8X8,
  ERR_LEVEL_PREFIX,
  ERR_PS_HEADER
};

typedef struct {
  uint32_t w[8];
} akb_beat;

typedef struct {
  akb_beat *beats;
  uint8_t *last;
  int count;
  int cap;
  int stream;
  int error;
  int variant;
  int error_mb;
  int error_entry;
} akb_record;

typedef struct {
  uint32_t value;
  int width;
  int coding;
} akb_entry;

typedef struct {
  int count;
  int cap;
  akb_entry *items;
} akb_entry_list;

/* Case options */
typedef struct {
  int streams;
  int pictures;
  int width_min, width_max;
  int height_min, height_max;
  int chroma_formats[3];
  int chroma_format_count;
  int bit_depths[3];
  int bit_depth_count;
  int profile;
  int weight_i, weight_p, weight_b;
  int idr_period;
  int slices_min, slices_max;
  int coded_mbs;
  int mid_row;
  int transform_8x8;
  double pcm_rate;
  double skip_rate;
  double intra_rate;
  double escape_rate;
  double high_escape_rate;
  double all_skip_rate;
  double nonref_rate;
  double junk_rate;
  double reorder_rate;
  double mmco_rate;
  int reconstructable;
  int poc_types[3];
  int poc_type_count;
  int qp_min, qp_max;
  int max_refs;
  int weighted;
  int entropy;
  int outstanding_run;
  char special[32];
  int errors[AKB_MAX_ERRORS];
  int error_count;
  int build_max_width;
  int build_cabac;
  int build_8x8;
  int build_422;
} akb_case;

typedef struct {
  int decode_index;
  int poc;
  int frame_num;
  akb_frame *frame;
  int used[64];
  int used_count;
} akb_ref_pic;

typedef struct {
  int tag;
  int profile;
  int level_idc;
  int chroma_format;
  int bit_depth;
  int width_mbs;
  int height_mbs;
  int pic_size;
  int log2_max_frame_num;
  int poc_type;
  int log2_max_poc_lsb;
  int delta_poc_always_zero;
  int transform_8x8;
  int cabac;
  int direct_8x8_inference;
  int num_ref_frames;
  int pic_init_qp;
  int chroma_qp_offset[2];
  int bottom_field_pic_order;
  int deblock_control;
  int weighted_pred;
  int weighted_bipred;
  int num_ref_default[2];
  int reconstructable;
  int allow_b;
  int sps_id;
  int pps_id;
  int qp_min, qp_max;
  int level_limit;
  int direct_only;
  int worst;
  int chroma_dc_full;
  int light;
  int steer;
  double skip_rate;
  double intra_rate;
  double pcm_rate;
  akb_seq_info seq;

  /* decoding state */
  akb_ref_pic dpb[AKB_MAX_DPB];
  int dpb_count;
  int decode_index;
  int prev_ref_frame_num;
  int frame_num_offset;
  int prev_frame_num;
  int pictures_since_idr;
  int idr_pic_id;
  int prev_was_ref;
  akb_frame **output;
  int output_count;
} akb_stream;

/* One slice as the generator decided it */
typedef struct {
  akb_stream *stream;
  int kind;
  int slice_type;
  int idr;
  int nal_ref_idc;
  int first_mb;
  int mb_count;
  int frame_num;
  int idr_pic_id;
  int poc_lsb;
  int delta_poc_bottom;
  int delta_poc[2];
  int direct_spatial;
  int cabac_init_idc;
  int override_flag;
  int num_ref[2];
  int slice_qp;
  int disable_deblock;
  int alpha_offset;
  int beta_offset;
  int slice_id;
  int mod_count[2];
  int mod_idc[2][8];
  int mod_diff[2][8];
  int mmco_diff;
  akb_entry_list tail;
  akb_mb *mbs;
} akb_slice;

struct akb_gen {
  akb_case cfg;
  uint64_t rng;
  akb_stream streams[AKB_MAX_STREAMS];
  int stream_count;
  akb_record *records;
  int record_count;
  int record_cap;
  int cursor_record;
  int cursor_beat;
  int error_slots[AKB_MAX_ERRORS];
  int errors_pending;
  int error_mb;
  int error_entry;
  int high_qp;
  uint64_t longest_run;
};

/* random numbers */
uint32_t akb_rand(akb_gen *g);
int akb_rand_range(akb_gen *g, int lo, int hi);
int akb_chance(akb_gen *g, double p);

/* records */
akb_record *akb_new_record(akb_gen *g, int stream);
void akb_sps_entries(const akb_stream *st, akb_entry_list *l);
void akb_record_init(akb_record *r, int stream);
akb_beat *akb_record_add(akb_record *r);
void akb_bits_set(akb_beat *b, int lo, int width, uint64_t value);
uint64_t akb_bits_get(const akb_beat *b, int lo, int width);
void akb_entry_add(akb_entry_list *l, uint32_t value, int width, int coding);
void akb_pack_ps(akb_record *r, int tag, int nal_type, int nal_ref_idc, const akb_entry_list *entries);
void akb_pack_slice(akb_record *r, const akb_slice *s, int *mb_beat_index);
void akb_pack_mb(akb_record *r, const akb_slice *s, const akb_mb *mb);
int akb_mb_uses_list(const akb_slice *s, const akb_mb *mb, int list);
int akb_part_count(const akb_slice *s, const akb_mb *mb);
int akb_b_part_pred(int mb_type, int part);
int akb_b_sub_pred(int sub_type);
int akb_sub_shape(int kind, int sub_type);
extern const int akb_sub_first_blk[4][4];
extern const int akb_sub_part_count[4];

/* slices */
void akb_gen_slice_mbs(akb_gen *g, akb_slice *s, akb_mb_state *state, akb_frame *cur,
                       akb_frame *const *refs, int ref_count);
void akb_gen_block_levels(akb_gen *g, const akb_stream *st, int16_t *levels, int start, int end, int dense);

/* bypass bins steered into long runs of outstanding bits */
void akb_steer_slice(akb_gen *g, akb_slice *s);

/* errors */
int akb_error_code(const char *name);
void akb_make_error(akb_gen *g, int code, const akb_slice *s, const akb_record *legal,
                    const int *mb_beat_index);

/* Incremental use by the system scenario. A generator made from a case with
   no pictures keeps each stream's set-up and decoding state and decides one
   picture at a time, without packing it. kind is SLICE_I, SLICE_P or
   SLICE_B for every slice of the picture, or -1 to draw it as the record path
   does. idr forces an IDR picture, and a stream's first picture is always
   one. The picture is I when it is IDR or nothing is held for reference, and
   P in place of B when the stream allows no B, so the caller takes the kind
   from the plan. slice_qp of each slice is for the caller to set before
   packing. */
typedef struct {
  int idr;
  int kind;
  int nal_ref_idc;
  int poc;
  int slice_count;
  akb_slice *slices;
} akb_picture;

void akb_gen_plan_picture(akb_gen *g, int index, int idr, int kind, akb_picture *pic);
void akb_gen_free_picture(akb_picture *pic);
void akb_gen_pack_parameter_sets(akb_gen *g, int index, akb_record *sps, akb_record *pps);

/* Descriptor and tail beats of a slice, without its macroblocks. The caller
   packs those with akb_pack_mb and sets last on the final beat. */
void akb_pack_slice_head(akb_record *r, const akb_slice *s);

#endif
