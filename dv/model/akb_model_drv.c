/* Standalone driver: hand-made record streams through the reference model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_model.h"

typedef struct {
    uint32_t w[8];
} beat_t;

static akb_model *model;
static FILE *stream_file;
static int failures;
static int cabac;
static uint32_t random_state = 12345;

static uint32_t next_random(void)
{
    random_state = random_state * 1103515245u + 12345u;
    return (random_state >> 8) & 0xffffff;
}

static void set_bits(beat_t *b, int low, int width, uint64_t value)
{
    for (int i = 0; i < width; i++) {
        int bit = low + i;
        if ((value >> i) & 1)
            b->w[bit >> 5] |= 1u << (bit & 31);
        else
            b->w[bit >> 5] &= ~(1u << (bit & 31));
    }
}

static void push(const beat_t *b, int tlast)
{
    akb_model_push_beat(model, b->w, tlast);
}

/* Packets leave the model into the stream file, or are dropped */
static void drain(int keep)
{
    while (akb_model_nal_ready(model)) {
        if (keep && stream_file)
            fwrite(akb_model_nal_data(model), 1, (size_t)akb_model_nal_len(model), stream_file);
        akb_model_nal_pop(model);
    }
    while (akb_model_stat_ready(model))
        akb_model_stat_pop(model);
}

static void check(int condition, const char *what)
{
    if (!condition) {
        printf("FAIL: %s\n", what);
        failures++;
    }
}

/* The oldest statistics record, taken off the queue, or 0 when there is none */
static uint64_t next_stat(void)
{
    if (!akb_model_stat_ready(model))
        return 0;
    uint64_t record = akb_model_stat_peek(model);
    akb_model_stat_pop(model);
    return record;
}

static uint64_t rejected_record(int tag)
{
    return 2 | (uint64_t)(tag & 0xff) << 2 | (uint64_t)1 << 11;
}

/* Field lists */

typedef struct {
    uint64_t entry[256];
    int count;
} field_list;

static void u(field_list *l, int width, uint32_t value)
{
    l->entry[l->count++] = value | ((uint64_t)width << 32);
}

static void ue(field_list *l, uint32_t value)
{
    l->entry[l->count++] = value | ((uint64_t)1 << 40);
}

static void se(field_list *l, int32_t value)
{
    l->entry[l->count++] = (uint32_t)value | ((uint64_t)2 << 40);
}

static void push_entries(const field_list *l, int last_is_tlast)
{
    int beats = (l->count + 3) / 4;
    for (int i = 0; i < beats; i++) {
        beat_t b;
        memset(&b, 0, sizeof(b));
        for (int e = 0; e < 4 && 4 * i + e < l->count; e++)
            set_bits(&b, 64 * e, 64, l->entry[4 * i + e]);
        push(&b, last_is_tlast && i == beats - 1);
    }
}

static void parameter_set(int tag, int type, const field_list *l)
{
    beat_t b;
    memset(&b, 0, sizeof(b));
    set_bits(&b, 0, 4, 1);
    set_bits(&b, 4, 8, (uint64_t)tag);
    set_bits(&b, 12, 5, (uint64_t)type);
    set_bits(&b, 17, 2, 3);
    set_bits(&b, 32, 10, (uint64_t)l->count);
    push(&b, 0);
    push_entries(l, 1);
}

/* Stream setups */

typedef struct {
    int profile;
    int chroma_format;
    int bit_depth;
    int width;
    int height;
    int poc_type;
    int transform_8x8;
    int num_ref_frames;
} sequence;

static void write_sps_pps(const sequence *s, int tag)
{
    field_list sps = {.count = 0};
    u(&sps, 8, (uint32_t)s->profile);
    u(&sps, 8, 0);
    u(&sps, 8, 40);
    ue(&sps, 0);
    if (s->profile >= 100) {
        ue(&sps, (uint32_t)s->chroma_format);
        ue(&sps, (uint32_t)s->bit_depth - 8);
        ue(&sps, (uint32_t)s->bit_depth - 8);
        u(&sps, 1, 0);
        u(&sps, 1, 0);
    }
    ue(&sps, 0);
    ue(&sps, (uint32_t)s->poc_type);
    if (s->poc_type == 0)
        ue(&sps, 0);
    ue(&sps, (uint32_t)s->num_ref_frames);
    u(&sps, 1, 0);
    ue(&sps, (uint32_t)s->width - 1);
    ue(&sps, (uint32_t)s->height - 1);
    u(&sps, 1, 1);
    u(&sps, 1, 1);
    u(&sps, 1, 0);
    u(&sps, 1, 0);
    parameter_set(tag, 7, &sps);

    field_list pps = {.count = 0};
    ue(&pps, 0);
    ue(&pps, 0);
    u(&pps, 1, (uint32_t)cabac);
    u(&pps, 1, 0);
    ue(&pps, 0);
    ue(&pps, 0);
    ue(&pps, 0);
    u(&pps, 1, 0);
    u(&pps, 2, 0);
    se(&pps, 0);
    se(&pps, 0);
    se(&pps, 0);
    u(&pps, 1, 1);
    u(&pps, 1, 0);
    u(&pps, 1, 0);
    if (s->profile >= 100) {
        u(&pps, 1, (uint32_t)s->transform_8x8);
        u(&pps, 1, 0);
        se(&pps, 0);
    }
    parameter_set(tag, 8, &pps);
}

typedef struct {
    int nal_unit_type;
    int nal_ref_idc;
    int first_mb;
    int slice_type;
    int frame_num;
    int poc_lsb;
    int override;
    int num_ref_minus1[2];
    int slice_qp_delta;
    int disable_deblocking;
    int cabac_init_idc;
    field_list tail;
} slice_setup;

/* Slice of one kind, with a tail of one-bit flags that are all zero */
static slice_setup new_slice(int nal_unit_type, int nal_ref_idc, int slice_type, int frame_num, int tail_flags)
{
    slice_setup c;
    memset(&c, 0, sizeof(c));
    c.nal_unit_type = nal_unit_type;
    c.nal_ref_idc = nal_ref_idc;
    c.slice_type = slice_type;
    c.frame_num = frame_num;
    for (int i = 0; i < tail_flags; i++)
        u(&c.tail, 1, 0);
    return c;
}

static void slice_descriptor(const sequence *s, const slice_setup *c, int tag)
{
    beat_t b;
    memset(&b, 0, sizeof(b));
    set_bits(&b, 0, 4, 2);
    set_bits(&b, 4, 8, (uint64_t)tag);
    set_bits(&b, 12, 5, (uint64_t)c->nal_unit_type);
    set_bits(&b, 17, 2, (uint64_t)c->nal_ref_idc);
    set_bits(&b, 19, 8, (uint64_t)s->profile);
    set_bits(&b, 27, 2, (uint64_t)s->chroma_format);
    set_bits(&b, 29, 3, (uint64_t)s->bit_depth - 8);
    set_bits(&b, 32, 3, (uint64_t)s->bit_depth - 8);
    set_bits(&b, 35, 10, (uint64_t)s->width - 1);
    set_bits(&b, 45, 10, (uint64_t)s->height - 1);
    set_bits(&b, 55, 18, (uint64_t)c->first_mb);
    set_bits(&b, 73, 4, (uint64_t)c->slice_type);
    set_bits(&b, 77, 8, 0);
    set_bits(&b, 85, 16, (uint64_t)c->frame_num);
    set_bits(&b, 101, 4, 0);
    set_bits(&b, 105, 16, 0);
    set_bits(&b, 121, 2, (uint64_t)s->poc_type);
    set_bits(&b, 123, 16, (uint64_t)c->poc_lsb);
    set_bits(&b, 139, 4, 0);
    set_bits(&b, 147, 1, 1);
    set_bits(&b, 148, 1, (uint64_t)c->override);
    set_bits(&b, 149, 5, (uint64_t)c->num_ref_minus1[0]);
    set_bits(&b, 154, 5, (uint64_t)c->num_ref_minus1[1]);
    set_bits(&b, 162, 7, 0);
    set_bits(&b, 169, 7, (uint64_t)c->slice_qp_delta);
    set_bits(&b, 176, 1, 1);
    set_bits(&b, 177, 2, (uint64_t)c->disable_deblocking);
    set_bits(&b, 179, 4, (uint64_t)-2);
    set_bits(&b, 183, 4, 3);
    set_bits(&b, 187, 1, (uint64_t)s->transform_8x8);
    set_bits(&b, 188, 1, 1);
    set_bits(&b, 159, 1, (uint64_t)cabac);
    set_bits(&b, 160, 2, (uint64_t)c->cabac_init_idc);
    set_bits(&b, 189, 10, (uint64_t)c->tail.count);
    push(&b, 0);

    memset(&b, 0, sizeof(b));
    push(&b, 0);
    push_entries(&c->tail, 0);
}

/* Macroblocks */

typedef struct {
    int skip;
    int mb_type;
    int transform_8x8;
    int cbp_luma;
    int cbp_chroma;
    int qp_delta;
    int sub_type[4];
    int prev_flag[16];
    int rem_mode[16];
    int chroma_mode;
    int ref_idx[2][4];
    int lists;
    int dc_beat;
    int ac_first_zero;
    int pcm_beats;
    int level_scale;
} mb_desc;

static void mb_header_beat(beat_t *b, const mb_desc *d)
{
    memset(b, 0, sizeof(*b));
    set_bits(b, 0, 4, 3);
    set_bits(b, 4, 1, (uint64_t)d->skip);
    set_bits(b, 5, 6, (uint64_t)d->mb_type);
    set_bits(b, 11, 1, (uint64_t)d->transform_8x8);
    set_bits(b, 12, 4, (uint64_t)d->cbp_luma);
    set_bits(b, 16, 2, (uint64_t)d->cbp_chroma);
    set_bits(b, 18, 7, (uint64_t)d->qp_delta);
    for (int i = 0; i < 4; i++)
        set_bits(b, 25 + 4 * i, 4, (uint64_t)d->sub_type[i]);
    for (int i = 0; i < 16; i++) {
        set_bits(b, 41 + i, 1, (uint64_t)d->prev_flag[i]);
        set_bits(b, 57 + 3 * i, 3, (uint64_t)d->rem_mode[i]);
    }
    set_bits(b, 105, 2, (uint64_t)d->chroma_mode);
    for (int i = 0; i < 4; i++) {
        set_bits(b, 107 + 5 * i, 5, (uint64_t)d->ref_idx[0][i]);
        set_bits(b, 127 + 5 * i, 5, (uint64_t)d->ref_idx[1][i]);
    }
}

/* Sparse random levels with occasional escapes */
static int level_density = -1;

static int random_level(int scale)
{
    uint32_t r = next_random();
    if ((int)(r % 100) >= level_density)
        return 0;
    int magnitude = 1 + (int)(next_random() % 3);
    if (r % 100 >= 97)
        magnitude = 1 + (int)(next_random() % (uint32_t)scale);
    return (next_random() & 1) ? -magnitude : magnitude;
}

static void level_beat(beat_t *b, int first, int count, int scale)
{
    static const int mixed[8] = {0, 3, 8, 15, 30, 50, 80, 100};
    int saved = level_density;
    if (level_density < 0)
        level_density = mixed[next_random() % 8];
    memset(b, 0, sizeof(*b));
    for (int n = first; n < first + count; n++)
        set_bits(b, 16 * n, 16, (uint64_t)(uint16_t)random_level(scale));
    level_density = saved;
}

/* Header, motion, block or sample beats in record order */
static void push_mb(const sequence *s, const mb_desc *d, int tlast)
{
    beat_t beats[48];
    int n = 0;
    int chroma_blocks = s->chroma_format == 2 ? 8 : s->chroma_format == 1 ? 4 : 0;

    mb_header_beat(&beats[n++], d);
    if (d->pcm_beats) {
        for (int i = 0; i < d->pcm_beats; i++) {
            memset(&beats[n], 0, sizeof(beat_t));
            for (int k = 0; k < 16; k++)
                set_bits(&beats[n], 16 * k, 16, next_random() % (1u << s->bit_depth));
            n++;
        }
    } else if (!d->skip) {
        for (int list = 0; list < 2; list++) {
            if (!(d->lists & (1 << list)))
                continue;
            for (int k = 0; k < 2; k++) {
                memset(&beats[n], 0, sizeof(beat_t));
                for (int e = 0; e < 8; e++) {
                    int x = (int)(next_random() % 17) - 8;
                    int y = (int)(next_random() % 17) - 8;
                    set_bits(&beats[n], 32 * e, 16, (uint64_t)(uint16_t)x);
                    set_bits(&beats[n], 32 * e + 16, 16, (uint64_t)(uint16_t)y);
                }
                n++;
            }
        }
        if (d->dc_beat) {
            level_beat(&beats[n++], 0, 16, d->level_scale);
        }
        for (int q = 0; q < 4; q++) {
            if (!(d->cbp_luma & (1 << q)))
                continue;
            int first = n;
            for (int k = 0; k < 4; k++) {
                if (d->ac_first_zero)
                    level_beat(&beats[n++], 1, 15, d->level_scale);
                else
                    level_beat(&beats[n++], 0, 16, d->level_scale);
            }
            /* CABAC cannot code an empty 8x8 quadrant */
            int empty = 1;
            for (int k = first; k < n; k++)
                for (int w = 0; w < 8; w++)
                    if (beats[k].w[w])
                        empty = 0;
            if (cabac && d->transform_8x8 && empty)
                set_bits(&beats[first + (int)(next_random() % 4)], 16 * (int)(next_random() % 16), 16, 1);
        }
        if (s->chroma_format && d->cbp_chroma) {
            level_beat(&beats[n++], 0, chroma_blocks, d->level_scale);
            level_beat(&beats[n++], 0, chroma_blocks, d->level_scale);
        }
        if (s->chroma_format && d->cbp_chroma == 2)
            for (int i = 0; i < 2 * chroma_blocks; i++)
                level_beat(&beats[n++], 1, 15, d->level_scale);
    }
    for (int i = 0; i < n; i++)
        push(&beats[i], tlast && i == n - 1);
}

/* Macroblock makers */

static mb_desc mb_skip(void)
{
    mb_desc d;
    memset(&d, 0, sizeof(d));
    d.skip = 1;
    return d;
}

/* Coded macroblock with a random mb_qp_delta in -span..span */
static mb_desc mb_coded(int type, int cbp, int eight, int span, int scale)
{
    mb_desc d;
    memset(&d, 0, sizeof(d));
    d.mb_type = type;
    d.transform_8x8 = eight;
    d.cbp_luma = cbp & 15;
    d.cbp_chroma = cbp >> 4;
    d.qp_delta = (int)(next_random() % (uint32_t)(2 * span + 1)) - span;
    d.level_scale = scale;
    return d;
}

static mb_desc mb_intra_nxn(int base, int eight, int cbp, int varied, int scale)
{
    mb_desc d = mb_coded(base, cbp, eight, 3, scale);
    for (int i = 0; i < 16; i++) {
        d.prev_flag[i] = varied ? (int)(next_random() & 1) : 1;
        d.rem_mode[i] = (int)(next_random() % 8);
    }
    d.chroma_mode = varied ? (int)(next_random() % 4) : 0;
    return d;
}

static mb_desc mb_intra_16x16(int base, int pred, int chroma, int luma, int varied, int scale)
{
    mb_desc d = mb_coded(base + 1 + pred + 4 * chroma + (luma ? 12 : 0), (luma ? 15 : 0) | chroma << 4, 0, 2, scale);
    d.chroma_mode = varied ? (int)(next_random() % 4) : 0;
    d.dc_beat = 1;
    d.ac_first_zero = 1;
    return d;
}

static mb_desc mb_pcm(const sequence *s, int base)
{
    mb_desc d;
    memset(&d, 0, sizeof(d));
    d.mb_type = base + 25;
    d.pcm_beats = s->chroma_format == 2 ? 32 : s->chroma_format == 1 ? 24 : 16;
    return d;
}

static mb_desc mb_inter(int type, int lists, int cbp, int eight, int scale)
{
    mb_desc d = mb_coded(type, cbp, eight, 2, scale);
    d.lists = lists;
    return d;
}

/* Baseline 4:2:0 8-bit stream: IDR I slice, P slice with skips, I slice
   split mid-row */
static void baseline_stream(void)
{
    sequence s = {.profile = cabac ? 77 : 66, .chroma_format = 1, .bit_depth = 8, .width = 8, .height = 6,
                  .poc_type = 2, .transform_8x8 = 0, .num_ref_frames = 1};
    int size = s.width * s.height;

    write_sps_pps(&s, 1);

    slice_setup idr = new_slice(5, 3, 7, 0, 2);
    slice_descriptor(&s, &idr, 1);
    for (int a = 0; a < size; a++) {
        int interior = a % s.width != 0 && a >= s.width;
        mb_desc d;
        switch (a % 5) {
        case 0:
            d = mb_intra_16x16(0, 2, (a / 5) % 3, a & 1, interior, 40);
            break;
        case 3:
            d = mb_pcm(&s, 0);
            break;
        default:
            d = mb_intra_nxn(0, 0, (int)(next_random() % 48), interior, 2000);
            if ((d.cbp_chroma) == 3)
                d.cbp_chroma = 2;
            break;
        }
        push_mb(&s, &d, a == size - 1);
    }

    slice_setup p = new_slice(1, 2, 5, 1, 2);
    p.slice_qp_delta = -3;
    p.cabac_init_idc = 1;
    p.disable_deblocking = 1;
    slice_descriptor(&s, &p, 1);
    for (int a = 0; a < size; a++) {
        mb_desc d;
        int pick = a < 2 || a >= size - 3 ? -1 : (int)(next_random() % 9);
        switch (pick) {
        case -1:
        case 0:
        case 1:
            d = mb_skip();
            break;
        case 2:
            d = mb_inter(0, 1, (int)(next_random() % 48), 0, 30);
            break;
        case 3:
            d = mb_inter(1 + (int)(next_random() % 2), 1, (int)(next_random() % 48), 0, 30);
            break;
        case 4:
        case 5:
            d = mb_inter(3 + (int)(next_random() % 2), 1, (int)(next_random() % 48), 0, 30);
            if (cabac)
                d.mb_type = 3;
            for (int i = 0; i < 4; i++)
                d.sub_type[i] = (int)(next_random() % 4);
            break;
        case 6:
            d = mb_intra_nxn(5, 0, (int)(next_random() % 48), 0, 30);
            break;
        case 7:
            d = mb_intra_16x16(5, 2, 2, 1, 0, 30);
            break;
        default:
            d = mb_pcm(&s, 5);
            break;
        }
        if (d.cbp_chroma == 3)
            d.cbp_chroma = 1;
        push_mb(&s, &d, a == size - 1);
    }

    /* Two I slices, the second starting mid-row */
    int split = 21;
    for (int part = 0; part < 2; part++) {
        slice_setup c = new_slice(1, 1, 2, 2, 1);
        c.first_mb = part ? split : 0;
        slice_descriptor(&s, &c, 1);
        int end = part ? size : split;
        for (int a = c.first_mb; a < end; a++) {
            mb_desc d = (a & 1) ? mb_intra_nxn(0, 0, 0x2f, 0, 12) : mb_intra_16x16(0, 2, 2, 1, 0, 12);
            push_mb(&s, &d, a == end - 1);
        }
    }
}

/* High 4:2:2 10-bit stream with the 8x8 transform: IDR I, P with skips,
   non-reference B, P with two references */
static void high422_stream(int chroma_format, int bit_depth, int profile, int width)
{
    sequence s = {.profile = profile, .chroma_format = chroma_format, .bit_depth = bit_depth, .width = width,
                  .height = 48 / width, .poc_type = 0, .transform_8x8 = 1, .num_ref_frames = 2};
    int size = s.width * s.height;

    write_sps_pps(&s, 2);

    slice_setup idr = new_slice(5, 3, 2, 0, 2);
    slice_descriptor(&s, &idr, 2);
    for (int a = 0; a < size; a++) {
        int interior = a % s.width != 0 && a >= s.width;
        mb_desc d;
        switch (a % 4) {
        case 0:
            d = mb_intra_16x16(0, 2, (a / 4) % 3, 1, interior, 30000);
            break;
        case 1:
            d = mb_intra_nxn(0, 1, (int)(next_random() % 48), interior, 30000);
            break;
        case 2:
            d = mb_pcm(&s, 0);
            break;
        default:
            d = mb_intra_nxn(0, 0, (int)(next_random() % 48), interior, 30000);
            break;
        }
        if (d.cbp_chroma == 3)
            d.cbp_chroma = 2;
        if (!chroma_format) {
            d.cbp_chroma = 0;
            if (d.dc_beat)
                d.mb_type = 1 + 2 + (d.cbp_luma ? 12 : 0);
        }
        push_mb(&s, &d, a == size - 1);
    }

    /* P, reference, POC 4 */
    slice_setup p = new_slice(1, 2, 0, 1, 2);
    p.poc_lsb = 4;
    slice_descriptor(&s, &p, 2);
    for (int a = 0; a < size; a++) {
        mb_desc d;
        int pick = a == 0 || a >= size - 2 ? 0 : (int)(next_random() % 7);
        switch (pick) {
        case 0:
            d = mb_skip();
            break;
        case 1:
            d = mb_inter(0, 1, (int)(next_random() % 48), 1, 20000);
            if (!(d.cbp_luma))
                d.cbp_luma = 4;
            break;
        case 2:
            d = mb_inter(1 + (int)(next_random() % 2), 1, (int)(next_random() % 48), 0, 20000);
            break;
        case 3:
            d = mb_inter(3, 1, (int)(next_random() % 48), 1, 20000);
            if (!(d.cbp_luma))
                d.cbp_luma = 1;
            break;
        case 4:
            d = mb_inter(cabac ? 3 : 4, 1, (int)(next_random() % 48), 0, 20000);
            for (int i = 0; i < 4; i++)
                d.sub_type[i] = (int)(next_random() % 4);
            break;
        case 5:
            d = mb_intra_nxn(5, 1, (int)(next_random() % 48), 0, 20000);
            break;
        default:
            d = mb_pcm(&s, 5);
            break;
        }
        if (d.cbp_chroma == 3 || !chroma_format)
            d.cbp_chroma = chroma_format ? 1 : 0;
        push_mb(&s, &d, a == size - 1);
    }

    /* B, non-reference, POC 2, two references in each list */
    slice_setup bs = new_slice(1, 0, 1, 2, 2);
    bs.poc_lsb = 2;
    bs.override = 1;
    bs.cabac_init_idc = 2;
    bs.slice_qp_delta = cabac ? 20 : 0;
    bs.num_ref_minus1[0] = 1;
    bs.num_ref_minus1[1] = 1;
    slice_descriptor(&s, &bs, 2);
    for (int a = 0; a < size; a++) {
        mb_desc d;
        int pick = a == 3 || a == size - 1 ? 0 : (int)(next_random() % 6);
        int cbp = (int)(next_random() % 48);
        if (cbp >> 4 == 3 || !chroma_format)
            cbp &= chroma_format ? 0x1f : 0x0f;
        switch (pick) {
        case 0:
            d = mb_skip();
            break;
        case 1:
            d = mb_inter(0, 0, cbp, (cbp & 15) ? 1 : 0, 500);
            break;
        case 2: {
            int type = 1 + (int)(next_random() % 21);
            int lists = 0;
            static const uint8_t two[9][2] = {{1, 1}, {2, 2}, {1, 2}, {2, 1}, {1, 3}, {2, 3}, {3, 1}, {3, 2}, {3, 3}};
            if (type <= 3)
                lists = type;
            else
                lists = two[(type - 4) / 2][0] | two[(type - 4) / 2][1];
            d = mb_inter(type, lists, cbp, 0, 500);
            for (int i = 0; i < 2; i++) {
                d.ref_idx[0][i] = (int)(next_random() & 1);
                d.ref_idx[1][i] = (int)(next_random() & 1);
            }
            break;
        }
        case 3: {
            static const uint8_t sub_lists[13] = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
            d = mb_inter(22, 0, cbp, 0, 500);
            for (int i = 0; i < 4; i++) {
                d.sub_type[i] = (int)(next_random() % 13);
                d.lists |= sub_lists[d.sub_type[i]];
                d.ref_idx[0][i] = (int)(next_random() & 1);
                d.ref_idx[1][i] = (int)(next_random() & 1);
            }
            break;
        }
        case 4:
            d = mb_intra_16x16(23, 2, chroma_format ? 1 : 0, 0, 0, 500);
            break;
        default:
            d = mb_intra_nxn(23, 0, cbp, 0, 500);
            break;
        }
        push_mb(&s, &d, a == size - 1);
    }

    /* P, reference, POC 6, two references */
    slice_setup p2 = new_slice(1, 2, 0, 2, 2);
    p2.poc_lsb = 6;
    p2.override = 1;
    p2.cabac_init_idc = 1;
    p2.slice_qp_delta = cabac ? -20 : 0;
    p2.num_ref_minus1[0] = 1;
    slice_descriptor(&s, &p2, 2);
    for (int a = 0; a < size; a++) {
        mb_desc d;
        if (a % 3 == 2) {
            d = mb_skip();
        } else {
            d = mb_inter(a % 3, 1, (int)(next_random() % 48), 0, 20000);
            for (int i = 0; i < 2; i++)
                d.ref_idx[0][i] = (int)(next_random() & 1);
            if (d.cbp_chroma == 3 || !chroma_format)
                d.cbp_chroma = chroma_format ? 2 : 0;
        }
        push_mb(&s, &d, a == size - 1);
    }
}

/* Error behaviour */

/* P slice of random macroblocks; with bad >= 0 the macroblock at that
   address is replaced by an illegal mb_type and the slice ends there */
static void random_p_slice(const sequence *s, uint32_t seed, int bad)
{
    int size = s->width * s->height;
    slice_setup p;

    random_state = seed;
    p = new_slice(1, 2, 0, 1, 2);
    slice_descriptor(s, &p, 3);
    for (int a = 0; a < size; a++) {
        mb_desc d;
        if (a == bad) {
            beat_t b;
            d = mb_inter(40, 1, 0, 0, 1);
            mb_header_beat(&b, &d);
            push(&b, 0);
            memset(&b, 0, sizeof(b));
            push(&b, 1);
            return;
        }
        int pick = (int)(next_random() % 6);
        if (pick < 2)
            d = mb_skip();
        else if (pick < 4)
            d = mb_inter(0, 1, (int)(next_random() % 32), 0, 30);
        else if (pick == 4)
            d = mb_intra_nxn(5, 0, (int)(next_random() % 32), 0, 30);
        else
            d = mb_pcm(s, 5);
        push_mb(s, &d, a == size - 1);
    }
}

/* Removes emulation prevention; returns the RBSP byte count */
static int unescape(const uint8_t *in, int length, uint8_t *out)
{
    int count = 0;
    int zeros = 0;
    for (int i = 0; i < length; i++) {
        if (zeros >= 2 && in[i] == 3) {
            zeros = 0;
            continue;
        }
        out[count++] = in[i];
        zeros = in[i] == 0 ? zeros + 1 : 0;
    }
    return count;
}

/* Our own count rather than the model's, since it checks the model's packet */
static int escaped_length(const uint8_t *rbsp, int count)
{
    int length = 0;
    int zeros = 0;
    for (int i = 0; i < count; i++) {
        if (zeros >= 2 && rbsp[i] <= 3) {
            length++;
            zeros = 0;
        }
        length++;
        zeros = rbsp[i] == 0 ? zeros + 1 : 0;
    }
    return length;
}

/* The aborted packet must be the good packet cut at the end of the last
   coded macroblock before the bad one, as the statistics place it. */
static void abort_prefix_case(uint32_t seed, int bad)
{
    sequence s = {.profile = 66, .chroma_format = 1, .bit_depth = 8, .width = 8, .height = 6,
                  .poc_type = 2, .transform_8x8 = 0, .num_ref_frames = 1};
    static uint8_t good[1 << 16];
    static uint8_t rbsp[1 << 16];
    uint64_t mb_bits[48];
    uint64_t total_mb_bits = 0;

    akb_model_reset(model);
    random_p_slice(&s, seed, -1);
    int good_length = akb_model_nal_len(model);
    memcpy(good, akb_model_nal_data(model), (size_t)good_length);
    while (akb_model_stat_ready(model)) {
        uint64_t record = akb_model_stat_peek(model);
        if ((record & 3) == 1) {
            mb_bits[(record >> 10) & 0x3ffff] = (record >> 28) & 0xfffff;
            total_mb_bits += (record >> 28) & 0xfffff;
        }
        akb_model_stat_pop(model);
    }
    drain(0);

    int count = unescape(good + 5, good_length - 5, rbsp);
    uint64_t bits = 8 * (uint64_t)count;
    while (!((rbsp[(bits - 1) / 8] >> (7 - (bits - 1) % 8)) & 1))
        bits--;
    bits--;
    uint64_t cut = bits - total_mb_bits;
    for (int a = 0; a < bad; a++)
        cut += mb_bits[a];
    int expected = 5 + escaped_length(rbsp, (int)(cut / 8));

    akb_model_reset(model);
    random_p_slice(&s, seed, bad);
    int records = 0;
    uint64_t slice_record = 0;
    while (akb_model_stat_ready(model)) {
        uint64_t record = akb_model_stat_peek(model);
        if ((record & 3) == 1)
            records++;
        else
            slice_record = record;
        akb_model_stat_pop(model);
    }
    check(akb_model_nal_ready(model) == 1 && akb_model_nal_aborted(model), "prefix case aborts");
    check(akb_model_nal_len(model) == expected, "aborted packet ends after the last coded macroblock");
    check(memcmp(akb_model_nal_data(model), good, (size_t)akb_model_nal_len(model)) == 0,
          "aborted packet is a prefix of the good one");
    check(records == bad, "records for every macroblock before the bad one");
    check(((slice_record >> 12) & 0xffffffff) == (uint64_t)akb_model_nal_len(model) && ((slice_record >> 10) & 1),
          "aborted slice record");
    drain(0);
}

static void error_cases(void)
{
    sequence s = {.profile = 66, .chroma_format = 1, .bit_depth = 8, .width = 3, .height = 2,
                  .poc_type = 2, .transform_8x8 = 0, .num_ref_frames = 1};
    beat_t b;

    /* Parameter-set header with a bad NAL type: no packet */
    akb_model_reset(model);
    memset(&b, 0, sizeof(b));
    set_bits(&b, 0, 4, 1);
    set_bits(&b, 4, 8, 9);
    set_bits(&b, 12, 5, 6);
    set_bits(&b, 32, 10, 1);
    push(&b, 0);
    memset(&b, 0, sizeof(b));
    push(&b, 1);
    check(akb_model_nal_ready(model) == 0, "PS_HEADER makes no packet");
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_PS_HEADER, "PS_HEADER sticky");
    check(akb_model_err_first(model) == (0x80000000u | (9u << 8) | AKB_ERR_PS_HEADER), "PS_HEADER first");

    /* Illegal sixth entry: packet of the five before it */
    akb_model_reset(model);
    field_list l = {.count = 0};
    for (int i = 0; i < 5; i++)
        u(&l, 8, 0x11);
    l.entry[l.count++] = (uint64_t)3 << 40;
    ue(&l, 1);
    parameter_set(4, 8, &l);
    check(akb_model_nal_ready(model) == 1 && akb_model_nal_aborted(model), "ENTRY aborts the packet");
    check(akb_model_nal_len(model) == 10, "ENTRY packet holds five bytes");
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_ENTRY, "ENTRY sticky");
    drain(0);

    /* Macroblock error after skips: the run is not in the packet */
    akb_model_reset(model);
    slice_setup p = new_slice(1, 2, 0, 1, 2);
    slice_descriptor(&s, &p, 5);
    mb_desc d = mb_skip();
    push_mb(&s, &d, 0);
    push_mb(&s, &d, 0);
    d = mb_inter(40, 1, 0, 0, 1);
    push_mb(&s, &d, 0);
    d = mb_skip();
    push_mb(&s, &d, 1);
    check(akb_model_nal_ready(model) == 1 && akb_model_nal_aborted(model), "MB_TYPE aborts the slice");
    check(akb_model_err_first_mb(model) == 2, "MB_TYPE address");
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_MB_TYPE, "MB_TYPE sticky");
    int header_bytes = akb_model_nal_len(model);
    check(akb_model_stat_ready(model) == 3, "two skip records and the slice record");
    drain(0);

    /* Level needing level_prefix 16 in Baseline */
    akb_model_reset(model);
    p = new_slice(5, 3, 2, 0, 2);
    slice_descriptor(&s, &p, 6);
    d = mb_intra_nxn(0, 0, 0, 0, 1);
    push_mb(&s, &d, 0);
    d = mb_intra_nxn(0, 0, 1, 0, 1);
    beat_t beats[5];
    mb_header_beat(&beats[0], &d);
    for (int k = 1; k < 5; k++) {
        memset(&beats[k], 0, sizeof(beat_t));
        set_bits(&beats[k], 0, 16, k == 2 ? 9000 : 3);
    }
    for (int k = 0; k < 5; k++)
        push(&beats[k], 0);
    d = mb_intra_nxn(0, 0, 0, 0, 1);
    push_mb(&s, &d, 1);
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_LEVEL_PREFIX, "LEVEL_PREFIX sticky");
    check(akb_model_err_first_of(model, 1) == akb_model_err_first(model), "LEVEL_PREFIX is the coder's first");
    check(akb_model_err_first_mb_of(model, 1) == 1, "LEVEL_PREFIX coder address");
    check(akb_model_err_first_of(model, 0) == 0, "no ingress error beside LEVEL_PREFIX");
    check(akb_model_nal_ready(model) == 1 && akb_model_nal_aborted(model), "LEVEL_PREFIX aborts");
    check(akb_model_nal_min_len(model) < akb_model_nal_len(model), "LEVEL_PREFIX end range");
    printf("LEVEL_PREFIX packet %d..%d bytes, MB_TYPE packet %d bytes\n", akb_model_nal_min_len(model),
           akb_model_nal_len(model), header_bytes);
    drain(0);

    /* KIND inside a slice swallows the descriptor that follows */
    akb_model_reset(model);
    slice_descriptor(&s, &p, 7);
    memset(&b, 0, sizeof(b));
    set_bits(&b, 0, 4, 2);
    push(&b, 0);
    slice_descriptor(&s, &p, 7);
    d = mb_intra_nxn(0, 0, 0, 0, 1);
    for (int a = 0; a < 6; a++)
        push_mb(&s, &d, a == 5);
    check(akb_model_nal_ready(model) == 1 && akb_model_nal_aborted(model), "KIND aborts");
    check(akb_model_err_count(model) == 1, "one error only");
    check(akb_model_err_first_of(model, 0) == akb_model_err_first(model), "KIND is the ingress's first");
    check(akb_model_err_first_of(model, 1) == 0, "no coder error beside KIND");
    while (akb_model_stat_ready(model) > 1)
        next_stat();
    check(((next_stat() >> 10) & 3) == 1, "the descriptor discarded after KIND gets no record");
    drain(0);

    /* DESC_FIELD between two slices: the rejected record sits between theirs */
    akb_model_reset(model);
    p = new_slice(5, 3, 2, 0, 2);
    slice_descriptor(&s, &p, 9);
    d = mb_intra_nxn(0, 0, 0, 0, 1);
    for (int a = 0; a < 6; a++)
        push_mb(&s, &d, a == 5);
    slice_setup bad = p;
    bad.nal_unit_type = 2;
    slice_descriptor(&s, &bad, 10);
    memset(&b, 0, sizeof(b));
    push(&b, 1);
    slice_descriptor(&s, &p, 9);
    for (int a = 0; a < 6; a++)
        push_mb(&s, &d, a == 5);
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_DESC_FIELD, "nal_unit_type 2 rejected");
    check(akb_model_nal_ready(model) == 2, "rejected descriptor makes no packet");
    check(akb_model_stat_ready(model) == 15, "six macroblock records and a slice record each side");
    for (int i = 0; i < 6; i++)
        next_stat();
    uint64_t expected = 2 | (uint64_t)9 << 2 | (uint64_t)akb_model_nal_len(model) << 12 | (uint64_t)6 << 44;
    check(next_stat() == expected, "slice record with its packet's bytes and six macroblocks");
    check(next_stat() == rejected_record(10), "rejected record in output order");
    check(((next_stat() >> 10) & 3) == 0, "next slice's records after the rejected one");
    drain(0);

    /* Aborted packets against the good slice */
    for (uint32_t seed = 1; seed <= 40; seed++)
        abort_prefix_case(seed * 7919u, 1 + (int)(seed % 47));

    /* Unsupported 4:2:2 in a build without it */
    akb_model *small = akb_model_new(2, 0, 0, 0);
    akb_model *saved = model;
    model = small;
    sequence wide = s;
    wide.chroma_format = 2;
    slice_descriptor(&wide, &p, 8);
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_UNSUPPORTED, "4:2:2 unsupported");
    check(akb_model_err_count(model) == 1, "4:2:2 one error");
    check(akb_model_nal_ready(model) == 0, "4:2:2 no packet");
    check(akb_model_stat_ready(model) == 1 && next_stat() == rejected_record(8), "4:2:2 rejected record");
    akb_model_free(small);
    model = saved;
}

/* I_PCM first, in the middle and last in I, P and B slices of two slices
   each, the second starting mid-row */
static void pcm_stream(int chroma_format, int bit_depth, int profile)
{
    sequence s = {.profile = profile, .chroma_format = chroma_format, .bit_depth = bit_depth, .width = 5,
                  .height = 3, .poc_type = 0, .transform_8x8 = 1, .num_ref_frames = 2};
    int size = s.width * s.height;
    int split = 7;
    static const int types[3] = {7, 0, 1};
    static const int bases[3] = {0, 5, 23};

    write_sps_pps(&s, 4);
    for (int picture = 0; picture < 3; picture++) {
        for (int part = 0; part < 2; part++) {
            slice_setup c = new_slice(picture == 0 ? 5 : 1, picture == 2 ? 0 : 2, types[picture], picture, 2);
            c.poc_lsb = picture == 2 ? 2 : 4 * picture;
            c.first_mb = part ? split : 0;
            c.cabac_init_idc = (picture + part) % 3;
            c.slice_qp_delta = part ? 5 : -5;
            slice_descriptor(&s, &c, 4);
            int end = part ? size : split;
            int middle = (c.first_mb + end) / 2;
            for (int a = c.first_mb; a < end; a++) {
                mb_desc d;
                int base = bases[picture];
                if (a == c.first_mb || a == middle || a == end - 1 || a == middle + 1)
                    d = mb_pcm(&s, base);
                else if (picture > 0 && a % 3 == 0)
                    d = mb_skip();
                else if (a % 2)
                    d = mb_intra_nxn(base, a % 4 == 1, (int)(next_random() % 32), 0, 40);
                else if (picture == 0)
                    d = mb_intra_16x16(base, 2, chroma_format ? 2 : 0, 1, 0, 40);
                else
                    d = mb_inter(picture == 1 ? 0 : 1, 1, (int)(next_random() % 32), 0, 40);
                if (!chroma_format)
                    d.cbp_chroma = 0;
                push_mb(&s, &d, a == end - 1);
            }
        }
    }
}

static void cabac_error_cases(void)
{
    sequence s = {.profile = 100, .chroma_format = 1, .bit_depth = 8, .width = 3, .height = 2,
                  .poc_type = 2, .transform_8x8 = 1, .num_ref_frames = 1};
    slice_setup p;
    mb_desc d;
    beat_t beats[18];

    /* P_8x8ref0 is not in the CABAC table */
    akb_model_reset(model);
    p = new_slice(1, 2, 0, 1, 2);
    slice_descriptor(&s, &p, 9);
    d = mb_skip();
    push_mb(&s, &d, 0);
    d = mb_inter(4, 1, 0, 0, 1);
    push_mb(&s, &d, 1);
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_MB_TYPE, "P_8x8ref0 in CABAC");
    check(akb_model_err_first_mb(model) == 1, "P_8x8ref0 address");
    check(akb_model_nal_ready(model) == 1 && akb_model_nal_aborted(model), "P_8x8ref0 aborts");
    drain(0);

    /* An 8x8 quadrant with its pattern bit and no level */
    akb_model_reset(model);
    p = new_slice(5, 3, 2, 0, 2);
    slice_descriptor(&s, &p, 10);
    d = mb_intra_nxn(0, 1, 0x03, 0, 1);
    mb_header_beat(&beats[0], &d);
    for (int k = 1; k < 9; k++)
        memset(&beats[k], 0, sizeof(beat_t));
    set_bits(&beats[2], 16 * 5, 16, 7);
    for (int k = 0; k < 9; k++)
        push(&beats[k], k == 8);
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_EMPTY_8X8, "EMPTY_8X8 sticky");
    check(akb_model_err_count(model) == 1, "EMPTY_8X8 once");
    check(akb_model_nal_ready(model) == 1 && akb_model_nal_aborted(model), "EMPTY_8X8 aborts");
    drain(0);

    /* cabac_init_idc 3 */
    akb_model_reset(model);
    p = new_slice(1, 2, 0, 0, 0);
    p.cabac_init_idc = 3;
    slice_descriptor(&s, &p, 11);
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_DESC_FIELD, "cabac_init_idc 3");
    check(akb_model_stat_ready(model) == 1 && next_stat() == rejected_record(11), "cabac_init_idc 3 rejected record");
    drain(0);

    /* Full-scale levels everywhere need cabac_zero_word padding */
    akb_model_reset(model);
    p = new_slice(5, 3, 2, 0, 2);
    slice_descriptor(&s, &p, 13);
    for (int a = 0; a < 6; a++) {
        d = mb_intra_16x16(0, 2, 0, 1, 0, 1);
        mb_header_beat(&beats[0], &d);
        for (int k = 1; k < 18; k++) {
            memset(&beats[k], 0, sizeof(beat_t));
            for (int n = k == 1 ? 0 : 1; n < 16; n++)
                set_bits(&beats[k], 16 * n, 16, (uint64_t)(uint16_t)((n + a) & 1 ? 32767 : -32767));
        }
        for (int k = 0; k < 18; k++)
            push(&beats[k], a == 5 && k == 17);
    }
    check(akb_model_nal_ready(model) == 1 && !akb_model_nal_aborted(model), "padded slice");
    {
        const uint8_t *data = akb_model_nal_data(model);
        int length = akb_model_nal_len(model);
        int64_t bins = (int64_t)akb_model_count(model, "BINS");
        int64_t allowance = 3 * (int64_t)(256 * 8 + 2 * 8 * 8 * 8) * 6;
        check(length > 7 && data[length - 3] == 0 && data[length - 2] == 0 && data[length - 1] == 3,
              "slice ends in cabac_zero_word");
        check(96 * bins <= 1024 * (int64_t)(length - 4) + allowance, "bin bound met");
        check(96 * bins > 1024 * (int64_t)(length - 7) + allowance, "fewest cabac_zero_word");
        printf("padded slice: %lld bins, %d bytes\n", (long long)bins, length);
        drain(0);
    }

    /* CABAC in a build without it */
    akb_model *small = akb_model_new(8, 0, 1, 1);
    akb_model *saved = model;
    model = small;
    p = new_slice(5, 3, 2, 0, 0);
    slice_descriptor(&s, &p, 12);
    check(akb_model_err_sticky(model) == 1u << AKB_ERR_UNSUPPORTED, "CABAC unsupported");
    akb_model_free(small);
    model = saved;
    akb_model_reset(model);
}

/* Replays a beat file: one beat a line, 64 hex digits (bit 255 first),
   then the tlast flag */
static int replay_beats(const char *path)
{
    FILE *in = fopen(path, "r");
    char hex[80];
    int tlast;

    if (!in) {
        perror(path);
        return 0;
    }
    while (fscanf(in, "%79s %d", hex, &tlast) == 2) {
        beat_t b;
        if (strlen(hex) != 64) {
            fprintf(stderr, "%s: bad beat %s\n", path, hex);
            fclose(in);
            return 0;
        }
        for (int i = 0; i < 8; i++) {
            char word[9];
            memcpy(word, hex + 8 * (7 - i), 8);
            word[8] = 0;
            b.w[i] = (uint32_t)strtoul(word, NULL, 16);
        }
        push(&b, tlast);
        while (akb_model_nal_ready(model)) {
            if (akb_model_nal_aborted(model))
                printf("aborted packet, tag %d, %d..%d bytes\n", akb_model_nal_tag(model),
                       akb_model_nal_min_len(model), akb_model_nal_len(model));
            else if (stream_file)
                fwrite(akb_model_nal_data(model), 1, (size_t)akb_model_nal_len(model), stream_file);
            akb_model_nal_pop(model);
        }
    }
    fclose(in);
    printf("errors %u, sticky %08x, first %08x, first macroblock %u\n", akb_model_err_count(model),
           akb_model_err_sticky(model), akb_model_err_first(model), akb_model_err_first_mb(model));
    return 1;
}

int main(int argc, char **argv)
{
    if (argc < 2) {
        fprintf(stderr, "usage: %s [cabac_]baseline|high422|high10|gray|narrow|dense|pcm|errors [out.264] | beats FILE [out.264]\n", argv[0]);
        return 2;
    }
    model = akb_model_new(512, 1, 1, 1);
    if (!strncmp(argv[1], "cabac_", 6)) {
        cabac = 1;
        argv[1] += 6;
    }
    int out_arg = !strcmp(argv[1], "beats") ? 3 : 2;
    if (argc > out_arg) {
        stream_file = fopen(argv[out_arg], "wb");
        if (!stream_file) {
            perror(argv[out_arg]);
            return 2;
        }
    }

    if (!strcmp(argv[1], "beats")) {
        if (argc < 3 || !replay_beats(argv[2]))
            return 2;
        if (stream_file)
            fclose(stream_file);
        akb_model_free(model);
        return 0;
    }

    if (!strcmp(argv[1], "baseline"))
        baseline_stream();
    else if (!strcmp(argv[1], "high422"))
        high422_stream(2, 10, 122, 8);
    else if (!strcmp(argv[1], "high10"))
        high422_stream(1, 9, 110, 6);
    else if (!strcmp(argv[1], "gray"))
        high422_stream(0, 8, 100, 4);
    else if (!strcmp(argv[1], "narrow"))
        high422_stream(2, 8, 122, 1);
    else if (!strcmp(argv[1], "dense")) {
        level_density = 100;
        high422_stream(2, 10, 122, 3);
        high422_stream(1, 8, 100, 6);
        baseline_stream();
    }
    else if (!strcmp(argv[1], "pcm")) {
        pcm_stream(1, 8, 100);
        pcm_stream(2, 10, 122);
        pcm_stream(0, 9, 110);
    }
    else if (!strcmp(argv[1], "errors"))
        cabac ? cabac_error_cases() : error_cases();
    else {
        fprintf(stderr, "unknown stream %s\n", argv[1]);
        return 2;
    }

    if (strcmp(argv[1], "errors")) {
        int packets = akb_model_nal_ready(model);
        check(akb_model_err_sticky(model) == 0, "stream without errors");
        if (akb_model_err_sticky(model))
            printf("sticky %08x first %08x mb %u\n", akb_model_err_sticky(model), akb_model_err_first(model),
                   akb_model_err_first_mb(model));
        printf("%d packets, %llu macroblocks, %d statistics records\n", packets,
               (unsigned long long)akb_model_count(model, "MBS"), akb_model_stat_ready(model));
        drain(1);
    }
    if (stream_file)
        fclose(stream_file);
    akb_model_free(model);
    printf("%s\n", failures ? "FAILED" : "passed");
    return failures ? 1 : 0;
}
