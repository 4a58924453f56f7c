/* Akebia-EC reference model: record parsing, checks, syntax and packets */
#include <stdlib.h>
#include <string.h>

#include "akb_model.h"
#include "akb_model_priv.h"

enum {
    KIND_PARAMETER_SET = 1,
    KIND_SLICE = 2,
    KIND_MACROBLOCK = 3
};

enum {
    STATE_IDLE,
    STATE_DISCARD,
    STATE_PS_ENTRIES,
    STATE_DESC1,
    STATE_TAIL,
    STATE_MB_HEAD,
    STATE_MB_BODY
};

typedef struct {
    uint8_t *data;
    int length;
    int min_length;
    int tag;
    int aborted;
} packet;

typedef struct {
    uint64_t record;
    uint32_t min_bytes;
} stat_entry;

/* First error of one source (ingress or coder) since ERR_STICKY was zero */
typedef struct {
    int valid;
    uint32_t code;
    uint32_t tag;
    uint32_t mb;
} error_capture;

/* TotalCoeff of every 4x4 block, for nC; luma and chroma in raster order */
typedef struct {
    uint8_t luma[16];
    uint8_t chroma[2][8];
} block_counts;

struct akb_model {
    int max_width_mbs;
    int cabac_en;
    int transform_8x8_en;
    int high422_en;

    int state;
    akb_bits rbsp;

    /* parameter set */
    int ps_tag;
    int ps_header;
    int ps_entries;
    int ps_beats;
    int ps_beat_index;

    /* slice */
    slice_desc desc;
    int tail_beats;
    int tail_beat_index;
    int mb_addr;
    int skip_run;
    int pending_skips;
    uint64_t mark;
    int slice_aborted;
    int mbs_sent;
    block_counts *counts;
    size_t counts_capacity;

    /* macroblock in arrival */
    uint32_t mb_beats[MAX_MB_BEATS][8];
    int mb_beat_count;
    mb_record mb;

    /* outputs */
    packet *packets;
    size_t packet_head, packet_tail, packet_capacity;
    stat_entry *stats;
    size_t stat_head, stat_tail, stat_capacity;

    /* errors and counters */
    uint32_t sticky;
    uint32_t error_count;
    uint32_t first_code;
    uint32_t first_tag;
    uint32_t first_mb;
    error_capture first_by_source[2];
    uint64_t slices;
    uint64_t nals;
    uint64_t mbs;
    uint64_t aborts;
    uint64_t bytes;
    uint64_t in_beats;
    uint64_t bins;

    akb_cabac cabac;
};

/* Beat fields */

static uint64_t field(const uint32_t beat[8], int low, int width)
{
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
        int bit = low + i;
        value |= (uint64_t)((beat[bit >> 5] >> (bit & 31)) & 1) << i;
    }
    return value;
}

static int64_t signed_field(const uint32_t beat[8], int low, int width)
{
    uint64_t value = field(beat, low, width);
    if (width < 64 && ((value >> (width - 1)) & 1))
        value |= ~(uint64_t)0 << width;
    return (int64_t)value;
}

static int any_set(const uint32_t beat[8], int low, int high)
{
    for (int bit = low; bit <= high; bit++)
        if ((beat[bit >> 5] >> (bit & 31)) & 1)
            return 1;
    return 0;
}

static int level_at(const uint32_t beat[8], int n)
{
    return (int)signed_field(beat, 16 * n, 16);
}

static int sample_at(const uint32_t beat[8], int n)
{
    return (int)field(beat, 16 * n, 16);
}

/* Queues */

static void push_packet(akb_model *m, const packet *p)
{
    if (m->packet_tail == m->packet_capacity) {
        if (m->packet_head > 0) {
            memmove(m->packets, m->packets + m->packet_head, (m->packet_tail - m->packet_head) * sizeof(packet));
            m->packet_tail -= m->packet_head;
            m->packet_head = 0;
        }
        if (m->packet_tail == m->packet_capacity) {
            m->packet_capacity = m->packet_capacity ? 2 * m->packet_capacity : 16;
            m->packets = (packet *)realloc(m->packets, m->packet_capacity * sizeof(packet));
        }
    }
    m->packets[m->packet_tail++] = *p;
}

static void push_stat(akb_model *m, uint64_t record, uint32_t min_bytes)
{
    if (m->stat_tail == m->stat_capacity) {
        if (m->stat_head > 0) {
            memmove(m->stats, m->stats + m->stat_head, (m->stat_tail - m->stat_head) * sizeof(stat_entry));
            m->stat_tail -= m->stat_head;
            m->stat_head = 0;
        }
        if (m->stat_tail == m->stat_capacity) {
            m->stat_capacity = m->stat_capacity ? 2 * m->stat_capacity : 64;
            m->stats = (stat_entry *)realloc(m->stats, m->stat_capacity * sizeof(stat_entry));
        }
    }
    m->stats[m->stat_tail].record = record;
    m->stats[m->stat_tail].min_bytes = min_bytes;
    m->stat_tail++;
}

/* Errors */

static void raise_error(akb_model *m, int code, int tag, uint32_t mb_addr)
{
    error_capture *source = &m->first_by_source[code == AKB_ERR_LEVEL_PREFIX];

    if (m->sticky == 0) {
        m->first_code = (uint32_t)code;
        m->first_tag = (uint32_t)tag & 0xff;
        m->first_mb = mb_addr & 0x3ffff;
    }
    if (!source->valid) {
        source->valid = 1;
        source->code = (uint32_t)code;
        source->tag = (uint32_t)tag & 0xff;
        source->mb = mb_addr & 0x3ffff;
    }
    m->sticky |= 1u << code;
    m->error_count++;
}

/* Packets */

/* Start code, NAL header byte, then the RBSP bytes with emulation
   prevention. A complete payload ending in zero gets the final 0x03. */
static int frame_payload(uint8_t *out, int header, const uint8_t *rbsp, size_t count, int complete)
{
    int length = 0;
    int zeros = 0;

    out[length++] = 0;
    out[length++] = 0;
    out[length++] = 0;
    out[length++] = 1;
    out[length++] = (uint8_t)header;
    for (size_t i = 0; i < count; i++) {
        if (zeros >= 2 && rbsp[i] <= 3) {
            out[length++] = 3;
            zeros = 0;
        }
        out[length++] = rbsp[i];
        zeros = rbsp[i] == 0 ? zeros + 1 : 0;
    }
    if (complete && count > 0 && rbsp[count - 1] == 0)
        out[length++] = 3;
    return length;
}

static packet make_packet(akb_model *m, int tag, int header, uint64_t bits, uint64_t min_bits, int aborted)
{
    packet p;
    size_t count = (size_t)(bits / 8);

    p.data = (uint8_t *)malloc(count * 3 / 2 + 16);
    p.length = frame_payload(p.data, header, m->rbsp.data, count, !aborted);
    p.min_length = p.length;
    if (min_bits != bits) {
        uint8_t *scratch = (uint8_t *)malloc((size_t)(min_bits / 8) * 3 / 2 + 16);
        p.min_length = frame_payload(scratch, header, m->rbsp.data, (size_t)(min_bits / 8), 0);
        free(scratch);
    }
    p.tag = tag;
    p.aborted = aborted;

    m->nals++;
    m->bytes += (uint64_t)p.length;
    if (aborted)
        m->aborts++;
    push_packet(m, &p);
    return p;
}

/* Statistics */

static void stat_macroblock(akb_model *m, int addr, uint64_t bits, int skipped)
{
    uint64_t record = 1;
    record |= (uint64_t)(m->desc.tag & 0xff) << 2;
    record |= (uint64_t)(addr & 0x3ffff) << 10;
    record |= (uint64_t)(bits & 0xfffff) << 28;
    record |= (uint64_t)(skipped & 1) << 48;
    push_stat(m, record, 0);
    m->mbs_sent++;
    m->mbs++;
}

static void stat_slice(akb_model *m, int aborted, int bytes, int min_bytes)
{
    uint64_t record = 2;
    record |= (uint64_t)(m->desc.tag & 0xff) << 2;
    record |= (uint64_t)(aborted & 1) << 10;
    record |= (uint64_t)(uint32_t)bytes << 12;
    record |= (uint64_t)(m->mbs_sent & 0x3ffff) << 44;
    push_stat(m, record, (uint32_t)min_bytes);
}

/* A descriptor rejected in its fixed beats still gets its slice record, so
   the records pair one for one with the descriptors taken. */
static void stat_rejected(akb_model *m)
{
    uint64_t record = 2;
    record |= (uint64_t)(m->desc.tag & 0xff) << 2;
    record |= (uint64_t)1 << 11;
    push_stat(m, record, 0);
}

/* Skipped macroblocks of a run whose records wait for the run's end */
static void flush_skip_stats(akb_model *m, uint64_t last_bits)
{
    int first = m->mb_addr - m->pending_skips;
    for (int i = 0; i < m->pending_skips; i++)
        stat_macroblock(m, first + i, i == m->pending_skips - 1 ? last_bits : 0, 1);
    m->pending_skips = 0;
}

static int slice_header_byte(const slice_desc *d)
{
    return (d->nal_ref_idc << 5) | d->nal_unit_type;
}

/* Close the slice packet with the abort flag after an error in the tail or
   in a macroblock. */
static void abort_slice(akb_model *m, uint64_t bits, uint64_t min_bits)
{
    if (m->slice_aborted)
        return;
    if (m->desc.cabac)
        m->bins += m->cabac.bins;
    flush_skip_stats(m, 0);
    packet p = make_packet(m, m->desc.tag, slice_header_byte(&m->desc), bits, min_bits, 1);
    stat_slice(m, 1, p.length, p.min_length);
    m->slice_aborted = 1;
}

static void end_record(akb_model *m, int tlast)
{
    m->state = tlast ? STATE_IDLE : STATE_DISCARD;
}

/* Field-list entries */

static int entry_legal(uint64_t entry)
{
    uint32_t value = (uint32_t)entry;
    int width = (int)((entry >> 32) & 0x3f);
    int coding = (int)((entry >> 40) & 3);

    if ((entry >> 42) != 0 || ((entry >> 38) & 3) != 0)
        return 0;
    switch (coding) {
    case 0:
        if (width < 1 || width > 32)
            return 0;
        return width == 32 || value < (1u << width);
    case 1:
        return width == 0 && value != 0xffffffffu;
    case 2:
        return width == 0 && value != 0x80000000u;
    default:
        return 0;
    }
}

static void write_entry(akb_bits *b, uint64_t entry)
{
    uint32_t value = (uint32_t)entry;
    int width = (int)((entry >> 32) & 0x3f);
    int coding = (int)((entry >> 40) & 3);

    if (coding == 0)
        akb_bits_put(b, value, width);
    else if (coding == 1)
        akb_bits_ue(b, value);
    else
        akb_bits_se(b, (int32_t)value);
}

/* Check one beat of a field list holding entries first .. first + 3 of a
   list of total entries. Returns the index within the beat of the first
   illegal entry (unused entries must be zero), or 4. */
static int check_entry_beat(const uint32_t beat[8], int first, int total)
{
    for (int e = 0; e < 4; e++) {
        uint64_t entry = field(beat, 64 * e, 64);
        if (first + e < total) {
            if (!entry_legal(entry))
                return e;
        } else if (entry != 0) {
            return e;
        }
    }
    return 4;
}

static void write_entry_beat(akb_model *m, const uint32_t beat[8], int first, int total, int count)
{
    for (int e = 0; e < count && first + e < total; e++)
        write_entry(&m->rbsp, field(beat, 64 * e, 64));
}

/* Parameter-set records */

static void ps_header(akb_model *m, const uint32_t beat[8], int tlast)
{
    int tag = (int)field(beat, 4, 8);
    int type = (int)field(beat, 12, 5);
    int ref_idc = (int)field(beat, 17, 2);
    int count = (int)field(beat, 32, 10);

    if ((type != 7 && type != 8) || count == 0 || any_set(beat, 19, 31) || any_set(beat, 42, 255)) {
        raise_error(m, AKB_ERR_PS_HEADER, tag, 0);
        end_record(m, tlast);
        return;
    }
    if (tlast) {
        raise_error(m, AKB_ERR_FRAMING, tag, 0);
        end_record(m, tlast);
        return;
    }
    m->ps_tag = tag;
    m->ps_header = (ref_idc << 5) | type;
    m->ps_entries = count;
    m->ps_beats = (count + 3) / 4;
    m->ps_beat_index = 0;
    akb_bits_clear(&m->rbsp);
    m->state = STATE_PS_ENTRIES;
}

static void ps_entries(akb_model *m, const uint32_t beat[8], int tlast)
{
    int first = 4 * m->ps_beat_index;
    int last_beat = m->ps_beat_index == m->ps_beats - 1;
    int bad = check_entry_beat(beat, first, m->ps_entries);

    if (bad < 4) {
        write_entry_beat(m, beat, first, m->ps_entries, bad);
        raise_error(m, AKB_ERR_ENTRY, m->ps_tag, 0);
        make_packet(m, m->ps_tag, m->ps_header, m->rbsp.bits, m->rbsp.bits, 1);
        end_record(m, tlast);
        return;
    }
    if (tlast != last_beat) {
        raise_error(m, AKB_ERR_FRAMING, m->ps_tag, 0);
        make_packet(m, m->ps_tag, m->ps_header, m->rbsp.bits, m->rbsp.bits, 1);
        end_record(m, tlast);
        return;
    }
    write_entry_beat(m, beat, first, m->ps_entries, 4);
    m->ps_beat_index++;
    if (last_beat) {
        akb_bits_trailing(&m->rbsp);
        make_packet(m, m->ps_tag, m->ps_header, m->rbsp.bits, m->rbsp.bits, 0);
        m->state = STATE_IDLE;
    }
}

/* Slice descriptor */

static int desc_beat0(akb_model *m, const uint32_t beat[8])
{
    slice_desc *d = &m->desc;
    memset(d, 0, sizeof(*d));

    d->tag = (int)field(beat, 4, 8);
    d->nal_unit_type = (int)field(beat, 12, 5);
    d->nal_ref_idc = (int)field(beat, 17, 2);
    d->profile_idc = (int)field(beat, 19, 8);
    d->chroma_format_idc = (int)field(beat, 27, 2);
    int depth_luma = (int)field(beat, 29, 3);
    int depth_chroma = (int)field(beat, 32, 3);
    d->width = (int)field(beat, 35, 10) + 1;
    d->height = (int)field(beat, 45, 10) + 1;
    d->pic_size = d->width * d->height;
    d->first_mb = (int)field(beat, 55, 18);
    d->slice_type = (int)field(beat, 73, 4);
    d->kind = d->slice_type % 5;
    d->pps_id = (int)field(beat, 77, 8);
    d->frame_num = (uint32_t)field(beat, 85, 16);
    d->log2_max_frame_num = (int)field(beat, 101, 4) + 4;
    d->idr_pic_id = (uint32_t)field(beat, 105, 16);
    d->poc_type = (int)field(beat, 121, 2);
    d->poc_lsb = (uint32_t)field(beat, 123, 16);
    d->log2_max_poc_lsb = (int)field(beat, 139, 4) + 4;
    d->bottom_field_pic_order = (int)field(beat, 143, 1);
    d->delta_poc_always_zero = (int)field(beat, 144, 1);
    int redundant = (int)field(beat, 145, 1);
    int slice_groups = (int)field(beat, 146, 1);
    d->direct_spatial = (int)field(beat, 147, 1);
    d->override = (int)field(beat, 148, 1);
    d->num_ref_minus1[0] = (int)field(beat, 149, 5);
    d->num_ref_minus1[1] = (int)field(beat, 154, 5);
    int entropy = (int)field(beat, 159, 1);
    int pic_init_qp_minus26 = (int)signed_field(beat, 162, 7);
    d->slice_qp_delta = (int)signed_field(beat, 169, 7);
    d->deblocking_present = (int)field(beat, 176, 1);
    d->disable_deblocking = (int)field(beat, 177, 2);
    d->alpha_offset = (int)signed_field(beat, 179, 4);
    d->beta_offset = (int)signed_field(beat, 183, 4);
    d->transform_8x8_mode = (int)field(beat, 187, 1);
    d->direct_8x8_inference = (int)field(beat, 188, 1);
    d->tail_count = (int)field(beat, 189, 10);
    d->bit_depth_luma = 8 + depth_luma;
    d->bit_depth_chroma = 8 + depth_chroma;

    /* Features outside the subset or the build */
    if (d->slice_type <= 9 && (d->kind == 3 || d->kind == 4))
        return AKB_ERR_UNSUPPORTED;
    if (redundant || slice_groups || (entropy && !m->cabac_en))
        return AKB_ERR_UNSUPPORTED;
    if (d->chroma_format_idc == 3 || (d->chroma_format_idc == 2 && !m->high422_en))
        return AKB_ERR_UNSUPPORTED;
    if (depth_luma > 2 || depth_chroma > 2 || ((depth_luma || depth_chroma) && !m->high422_en))
        return AKB_ERR_UNSUPPORTED;
    if (d->width - 1 >= m->max_width_mbs)
        return AKB_ERR_UNSUPPORTED;
    if (d->transform_8x8_mode && !m->transform_8x8_en)
        return AKB_ERR_UNSUPPORTED;

    /* Legal values */
    int qp_bd_offset = 6 * depth_luma;
    int slice_qp = 26 + pic_init_qp_minus26 + d->slice_qp_delta;
    d->cabac = entropy;
    d->cabac_init_idc = (int)field(beat, 160, 2);
    d->slice_qp = slice_qp;
    if (d->nal_unit_type != 1 && d->nal_unit_type != 5)
        return AKB_ERR_DESC_FIELD;
    if (d->nal_unit_type == 5 && d->nal_ref_idc == 0)
        return AKB_ERR_DESC_FIELD;
    if (d->pic_size > MAX_PIC_SIZE_MBS || d->first_mb >= d->pic_size)
        return AKB_ERR_DESC_FIELD;
    if (d->slice_type > 9)
        return AKB_ERR_DESC_FIELD;
    if (d->cabac && d->kind != SLICE_I && d->cabac_init_idc > 2)
        return AKB_ERR_DESC_FIELD;
    if (d->log2_max_frame_num > 16 || d->frame_num >= (1u << d->log2_max_frame_num))
        return AKB_ERR_DESC_FIELD;
    if (d->poc_type == 3)
        return AKB_ERR_DESC_FIELD;
    if (d->poc_type == 0 && (d->log2_max_poc_lsb > 16 || d->poc_lsb >= (1u << d->log2_max_poc_lsb)))
        return AKB_ERR_DESC_FIELD;
    if (pic_init_qp_minus26 < -(26 + qp_bd_offset) || pic_init_qp_minus26 > 25)
        return AKB_ERR_DESC_FIELD;
    if (slice_qp < -qp_bd_offset || slice_qp > 51)
        return AKB_ERR_DESC_FIELD;
    if (d->deblocking_present) {
        if (d->disable_deblocking == 3)
            return AKB_ERR_DESC_FIELD;
        if (d->disable_deblocking != 1 &&
            (d->alpha_offset < -6 || d->alpha_offset > 6 || d->beta_offset < -6 || d->beta_offset > 6))
            return AKB_ERR_DESC_FIELD;
    }
    if (any_set(beat, 199, 255))
        return AKB_ERR_DESC_FIELD;
    return 0;
}

/* Slice header up to the tail entries */
static void write_header_head(akb_model *m)
{
    const slice_desc *d = &m->desc;
    akb_bits *b = &m->rbsp;

    akb_bits_ue(b, (uint64_t)d->first_mb);
    akb_bits_ue(b, (uint64_t)d->slice_type);
    akb_bits_ue(b, (uint64_t)d->pps_id);
    akb_bits_put(b, d->frame_num, d->log2_max_frame_num);
    if (d->nal_unit_type == 5)
        akb_bits_ue(b, d->idr_pic_id);
    if (d->poc_type == 0) {
        akb_bits_put(b, d->poc_lsb, d->log2_max_poc_lsb);
        if (d->bottom_field_pic_order)
            akb_bits_se(b, d->delta_poc_bottom);
    }
    if (d->poc_type == 1 && !d->delta_poc_always_zero) {
        akb_bits_se(b, d->delta_poc[0]);
        if (d->bottom_field_pic_order)
            akb_bits_se(b, d->delta_poc[1]);
    }
    if (d->kind == SLICE_B)
        akb_bits_put(b, (uint64_t)d->direct_spatial, 1);
    if (d->kind == SLICE_P || d->kind == SLICE_B) {
        akb_bits_put(b, (uint64_t)d->override, 1);
        if (d->override) {
            akb_bits_ue(b, (uint64_t)d->num_ref_minus1[0]);
            if (d->kind == SLICE_B)
                akb_bits_ue(b, (uint64_t)d->num_ref_minus1[1]);
        }
    }
}

/* Slice header after the tail entries */
static void write_header_end(akb_model *m)
{
    const slice_desc *d = &m->desc;
    akb_bits *b = &m->rbsp;

    if (d->cabac && d->kind != SLICE_I)
        akb_bits_ue(b, (uint64_t)d->cabac_init_idc);
    akb_bits_se(b, d->slice_qp_delta);
    if (d->deblocking_present) {
        akb_bits_ue(b, (uint64_t)d->disable_deblocking);
        if (d->disable_deblocking != 1) {
            akb_bits_se(b, d->alpha_offset);
            akb_bits_se(b, d->beta_offset);
        }
    }
    if (d->cabac)
        akb_cabac_slice_start(&m->cabac, b, d, d->slice_qp);
    m->mark = b->bits;
    m->state = STATE_MB_HEAD;
}

static void slice_start(akb_model *m)
{
    akb_bits_clear(&m->rbsp);
    m->mb_addr = m->desc.first_mb;
    m->skip_run = 0;
    m->pending_skips = 0;
    m->slice_aborted = 0;
    m->mbs_sent = 0;
    m->cabac.bins = 0;
    write_header_head(m);
    if (m->desc.tail_count == 0) {
        write_header_end(m);
    } else {
        m->tail_beats = (m->desc.tail_count + 3) / 4;
        m->tail_beat_index = 0;
        m->state = STATE_TAIL;
    }
}

static void slice_tail(akb_model *m, const uint32_t beat[8], int tlast)
{
    int first = 4 * m->tail_beat_index;
    int bad = check_entry_beat(beat, first, m->desc.tail_count);

    if (bad < 4) {
        write_entry_beat(m, beat, first, m->desc.tail_count, bad);
        raise_error(m, AKB_ERR_ENTRY, m->desc.tag, (uint32_t)m->desc.first_mb);
        abort_slice(m, m->rbsp.bits, m->rbsp.bits);
        end_record(m, tlast);
        return;
    }
    if (tlast) {
        raise_error(m, AKB_ERR_FRAMING, m->desc.tag, (uint32_t)m->desc.first_mb);
        abort_slice(m, m->rbsp.bits, m->rbsp.bits);
        end_record(m, tlast);
        return;
    }
    write_entry_beat(m, beat, first, m->desc.tail_count, 4);
    m->tail_beat_index++;
    if (m->tail_beat_index == m->tail_beats)
        write_header_end(m);
}

/* Macroblock types, ITU-T H.264 tables 7-11, 7-13, 7-14, 7-17 and 7-18 */

/* B_16x8 and B_8x16 list use of the two partitions, mb_type 4 to 21 in pairs */
static const uint8_t b_two_part_use[9][2] = {
    {USE_L0, USE_L0}, {USE_L1, USE_L1}, {USE_L0, USE_L1},
    {USE_L1, USE_L0}, {USE_L0, USE_BI}, {USE_L1, USE_BI},
    {USE_BI, USE_L0}, {USE_BI, USE_L1}, {USE_BI, USE_BI},
};

/* B sub_mb_type 1 to 12: list use and shape */
static const uint8_t b_sub_use[13] = {
    USE_DIRECT, USE_L0, USE_L1, USE_BI, USE_L0, USE_L0, USE_L1, USE_L1, USE_BI, USE_BI, USE_L0, USE_L1, USE_BI,
};
static const uint8_t b_sub_shape[13] = {
    SHAPE_8X8, SHAPE_8X8, SHAPE_8X8, SHAPE_8X8, SHAPE_8X4, SHAPE_4X8, SHAPE_8X4, SHAPE_4X8, SHAPE_8X4, SHAPE_4X8,
    SHAPE_4X4, SHAPE_4X4, SHAPE_4X4,
};
static const uint8_t p_sub_shape[4] = {SHAPE_8X8, SHAPE_8X4, SHAPE_4X8, SHAPE_4X4};

static int part_count_of(int shape)
{
    switch (shape) {
    case SHAPE_16X16:
    case SHAPE_8X8:
        return 1;
    case SHAPE_4X4:
        return 4;
    default:
        return 2;
    }
}

/* First 4x4 block of each partition or sub-partition */
static int part_first_block(int shape, int part)
{
    switch (shape) {
    case SHAPE_16X8:
        return 8 * part;
    case SHAPE_8X16:
        return 4 * part;
    case SHAPE_8X8:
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

static int chroma_blocks(const slice_desc *d)
{
    return d->chroma_format_idc == 2 ? 8 : d->chroma_format_idc == 1 ? 4 : 0;
}

/* Decode and check a macroblock header beat; returns an error code or 0 */
static int mb_header(akb_model *m, const uint32_t beat[8], mb_record *r)
{
    const slice_desc *d = &m->desc;
    int limit = d->kind == SLICE_I ? 26 : d->kind == SLICE_P ? 31 : 49;
    int intra_base = d->kind == SLICE_I ? 0 : d->kind == SLICE_P ? 5 : 23;

    memset(r, 0, sizeof(*r));
    r->skip = (int)field(beat, 4, 1);
    r->mb_type = (int)field(beat, 5, 6);
    r->transform_8x8 = (int)field(beat, 11, 1);
    r->cbp_luma = (int)field(beat, 12, 4);
    r->cbp_chroma = (int)field(beat, 16, 2);
    r->qp_delta = (int)signed_field(beat, 18, 7);
    for (int i = 0; i < 4; i++)
        r->sub_type[i] = (int)field(beat, 25 + 4 * i, 4);
    for (int i = 0; i < 16; i++) {
        r->prev_mode_flag[i] = (int)field(beat, 41 + i, 1);
        r->rem_mode[i] = (int)field(beat, 57 + 3 * i, 3);
    }
    r->chroma_mode = (int)field(beat, 105, 2);
    for (int i = 0; i < 4; i++) {
        r->ref_idx[0][i] = (int)field(beat, 107 + 5 * i, 5);
        r->ref_idx[1][i] = (int)field(beat, 127 + 5 * i, 5);
    }
    r->beat_total = 1;
    r->role[0] = BEAT_HEADER;

    if (r->skip) {
        if (d->kind == SLICE_I)
            return AKB_ERR_MB_TYPE;
        if (any_set(beat, 147, 255))
            return AKB_ERR_MB_FIELD;
        return 0;
    }
    if (r->mb_type >= limit)
        return AKB_ERR_MB_TYPE;

    /* Type tables */
    r->no_sub_below_8x8 = 1;
    if (r->mb_type >= intra_base) {
        int type = r->mb_type - intra_base;
        r->intra = 1;
        r->intra_nxn = type == 0;
        r->pcm = type == 25;
        r->intra_16x16 = type >= 1 && type <= 24;
        if (r->intra_16x16) {
            r->cbp_chroma = ((type - 1) / 4) % 3;
            r->cbp_luma = type >= 13 ? 15 : 0;
        }
    } else if (d->kind == SLICE_P) {
        static const uint8_t shape[5] = {SHAPE_16X16, SHAPE_16X8, SHAPE_8X16, SHAPE_8X8, SHAPE_8X8};
        r->part_shape = shape[r->mb_type];
        r->part_count = part_count_of(r->part_shape);
        r->eight_by_eight = r->mb_type >= 3;
        r->ref0 = r->mb_type == 4;
        if (r->ref0 && d->cabac)
            return AKB_ERR_MB_TYPE;
        if (r->eight_by_eight) {
            r->part_count = 4;
            for (int i = 0; i < 4; i++) {
                if (r->sub_type[i] > 3)
                    return AKB_ERR_MB_TYPE;
                r->sub_use[i] = USE_L0;
                r->sub_shape[i] = p_sub_shape[r->sub_type[i]];
                r->sub_part_count[i] = part_count_of(r->sub_shape[i]);
            }
        }
        for (int i = 0; i < 4; i++)
            r->part_use[i] = USE_L0;
    } else {
        int t = r->mb_type;
        if (t == 0) {
            r->direct_16x16 = 1;
        } else if (t <= 3) {
            r->part_shape = SHAPE_16X16;
            r->part_count = 1;
            r->part_use[0] = t == 1 ? USE_L0 : t == 2 ? USE_L1 : USE_BI;
        } else if (t <= 21) {
            r->part_shape = (t % 2 == 0) ? SHAPE_16X8 : SHAPE_8X16;
            r->part_count = 2;
            r->part_use[0] = b_two_part_use[(t - 4) / 2][0];
            r->part_use[1] = b_two_part_use[(t - 4) / 2][1];
        } else {
            r->eight_by_eight = 1;
            r->part_shape = SHAPE_8X8;
            r->part_count = 4;
            for (int i = 0; i < 4; i++) {
                if (r->sub_type[i] > 12)
                    return AKB_ERR_MB_TYPE;
                r->sub_direct[i] = r->sub_type[i] == 0;
                r->sub_use[i] = b_sub_use[r->sub_type[i]];
                r->sub_shape[i] = b_sub_shape[r->sub_type[i]];
                r->sub_part_count[i] = r->sub_direct[i] ? 0 : part_count_of(r->sub_shape[i]);
                r->part_use[i] = r->sub_use[i];
            }
        }
    }
    if (r->eight_by_eight) {
        for (int i = 0; i < 4; i++) {
            if (r->sub_direct[i]) {
                if (!d->direct_8x8_inference)
                    r->no_sub_below_8x8 = 0;
            } else if (r->sub_part_count[i] > 1) {
                r->no_sub_below_8x8 = 0;
            }
        }
    }

    /* Lists in use, reference indices */
    if (!r->intra && !r->direct_16x16) {
        for (int i = 0; i < r->part_count; i++) {
            int use = r->eight_by_eight ? r->sub_use[i] : r->part_use[i];
            for (int list = 0; list < 2; list++) {
                if (!(use & (1 << list)))
                    continue;
                r->uses_list[list] = 1;
                if (!r->ref0 && r->ref_idx[list][i] > d->num_ref_minus1[list])
                    return AKB_ERR_MB_FIELD;
            }
        }
    }

    /* transform_size_8x8_flag where the syntax can carry it */
    int carries_8x8;
    if (r->intra_nxn)
        carries_8x8 = d->transform_8x8_mode;
    else if (r->intra)
        carries_8x8 = 0;
    else
        carries_8x8 = r->cbp_luma > 0 && d->transform_8x8_mode && r->no_sub_below_8x8 &&
                      (!r->direct_16x16 || d->direct_8x8_inference);
    if (r->transform_8x8 && !carries_8x8)
        return AKB_ERR_MB_FIELD;

    /* Coded block pattern and QP delta */
    if (!r->pcm) {
        if (r->cbp_chroma == 3 || (d->chroma_format_idc == 0 && r->cbp_chroma != 0))
            return AKB_ERR_MB_FIELD;
        r->qp_delta_coded = r->cbp_luma || r->cbp_chroma || r->intra_16x16;
        int half_offset = 3 * (d->bit_depth_luma - 8);
        if (r->qp_delta_coded && (r->qp_delta < -(26 + half_offset) || r->qp_delta > 25 + half_offset))
            return AKB_ERR_MB_FIELD;
    }
    if (any_set(beat, 147, 255))
        return AKB_ERR_MB_FIELD;

    /* Beats that follow */
    int n = 1;
    if (r->pcm) {
        int chroma_samples = d->chroma_format_idc == 2 ? 256 : d->chroma_format_idc == 1 ? 128 : 0;
        for (int i = 0; i < 16; i++)
            r->role[n++] = BEAT_PCM_LUMA;
        for (int i = 0; i < chroma_samples / 16; i++)
            r->role[n++] = BEAT_PCM_CHROMA;
    } else {
        if (!r->intra && !r->direct_16x16)
            for (int list = 0; list < 2; list++)
                if (r->uses_list[list]) {
                    r->role[n++] = BEAT_MOTION;
                    r->role[n++] = BEAT_MOTION;
                }
        if (r->intra_16x16)
            r->role[n++] = BEAT_LUMA_DC;
        for (int q = 0; q < 4; q++)
            if (r->cbp_luma & (1 << q))
                for (int k = 0; k < 4; k++)
                    r->role[n++] = r->intra_16x16 ? BEAT_LUMA_AC : r->transform_8x8 ? BEAT_LUMA_8X8 : BEAT_LUMA_4X4;
        if (d->chroma_format_idc != 0 && r->cbp_chroma) {
            r->role[n++] = BEAT_CHROMA_DC;
            r->role[n++] = BEAT_CHROMA_DC;
        }
        if (d->chroma_format_idc != 0 && r->cbp_chroma == 2)
            for (int i = 0; i < 2 * chroma_blocks(d); i++)
                r->role[n++] = BEAT_CHROMA_AC;
    }
    r->beat_total = n;
    return 0;
}

/* Checks of a beat after the header; returns an error code or 0 */
static int mb_body_check(const akb_model *m, const uint32_t beat[8], int role)
{
    const slice_desc *d = &m->desc;

    switch (role) {
    case BEAT_LUMA_AC:
    case BEAT_CHROMA_AC:
        return level_at(beat, 0) != 0 ? AKB_ERR_LEVEL : 0;
    case BEAT_CHROMA_DC:
        for (int n = chroma_blocks(d); n < 16; n++)
            if (level_at(beat, n) != 0)
                return AKB_ERR_LEVEL;
        return 0;
    case BEAT_PCM_LUMA:
    case BEAT_PCM_CHROMA: {
        int depth = role == BEAT_PCM_LUMA ? d->bit_depth_luma : d->bit_depth_chroma;
        for (int n = 0; n < 16; n++)
            if (sample_at(beat, n) >= (1 << depth))
                return AKB_ERR_PCM_SAMPLE;
        return 0;
    }
    default:
        return 0;
    }
}

/* Neighbor TotalCoeff, clause 9.2.1 */

static block_counts *mb_counts(akb_model *m, int addr)
{
    size_t index = (size_t)(addr - m->desc.first_mb);
    if (index >= m->counts_capacity) {
        size_t capacity = m->counts_capacity ? m->counts_capacity : 64;
        while (capacity <= index)
            capacity *= 2;
        m->counts = (block_counts *)realloc(m->counts, capacity * sizeof(block_counts));
        m->counts_capacity = capacity;
    }
    return &m->counts[index];
}

static const block_counts *left_mb(akb_model *m)
{
    int addr = m->mb_addr;
    if (addr % m->desc.width == 0 || addr - 1 < m->desc.first_mb)
        return NULL;
    return mb_counts(m, addr - 1);
}

static const block_counts *top_mb(akb_model *m)
{
    int addr = m->mb_addr - m->desc.width;
    if (addr < m->desc.first_mb)
        return NULL;
    return mb_counts(m, addr);
}

static int combine_nc(int available_a, int na, int available_b, int nb)
{
    if (available_a && available_b)
        return (na + nb + 1) >> 1;
    if (available_a)
        return na;
    if (available_b)
        return nb;
    return 0;
}

static int luma_nc(akb_model *m, const block_counts *cur, int block)
{
    int x = ((block >> 2) & 1) * 2 + (block & 1);
    int y = ((block >> 3) & 1) * 2 + ((block >> 1) & 1);
    const block_counts *left = left_mb(m);
    const block_counts *top = top_mb(m);
    int available_a = 0, available_b = 0, na = 0, nb = 0;

    if (x > 0) {
        available_a = 1;
        na = cur->luma[4 * y + x - 1];
    } else if (left) {
        available_a = 1;
        na = left->luma[4 * y + 3];
    }
    if (y > 0) {
        available_b = 1;
        nb = cur->luma[4 * (y - 1) + x];
    } else if (top) {
        available_b = 1;
        nb = top->luma[12 + x];
    }
    return combine_nc(available_a, na, available_b, nb);
}

static int chroma_nc(akb_model *m, const block_counts *cur, int component, int block)
{
    int rows = m->desc.chroma_format_idc == 2 ? 4 : 2;
    int x = block & 1;
    int y = block >> 1;
    const block_counts *left = left_mb(m);
    const block_counts *top = top_mb(m);
    int available_a = 0, available_b = 0, na = 0, nb = 0;

    if (x > 0) {
        available_a = 1;
        na = cur->chroma[component][2 * y];
    } else if (left) {
        available_a = 1;
        na = left->chroma[component][2 * y + 1];
    }
    if (y > 0) {
        available_b = 1;
        nb = cur->chroma[component][2 * (y - 1) + x];
    } else if (top) {
        available_b = 1;
        nb = top->chroma[component][2 * (rows - 1) + x];
    }
    return combine_nc(available_a, na, available_b, nb);
}

static int luma_raster(int block)
{
    int x = ((block >> 2) & 1) * 2 + (block & 1);
    int y = ((block >> 3) & 1) * 2 + ((block >> 1) & 1);
    return 4 * y + x;
}

/* Macroblock layer, clause 7.3.5 */

static void put_te(akb_bits *b, int value, int max)
{
    if (max > 1)
        akb_bits_ue(b, (uint64_t)value);
    else
        akb_bits_put(b, value ? 0 : 1, 1);
}

static void put_mvd(akb_bits *b, const uint32_t *pair, int block)
{
    uint32_t entry = pair[8 * (block / 8) + block % 8];
    akb_bits_se(b, (int16_t)(entry & 0xffff));
    akb_bits_se(b, (int16_t)(entry >> 16));
}

static void code_pred(akb_model *m, const mb_record *r, const uint32_t motion[2][16])
{
    const slice_desc *d = &m->desc;
    akb_bits *b = &m->rbsp;

    if (r->intra) {
        if (r->intra_nxn) {
            int count = r->transform_8x8 ? 4 : 16;
            for (int i = 0; i < count; i++) {
                akb_bits_put(b, (uint64_t)r->prev_mode_flag[i], 1);
                if (!r->prev_mode_flag[i])
                    akb_bits_put(b, (uint64_t)r->rem_mode[i], 3);
            }
        }
        if (d->chroma_format_idc == 1 || d->chroma_format_idc == 2)
            akb_bits_ue(b, (uint64_t)r->chroma_mode);
        return;
    }
    if (r->direct_16x16)
        return;

    if (r->eight_by_eight) {
        for (int i = 0; i < 4; i++)
            akb_bits_ue(b, (uint64_t)r->sub_type[i]);
        for (int list = 0; list < 2; list++)
            for (int i = 0; i < 4; i++)
                if (d->num_ref_minus1[list] > 0 && !r->ref0 && !r->sub_direct[i] && (r->sub_use[i] & (1 << list)))
                    put_te(b, r->ref_idx[list][i], d->num_ref_minus1[list]);
        for (int list = 0; list < 2; list++)
            for (int i = 0; i < 4; i++)
                if (!r->sub_direct[i] && (r->sub_use[i] & (1 << list)))
                    for (int j = 0; j < r->sub_part_count[i]; j++)
                        put_mvd(b, motion[list], 4 * i + part_first_block(r->sub_shape[i], j));
        return;
    }

    for (int list = 0; list < 2; list++)
        for (int i = 0; i < r->part_count; i++)
            if (d->num_ref_minus1[list] > 0 && (r->part_use[i] & (1 << list)))
                put_te(b, r->ref_idx[list][i], d->num_ref_minus1[list]);
    for (int list = 0; list < 2; list++)
        for (int i = 0; i < r->part_count; i++)
            if (r->part_use[i] & (1 << list))
                put_mvd(b, motion[list], part_first_block(r->part_shape, i));
}

/* Codes the macroblock in m->mb_beats; returns 1 when a level needed
   level_prefix above 15. */
static int code_mb(akb_model *m, const mb_record *r, block_counts *cur)
{
    const slice_desc *d = &m->desc;
    akb_bits *b = &m->rbsp;
    int long_prefix = 0;
    int beat = 1;
    uint32_t motion[2][16];

    memset(cur, 0, sizeof(*cur));
    if (d->kind != SLICE_I) {
        akb_bits_ue(b, (uint64_t)m->skip_run);
        m->skip_run = 0;
    }
    akb_bits_ue(b, (uint64_t)r->mb_type);

    /* I_PCM */
    if (r->pcm) {
        while (b->bits & 7)
            akb_bits_put(b, 0, 1);
        for (int i = 1; i < r->beat_total; i++) {
            int depth = r->role[i] == BEAT_PCM_LUMA ? d->bit_depth_luma : d->bit_depth_chroma;
            for (int n = 0; n < 16; n++)
                akb_bits_put(b, (uint64_t)sample_at(m->mb_beats[i], n), depth);
        }
        memset(cur, 16, sizeof(*cur));
        return 0;
    }

    /* Prediction */
    memset(motion, 0, sizeof(motion));
    if (!r->intra && !r->direct_16x16)
        for (int list = 0; list < 2; list++)
            if (r->uses_list[list]) {
                memcpy(motion[list], m->mb_beats[beat], 32);
                memcpy(motion[list] + 8, m->mb_beats[beat + 1], 32);
                beat += 2;
            }
    if (r->intra_nxn && d->transform_8x8_mode)
        akb_bits_put(b, (uint64_t)r->transform_8x8, 1);
    code_pred(m, r, motion);

    if (!r->intra_16x16) {
        int code = akb_cbp_code(r->cbp_luma | (r->cbp_chroma << 4), d->chroma_format_idc, r->intra_nxn);
        akb_bits_ue(b, (uint64_t)code);
        if (!r->intra && r->cbp_luma > 0 && d->transform_8x8_mode && r->no_sub_below_8x8 &&
            (!r->direct_16x16 || d->direct_8x8_inference))
            akb_bits_put(b, (uint64_t)r->transform_8x8, 1);
    }
    if (!r->qp_delta_coded)
        return 0;
    akb_bits_se(b, r->qp_delta);

    /* Luma residual */
    int coeff[16];
    if (r->intra_16x16) {
        for (int n = 0; n < 16; n++)
            coeff[n] = level_at(m->mb_beats[beat], n);
        akb_cavlc_block(b, coeff, 16, luma_nc(m, cur, 0), &long_prefix);
        beat++;
    }
    for (int q = 0; q < 4; q++) {
        if (!(r->cbp_luma & (1 << q)))
            continue;
        if (r->transform_8x8) {
            int levels[64];
            for (int k = 0; k < 4; k++)
                for (int n = 0; n < 16; n++)
                    levels[16 * k + n] = level_at(m->mb_beats[beat + k], n);
            beat += 4;
            for (int part = 0; part < 4; part++) {
                int block = 4 * q + part;
                for (int k = 0; k < 16; k++)
                    coeff[k] = levels[4 * k + part];
                int nc = luma_nc(m, cur, block);
                cur->luma[luma_raster(block)] = (uint8_t)akb_cavlc_block(b, coeff, 16, nc, &long_prefix);
            }
        } else {
            for (int part = 0; part < 4; part++) {
                int block = 4 * q + part;
                int nc = luma_nc(m, cur, block);
                int total;
                if (r->intra_16x16) {
                    for (int n = 0; n < 15; n++)
                        coeff[n] = level_at(m->mb_beats[beat], n + 1);
                    total = akb_cavlc_block(b, coeff, 15, nc, &long_prefix);
                } else {
                    for (int n = 0; n < 16; n++)
                        coeff[n] = level_at(m->mb_beats[beat], n);
                    total = akb_cavlc_block(b, coeff, 16, nc, &long_prefix);
                }
                cur->luma[luma_raster(block)] = (uint8_t)total;
                beat++;
            }
        }
    }

    /* Chroma residual */
    if (d->chroma_format_idc == 1 || d->chroma_format_idc == 2) {
        int dc_count = chroma_blocks(d);
        if (r->cbp_chroma) {
            for (int component = 0; component < 2; component++) {
                for (int n = 0; n < dc_count; n++)
                    coeff[n] = level_at(m->mb_beats[beat], n);
                akb_cavlc_block(b, coeff, dc_count, d->chroma_format_idc == 1 ? -1 : -2, &long_prefix);
                beat++;
            }
        }
        if (r->cbp_chroma == 2) {
            for (int component = 0; component < 2; component++) {
                for (int block = 0; block < dc_count; block++) {
                    for (int n = 0; n < 15; n++)
                        coeff[n] = level_at(m->mb_beats[beat], n + 1);
                    int nc = chroma_nc(m, cur, component, block);
                    cur->chroma[component][block] = (uint8_t)akb_cavlc_block(b, coeff, 15, nc, &long_prefix);
                    beat++;
                }
            }
        }
    }
    return long_prefix;
}

/* Macroblock records */

static void mb_error(akb_model *m, int code, int tlast)
{
    raise_error(m, code, m->desc.tag, (uint32_t)m->mb_addr);
    abort_slice(m, m->mark, m->mark);
    end_record(m, tlast);
}

/* Payload bytes after emulation prevention, NAL header included */
static int escaped_bytes(const uint8_t *rbsp, size_t count)
{
    int length = 1;
    int zeros = 0;
    for (size_t i = 0; i < count; i++) {
        if (zeros >= 2 && rbsp[i] <= 3) {
            length++;
            zeros = 0;
        }
        length++;
        zeros = rbsp[i] == 0 ? zeros + 1 : 0;
    }
    return length;
}

/* Flush already written by the last end_of_slice_flag; then zero bits to
   the byte boundary and the cabac_zero_word padding */
static void cabac_slice_end(akb_model *m)
{
    akb_bits *b = &m->rbsp;
    int slice_mbs = m->mb_addr - m->desc.first_mb;

    while (b->bits & 7)
        akb_bits_put(b, 0, 1);
    int words = akb_cabac_zero_words(&m->cabac, &m->desc, escaped_bytes(b->data, (size_t)(b->bits / 8)), slice_mbs);
    for (int i = 0; i < words; i++)
        akb_bits_put(b, 0, 16);
    m->bins += m->cabac.bins;
    packet p = make_packet(m, m->desc.tag, slice_header_byte(&m->desc), b->bits, b->bits, 0);
    stat_slice(m, 0, p.length, p.length);
    m->slices++;
}

static void slice_end(akb_model *m)
{
    if (!m->slice_aborted && m->desc.cabac) {
        cabac_slice_end(m);
    } else if (!m->slice_aborted) {
        if (m->pending_skips) {
            akb_bits_ue(&m->rbsp, (uint64_t)m->skip_run);
            flush_skip_stats(m, m->rbsp.bits - m->mark);
            m->mark = m->rbsp.bits;
        }
        akb_bits_trailing(&m->rbsp);
        packet p = make_packet(m, m->desc.tag, slice_header_byte(&m->desc), m->rbsp.bits, m->rbsp.bits, 0);
        stat_slice(m, 0, p.length, p.length);
        m->slices++;
    }
    m->state = STATE_IDLE;
}

static void mb_complete(akb_model *m, int tlast)
{
    const mb_record *r = &m->mb;
    block_counts *cur = mb_counts(m, m->mb_addr);

    if (m->desc.cabac) {
        if (!m->slice_aborted) {
            uint64_t start = akb_cabac_position(&m->cabac, &m->rbsp);
            akb_cabac_mb_code(&m->cabac, &m->rbsp, &m->desc, r, (const uint32_t(*)[8])m->mb_beats, m->mb_addr, tlast);
            stat_macroblock(m, m->mb_addr, akb_cabac_position(&m->cabac, &m->rbsp) - start, r->skip);
            m->mark = m->rbsp.bits;
        }
    } else if (r->skip) {
        memset(cur, 0, sizeof(*cur));
        m->skip_run++;
        m->pending_skips++;
    } else if (!m->slice_aborted) {
        uint64_t start = m->mark;
        int long_prefix = code_mb(m, r, cur);
        int limited = m->desc.profile_idc == 66 || m->desc.profile_idc == 77 || m->desc.profile_idc == 88;
        if (long_prefix && limited) {
            raise_error(m, AKB_ERR_LEVEL_PREFIX, m->desc.tag, (uint32_t)m->mb_addr);
            abort_slice(m, m->rbsp.bits, start);
        } else {
            flush_skip_stats(m, 0);
            stat_macroblock(m, m->mb_addr, m->rbsp.bits - start, 0);
            m->mark = m->rbsp.bits;
        }
    }
    m->mb_addr++;
    if (tlast)
        slice_end(m);
    else
        m->state = STATE_MB_HEAD;
}

static void mb_head(akb_model *m, const uint32_t beat[8], int tlast)
{
    if (field(beat, 0, 4) != KIND_MACROBLOCK) {
        mb_error(m, AKB_ERR_KIND, tlast);
        return;
    }
    if (m->mb_addr >= m->desc.pic_size) {
        mb_error(m, AKB_ERR_MB_ADDR, tlast);
        return;
    }
    int code = mb_header(m, beat, &m->mb);
    if (code) {
        mb_error(m, code, tlast);
        return;
    }
    if (tlast && m->mb.beat_total > 1) {
        mb_error(m, AKB_ERR_FRAMING, tlast);
        return;
    }
    memcpy(m->mb_beats[0], beat, 32);
    m->mb_beat_count = 1;
    if (m->mb.beat_total == 1)
        mb_complete(m, tlast);
    else
        m->state = STATE_MB_BODY;
}

/* The last beat of an 8x8-transform quadrant closes a quadrant with all 64
   levels zero, which a CABAC slice cannot code. */
static int empty_8x8(const akb_model *m, const uint32_t beat[8], int index)
{
    int position = 0;
    for (int i = 1; i <= index; i++)
        if (m->mb.role[i] == BEAT_LUMA_8X8)
            position++;
    if (position % 4 != 0)
        return 0;
    for (int n = 0; n < 8; n++)
        if (beat[n])
            return 0;
    for (int k = index - 3; k < index; k++)
        for (int n = 0; n < 8; n++)
            if (m->mb_beats[k][n])
                return 0;
    return 1;
}

static void mb_body(akb_model *m, const uint32_t beat[8], int tlast)
{
    int index = m->mb_beat_count;
    int code = mb_body_check(m, beat, m->mb.role[index]);
    if (!code && m->desc.cabac && m->mb.role[index] == BEAT_LUMA_8X8 && empty_8x8(m, beat, index))
        code = AKB_ERR_EMPTY_8X8;
    if (code) {
        mb_error(m, code, tlast);
        return;
    }
    if (tlast && index < m->mb.beat_total - 1) {
        mb_error(m, AKB_ERR_FRAMING, tlast);
        return;
    }
    memcpy(m->mb_beats[index], beat, 32);
    m->mb_beat_count++;
    if (m->mb_beat_count == m->mb.beat_total)
        mb_complete(m, tlast);
}

/* Record beats */

static void record_start(akb_model *m, const uint32_t beat[8], int tlast)
{
    int kind = (int)field(beat, 0, 4);

    if (kind == KIND_PARAMETER_SET) {
        ps_header(m, beat, tlast);
    } else if (kind == KIND_SLICE) {
        int code = desc_beat0(m, beat);
        if (code == 0 && tlast)
            code = AKB_ERR_FRAMING;
        if (code) {
            raise_error(m, code, m->desc.tag, 0);
            stat_rejected(m);
            end_record(m, tlast);
            return;
        }
        m->state = STATE_DESC1;
    } else {
        raise_error(m, AKB_ERR_KIND, (int)field(beat, 4, 8), 0);
        end_record(m, tlast);
    }
}

static void desc_beat1(akb_model *m, const uint32_t beat[8], int tlast)
{
    m->desc.delta_poc_bottom = (int32_t)field(beat, 0, 32);
    m->desc.delta_poc[0] = (int32_t)field(beat, 32, 32);
    m->desc.delta_poc[1] = (int32_t)field(beat, 64, 32);

    int code = any_set(beat, 96, 255) ? AKB_ERR_DESC_FIELD : tlast ? AKB_ERR_FRAMING : 0;
    if (code) {
        raise_error(m, code, m->desc.tag, 0);
        stat_rejected(m);
        end_record(m, tlast);
        return;
    }
    slice_start(m);
}

void akb_model_push_beat(akb_model *m, const uint32_t beat[8], int tlast)
{
    tlast = tlast != 0;
    m->in_beats++;
    switch (m->state) {
    case STATE_IDLE:
        record_start(m, beat, tlast);
        break;
    case STATE_DISCARD:
        if (tlast)
            m->state = STATE_IDLE;
        break;
    case STATE_PS_ENTRIES:
        ps_entries(m, beat, tlast);
        break;
    case STATE_DESC1:
        desc_beat1(m, beat, tlast);
        break;
    case STATE_TAIL:
        slice_tail(m, beat, tlast);
        break;
    case STATE_MB_HEAD:
        mb_head(m, beat, tlast);
        break;
    case STATE_MB_BODY:
        mb_body(m, beat, tlast);
        break;
    default:
        break;
    }
}

/* Construction */

akb_model *akb_model_new(int max_width_mbs, int cabac_en, int transform_8x8_en, int high422_en)
{
    akb_model *m = (akb_model *)calloc(1, sizeof(*m));

    m->cabac_en = cabac_en != 0;
    m->max_width_mbs = max_width_mbs;
    m->transform_8x8_en = transform_8x8_en != 0;
    m->high422_en = high422_en != 0;
    akb_bits_init(&m->rbsp);
    m->state = STATE_IDLE;
    return m;
}

void akb_model_reset(akb_model *m)
{
    while (akb_model_nal_ready(m))
        akb_model_nal_pop(m);
    m->packet_head = m->packet_tail = 0;
    m->stat_head = m->stat_tail = 0;
    akb_bits_clear(&m->rbsp);
    m->state = STATE_IDLE;
    m->sticky = 0;
    m->error_count = 0;
    m->first_code = 0;
    m->first_tag = 0;
    m->first_mb = 0;
    memset(m->first_by_source, 0, sizeof(m->first_by_source));
    m->slices = m->nals = m->mbs = m->aborts = m->bytes = m->in_beats = m->bins = 0;
    m->cabac.longest_run = 0;
}

void akb_model_free(akb_model *m)
{
    if (!m)
        return;
    akb_model_reset(m);
    free(m->packets);
    free(m->stats);
    free(m->counts);
    akb_cabac_free(&m->cabac);
    akb_bits_free(&m->rbsp);
    free(m);
}

/* Bin trace */

void akb_model_trace(akb_model *m, int on)
{
    m->cabac.tracing = on != 0;
    m->cabac.trace_count = 0;
}

int akb_model_trace_count(akb_model *m)
{
    return (int)m->cabac.trace_count;
}

const akb_model_bin *akb_model_trace_bins(akb_model *m)
{
    return m->cabac.trace;
}

/* Packet access */

int akb_model_nal_ready(akb_model *m)
{
    return (int)(m->packet_tail - m->packet_head);
}

static packet *oldest(akb_model *m)
{
    return m->packet_head < m->packet_tail ? &m->packets[m->packet_head] : NULL;
}

int akb_model_nal_len(akb_model *m)
{
    packet *p = oldest(m);
    return p ? p->length : 0;
}

const uint8_t *akb_model_nal_data(akb_model *m)
{
    packet *p = oldest(m);
    return p ? p->data : NULL;
}

int akb_model_nal_tag(akb_model *m)
{
    packet *p = oldest(m);
    return p ? p->tag : 0;
}

int akb_model_nal_aborted(akb_model *m)
{
    packet *p = oldest(m);
    return p ? p->aborted : 0;
}

int akb_model_nal_min_len(akb_model *m)
{
    packet *p = oldest(m);
    return p ? p->min_length : 0;
}

void akb_model_nal_pop(akb_model *m)
{
    packet *p = oldest(m);
    if (!p)
        return;
    free(p->data);
    m->packet_head++;
}

/* Statistics access */

int akb_model_stat_ready(akb_model *m)
{
    return (int)(m->stat_tail - m->stat_head);
}

uint64_t akb_model_stat_peek(akb_model *m)
{
    return m->stat_head < m->stat_tail ? m->stats[m->stat_head].record : 0;
}

uint32_t akb_model_stat_min_bytes(akb_model *m)
{
    if (m->stat_head == m->stat_tail)
        return 0;
    const stat_entry *s = &m->stats[m->stat_head];
    return (s->record & 3) == 2 ? s->min_bytes : 0;
}

void akb_model_stat_pop(akb_model *m)
{
    if (m->stat_head < m->stat_tail)
        m->stat_head++;
}

/* Errors and counters */

uint32_t akb_model_err_sticky(akb_model *m)
{
    return m->sticky;
}

uint32_t akb_model_err_count(akb_model *m)
{
    return m->error_count;
}

uint32_t akb_model_err_first(akb_model *m)
{
    return (m->sticky ? 0x80000000u : 0) | (m->first_tag << 8) | m->first_code;
}

uint32_t akb_model_err_first_mb(akb_model *m)
{
    return m->first_mb;
}

uint32_t akb_model_err_first_of(akb_model *m, int coder)
{
    const error_capture *source = &m->first_by_source[coder != 0];
    return (source->valid ? 0x80000000u : 0) | (source->tag << 8) | source->code;
}

uint32_t akb_model_err_first_mb_of(akb_model *m, int coder)
{
    return m->first_by_source[coder != 0].mb;
}

void akb_model_clear_errors(akb_model *m)
{
    m->sticky = 0;
    memset(m->first_by_source, 0, sizeof(m->first_by_source));
}

static uint64_t *counter(akb_model *m, const char *name)
{
    if (!strcmp(name, "SLICES"))
        return &m->slices;
    if (!strcmp(name, "NALS"))
        return &m->nals;
    if (!strcmp(name, "MBS"))
        return &m->mbs;
    if (!strcmp(name, "ABORTS"))
        return &m->aborts;
    if (!strcmp(name, "BYTES"))
        return &m->bytes;
    if (!strcmp(name, "IN_BEATS"))
        return &m->in_beats;
    if (!strcmp(name, "BINS"))
        return &m->bins;
    if (!strcmp(name, "LONGEST_RUN"))
        return &m->cabac.longest_run;
    return NULL;
}

uint64_t akb_model_count(akb_model *m, const char *name)
{
    if (!strcmp(name, "ERRORS"))
        return m->error_count;
    uint64_t *c = counter(m, name);
    return c ? *c & 0xffffffffu : 0;
}

void akb_model_clear_count(akb_model *m, const char *name)
{
    if (!strcmp(name, "ERRORS")) {
        m->error_count = 0;
        return;
    }
    uint64_t *c = counter(m, name);
    if (c)
        *c = 0;
}
