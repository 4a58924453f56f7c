/* Stream configuration and rate figures of the Akebia-RC scenarios */
#include "akb_rc_figures.h"

#include <math.h>
#include <stdio.h>

#include "../model/akb_rc_tables.h"

#define LINE_SIZE 256

/* ---------------------------------------------------------------------- */
/* stream configuration */

void rc_cfg_pack(const rc_cfg *c, uint32_t *w)
{
    w[0] = (uint32_t)(c->enable & 1) | (uint32_t)(c->mode & 3) << 1 | (uint32_t)(c->bit_depth & 3) << 3 |
           (uint32_t)(c->bu_step & 7) << 5 | (uint32_t)(c->bu_tol & 255) << 8 | (uint32_t)(c->bu_size & 0xFFFF) << 16;
    w[1] = c->rate_bits;
    w[2] = c->peak_bits;
    w[3] = c->cpb_size;
    w[4] = c->cpb_init;
    w[5] = (uint32_t)(c->tmin & 0xFFFFFF) | (uint32_t)(c->max_dqp & 63) << 24;
    w[6] = (uint32_t)(c->ratio[0] & 0xFFF) | (uint32_t)(c->ratio[1] & 0xFFF) << 12;
    w[7] = (uint32_t)(c->ratio[2] & 0xFFF) | (uint32_t)(c->alpha & 0x3FF) << 12 | (uint32_t)(c->smooth & 0x1FF) << 22;
    w[8] = (uint32_t)(c->act_weight & 0x1FF) | (uint32_t)(c->gain & 0x1FF) << 9 | (uint32_t)(c->aq_strength & 63) << 18 |
           (uint32_t)(c->aq_limit & 15) << 24 | (uint32_t)(c->vbr_decay & 15) << 28;
    for (int t = 0; t < 3; t++)
        w[9 + t] = (uint32_t)(c->qp_min[t] & 127) | (uint32_t)(c->qp_max[t] & 127) << 8 |
                   (uint32_t)(c->qp_const[t] & 127) << 16 | (uint32_t)(c->qp_init[t] & 127) << 24;
}

int rc_qp_offset(int bit_depth)
{
    return bit_depth == 0 ? 0 : bit_depth == 1 ? 6 : 12;
}

int rc_cfg_clip(const rc_cfg *c, int type, int qp)
{
    int lo = c->qp_min[type] > -rc_qp_offset(c->bit_depth) ? c->qp_min[type] : -rc_qp_offset(c->bit_depth);
    int hi = c->qp_max[type] < 51 ? c->qp_max[type] : 51;
    if (hi < lo) hi = lo;
    return qp < lo ? lo : qp > hi ? hi : qp;
}

/* fixed-point log2 of the rate model */
int rc_log2(uint64_t x)
{
    int p = 0;
    unsigned idx;
    if (x == 0) x = 1;
    while ((x >> p) > 1) p++;
    idx = p >= 6 ? (unsigned)(x >> (p - 6)) & 63 : (unsigned)(x << (6 - p)) & 63;
    return 256 * p + (int)akb_rc_log2_table[idx];
}

/* ---------------------------------------------------------------------- */
/* rate figures */

static const char type_names[] = "IPB";

void rc_target_line(rc_line_sink *sink, const char *name, int stream, double value, double limit, int pass)
{
    char line[LINE_SIZE];
    snprintf(line, sizeof line, "TARGET %s.s%d %.2f %.2f %s", name, stream, value, limit, pass ? "pass" : "fail");
    sink(line);
}

/* mean size, target and QP of each picture type, to judge the plans */
static void type_figures(rc_line_sink *sink, const rc_cfg *c, int stream, const rc_picture_figure *pictures,
                         int count)
{
    double bits[3] = {0}, target_sum[3] = {0}, qp[3] = {0};
    int type_count[3] = {0}, length;
    char line[LINE_SIZE];

    for (int i = 0; i < count; i++) {
        const rc_picture_figure *p = &pictures[i];
        if (p->type > 2) continue;
        bits[p->type] += (double)p->bits;
        target_sum[p->type] += p->target;
        qp[p->type] += p->mean_qp / 256.0;
        type_count[p->type]++;
    }
    length = snprintf(line, sizeof line, "RATE s%d %s rate %u", stream, c->mode == MODE_CBR ? "cbr" : "vbr",
                      c->rate_bits);
    for (int t = 0; t < 3 && length < (int)sizeof line; t++)
        if (type_count[t] != 0)
            length += snprintf(line + length, sizeof line - length, ", %c %d %.0f/%.0f qp %.1f", type_names[t],
                               type_count[t], bits[t] / type_count[t], target_sum[t] / type_count[t],
                               qp[t] / type_count[t]);
    sink(line);
}

/* sizes by picture type and the CPB swing over pictures first..last */
static void window_figures(rc_line_sink *sink, const rc_cfg *c, int stream, const rc_picture_figure *pictures,
                           int first, int last, double error_pct)
{
    double bits[3] = {0}, target_sum[3] = {0};
    int type_count[3] = {0}, length;
    int64_t low = INT64_MAX, high = INT64_MIN;
    char line[LINE_SIZE];

    for (int i = first; i <= last; i++) {
        const rc_picture_figure *p = &pictures[i];
        if (p->cpb < low) low = p->cpb;
        if (p->cpb > high) high = p->cpb;
        if (p->type > 2) continue;
        bits[p->type] += (double)p->bits + p->stuffing;
        target_sum[p->type] += p->target;
        type_count[p->type]++;
    }
    length = snprintf(line, sizeof line, "WINDOW s%d pictures %d..%d %+.1f%%", stream, first, last, error_pct);
    for (int t = 0; t < 3 && length < (int)sizeof line; t++)
        if (type_count[t] != 0)
            length += snprintf(line + length, sizeof line - length, ", %c %d %.0f/%.0f", type_names[t],
                               type_count[t], bits[t] / type_count[t], target_sum[t] / type_count[t]);
    if (length < (int)sizeof line)
        snprintf(line + length, sizeof line - length, ", cpb %lld..%lld of %u", (long long)low, (long long)high,
                 c->cpb_size);
    sink(line);
}

void rc_rate_figures(rc_line_sink *sink, const rc_cfg *c, int stream, int fps, const rc_picture_figure *pictures,
                     int count)
{
    double total = 0, rate = c->rate_bits, worst_window = 0, worst_signed = 0;
    int worst_first = 0, under = 0, over = 0, mismatch = 0;
    int64_t cpb = c->cpb_init;

    type_figures(sink, c, stream, pictures, count);

    /* CPB replay against the reported fullness */
    for (int i = 0; i < count; i++) {
        const rc_picture_figure *p = &pictures[i];
        int64_t s = p->bits;
        total += (double)s + (c->mode == MODE_CBR ? p->stuffing : 0);
        if (s > cpb) under++;
        if (c->mode == MODE_CBR) {
            int64_t f = cpb - s + c->rate_bits;
            int64_t stuffing = f > (int64_t)c->cpb_size ? f - c->cpb_size : 0;
            if (f - (int64_t)p->stuffing > (int64_t)c->cpb_size) over++;
            cpb = f - stuffing;
            if (stuffing != p->stuffing) mismatch++;
        } else {
            int64_t f = cpb - s + c->peak_bits;
            cpb = f < (int64_t)c->cpb_size ? f : c->cpb_size;
        }
        if (cpb != p->cpb) mismatch++;
    }

    /* worst one-second window */
    if (c->mode == MODE_CBR && count >= fps) {
        for (int i = 0; i + fps <= count; i++) {
            double sum = 0, error;
            for (int k = i; k < i + fps; k++) sum += (double)pictures[k].bits + pictures[k].stuffing;
            error = (sum / (fps * rate) - 1.0) * 100.0;
            if (fabs(error) > worst_window) {
                worst_signed = error;
                worst_window = fabs(error);
                worst_first = i;
            }
        }
        window_figures(sink, c, stream, pictures, worst_first, worst_first + fps - 1, worst_signed);
    }
    window_figures(sink, c, stream, pictures, 0, count - 1, total / (count * rate) * 100.0 - 100.0);

    total = fabs(total / (count * rate) - 1.0) * 100.0;
    if (c->mode == MODE_CBR) {
        rc_target_line(sink, "cbr_rate_pct", stream, total, 3.0, total <= 3.0);
        rc_target_line(sink, "cbr_window_pct", stream, worst_window, 15.0, worst_window <= 15.0);
        rc_target_line(sink, "cbr_underflows", stream, under, 0, under == 0);
        rc_target_line(sink, "cbr_overflows", stream, over, 0, over == 0);
        rc_target_line(sink, "cbr_cpb_mismatches", stream, mismatch, 0, mismatch == 0);
    } else {
        rc_target_line(sink, "vbr_rate_pct", stream, total, 5.0, total <= 5.0);
        rc_target_line(sink, "vbr_underflows", stream, under, 0, under == 0);
        rc_target_line(sink, "vbr_cpb_mismatches", stream, mismatch, 0, mismatch == 0);
    }
}
