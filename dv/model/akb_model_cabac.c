/* Akebia-EC reference model: CABAC slice data, ITU-T H.264 clause 9.3 */
#include <stdlib.h>
#include <string.h>

#include "akb_model_priv.h"

/* ctxIdxInc of significant_coeff_flag and last_significant_coeff_flag in
   frame 8x8 blocks by levelListIdx, ITU-T H.264 table 9-43 */
static const uint8_t sig_8x8_frame[63] = {
    0,  1,  2,  3,  4,  5,  5,  4,  4,  3,  3,  4,  4,  4, 5,  5,  4,  4,  4,  4,  3,
    3,  6,  7,  7,  7,  8,  9,  10, 9,  8,  7,  7,  6, 11, 12, 13, 11, 6,  7,  8,  9,
    14, 10, 9,  8,  6,  11, 12, 13, 11, 6,  9,  14, 10, 9, 11, 12, 13, 11, 14, 10, 12,
};
static const uint8_t last_8x8_frame[63] = {
    0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2,
    3, 3, 3, 3, 3, 3, 3, 3, 4, 4, 4, 4, 4, 4, 4, 4, 5, 5, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8,
};

/* ctxBlockCatOffset by ctxBlockCat, ITU-T H.264 table 9-40 */
static const uint8_t cbf_cat_offset[5] = {0, 4, 8, 12, 16};
static const uint8_t sig_cat_offset[6] = {0, 15, 29, 44, 47, 0};
static const uint8_t abs_cat_offset[6] = {0, 10, 20, 30, 39, 0};

enum {
    CAT_LUMA_DC = 0,
    CAT_LUMA_AC = 1,
    CAT_LUMA_4X4 = 2,
    CAT_CHROMA_DC = 3,
    CAT_CHROMA_AC = 4,
    CAT_LUMA_8X8 = 5
};

/* ctxIdxOffset of the syntax elements, ITU-T H.264 table 9-34 */
enum {
    CTX_MB_TYPE_I = 3,
    CTX_SKIP_P = 11,
    CTX_MB_TYPE_P = 14,
    CTX_MB_TYPE_P_INTRA = 17,
    CTX_SUB_TYPE_P = 21,
    CTX_SKIP_B = 24,
    CTX_MB_TYPE_B = 27,
    CTX_MB_TYPE_B_INTRA = 32,
    CTX_SUB_TYPE_B = 36,
    CTX_MVD_X = 40,
    CTX_MVD_Y = 47,
    CTX_REF_IDX = 54,
    CTX_QP_DELTA = 60,
    CTX_CHROMA_MODE = 64,
    CTX_PREV_MODE = 68,
    CTX_REM_MODE = 69,
    CTX_CBP_LUMA = 73,
    CTX_CBP_CHROMA = 77,
    CTX_CODED_BLOCK = 85,
    CTX_SIG = 105,
    CTX_LAST = 166,
    CTX_ABS = 227,
    CTX_TRANSFORM_8X8 = 399,
    CTX_SIG_8X8 = 402,
    CTX_LAST_8X8 = 417,
    CTX_ABS_8X8 = 426
};

/* Arithmetic encoder, clause 9.3.4. A null bit writer only counts, as the
   steps that akb_model_bin_code codes for the generator. */

static void trace_step(akb_cabac *c, int kind, int bin, int ctx)
{
    if (!c->tracing)
        return;
    if (c->trace_count == c->trace_capacity) {
        c->trace_capacity = c->trace_capacity ? 2 * c->trace_capacity : 4096;
        c->trace = (akb_model_bin *)realloc(c->trace, c->trace_capacity * sizeof(akb_model_bin));
    }
    akb_model_bin *step = &c->trace[c->trace_count++];
    step->range = (uint16_t)c->range;
    step->ctx = (uint16_t)(ctx < 0 ? 0 : ctx);
    step->kind = (uint8_t)kind;
    step->bin = (uint8_t)bin;
    step->state = ctx < 0 ? 0 : c->state[ctx];
    step->mps = ctx < 0 ? 0 : c->mps[ctx];
}

static void put_bit(akb_cabac *c, akb_bits *b, int bit)
{
    c->bits_put++;
    if (c->first_bit)
        c->first_bit = 0;
    else if (b)
        akb_bits_put(b, (uint64_t)bit, 1);
    if (b)
        for (uint64_t i = 0; i < c->outstanding; i++)
            akb_bits_put(b, (uint64_t)(1 - bit), 1);
    c->outstanding = 0;
}

static void add_outstanding(akb_cabac *c)
{
    c->outstanding++;
    if (c->outstanding > c->longest_run)
        c->longest_run = c->outstanding;
}

static void renormalize(akb_cabac *c, akb_bits *b)
{
    while (c->range < 256) {
        if (c->low < 256) {
            put_bit(c, b, 0);
        } else if (c->low >= 512) {
            c->low -= 512;
            put_bit(c, b, 1);
        } else {
            c->low -= 256;
            add_outstanding(c);
        }
        c->range <<= 1;
        c->low <<= 1;
    }
}

static void encode_decision(akb_cabac *c, akb_bits *b, int ctx, int bin)
{
    int state = c->state[ctx];
    uint32_t lps = akb_cabac_range_lps[state][(c->range >> 6) & 3];

    trace_step(c, AKB_BIN_DECISION, bin, ctx);
    c->bins++;
    c->range -= lps;
    if (bin != c->mps[ctx]) {
        c->low += c->range;
        c->range = lps;
        if (state == 0)
            c->mps[ctx] = (uint8_t)(1 - c->mps[ctx]);
        c->state[ctx] = akb_cabac_trans_lps[state];
    } else if (state < 62) {
        c->state[ctx] = (uint8_t)(state + 1);
    }
    renormalize(c, b);
}

static void encode_bypass(akb_cabac *c, akb_bits *b, int bin)
{
    trace_step(c, AKB_BIN_BYPASS, bin, -1);
    c->bins++;
    c->low <<= 1;
    if (bin)
        c->low += c->range;
    if (c->low >= 1024) {
        put_bit(c, b, 1);
        c->low -= 1024;
    } else if (c->low < 512) {
        put_bit(c, b, 0);
    } else {
        c->low -= 512;
        add_outstanding(c);
    }
}

static void encode_flush(akb_cabac *c, akb_bits *b)
{
    c->range = 2;
    renormalize(c, b);
    put_bit(c, b, (c->low >> 9) & 1);
    if (b)
        akb_bits_put(b, ((c->low >> 7) & 3) | 1, 2);
}

static void encode_terminate(akb_cabac *c, akb_bits *b, int bin)
{
    trace_step(c, AKB_BIN_TERMINATE, bin, -1);
    c->bins++;
    c->range -= 2;
    if (bin) {
        c->low += c->range;
        encode_flush(c, b);
    } else {
        renormalize(c, b);
    }
}

static void engine_start(akb_cabac *c)
{
    trace_step(c, AKB_BIN_RESTART, 0, -1);
    c->low = 0;
    c->range = 510;
    c->first_bit = 1;
    c->outstanding = 0;
}

int akb_model_bin_code(akb_model_engine *engine, const akb_model_bin *step, int bin, uint8_t *state, uint8_t *mps)
{
    akb_cabac c;

    c.low = engine->low;
    c.range = engine->range;
    c.first_bit = 0;
    c.outstanding = engine->outstanding;
    c.longest_run = engine->longest_run;
    c.bits_put = 0;
    c.bins = 0;
    c.tracing = 0;
    switch (step->kind) {
    case AKB_BIN_DECISION:
        c.state[0] = state ? *state : step->state;
        c.mps[0] = mps ? *mps : step->mps;
        encode_decision(&c, NULL, 0, bin);
        if (state)
            *state = c.state[0];
        if (mps)
            *mps = c.mps[0];
        break;
    case AKB_BIN_BYPASS:
        encode_bypass(&c, NULL, bin);
        break;
    case AKB_BIN_TERMINATE:
        encode_terminate(&c, NULL, bin);
        break;
    default:
        engine_start(&c);
        break;
    }
    engine->low = c.low;
    engine->range = c.range;
    engine->outstanding = c.outstanding;
    engine->longest_run = c.longest_run;
    return (int)c.bits_put;
}

/* Slice start: alignment, context and engine initialization */

static void init_context(int ctx, int column, int qp, uint8_t *state, uint8_t *mps)
{
    int m = akb_cabac_init_mn[ctx][column][0];
    int n = akb_cabac_init_mn[ctx][column][1];
    int pre = ((m * qp) >> 4) + n;
    pre = pre < 1 ? 1 : pre > 126 ? 126 : pre;
    if (pre <= 63) {
        *state = (uint8_t)(63 - pre);
        *mps = 0;
    } else {
        *state = (uint8_t)(pre - 64);
        *mps = 1;
    }
}

int akb_model_context_init(int ctx, int slice_qp, int cabac_init_idc, int i_slice)
{
    uint8_t state, mps;
    int qp = slice_qp < 0 ? 0 : slice_qp > 51 ? 51 : slice_qp;

    init_context(ctx, i_slice ? 0 : 1 + cabac_init_idc, qp, &state, &mps);
    return mps << 6 | state;
}

void akb_cabac_slice_start(akb_cabac *c, akb_bits *b, const slice_desc *d, int slice_qp)
{
    int column = d->kind == SLICE_I ? 0 : 1 + d->cabac_init_idc;
    int qp = slice_qp < 0 ? 0 : slice_qp > 51 ? 51 : slice_qp;

    while (b->bits & 7)
        akb_bits_put(b, 1, 1);
    for (int i = 0; i < AKB_CABAC_CONTEXTS; i++)
        init_context(i, column, qp, &c->state[i], &c->mps[i]);
    engine_start(c);
    c->bins = 0;
    c->prev_qp_delta_nonzero = 0;
}

uint64_t akb_cabac_position(const akb_cabac *c, const akb_bits *b)
{
    return b->bits + c->outstanding;
}

int akb_cabac_zero_words(const akb_cabac *c, const slice_desc *d, int bytes, int slice_mbs)
{
    int width_c = d->chroma_format_idc == 0 ? 0 : 8;
    int height_c = d->chroma_format_idc == 2 ? 16 : d->chroma_format_idc == 1 ? 8 : 0;
    int64_t raw = 256 * d->bit_depth_luma + 2 * width_c * height_c * d->bit_depth_chroma;
    int64_t need = 96 * (int64_t)c->bins - 1024 * (int64_t)bytes - 3 * raw * slice_mbs;

    if (need <= 0)
        return 0;
    return (int)((need + 3 * 1024 - 1) / (3 * 1024));
}

void akb_cabac_free(akb_cabac *c)
{
    free(c->mbs);
    c->mbs = NULL;
    c->mbs_capacity = 0;
    free(c->trace);
    c->trace = NULL;
    c->trace_count = 0;
    c->trace_capacity = 0;
}

/* Macroblock coding state */

typedef struct {
    akb_cabac *c;
    akb_bits *b;
    const slice_desc *d;
    const mb_record *r;
    akb_cabac_mb *cur;
    const akb_cabac_mb *left;
    const akb_cabac_mb *top;
} coder;

static akb_cabac_mb *stored_mb(akb_cabac *c, const slice_desc *d, int addr)
{
    size_t index = (size_t)(addr - d->first_mb);
    if (index >= c->mbs_capacity) {
        size_t capacity = c->mbs_capacity ? c->mbs_capacity : 64;
        while (capacity <= index)
            capacity *= 2;
        c->mbs = (akb_cabac_mb *)realloc(c->mbs, capacity * sizeof(akb_cabac_mb));
        c->mbs_capacity = capacity;
    }
    return &c->mbs[index];
}

static void decision(coder *x, int ctx, int bin)
{
    encode_decision(x->c, x->b, ctx, bin);
}

static void bypass(coder *x, int bin)
{
    encode_bypass(x->c, x->b, bin);
}

/* Neighbor A (dx = -1) or B (dy = -1) of block (bx, by) on a grid of
   width by height blocks; returns the macroblock or NULL, and the block */
static const akb_cabac_mb *neighbor(const coder *x, int bx, int by, int dx, int dy, int width, int height,
                                    int *nx, int *ny)
{
    int px = bx + dx;
    int py = by + dy;

    if (px >= 0 && py >= 0) {
        *nx = px;
        *ny = py;
        return x->cur;
    }
    if (px < 0) {
        *nx = width - 1;
        *ny = py;
        return x->left;
    }
    *nx = px;
    *ny = height - 1;
    return x->top;
}

static int raster_of(int block)
{
    int bx = ((block >> 2) & 1) * 2 + (block & 1);
    int by = ((block >> 3) & 1) * 2 + ((block >> 1) & 1);
    return 4 * by + bx;
}

/* mb_type and sub_mb_type binarizations, ITU-T H.264 tables 9-36 to 9-38 */

static void intra_type(coder *x, int type, int offset, int first_inc)
{
    int intra_slice = offset == CTX_MB_TYPE_I;

    decision(x, offset + first_inc, type != 0);
    if (type == 0)
        return;
    encode_terminate(x->c, x->b, type == 25);
    if (type == 25)
        return;
    int index = type - 1;
    int pred = index % 4;
    int chroma = (index / 4) % 3;
    int luma = index >= 12;
    decision(x, offset + (intra_slice ? 3 : 1), luma);
    decision(x, offset + (intra_slice ? 4 : 2), chroma != 0);
    if (chroma)
        decision(x, offset + (intra_slice ? 5 : 2), chroma == 2);
    decision(x, offset + (intra_slice ? 6 : 3), pred >> 1);
    decision(x, offset + (intra_slice ? 7 : 3), pred & 1);
}

static void code_mb_type(coder *x)
{
    const slice_desc *d = x->d;
    const mb_record *r = x->r;

    if (d->kind == SLICE_I) {
        int inc = 0;
        if (x->left && !x->left->intra_nxn)
            inc++;
        if (x->top && !x->top->intra_nxn)
            inc++;
        intra_type(x, r->mb_type, CTX_MB_TYPE_I, inc);
        return;
    }
    if (d->kind == SLICE_P) {
        if (r->intra) {
            decision(x, CTX_MB_TYPE_P, 1);
            intra_type(x, r->mb_type - 5, CTX_MB_TYPE_P_INTRA, 0);
            return;
        }
        static const uint8_t p_bins[4][2] = {{0, 0}, {1, 1}, {1, 0}, {0, 1}};
        decision(x, CTX_MB_TYPE_P, 0);
        decision(x, CTX_MB_TYPE_P + 1, p_bins[r->mb_type][0]);
        decision(x, CTX_MB_TYPE_P + (p_bins[r->mb_type][0] ? 3 : 2), p_bins[r->mb_type][1]);
        return;
    }

    int inc = 0;
    if (x->left && !x->left->skip && !x->left->direct_16x16)
        inc++;
    if (x->top && !x->top->skip && !x->top->direct_16x16)
        inc++;
    if (r->mb_type == 0) {
        decision(x, CTX_MB_TYPE_B + inc, 0);
        return;
    }
    decision(x, CTX_MB_TYPE_B + inc, 1);
    if (!r->intra && r->mb_type <= 2) {
        decision(x, CTX_MB_TYPE_B + 3, 0);
        decision(x, CTX_MB_TYPE_B + 5, r->mb_type - 1);
        return;
    }
    decision(x, CTX_MB_TYPE_B + 3, 1);

    /* four bins, and a fifth for mb_type 12 to 21 */
    int bits, extra = -1;
    if (r->intra)
        bits = 13;
    else if (r->mb_type <= 10)
        bits = r->mb_type - 3;
    else if (r->mb_type == 11)
        bits = 14;
    else if (r->mb_type == 22)
        bits = 15;
    else {
        bits = (r->mb_type + 4) >> 1;
        extra = (r->mb_type + 4) & 1;
    }
    decision(x, CTX_MB_TYPE_B + 4, (bits >> 3) & 1);
    decision(x, CTX_MB_TYPE_B + 5, (bits >> 2) & 1);
    decision(x, CTX_MB_TYPE_B + 5, (bits >> 1) & 1);
    decision(x, CTX_MB_TYPE_B + 5, bits & 1);
    if (extra >= 0)
        decision(x, CTX_MB_TYPE_B + 5, extra);
    if (r->intra)
        intra_type(x, r->mb_type - 23, CTX_MB_TYPE_B_INTRA, 0);
}

static void code_sub_type(coder *x, int type)
{
    if (x->d->kind == SLICE_P) {
        decision(x, CTX_SUB_TYPE_P, type == 0);
        if (type == 0)
            return;
        decision(x, CTX_SUB_TYPE_P + 1, type != 1);
        if (type != 1)
            decision(x, CTX_SUB_TYPE_P + 2, type == 2);
        return;
    }
    decision(x, CTX_SUB_TYPE_B, type != 0);
    if (type == 0)
        return;
    decision(x, CTX_SUB_TYPE_B + 1, type > 2);
    if (type <= 2) {
        decision(x, CTX_SUB_TYPE_B + 3, type - 1);
        return;
    }
    if (type >= 11) {
        decision(x, CTX_SUB_TYPE_B + 2, 1);
        decision(x, CTX_SUB_TYPE_B + 3, 1);
        decision(x, CTX_SUB_TYPE_B + 3, type - 11);
        return;
    }
    decision(x, CTX_SUB_TYPE_B + 2, type >= 7);
    int rest = type >= 7 ? type - 7 : type - 3;
    if (type >= 7)
        decision(x, CTX_SUB_TYPE_B + 3, 0);
    decision(x, CTX_SUB_TYPE_B + 3, rest >> 1);
    decision(x, CTX_SUB_TYPE_B + 3, rest & 1);
}

/* Prediction syntax */

static void code_ref_idx(coder *x, int list, int block, int value)
{
    int raster = raster_of(block);
    int bx = raster & 3, by = raster >> 2;
    int nx, ny, inc = 0;
    const akb_cabac_mb *a = neighbor(x, bx, by, -1, 0, 4, 4, &nx, &ny);
    if (a && a->ref_idx[list][4 * ny + nx] > 0)
        inc++;
    const akb_cabac_mb *bm = neighbor(x, bx, by, 0, -1, 4, 4, &nx, &ny);
    if (bm && bm->ref_idx[list][4 * ny + nx] > 0)
        inc += 2;

    for (int i = 0; i <= value; i++) {
        int ctx_inc = i == 0 ? inc : i == 1 ? 4 : 5;
        decision(x, CTX_REF_IDX + ctx_inc, i < value);
    }
}

static void code_mvd_component(coder *x, int list, int block, int component, int value)
{
    int raster = raster_of(block);
    int bx = raster & 3, by = raster >> 2;
    int nx, ny, sum = 0;
    int offset = component ? CTX_MVD_Y : CTX_MVD_X;
    const akb_cabac_mb *a = neighbor(x, bx, by, -1, 0, 4, 4, &nx, &ny);
    if (a)
        sum += abs(a->mvd[list][4 * ny + nx][component]);
    const akb_cabac_mb *bm = neighbor(x, bx, by, 0, -1, 4, 4, &nx, &ny);
    if (bm)
        sum += abs(bm->mvd[list][4 * ny + nx][component]);
    int inc = sum < 3 ? 0 : sum > 32 ? 2 : 1;

    /* UEG3, signedValFlag 1, uCoff 9 */
    int magnitude = abs(value);
    int prefix = magnitude < 9 ? magnitude : 9;
    for (int i = 0; i < prefix; i++)
        decision(x, offset + (i == 0 ? inc : i < 4 ? 2 + i : 6), 1);
    if (prefix < 9)
        decision(x, offset + (prefix == 0 ? inc : prefix < 4 ? 2 + prefix : 6), 0);
    if (magnitude >= 9) {
        int suffix = magnitude - 9;
        int k = 3;
        while (suffix >= (1 << k)) {
            bypass(x, 1);
            suffix -= 1 << k;
            k++;
        }
        bypass(x, 0);
        while (k--)
            bypass(x, (suffix >> k) & 1);
    }
    if (magnitude)
        bypass(x, value < 0);
}

static void code_mvd(coder *x, int list, int block, uint32_t entry)
{
    code_mvd_component(x, list, block, 0, (int16_t)(entry & 0xffff));
    code_mvd_component(x, list, block, 1, (int16_t)(entry >> 16));
}

static int first_block_of(int shape, int part)
{
    switch (shape) {
    case SHAPE_16X8:
        return 8 * part;
    case SHAPE_8X16:
        return 4 * part;
    case SHAPE_8X4:
        return 2 * part;
    case SHAPE_4X8:
    case SHAPE_4X4:
        return part;
    default:
        return 0;
    }
}

/* 4x4 blocks (luma4x4BlkIdx) covered by a partition, relative to its first */
static int blocks_of(int shape, int blocks[16])
{
    static const uint8_t all[16] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    static const uint8_t half_wide[8] = {0, 1, 2, 3, 4, 5, 6, 7};
    static const uint8_t half_tall[8] = {0, 1, 2, 3, 8, 9, 10, 11};
    static const uint8_t wide[2] = {0, 1};
    static const uint8_t tall[2] = {0, 2};
    const uint8_t *list = all;
    int count = 1;

    switch (shape) {
    case SHAPE_16X16:
        count = 16;
        break;
    case SHAPE_16X8:
        list = half_wide;
        count = 8;
        break;
    case SHAPE_8X16:
        list = half_tall;
        count = 8;
        break;
    case SHAPE_8X8:
        count = 4;
        break;
    case SHAPE_8X4:
        list = wide;
        count = 2;
        break;
    case SHAPE_4X8:
        list = tall;
        count = 2;
        break;
    default:
        count = 1;
        break;
    }
    for (int i = 0; i < count; i++)
        blocks[i] = list[i];
    return count;
}

/* Reference indices and motion vector differences of the whole macroblock
   are filled in before coding; every neighbor inside the macroblock is a
   partition coded earlier, so this matches the coding order. */
static void fill_motion(coder *x, const uint32_t motion[2][16])
{
    const mb_record *r = x->r;
    akb_cabac_mb *cur = x->cur;
    int blocks[16];

    memset(cur->ref_idx, -1, sizeof(cur->ref_idx));
    memset(cur->mvd, 0, sizeof(cur->mvd));
    if (r->intra || r->direct_16x16)
        return;
    for (int list = 0; list < 2; list++) {
        for (int i = 0; i < r->part_count; i++) {
            int reference = x->d->num_ref_minus1[list] > 0 ? r->ref_idx[list][i] : 0;
            if (r->eight_by_eight) {
                if (r->sub_direct[i] || !(r->sub_use[i] & (1 << list)))
                    continue;
                int count = blocks_of(SHAPE_8X8, blocks);
                for (int k = 0; k < count; k++)
                    cur->ref_idx[list][raster_of(4 * i + blocks[k])] = (int8_t)reference;
                for (int j = 0; j < r->sub_part_count[i]; j++) {
                    int first = 4 * i + first_block_of(r->sub_shape[i], j);
                    uint32_t entry = motion[list][first];
                    count = blocks_of(r->sub_shape[i], blocks);
                    for (int k = 0; k < count; k++) {
                        int raster = raster_of(first + blocks[k]);
                        cur->mvd[list][raster][0] = (int16_t)(entry & 0xffff);
                        cur->mvd[list][raster][1] = (int16_t)(entry >> 16);
                    }
                }
            } else {
                if (!(r->part_use[i] & (1 << list)))
                    continue;
                int first = first_block_of(r->part_shape, i);
                uint32_t entry = motion[list][first];
                int count = blocks_of(r->part_shape, blocks);
                for (int k = 0; k < count; k++) {
                    int raster = raster_of(first + blocks[k]);
                    cur->ref_idx[list][raster] = (int8_t)reference;
                    cur->mvd[list][raster][0] = (int16_t)(entry & 0xffff);
                    cur->mvd[list][raster][1] = (int16_t)(entry >> 16);
                }
            }
        }
    }
}

static void code_chroma_mode(coder *x)
{
    int inc = 0;
    if (x->left && x->left->intra && !x->left->pcm && x->left->chroma_mode != 0)
        inc++;
    if (x->top && x->top->intra && !x->top->pcm && x->top->chroma_mode != 0)
        inc++;
    int value = x->r->chroma_mode;
    for (int i = 0; i < 3; i++) {
        decision(x, CTX_CHROMA_MODE + (i == 0 ? inc : 3), i < value);
        if (i >= value)
            break;
    }
}

static void code_pred(coder *x, const uint32_t motion[2][16])
{
    const slice_desc *d = x->d;
    const mb_record *r = x->r;

    if (r->intra) {
        if (r->intra_nxn) {
            int count = r->transform_8x8 ? 4 : 16;
            for (int i = 0; i < count; i++) {
                decision(x, CTX_PREV_MODE, r->prev_mode_flag[i]);
                if (!r->prev_mode_flag[i])
                    for (int k = 0; k < 3; k++)
                        decision(x, CTX_REM_MODE, (r->rem_mode[i] >> k) & 1);
            }
        }
        if (d->chroma_format_idc == 1 || d->chroma_format_idc == 2)
            code_chroma_mode(x);
        return;
    }
    if (r->direct_16x16)
        return;

    if (r->eight_by_eight) {
        for (int i = 0; i < 4; i++)
            code_sub_type(x, r->sub_type[i]);
        for (int list = 0; list < 2; list++)
            for (int i = 0; i < 4; i++)
                if (d->num_ref_minus1[list] > 0 && !r->sub_direct[i] && (r->sub_use[i] & (1 << list)))
                    code_ref_idx(x, list, 4 * i, r->ref_idx[list][i]);
        for (int list = 0; list < 2; list++)
            for (int i = 0; i < 4; i++)
                if (!r->sub_direct[i] && (r->sub_use[i] & (1 << list)))
                    for (int j = 0; j < r->sub_part_count[i]; j++) {
                        int block = 4 * i + first_block_of(r->sub_shape[i], j);
                        code_mvd(x, list, block, motion[list][block]);
                    }
        return;
    }

    for (int list = 0; list < 2; list++)
        for (int i = 0; i < r->part_count; i++)
            if (d->num_ref_minus1[list] > 0 && (r->part_use[i] & (1 << list)))
                code_ref_idx(x, list, first_block_of(r->part_shape, i), r->ref_idx[list][i]);
    for (int list = 0; list < 2; list++)
        for (int i = 0; i < r->part_count; i++)
            if (r->part_use[i] & (1 << list)) {
                int block = first_block_of(r->part_shape, i);
                code_mvd(x, list, block, motion[list][block]);
            }
}

/* coded_block_pattern, clause 9.3.3.1.1.4 */

static int luma_cbp_of(const akb_cabac_mb *n)
{
    return n->pcm ? 15 : n->cbp_luma;
}

static void code_cbp(coder *x)
{
    const mb_record *r = x->r;
    int luma = r->cbp_luma;

    for (int b8 = 0; b8 < 4; b8++) {
        int bx = b8 & 1, by = b8 >> 1;
        int inc = 0;
        /* A */
        if (bx > 0) {
            if (!((luma >> (b8 - 1)) & 1))
                inc++;
        } else if (x->left && !x->left->pcm) {
            if (!((luma_cbp_of(x->left) >> (b8 + 1)) & 1))
                inc++;
        }
        /* B */
        if (by > 0) {
            if (!((luma >> (b8 - 2)) & 1))
                inc += 2;
        } else if (x->top && !x->top->pcm) {
            if (!((luma_cbp_of(x->top) >> (b8 + 2)) & 1))
                inc += 2;
        }
        decision(x, CTX_CBP_LUMA + inc, (luma >> b8) & 1);
    }

    if (x->d->chroma_format_idc != 1 && x->d->chroma_format_idc != 2)
        return;
    int chroma_a = x->left ? (x->left->pcm ? 2 : x->left->cbp_chroma) : 0;
    int chroma_b = x->top ? (x->top->pcm ? 2 : x->top->cbp_chroma) : 0;
    int chroma = r->cbp_chroma;
    decision(x, CTX_CBP_CHROMA + (chroma_a != 0) + 2 * (chroma_b != 0), chroma != 0);
    if (chroma)
        decision(x, CTX_CBP_CHROMA + 4 + (chroma_a == 2) + 2 * (chroma_b == 2), chroma == 2);
}

static void code_transform_flag(coder *x)
{
    int inc = 0;
    if (x->left && x->left->transform_8x8)
        inc++;
    if (x->top && x->top->transform_8x8)
        inc++;
    decision(x, CTX_TRANSFORM_8X8 + inc, x->r->transform_8x8);
}

static void code_qp_delta(coder *x)
{
    int value = x->r->qp_delta;
    int mapped = value > 0 ? 2 * value - 1 : -2 * value;

    for (int i = 0; i <= mapped; i++) {
        int ctx_inc = i == 0 ? (x->c->prev_qp_delta_nonzero ? 1 : 0) : i == 1 ? 2 : 3;
        decision(x, CTX_QP_DELTA + ctx_inc, i < mapped);
    }
    x->c->prev_qp_delta_nonzero = value != 0;
}

/* Residual blocks, clause 7.3.5.3.3 */

/* condTermFlagN of coded_block_flag for a neighbor macroblock, or -1 when
   the flag of the block itself decides */
static int cbf_neighbor_term(const coder *x, const akb_cabac_mb *n)
{
    if (!n)
        return x->r->intra ? 1 : 0;
    if (n->skip)
        return 0;
    if (n->pcm)
        return 1;
    return -1;
}

static void code_cbf(coder *x, int cat, int term_a, int term_b, int coded)
{
    decision(x, CTX_CODED_BLOCK + cbf_cat_offset[cat] + term_a + 2 * term_b, coded);
}

static void code_levels(coder *x, int cat, const int *coeff, int count)
{
    int last = -1;
    for (int i = 0; i < count; i++)
        if (coeff[i])
            last = i;

    /* significance map */
    int chroma_groups = x->d->chroma_format_idc == 2 ? 2 : 1;
    for (int i = 0; i < count - 1 && i <= last; i++) {
        int sig_inc, last_inc;
        if (cat == CAT_LUMA_8X8) {
            sig_inc = CTX_SIG_8X8 + sig_8x8_frame[i];
            last_inc = CTX_LAST_8X8 + last_8x8_frame[i];
        } else if (cat == CAT_CHROMA_DC) {
            int inc = i / chroma_groups;
            inc = inc > 2 ? 2 : inc;
            sig_inc = CTX_SIG + sig_cat_offset[cat] + inc;
            last_inc = CTX_LAST + sig_cat_offset[cat] + inc;
        } else {
            sig_inc = CTX_SIG + sig_cat_offset[cat] + i;
            last_inc = CTX_LAST + sig_cat_offset[cat] + i;
        }
        decision(x, sig_inc, coeff[i] != 0);
        if (coeff[i])
            decision(x, last_inc, i == last);
    }

    /* levels in reverse order */
    int base = cat == CAT_LUMA_8X8 ? CTX_ABS_8X8 : CTX_ABS + abs_cat_offset[cat];
    int greater = 0, equal = 0;
    for (int i = last; i >= 0; i--) {
        if (!coeff[i])
            continue;
        int value = abs(coeff[i]) - 1;
        int first_inc = greater ? 0 : (1 + equal > 4 ? 4 : 1 + equal);
        int cap = cat == CAT_CHROMA_DC ? 3 : 4;
        int rest_inc = 5 + (greater > cap ? cap : greater);
        int prefix = value < 14 ? value : 14;
        for (int k = 0; k < prefix; k++)
            decision(x, base + (k == 0 ? first_inc : rest_inc), 1);
        if (prefix < 14)
            decision(x, base + (prefix == 0 ? first_inc : rest_inc), 0);
        if (value >= 14) {
            int suffix = value - 14;
            int k = 0;
            while (suffix >= (1 << k)) {
                bypass(x, 1);
                suffix -= 1 << k;
                k++;
            }
            bypass(x, 0);
            while (k--)
                bypass(x, (suffix >> k) & 1);
        }
        bypass(x, coeff[i] < 0);
        if (value == 0)
            equal++;
        else
            greater++;
    }
}

static int any_nonzero(const int *coeff, int count)
{
    for (int i = 0; i < count; i++)
        if (coeff[i])
            return 1;
    return 0;
}

static int level_of(const uint32_t beat[8], int n)
{
    return (int16_t)((beat[n >> 1] >> (16 * (n & 1))) & 0xffff);
}

static int luma_block_term(const coder *x, int raster, int dx, int dy)
{
    int nx, ny;
    const akb_cabac_mb *n = neighbor(x, raster & 3, raster >> 2, dx, dy, 4, 4, &nx, &ny);
    int term = n == x->cur ? -1 : cbf_neighbor_term(x, n);
    return term >= 0 ? term : n->luma_coded[4 * ny + nx];
}

static int chroma_block_term(const coder *x, int component, int block, int dx, int dy)
{
    int rows = x->d->chroma_format_idc == 2 ? 4 : 2;
    int nx, ny;
    const akb_cabac_mb *n = neighbor(x, block & 1, block >> 1, dx, dy, 2, rows, &nx, &ny);
    int term = n == x->cur ? -1 : cbf_neighbor_term(x, n);
    return term >= 0 ? term : n->chroma_ac_coded[component][2 * ny + nx];
}

static void code_residual(coder *x, const uint32_t beats[][8], int beat)
{
    const slice_desc *d = x->d;
    const mb_record *r = x->r;
    akb_cabac_mb *cur = x->cur;
    int coeff[64];

    if (r->intra_16x16) {
        for (int n = 0; n < 16; n++)
            coeff[n] = level_of(beats[beat], n);
        beat++;
        int term_a = cbf_neighbor_term(x, x->left);
        int term_b = cbf_neighbor_term(x, x->top);
        if (term_a < 0)
            term_a = x->left->dc_coded;
        if (term_b < 0)
            term_b = x->top->dc_coded;
        cur->dc_coded = (uint8_t)any_nonzero(coeff, 16);
        code_cbf(x, CAT_LUMA_DC, term_a, term_b, cur->dc_coded);
        if (cur->dc_coded)
            code_levels(x, CAT_LUMA_DC, coeff, 16);
    }

    for (int q = 0; q < 4; q++) {
        if (!(r->cbp_luma & (1 << q)))
            continue;
        if (r->transform_8x8) {
            for (int k = 0; k < 4; k++)
                for (int n = 0; n < 16; n++)
                    coeff[16 * k + n] = level_of(beats[beat + k], n);
            beat += 4;
            for (int part = 0; part < 4; part++)
                cur->luma_coded[raster_of(4 * q + part)] = 1;
            code_levels(x, CAT_LUMA_8X8, coeff, 64);
            continue;
        }
        for (int part = 0; part < 4; part++) {
            int raster = raster_of(4 * q + part);
            int cat = r->intra_16x16 ? CAT_LUMA_AC : CAT_LUMA_4X4;
            int count = r->intra_16x16 ? 15 : 16;
            for (int n = 0; n < count; n++)
                coeff[n] = level_of(beats[beat], n + (r->intra_16x16 ? 1 : 0));
            beat++;
            int term_a = luma_block_term(x, raster, -1, 0);
            int term_b = luma_block_term(x, raster, 0, -1);
            cur->luma_coded[raster] = (uint8_t)any_nonzero(coeff, count);
            code_cbf(x, cat, term_a, term_b, cur->luma_coded[raster]);
            if (cur->luma_coded[raster])
                code_levels(x, cat, coeff, count);
        }
    }

    if (d->chroma_format_idc != 1 && d->chroma_format_idc != 2)
        return;
    int blocks = d->chroma_format_idc == 2 ? 8 : 4;
    if (r->cbp_chroma) {
        for (int component = 0; component < 2; component++) {
            for (int n = 0; n < blocks; n++)
                coeff[n] = level_of(beats[beat], n);
            beat++;
            int term_a = cbf_neighbor_term(x, x->left);
            int term_b = cbf_neighbor_term(x, x->top);
            if (term_a < 0)
                term_a = x->left->chroma_dc_coded[component];
            if (term_b < 0)
                term_b = x->top->chroma_dc_coded[component];
            cur->chroma_dc_coded[component] = (uint8_t)any_nonzero(coeff, blocks);
            code_cbf(x, CAT_CHROMA_DC, term_a, term_b, cur->chroma_dc_coded[component]);
            if (cur->chroma_dc_coded[component])
                code_levels(x, CAT_CHROMA_DC, coeff, blocks);
        }
    }
    if (r->cbp_chroma == 2) {
        for (int component = 0; component < 2; component++) {
            for (int block = 0; block < blocks; block++) {
                for (int n = 0; n < 15; n++)
                    coeff[n] = level_of(beats[beat], n + 1);
                beat++;
                int term_a = chroma_block_term(x, component, block, -1, 0);
                int term_b = chroma_block_term(x, component, block, 0, -1);
                cur->chroma_ac_coded[component][block] = (uint8_t)any_nonzero(coeff, 15);
                code_cbf(x, CAT_CHROMA_AC, term_a, term_b, cur->chroma_ac_coded[component][block]);
                if (cur->chroma_ac_coded[component][block])
                    code_levels(x, CAT_CHROMA_AC, coeff, 15);
            }
        }
    }
}

/* One macroblock: mb_skip_flag, the macroblock layer and end_of_slice_flag */

void akb_cabac_mb_code(akb_cabac *c, akb_bits *b, const slice_desc *d, const mb_record *r,
                       const uint32_t beats[][8], int addr, int last)
{
    coder x;
    x.c = c;
    x.b = b;
    x.d = d;
    x.r = r;
    /* the current address is the highest, so later look-ups do not move the store */
    x.cur = stored_mb(c, d, addr);
    x.left = addr % d->width != 0 && addr - 1 >= d->first_mb ? stored_mb(c, d, addr - 1) : NULL;
    x.top = addr - d->width >= d->first_mb ? stored_mb(c, d, addr - d->width) : NULL;

    akb_cabac_mb *cur = x.cur;
    memset(cur, 0, sizeof(*cur));
    memset(cur->ref_idx, -1, sizeof(cur->ref_idx));

    if (d->kind != SLICE_I) {
        int inc = (x.left && !x.left->skip) + (x.top && !x.top->skip);
        decision(&x, (d->kind == SLICE_P ? CTX_SKIP_P : CTX_SKIP_B) + inc, r->skip);
    }
    if (r->skip) {
        cur->skip = 1;
        c->prev_qp_delta_nonzero = 0;
        encode_terminate(c, b, last);
        return;
    }

    cur->intra = (uint8_t)r->intra;
    cur->pcm = (uint8_t)r->pcm;
    cur->intra_nxn = (uint8_t)r->intra_nxn;
    cur->direct_16x16 = (uint8_t)r->direct_16x16;
    code_mb_type(&x);

    if (r->pcm) {
        int depth;
        while (b->bits & 7)
            akb_bits_put(b, 0, 1);
        for (int i = 1; i < r->beat_total; i++) {
            depth = r->role[i] == BEAT_PCM_LUMA ? d->bit_depth_luma : d->bit_depth_chroma;
            for (int n = 0; n < 16; n++)
                akb_bits_put(b, (beats[i][n >> 1] >> (16 * (n & 1))) & 0xffff, depth);
        }
        engine_start(c);
        cur->cbp_luma = 15;
        cur->cbp_chroma = 2;
        cur->dc_coded = 1;
        memset(cur->luma_coded, 1, sizeof(cur->luma_coded));
        memset(cur->chroma_dc_coded, 1, sizeof(cur->chroma_dc_coded));
        memset(cur->chroma_ac_coded, 1, sizeof(cur->chroma_ac_coded));
        c->prev_qp_delta_nonzero = 0;
        encode_terminate(c, b, last);
        return;
    }

    uint32_t motion[2][16];
    int beat = 1;
    memset(motion, 0, sizeof(motion));
    if (!r->intra && !r->direct_16x16)
        for (int list = 0; list < 2; list++)
            if (r->uses_list[list]) {
                memcpy(motion[list], beats[beat], 32);
                memcpy(motion[list] + 8, beats[beat + 1], 32);
                beat += 2;
            }
    fill_motion(&x, motion);

    cur->chroma_mode = (uint8_t)(r->intra ? r->chroma_mode : 0);
    cur->cbp_luma = (uint8_t)r->cbp_luma;
    cur->cbp_chroma = (uint8_t)r->cbp_chroma;
    cur->transform_8x8 = (uint8_t)r->transform_8x8;

    if (r->intra_nxn && d->transform_8x8_mode)
        code_transform_flag(&x);
    code_pred(&x, motion);
    if (!r->intra_16x16) {
        code_cbp(&x);
        if (!r->intra && r->cbp_luma > 0 && d->transform_8x8_mode && r->no_sub_below_8x8 &&
            (!r->direct_16x16 || d->direct_8x8_inference))
            code_transform_flag(&x);
    }
    if (r->qp_delta_coded) {
        code_qp_delta(&x);
        code_residual(&x, beats, beat);
    } else {
        c->prev_qp_delta_nonzero = 0;
    }
    encode_terminate(c, b, last);
}
