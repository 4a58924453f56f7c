/* Akebia-EC transaction-level reference model */
#ifndef AKB_MODEL_H
#define AKB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct akb_model akb_model;

/* Construction and input */
akb_model *akb_model_new(int max_width_mbs, int cabac_en, int transform_8x8_en, int high422_en);
void akb_model_push_beat(akb_model *m, const uint32_t beat[8], int tlast);

/* NAL packets, oldest first */
int akb_model_nal_ready(akb_model *m);
int akb_model_nal_len(akb_model *m);
const uint8_t *akb_model_nal_data(akb_model *m);
int akb_model_nal_tag(akb_model *m);
int akb_model_nal_aborted(akb_model *m);
int akb_model_nal_min_len(akb_model *m);
void akb_model_nal_pop(akb_model *m);

/* Statistics records, made as if STAT_EN were set */
int akb_model_stat_ready(akb_model *m);
uint64_t akb_model_stat_peek(akb_model *m);
void akb_model_stat_pop(akb_model *m);

/* A slice record of a LEVEL_PREFIX abort carries the longest legal byte
   count; this gives the shortest (equal to the record's field otherwise). */
uint32_t akb_model_stat_min_bytes(akb_model *m);

/* Error state */
uint32_t akb_model_err_sticky(akb_model *m);
uint32_t akb_model_err_count(akb_model *m);
uint32_t akb_model_err_first(akb_model *m);
uint32_t akb_model_err_first_mb(akb_model *m);
void akb_model_clear_errors(akb_model *m);

/* The first error of one source since ERR_STICKY was last zero, in the
   ERR_FIRST and ERR_FIRST_MB layouts: the ingress (coder 0) or the CAVLC
   coder's LEVEL_PREFIX (coder 1). The coder runs behind the ingress, so the
   block may capture either source's first error. */
uint32_t akb_model_err_first_of(akb_model *m, int coder);
uint32_t akb_model_err_first_mb_of(akb_model *m, int coder);

/* Counters: SLICES, NALS, MBS, ABORTS, ERRORS, BYTES, IN_BEATS, BINS, and
   LONGEST_RUN, the most bitsOutstanding reached */
uint64_t akb_model_count(akb_model *m, const char *name);
void akb_model_clear_count(akb_model *m, const char *name);

void akb_model_reset(akb_model *m);
void akb_model_free(akb_model *m);

/* Bin trace of the arithmetic coder, for test input that steers bins. Each
   entry is one engine step with codIRange before it, and for a decision its
   ctxIdx and the context state before it. */
enum {
    AKB_BIN_DECISION,
    AKB_BIN_BYPASS,
    AKB_BIN_TERMINATE,
    AKB_BIN_RESTART
};

typedef struct {
    uint16_t range;
    uint16_t ctx;
    uint8_t kind;
    uint8_t bin;
    uint8_t state;
    uint8_t mps;
} akb_model_bin;

typedef struct {
    uint32_t low;
    uint32_t range;
    uint64_t outstanding;
    uint64_t longest_run;
} akb_model_engine;

void akb_model_trace(akb_model *m, int on);
int akb_model_trace_count(akb_model *m);
const akb_model_bin *akb_model_trace_bins(akb_model *m);

/* Codes one bin of the step's kind on an engine and returns the number of
   PutBit calls. A decision uses and updates the context in state and mps, or
   takes the step's own when they are null. */
int akb_model_bin_code(akb_model_engine *engine, const akb_model_bin *step, int bin, uint8_t *state, uint8_t *mps);

/* valMPS << 6 | pStateIdx of a context at the start of a slice */
int akb_model_context_init(int ctx, int slice_qp, int cabac_init_idc, int i_slice);

/* Error codes */
enum {
    AKB_ERR_KIND = 1,
    AKB_ERR_FRAMING = 2,
    AKB_ERR_UNSUPPORTED = 3,
    AKB_ERR_DESC_FIELD = 4,
    AKB_ERR_ENTRY = 5,
    AKB_ERR_MB_ADDR = 6,
    AKB_ERR_MB_TYPE = 7,
    AKB_ERR_MB_FIELD = 8,
    AKB_ERR_LEVEL = 9,
    AKB_ERR_PCM_SAMPLE = 10,
    AKB_ERR_EMPTY_8X8 = 11,
    AKB_ERR_LEVEL_PREFIX = 12,
    AKB_ERR_PS_HEADER = 13
};

#ifdef __cplusplus
}
#endif

#endif
