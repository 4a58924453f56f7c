/* Akebia-RC bit-exact reference model */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_rc_model.h"
#include "akb_rc_tables.h"

enum { MODE_CQP, MODE_CBR, MODE_VBR, MODE_RESERVED };

enum { PIC_I, PIC_P, PIC_B };

enum {
    ERR_REQ_STREAM,
    ERR_REQ_DISABLED,
    ERR_REQ_TYPE,
    ERR_REQ_RANGE,
    ERR_REQ_ORDER,
    ERR_ACT_COUNT,
    ERR_STAT_LOST,
    ERR_STAT_STRAY,
    ERR_STAT_MBCOUNT,
    ERR_STAT_ABORTED,
    ERR_CMD_REFUSED,
    ERR_CPB_UNDERFLOW,
    ERR_BOUND_UNMET
};

enum {
    CNT_REQUESTS,
    CNT_PICTURES,
    CNT_RECORDS,
    CNT_LOST,
    CNT_UNDERFLOWS,
    CNT_OVERFLOWS,
    CNT_STUFFING,
    COUNTERS
};

enum { RETIRE_DONE, RETIRE_ABORTED, RETIRE_LOST };

#define MAX_STREAMS 256
#define ERROR_LATENCY 64
#define ERROR_SLICE_QP 26

#define GROW(array, length, capacity)                                          \
    do {                                                                       \
        if ((length) == (capacity)) {                                          \
            (capacity) = (capacity) ? 2 * (capacity) : 16;                     \
            (array) = realloc((array), (capacity) * sizeof *(array));          \
            if (!(array))                                                      \
                abort();                                                       \
        }                                                                      \
    } while (0)

typedef struct {
    int enable, mode, bit_depth, bu_step, bu_tol;
    uint32_t bu_size, rate_bits, peak_bits, cpb_size, cpb_init, tmin;
    int max_dqp, alpha, smooth, act_weight, gain, aq_strength, aq_limit, vbr_decay;
    int ratio[3], qp_min[3], qp_max[3], qp_const[3], qp_init[3];
} rc_config;

typedef struct {
    uint16_t gen;
    rc_config config;
} config_version;

/* completion side of a stream's state after some number of completions */
typedef struct {
    int64_t L[3], A[3], NM[3], D[3];
    int Lv[3], Av[3], NMv[3], Dv[3];
    int64_t cpb, debt;
    size_t pops;
} model_state;

struct picture;
struct slice;

/* a stream's state from one fresh point to the next */
typedef struct epoch {
    struct epoch *copy;
    int started;
    model_state *history;
    size_t history_length, history_capacity;
    struct picture **pictures;
    size_t picture_count, picture_capacity;
    size_t plans_done, jobs_made;
    int lastqp[3], lastv[3];
} epoch;

typedef struct {
    struct slice *slice;
    uint32_t offset, m;
    int guard_start, position_known, done, qp, guard, unmet;
    uint32_t position;
} decision;

typedef struct {
    uint32_t position, bits, mbs;
    int lost;
} bits_point;

typedef struct slice {
    struct slice *copy;
    size_t number;
    int stream, pic_type, idr, first, last, act_valid, pic_act;
    uint32_t pic_mbs, width_mbs, first_mb, slice_mbs, extra_bits;
    int error, err_code, error_qp;
    uint64_t edge;
    size_t error_event;
    struct picture *picture;
    uint32_t m_start;
    int dispatched, retired, answered;
    int observed, compared;
    uint32_t observed_words[4];
    int resolved, qp;
    uint32_t position;
    uint32_t beats;
    int ended;
    uint64_t first_beat;
    int partitioned;
    size_t decision_first, decision_count;
} slice;

typedef struct picture {
    struct picture *copy;
    size_t number;
    int stream;
    epoch *epoch;
    size_t index;
    int pic_seq, pic_type, idr, act_valid, pic_act;
    uint32_t pic_mbs, width_mbs, extra_bits;
    size_t version_index;

    /* plan */
    int plan_done, plan_observed;
    uint32_t observed_position;
    uint16_t observed_gen, observed_completions;
    int qp, unmet, mode, alpha, lo, hi, bu_step, bu_tol, aq_strength, aq_limit;
    uint32_t bu_size, target, target_mb, position;
    int32_t log_unit_target, log_predicted, log_pic_mbs;
    int64_t upper_mb;
    uint16_t cfg_gen, completions;

    /* slices and basic units */
    slice **slices;
    size_t slice_count, slice_capacity, slices_partitioned, slices_ended;
    uint32_t next_m;
    decision *decisions;
    size_t decision_count, decision_capacity, decisions_done;
    size_t beat_slice;
    uint32_t beat_index;

    /* issue side */
    int closed, closed_by_abandon, issue_done, mean_taken, mean_valid, mean;
    uint32_t mbs, beats_done;
    int64_t qp_sum, act_sum;

    /* feedback side */
    int64_t bits, records;
    bits_point *points;
    size_t point_count, point_capacity;
    uint64_t bytes;
    int lost, invalid, aborted;

    /* completion and report */
    int job_made, job_by_record, job_applied, job_lost, job_invalid, job_aborted;
    uint32_t job_position, job_bytes, job_mb_bits;
    uint64_t job_edge;
    size_t job_version;
    uint32_t report[8], observed_report[8];
    int report_observed, report_compared, report_taken;
    int complete;
} picture;

typedef struct {
    slice *slice;
    uint32_t index;
    int la, roi_mode, roi_qp, last;
    int done, qp, bu_qp, bu_start, guard, guard_unmet;
    uint32_t position;
    int observed, observed_last, compared, answered;
    uint32_t observed_words[2];
} beat;

typedef struct {
    slice *slice;
    picture *picture;
    int stream;
    uint32_t first_mb, slice_mbs;
    int last, error, synthetic, abandoned;
    uint64_t mb_sum, mb_records;
} entry;

typedef struct {
    int committed;
    uint16_t gen;
    config_version *versions;
    size_t version_count, version_capacity;
    epoch *epoch;
    int open;
    picture *open_picture;
    int pic_seq, mean_valid, mean, in_flight, held;
} stream_context;

typedef struct {
    const char *name;
    int low, width;
} field_spec;

/* an error since ERR was last zero, with the edges it can have been found at */
typedef struct {
    int bit, stream;
    uint64_t earliest, latest;
} error_event;

typedef struct {
    int num_streams, slices_in_flight;
    stream_context streams[MAX_STREAMS];
    uint32_t position, err, counters[COUNTERS];
    uint64_t edge;
    error_event *errors;
    size_t error_count, error_capacity;

    slice **slices;
    uint64_t slice_base;
    size_t slice_count, slice_capacity;
    uint64_t sqp_next, act_next, dispatch_next;

    beat *beats;
    uint64_t beat_base;
    size_t beat_count, beat_capacity;
    uint64_t mbqp_next;

    entry *queue;
    size_t queue_count, queue_capacity;

    picture **reports;
    uint64_t report_base;
    size_t report_count, report_capacity;
    uint64_t report_next;

    picture **pending;
    size_t pending_count, pending_capacity;

    epoch **epochs;
    size_t epoch_count, epoch_capacity;

    size_t request_number, picture_number;
    int failures, unreported, trace, result;
    char message[512];

    /* Plans with a picture in flight that had records back, and those among
       them whose target or QP differ from a plan that counts the picture at
       its T; the scenario reports them. */
    struct {
        uint32_t partial, moved, over_moved;
    } projection_counts[MAX_STREAMS];

    /* bit k set: this candidate took the "after" order at fork k */
    uint64_t orders;
} model_data;

/* Candidate states. A request still waiting for its plan at an ABANDON or
   FLUSH_ALL can be dispatched before or after the marks, so the command
   forks the state and every later input goes to each candidate. A candidate
   is dropped as soon as it fails where another one does not. */
#define MAX_CANDIDATES 16
#define MAX_FORKS 64

enum { FORK_OPEN, FORK_BEFORE, FORK_AFTER, FORK_EITHER };

static model_data first_instance;
static model_data *current = &first_instance;
static model_data *candidates[MAX_CANDIDATES] = {&first_instance};
static int candidate_count = 1;

static struct {
    int state, stream, affected;
    uint64_t edge;
} forks[MAX_FORKS];
static int fork_count, last_fork = -1, left_waiting = -1;
static char combined_message[2048];

#define model (*current)

static const field_spec sqp_fields[] = {
    {"qp", 0, 7},           {"error", 7, 1},     {"err_code", 8, 4},
    {"first_slice", 12, 1}, {"planned", 13, 1},  {"unmet", 14, 1},
    {"zero[15]", 15, 1},    {"pic_type", 16, 2}, {"pic_seq", 18, 2},
    {"zero[23:20]", 20, 4}, {"stream", 24, 8},   {"position", 32, 32},
    {"cfg_gen", 64, 16},    {"completions", 80, 16},
    {"target", 96, 32},     {NULL, 0, 0}};

static const field_spec mbqp_fields[] = {
    {"qp", 0, 7},      {"bu_start", 7, 1},  {"error", 8, 1},
    {"bu_qp", 9, 7},   {"stream", 16, 8},   {"position", 24, 32},
    {"guard", 56, 1},  {"guard_unmet", 57, 1}, {"zero[63:58]", 58, 6},
    {NULL, 0, 0}};

static const field_spec rpt_fields[] = {
    {"stream", 0, 8},       {"pic_type", 8, 2},    {"lost", 10, 1},
    {"invalid", 11, 1},     {"aborted", 12, 1},    {"underflow", 13, 1},
    {"updated", 14, 1},     {"zero[15]", 15, 1},   {"cfg_gen", 16, 16},
    {"position", 32, 32},   {"pic_bits", 64, 32},  {"mb_bits", 96, 32},
    {"target", 128, 32},    {"stuffing", 160, 32}, {"cpb", 192, 40},
    {"mean_qp", 232, 15},   {"zero[255:247]", 247, 9}, {NULL, 0, 0}};

static void progress(void);

/* Integer helpers */

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }
static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }
static int64_t clamp64(int64_t x, int64_t lo, int64_t hi) { return min64(max64(x, lo), hi); }

static int64_t asr(int64_t value, int shift)
{
    return value >= 0 ? value >> shift : -((-(value + 1)) >> shift) - 1;
}

static int64_t floor_div(int64_t a, int64_t b)
{
    int64_t quotient = a / b;
    if (a % b != 0 && ((a < 0) != (b < 0)))
        quotient--;
    return quotient;
}

static int64_t sat_signed(int64_t value, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
    return clamp64(value, -hi - 1, hi);
}

static uint32_t sat32(int64_t value) { return (uint32_t)clamp64(value, 0, UINT32_MAX); }

/* complexity a plan or an update starts from */
static int64_t base_complexity(const model_state *state, int t)
{
    if ((t == PIC_I || t == PIC_B) && state->Dv[t] && state->Lv[PIC_P])
        return sat_signed(state->L[PIC_P] + state->D[t], 20);
    return state->L[t];
}

static int sext(uint64_t value, int width)
{
    uint64_t sign = (uint64_t)1 << (width - 1);
    return (int)((int64_t)((value & ((sign << 1) - 1)) ^ sign) - (int64_t)sign);
}

int32_t rc_model_log2(uint64_t value)
{
    int p = 0;
    unsigned index;
    if (value == 0)
        value = 1;
    while (p < 63 && (value >> (p + 1)) != 0)
        p++;
    index = p >= 6 ? (unsigned)(value >> (p - 6)) & 63 : (unsigned)(value << (6 - p)) & 63;
    return 256 * p + (int32_t)akb_rc_log2_table[index];
}

uint32_t rc_model_exp2(int64_t value)
{
    uint64_t result;
    if (value < 0)
        return 0;
    if ((value >> 8) >= 32)
        return UINT32_MAX;
    result = ((uint64_t)akb_rc_exp2_table[(value & 255) >> 2] << (value >> 8)) >> 14;
    return result > UINT32_MAX ? UINT32_MAX : (uint32_t)result;
}

static int64_t divr(int64_t a, int64_t b) { return clamp64(floor_div(2 * a + b, 2 * b), -128, 127); }

static int64_t divc(int64_t a, int64_t b) { return clamp64(floor_div(a + b - 1, b), -128, 127); }

static int qp_for(int64_t complexity, int64_t bits, int alpha)
{
    return (int)(4 + divr(6 * (complexity - rc_model_log2((uint64_t)bits)), alpha));
}

static uint64_t field(const uint32_t *words, int low, int width)
{
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
        int at = low + bit;
        value |= (uint64_t)((words[at >> 5] >> (at & 31)) & 1) << bit;
    }
    return value;
}

static void put(uint32_t *words, int low, int width, uint64_t value)
{
    for (int bit = 0; bit < width; bit++) {
        int at = low + bit;
        uint32_t mask = 1u << (at & 31);
        if ((value >> bit) & 1)
            words[at >> 5] |= mask;
        else
            words[at >> 5] &= ~mask;
    }
}

/* Failures */

static void fail(const char *format, ...)
{
    va_list args;
    model.failures++;
    if (model.unreported++ == 0) {
        va_start(args, format);
        vsnprintf(model.message, sizeof model.message, format, args);
        va_end(args);
    }
}

static int end_check(void)
{
    int result = model.unreported;
    model.unreported = 0;
    return result;
}

static void compare_fields(const char *what, const field_spec *fields, const uint32_t *expected,
                           const uint32_t *got)
{
    for (const field_spec *f = fields; f->name; f++) {
        uint64_t want = field(expected, f->low, f->width);
        uint64_t have = field(got, f->low, f->width);
        if (want != have) {
            fail("%s: %s expected %llu (0x%llx), got %llu (0x%llx)", what, f->name,
                 (unsigned long long)want, (unsigned long long)want, (unsigned long long)have,
                 (unsigned long long)have);
            return;
        }
    }
}

static size_t set_err_between(int bit, int stream, uint64_t earliest, uint64_t latest)
{
    error_event *e;
    model.err |= 1u << bit;
    GROW(model.errors, model.error_count, model.error_capacity);
    e = &model.errors[model.error_count];
    e->bit = bit;
    e->stream = stream;
    e->earliest = earliest;
    e->latest = latest;
    return model.error_count++;
}

static void set_err(int bit, int stream)
{
    set_err_between(bit, stream, model.edge, model.edge + ERROR_LATENCY);
}

/* Configuration */

static rc_config decode_config(const uint32_t *words)
{
    rc_config c;
    c.enable = words[0] & 1;
    c.mode = (words[0] >> 1) & 3;
    c.bit_depth = (words[0] >> 3) & 3;
    c.bu_step = (words[0] >> 5) & 7;
    c.bu_tol = (words[0] >> 8) & 255;
    c.bu_size = words[0] >> 16;
    c.rate_bits = words[1];
    c.peak_bits = words[2];
    c.cpb_size = words[3];
    c.cpb_init = words[4];
    c.tmin = words[5] & 0xFFFFFF;
    c.max_dqp = (words[5] >> 24) & 63;
    c.ratio[0] = sext(words[6], 12);
    c.ratio[1] = sext(words[6] >> 12, 12);
    c.ratio[2] = sext(words[7], 12);
    c.alpha = (words[7] >> 12) & 0x3FF;
    c.smooth = (words[7] >> 22) & 0x1FF;
    c.act_weight = words[8] & 0x1FF;
    c.gain = (words[8] >> 9) & 0x1FF;
    c.aq_strength = (words[8] >> 18) & 63;
    c.aq_limit = (words[8] >> 24) & 15;
    c.vbr_decay = (words[8] >> 28) & 15;
    for (int t = 0; t < 3; t++) {
        c.qp_min[t] = sext(words[9 + t], 7);
        c.qp_max[t] = sext(words[9 + t] >> 8, 7);
        c.qp_const[t] = sext(words[9 + t] >> 16, 7);
        c.qp_init[t] = sext(words[9 + t] >> 24, 7);
    }
    return c;
}

static void clip_range(const rc_config *c, int t, int *lo, int *hi)
{
    int offset = c->bit_depth == 0 ? 0 : c->bit_depth == 1 ? 6 : 12;
    *lo = (int)max64(c->qp_min[t], -offset);
    *hi = (int)max64(min64(c->qp_max[t], 51), *lo);
}

static int clip_config(const rc_config *c, int t, int q)
{
    int lo, hi;
    clip_range(c, t, &lo, &hi);
    return (int)clamp64(q, lo, hi);
}

static const rc_config *current_config(const stream_context *stream)
{
    return &stream->versions[stream->version_count - 1].config;
}

/* Containers */

static slice *slice_at(uint64_t index) { return model.slices[index - model.slice_base]; }
static uint64_t slice_end(void) { return model.slice_base + model.slice_count; }
static beat *beat_at(uint64_t index) { return &model.beats[index - model.beat_base]; }
static uint64_t beat_end(void) { return model.beat_base + model.beat_count; }
static picture *report_at(uint64_t index) { return model.reports[index - model.report_base]; }
static uint64_t report_end(void) { return model.report_base + model.report_count; }

static void new_epoch(stream_context *stream)
{
    epoch *e = calloc(1, sizeof *e);
    if (!e)
        abort();
    GROW(model.epochs, model.epoch_count, model.epoch_capacity);
    model.epochs[model.epoch_count++] = e;
    stream->epoch = e;
}

static void start_epoch(epoch *e, const rc_config *c)
{
    model_state fresh;
    memset(&fresh, 0, sizeof fresh);
    fresh.cpb = c->cpb_init;
    GROW(e->history, e->history_length, e->history_capacity);
    e->history[e->history_length++] = fresh;
    e->started = 1;
}

static void free_points(picture *p)
{
    free(p->points);
    p->points = NULL;
    p->point_count = p->point_capacity = 0;
}

/* The bits points stay until the next plan of the stream is made, because
   that plan reads them for the picture's projection. */
static void free_picture_detail(picture *p)
{
    free(p->slices);
    free(p->decisions);
    p->slices = NULL;
    p->decisions = NULL;
    if (p->epoch->plans_done > p->index + 1)
        free_points(p);
}

static void free_all(void)
{
    for (size_t i = 0; i < model.slice_count; i++)
        free(model.slices[i]);
    for (size_t i = 0; i < model.epoch_count; i++) {
        epoch *e = model.epochs[i];
        for (size_t j = 0; j < e->picture_count; j++) {
            free_picture_detail(e->pictures[j]);
            free_points(e->pictures[j]);
            free(e->pictures[j]);
        }
        free(e->pictures);
        free(e->history);
        free(e);
    }
    for (int s = 0; s < MAX_STREAMS; s++)
        free(model.streams[s].versions);
    free(model.slices);
    free(model.beats);
    free(model.queue);
    free(model.reports);
    free(model.pending);
    free(model.epochs);
    free(model.errors);
    memset(&model, 0, sizeof model);
}

/* Drop what no check can reach any more */
static void trim(void)
{
    size_t drop = 0;
    while (drop < model.beat_count) {
        beat *b = &model.beats[drop];
        if (!b->answered || !b->done || (b->observed && !b->compared))
            break;
        drop++;
    }
    if (drop > 0 && (drop >= 4096 || drop == model.beat_count)) {
        memmove(model.beats, model.beats + drop, (model.beat_count - drop) * sizeof *model.beats);
        model.beat_count -= drop;
        model.beat_base += drop;
    }

    drop = 0;
    while (drop < model.slice_count) {
        slice *s = model.slices[drop];
        if (!s->answered || (s->observed && !s->compared) || !s->ended || !s->retired)
            break;
        if (!s->error && !s->picture->complete)
            break;
        if (s->beats > 0 && model.beat_base < s->first_beat + s->beats)
            break;
        drop++;
    }
    if (drop > 0) {
        for (size_t i = 0; i < drop; i++)
            free(model.slices[i]);
        memmove(model.slices, model.slices + drop, (model.slice_count - drop) * sizeof *model.slices);
        model.slice_count -= drop;
        model.slice_base += drop;
    }

    drop = 0;
    while (drop < model.report_count) {
        picture *p = model.reports[drop];
        if (!p->report_taken || (p->report_observed && !p->report_compared))
            break;
        drop++;
    }
    if (drop > 0) {
        memmove(model.reports, model.reports + drop, (model.report_count - drop) * sizeof *model.reports);
        model.report_count -= drop;
        model.report_base += drop;
    }
}

/* Feedback side */

static void record_bits(picture *p)
{
    bits_point point = {model.position, sat32(p->bits), sat32(p->records), p->lost};
    if (p->point_count > 0 && p->points[p->point_count - 1].position == model.position) {
        p->points[p->point_count - 1] = point;
        return;
    }
    GROW(p->points, p->point_count, p->point_capacity);
    p->points[p->point_count++] = point;
}

static bits_point snapshot(const picture *p, uint32_t position)
{
    bits_point none = {position, 0, 0, 0};
    size_t lo = 0, hi = p->point_count;
    while (lo < hi) {
        size_t mid = (lo + hi) / 2;
        if (p->points[mid].position <= position)
            lo = mid + 1;
        else
            hi = mid;
    }
    return lo == 0 ? none : p->points[lo - 1];
}

static void make_job(picture *p, int by_record)
{
    stream_context *stream = &model.streams[p->stream];
    p->job_made = 1;
    p->job_by_record = by_record;
    p->job_position = model.position;
    p->job_edge = model.edge;
    p->job_version = stream->version_count - 1;
    p->job_lost = p->lost;
    p->job_invalid = p->invalid;
    p->job_aborted = p->aborted;
    p->job_bytes = sat32((int64_t)p->bytes);
    p->job_mb_bits = sat32(p->bits);
    p->epoch->jobs_made++;
    stream->in_flight--;
    GROW(model.reports, model.report_count, model.report_capacity);
    model.reports[model.report_count++] = p;
    model.counters[CNT_PICTURES]++;
}

static void retire_head(int kind, uint32_t bytes, uint32_t mbs, int by_record)
{
    entry e = model.queue[0];
    picture *p = e.picture;
    memmove(model.queue, model.queue + 1, (model.queue_count - 1) * sizeof *model.queue);
    model.queue_count--;
    if (e.slice)
        e.slice->retired = 1;
    if (kind == RETIRE_LOST && !e.synthetic) {
        set_err(ERR_STAT_LOST, e.stream);
        model.counters[CNT_LOST]++;
    }
    if (e.error)
        return;

    switch (kind) {
    case RETIRE_DONE:
        p->bytes += bytes;
        if (mbs != e.slice_mbs) {
            p->invalid = 1;
            set_err(ERR_STAT_MBCOUNT, e.stream);
        }
        break;
    case RETIRE_ABORTED:
        p->bytes += bytes;
        p->aborted = 1;
        set_err(ERR_STAT_ABORTED, e.stream);
        p->bits -= (int64_t)e.mb_sum;
        p->records -= (int64_t)e.mb_records;
        record_bits(p);
        break;
    default:
        p->lost = 1;
        p->bits -= (int64_t)e.mb_sum;
        p->records -= (int64_t)e.mb_records;
        record_bits(p);
        break;
    }
    if (e.last)
        make_job(p, by_record);
}

/* Abandoned entries leave once they are the head and their slice has issued */
static void retire_abandoned(void)
{
    while (model.queue_count > 0 && model.queue[0].abandoned &&
           (!model.queue[0].slice || model.queue[0].slice->ended))
        retire_head(RETIRE_LOST, 0, 0, 0);
}

static int entry_fits(const entry *e, int kind, int stream, uint32_t address)
{
    if (e->abandoned || e->stream != stream)
        return 0;
    if (kind == 2)
        return 1;
    return address >= e->first_mb && (uint64_t)address < (uint64_t)e->first_mb + e->slice_mbs;
}

static void dispatch(void)
{
    while (model.dispatch_next < slice_end()) {
        slice *s = slice_at(model.dispatch_next);
        stream_context *stream = s->stream < model.num_streams ? &model.streams[s->stream] : NULL;
        entry e;
        if (model.queue_count >= (size_t)model.slices_in_flight)
            return;
        if (!s->error && s->first && stream->in_flight >= 2)
            return;
        if (!s->error && s->first)
            stream->in_flight++;
        memset(&e, 0, sizeof e);
        e.slice = s;
        e.picture = s->picture;
        e.stream = s->stream;
        e.first_mb = s->first_mb;
        e.slice_mbs = s->slice_mbs;
        e.last = s->last;
        e.error = s->error;
        GROW(model.queue, model.queue_count, model.queue_capacity);
        model.queue[model.queue_count++] = e;
        s->dispatched = 1;
        if (stream)
            stream->held--;
        model.dispatch_next++;
    }
}

/* Issue side */

static void check_issue_done(picture *p)
{
    stream_context *stream = &model.streams[p->stream];
    if (p->issue_done || !p->closed || p->slices_ended != p->slice_count)
        return;
    p->issue_done = 1;
    if (p->closed_by_abandon)
        return;
    stream->mean = (int)rc_model_exp2(rc_model_log2((uint64_t)p->act_sum) - rc_model_log2(p->mbs));
    stream->mean_valid = 1;
}

static decision *decision_of(const slice *s, uint32_t index)
{
    picture *p = s->picture;
    uint32_t covered = index < s->slice_mbs ? index : s->slice_mbs - 1;
    size_t lo = s->decision_first, hi = s->decision_first + s->decision_count;
    while (hi - lo > 1) {
        size_t mid = (lo + hi) / 2;
        if (p->decisions[mid].offset <= covered)
            lo = mid;
        else
            hi = mid;
    }
    return &p->decisions[lo];
}

static void observe_position(decision *d, uint32_t position)
{
    if (!d->position_known && !d->done) {
        d->position_known = 1;
        d->position = position;
    }
}

static void add_decision(picture *p, slice *s, uint32_t offset, int guard_start)
{
    decision d;
    memset(&d, 0, sizeof d);
    d.slice = s;
    d.offset = offset;
    d.m = s->m_start + offset;
    d.guard_start = guard_start;
    GROW(p->decisions, p->decision_count, p->decision_capacity);
    p->decisions[p->decision_count++] = d;
}

static void slice_words(const slice *s, uint32_t *words)
{
    memset(words, 0, 4 * sizeof *words);
    put(words, 0, 7, (uint64_t)(s->qp & 127));
    put(words, 12, 1, (uint64_t)s->first);
    put(words, 24, 8, (uint64_t)s->stream);
    if (s->error) {
        put(words, 7, 1, 1);
        put(words, 8, 4, (uint64_t)s->err_code);
        put(words, 16, 2, (uint64_t)s->pic_type);
    } else {
        const picture *p = s->picture;
        put(words, 13, 1, (uint64_t)s->first);
        put(words, 14, 1, (uint64_t)p->unmet);
        put(words, 16, 2, (uint64_t)p->pic_type);
        put(words, 18, 2, (uint64_t)p->pic_seq);
        put(words, 32, 32, s->position);
        put(words, 64, 16, p->cfg_gen);
        put(words, 80, 16, p->completions);
        put(words, 96, 32, p->target);
    }
}

static void compare_slice(slice *s)
{
    uint32_t expected[4];
    char what[96];
    if (!s->observed || s->compared || !s->resolved)
        return;
    s->compared = 1;
    slice_words(s, expected);
    snprintf(what, sizeof what, "sqp of request %zu (stream %d)", s->number, s->stream);
    compare_fields(what, sqp_fields, expected, s->observed_words);
}

static void beat_words(const beat *b, uint32_t *words)
{
    words[0] = words[1] = 0;
    put(words, 0, 7, (uint64_t)(b->qp & 127));
    put(words, 7, 1, (uint64_t)b->bu_start);
    put(words, 8, 1, (uint64_t)b->slice->error);
    put(words, 9, 7, (uint64_t)(b->bu_qp & 127));
    put(words, 16, 8, (uint64_t)b->slice->stream);
    put(words, 24, 32, b->position);
    put(words, 56, 1, (uint64_t)b->guard);
    put(words, 57, 1, (uint64_t)b->guard_unmet);
}

static void compare_beat(beat *b)
{
    uint32_t expected[2];
    char what[128];
    if (!b->observed || b->compared || !b->done)
        return;
    b->compared = 1;
    beat_words(b, expected);
    snprintf(what, sizeof what, "mbqp of request %zu (stream %d) beat %u", b->slice->number,
             b->slice->stream, b->index);
    if (b->observed_last != b->last)
        fail("%s: tlast expected %d, got %d", what, b->last, b->observed_last);
    compare_fields(what, mbqp_fields, expected, b->observed_words);
}

static void compare_report(picture *p)
{
    char what[96];
    if (!p->report_observed || p->report_compared || !p->job_applied)
        return;
    p->report_compared = 1;
    snprintf(what, sizeof what, "report of picture %zu (stream %d)", p->number, p->stream);
    compare_fields(what, rpt_fields, p->report, p->observed_report);
}

/* Plan */

static size_t match_completions(const epoch *e, uint16_t reported, int *found)
{
    size_t made = e->jobs_made;
    size_t back = (uint16_t)((uint16_t)made - reported);
    *found = back <= made;
    return *found ? made - back : made;
}

/* a picture in flight as the plan at this position counts it */
static int64_t projection(const picture *slot, const model_state *state, uint32_t position)
{
    bits_point snap = snapshot(slot, position);
    int64_t rem = (int64_t)slot->pic_mbs - snap.mbs, share = 0;
    int t = slot->pic_type;
    if (snap.lost)
        return slot->target;
    if (rem > 0)
        share = rc_model_exp2((int64_t)slot->log_unit_target + rc_model_log2((uint64_t)rem) - slot->log_pic_mbs);
    return (int64_t)snap.bits + share + slot->extra_bits + (state->NMv[t] ? state->NM[t] : 0);
}

static void compute_plan(picture *p, const rc_config *c, const model_state *state, size_t slots,
                         int64_t inflight_target)
{
    epoch *e = p->epoch;
    int t = p->pic_type;

    clip_range(c, t, &p->lo, &p->hi);
    p->mode = c->mode;
    p->alpha = c->alpha > 64 ? c->alpha : 64;
    p->bu_size = c->bu_size;
    p->bu_step = c->bu_step;
    p->bu_tol = c->bu_tol;
    p->aq_strength = c->aq_strength;
    p->aq_limit = c->aq_limit;
    p->log_pic_mbs = rc_model_log2(p->pic_mbs);
    p->unmet = 0;

    if (c->mode == MODE_CQP || c->mode == MODE_RESERVED) {
        p->qp = (int)clamp64(c->qp_const[t], p->lo, p->hi);
        p->target = 0;
        p->target_mb = 1;
        p->upper_mb = 0;
        p->log_unit_target = 0;
        p->log_predicted = 0;
    } else {
        int64_t R = c->rate_bits, B = c->cpb_size, k = (int64_t)slots;
        int64_t arrival = c->mode == MODE_VBR ? c->peak_bits : R;
        int64_t F = state->cpb - inflight_target + k * arrival;
        int64_t dev, rel, lt, Lc, nm, Tmb, Lmb;
        if (c->mode == MODE_VBR)
            F = min64(F, B);
        dev = c->mode == MODE_CBR ? F - (B >> 1) : -(state->debt + inflight_target - k * R);
        rel = 0;
        if (dev != 0) {
            uint64_t magnitude = (uint64_t)(dev < 0 ? -dev : dev);
            rel = min64(rc_model_exp2((int64_t)rc_model_log2(magnitude) - rc_model_log2((uint64_t)B) + 2048),
                        256);
            if (dev < 0)
                rel = -rel;
        }
        lt = rc_model_log2((uint64_t)R) + c->ratio[t] + asr(c->gain * rel, 8);
        p->target = rc_model_exp2(lt);

        Lc = base_complexity(state, t);
        if (p->act_valid && state->Av[t])
            Lc += asr(c->act_weight * ((int64_t)p->pic_act - state->A[t]), 8);
        nm = state->NMv[t] ? state->NM[t] : 0;
        Tmb = max64(max64((int64_t)p->target - p->extra_bits - nm, c->tmin), 1);
        p->target_mb = (uint32_t)Tmb;
        p->upper_mb = sat_signed(F - (B >> 3) - p->extra_bits - nm, 40);
        Lmb = F + R - B - p->extra_bits - nm;

        if (!state->Lv[t]) {
            p->qp = (int)clamp64(c->qp_init[t], p->lo, p->hi);
        } else {
            int q = qp_for(Lc, Tmb, p->alpha);
            int cbr_bound = c->mode == MODE_CBR && Lmb > 0;
            int qlo;
            if (!p->idr && e->lastv[t])
                q = (int)clamp64(q, e->lastqp[t] - c->max_dqp, e->lastqp[t] + c->max_dqp);
            if (cbr_bound)
                q = (int)min64(q, qp_for(Lc, Lmb, p->alpha));
            qlo = p->upper_mb > 0 ? qp_for(Lc, p->upper_mb, p->alpha) : 51;
            q = (int)max64(q, qlo);
            p->qp = (int)clamp64(q, p->lo, p->hi);
            p->unmet = p->qp < qlo || (cbr_bound && p->qp > qp_for(Lc, Lmb, p->alpha));
        }

        /* share the issue side steers to, and the model's bits at the plan QP */
        p->log_unit_target = rc_model_log2((uint64_t)(p->upper_mb > 0 ? min64(Tmb, p->upper_mb) : Tmb));
        p->log_predicted = p->log_unit_target;
        if (state->Lv[t])
            p->log_predicted = (int32_t)sat_signed(Lc - asr(p->alpha * asr((int64_t)(p->qp - 4) * 683, 4), 8), 20);
    }
}

void rc_model_projection_counts(int stream, uint32_t *partial, uint32_t *moved, uint32_t *over_moved)
{
    int s = stream >= 0 && stream < MAX_STREAMS ? stream : 0;
    *partial = model.projection_counts[s].partial;
    *moved = model.projection_counts[s].moved;
    *over_moved = model.projection_counts[s].over_moved;
}

static void plan(picture *p, const rc_config *c, const model_state *state, size_t slots)
{
    epoch *e = p->epoch;
    int64_t projected = 0, targets = 0;
    int returned = 0, over = 0;

    for (size_t i = state->pops; i < p->index; i++) {
        const picture *slot = e->pictures[i];
        int64_t proj = projection(slot, state, p->position);
        projected += proj;
        targets += slot->target;
        returned |= snapshot(slot, p->position).mbs > 0;
        over |= proj > slot->target;
    }
    if (returned && (c->mode == MODE_CBR || c->mode == MODE_VBR)) {
        uint32_t target;
        int qp;
        compute_plan(p, c, state, slots, targets);
        target = p->target;
        qp = p->qp;
        compute_plan(p, c, state, slots, projected);
        model.projection_counts[p->stream].partial++;
        if (p->target != target || p->qp != qp) {
            model.projection_counts[p->stream].moved++;
            model.projection_counts[p->stream].over_moved += over;
        }
    } else {
        compute_plan(p, c, state, slots, projected);
    }
    if (model.trace)
        printf("MODEL plan picture %zu stream %d position %u completions %u: slots %zu PROJ %lld (T %lld) cpb %lld "
               "target %u Tmb %u LOG2(Tbu) %d LP %d Umb %lld qp %d unmet %d\n",
               p->number, p->stream, p->position, p->completions, slots, (long long)projected, (long long)targets,
               (long long)state->cpb, p->target, p->target_mb, p->log_unit_target, p->log_predicted,
               (long long)p->upper_mb, p->qp, p->unmet);
    e->lastqp[p->pic_type] = p->qp;
    e->lastv[p->pic_type] = 1;
    if (p->unmet)
        set_err_between(ERR_BOUND_UNMET, p->stream, p->slices[0]->edge, model.edge);
}

/* Completion jobs a plan at this position must and may include */
static void check_completion_window(const picture *p, uint32_t position, size_t count)
{
    const epoch *e = p->epoch;
    size_t least = 0, most = e->jobs_made;
    size_t from = p->index >= 3 ? p->index - 3 : 0;
    for (size_t j = from; j < e->jobs_made; j++) {
        const picture *done = e->pictures[j];
        if (done->job_by_record && done->job_position <= position)
            least = j + 1;
        if (done->job_position > position && most == e->jobs_made)
            most = j;
    }
    if (count < least || count > most)
        fail("plan of picture %zu (stream %d) at position %u: completions %zu outside %zu to %zu",
             p->number, p->stream, position, count, least, most);
}

static size_t find_version(const stream_context *stream, size_t from, uint16_t gen, int *found)
{
    for (size_t v = stream->version_count; v-- > from;) {
        if (stream->versions[v].gen == gen) {
            *found = 1;
            return v;
        }
    }
    *found = 0;
    return from;
}

static void partition(picture *p);

static int resolve_plan(picture *p, int forced)
{
    epoch *e = p->epoch;
    stream_context *stream = &model.streams[p->stream];
    uint32_t position;
    size_t count, version, slots;
    slice *first = p->slices[0];
    const rc_config *c;

    if (p->plan_done)
        return 0;
    if (p->index > 0 && !e->pictures[p->index - 1]->plan_done)
        return 0;

    if (p->plan_observed && !(forced && p->observed_position > model.position)) {
        int found;
        position = p->observed_position;
        if (position > model.position)
            return 0;
        count = match_completions(e, p->observed_completions, &found);
        if (found && count <= p->index && e->started && count > e->history_length - 1)
            return 0;
        if (!found || count > p->index) {
            fail("plan of picture %zu (stream %d): completions %u, the model has made %zu",
                 p->number, p->stream, p->observed_completions, e->jobs_made);
            count = e->started ? e->history_length - 1 : 0;
        } else {
            check_completion_window(p, position, count);
        }
        version = find_version(stream, p->version_index, p->observed_gen, &found);
        if (!found)
            fail("plan of picture %zu (stream %d): cfg_gen %u was not committed since its request",
                 p->number, p->stream, p->observed_gen);
    } else if (forced) {
        if (p->plan_observed)
            fail("plan of picture %zu (stream %d): position %u beyond the %u records fed",
                 p->number, p->stream, p->observed_position, model.position);
        position = model.position;
        count = e->started ? e->history_length - 1 : 0;
        version = stream->version_count - 1;
    } else {
        return 0;
    }

    c = &stream->versions[version].config;
    if (!e->started)
        start_epoch(e, c);
    slots = p->index - e->history[count].pops;
    if (slots > 1)
        fail("plan of picture %zu (stream %d): planned with %zu pictures in flight", p->number,
             p->stream, slots);
    p->position = position;
    p->cfg_gen = stream->versions[version].gen;
    p->completions = (uint16_t)count;
    plan(p, c, &e->history[count], slots);
    p->plan_done = 1;
    e->plans_done++;
    for (size_t i = p->index > 2 ? p->index - 2 : 0; i < p->index; i++)
        if (e->pictures[i]->complete)
            free_points(e->pictures[i]);

    first->resolved = 1;
    first->qp = p->qp;
    first->position = position;
    compare_slice(first);
    partition(p);
    return 1;
}

/* Basic units */

static void partition(picture *p)
{
    if (!p->plan_done)
        return;
    while (p->slices_partitioned < p->slice_count) {
        slice *s = p->slices[p->slices_partitioned];
        s->decision_first = p->decision_count;
        add_decision(p, s, 0, 0);
        {
            uint32_t guard_every = p->mode == MODE_CBR || p->mode == MODE_VBR ? max64(p->width_mbs, 32) : 0;
            for (uint32_t offset = 1; offset < s->slice_mbs; offset++) {
                uint32_t m = s->m_start + offset;
                if (p->bu_size > 0 && m % p->bu_size == 0)
                    add_decision(p, s, offset, 0);
                else if (guard_every > 0 && m % guard_every == 0)
                    add_decision(p, s, offset, 1);
            }
        }
        s->decision_count = p->decision_count - s->decision_first;
        s->partitioned = 1;

        if (p->slices_partitioned == 0) {
            decision *base = &p->decisions[0];
            base->done = 1;
            base->qp = p->qp;
            base->position = p->position;
            base->position_known = 1;
            p->decisions_done = 1;
        } else if (s->observed) {
            observe_position(&p->decisions[s->decision_first], (uint32_t)field(s->observed_words, 32, 32));
        }
        for (uint32_t i = 0; i < s->beats; i++) {
            beat *b = beat_at(s->first_beat + i);
            if (b->observed)
                observe_position(decision_of(s, i), (uint32_t)field(b->observed_words, 24, 32));
        }
        p->slices_partitioned++;
    }
}

static void decide(const picture *p, decision *d, int qc, uint32_t position)
{
    bits_point snap = snapshot(p, position);
    int64_t rem, scale, ls0, lp, le, lg0, q;
    uint64_t proj, gproj;
    d->guard = d->unmet = 0;
    if (p->mode == MODE_CQP || p->mode == MODE_RESERVED) {
        d->qp = qc;
        return;
    }
    rem = max64((int64_t)p->pic_mbs - snap.mbs, 1);
    scale = asr(p->alpha * asr((int64_t)(qc - p->qp) * 683, 4), 8);
    ls0 = (int64_t)p->log_unit_target + rc_model_log2((uint64_t)rem) - p->log_pic_mbs;
    proj = (uint64_t)snap.bits + rc_model_exp2(ls0 - scale);
    lp = rc_model_log2(proj);

    /* the guard's rate: the model's, or the returned records' once a row is back */
    le = (int64_t)p->log_predicted - p->log_pic_mbs;
    if (snap.mbs >= p->width_mbs)
        le = max64(le, (int64_t)rc_model_log2(snap.bits) - rc_model_log2(snap.mbs));
    lg0 = le + rc_model_log2((uint64_t)rem);
    gproj = (uint64_t)snap.bits + rc_model_exp2(lg0 - scale);

    if ((int64_t)gproj > p->upper_mb) {
        int64_t room = p->upper_mb - snap.bits;
        d->guard = 1;
        if (room <= 0)
            q = 51;
        else
            q = max64(p->qp + divc(6 * (lg0 - rc_model_log2((uint64_t)room)), p->alpha), qc + 1);
        d->unmet = room <= 0 || q > p->hi;
    } else if (d->guard_start)
        q = qc;
    else if (lp > (int64_t)p->log_unit_target + p->bu_tol)
        q = qc + p->bu_step;
    else if (lp < (int64_t)p->log_unit_target - p->bu_tol)
        q = qc - p->bu_step;
    else
        q = qc;
    d->qp = (int)clamp64(q, p->lo, p->hi);
    if (model.trace)
        printf("MODEL decision picture %zu stream %d m %u position %u: bits %u mbs %u qc %d qb %d ls0 %lld "
               "proj %llu lp %lld LOG2(Tbu) %d LP %d le %lld lg0 %lld gproj %llu Umb %lld guard_start %d guard %d "
               "unmet %d qp %d\n",
               p->number, p->stream, d->m, position, snap.bits, snap.mbs, qc, p->qp, (long long)ls0,
               (unsigned long long)proj, (long long)lp, p->log_unit_target, p->log_predicted, (long long)le,
               (long long)lg0, (unsigned long long)gproj, (long long)p->upper_mb, d->guard_start, d->guard, d->unmet,
               d->qp);
}

/* Decide basic units in order; those below force_limit take the current
   position when no beat has reported one. */
static int resolve_decisions(picture *p, size_t force_limit)
{
    int changed = 0;
    if (!p->plan_done)
        return 0;
    while (p->decisions_done < p->decision_count) {
        decision *d = &p->decisions[p->decisions_done];
        const decision *previous = d - 1;
        slice *s = d->slice;
        int forced = p->decisions_done < force_limit;
        uint32_t position;

        if (d->position_known) {
            position = d->position;
            if (position > model.position) {
                if (!forced)
                    break;
                fail("decision of picture %zu (stream %d) at m %u: position %u beyond the %u records fed",
                     p->number, p->stream, d->m, position, model.position);
                position = model.position;
            }
        } else if (s->ended && d->offset >= s->beats) {
            /* A dropped basic unit reports no position; we take the one of
               the decision before it, which a run-ahead unit would share. */
            position = previous->position;
        } else if (forced) {
            position = model.position;
        } else {
            break;
        }
        decide(p, d, previous->qp, position);
        if (d->unmet)
            set_err_between(ERR_BOUND_UNMET, p->stream, s->edge, model.edge + ERROR_LATENCY);
        d->position = position;
        d->position_known = 1;
        d->done = 1;
        p->decisions_done++;
        changed = 1;
        if (d->offset == 0) {
            s->resolved = 1;
            s->qp = d->qp;
            s->position = position;
            compare_slice(s);
        }
    }
    return changed;
}

static int beat_qp(const picture *p, const beat *b, int unit_qp)
{
    int64_t offset = 0, q;
    if (p->aq_strength != 0 && p->mean_valid)
        offset = clamp64(asr(p->aq_strength * ((int64_t)b->la - p->mean) + 2048, 12), -p->aq_limit,
                         p->aq_limit);
    if (b->roi_mode == 2)
        q = b->roi_qp;
    else if (b->roi_mode == 1)
        q = unit_qp + offset + b->roi_qp;
    else
        q = unit_qp + offset;
    return (int)clamp64(q, p->lo, p->hi);
}

static int resolve_beats(picture *p)
{
    int changed = 0;
    while (p->beat_slice < p->slices_partitioned) {
        slice *s = p->slices[p->beat_slice];
        beat *b;
        decision *d;
        if (p->beat_index >= s->beats) {
            if (!s->ended)
                break;
            p->beat_slice++;
            p->beat_index = 0;
            continue;
        }
        b = beat_at(s->first_beat + p->beat_index);
        d = decision_of(s, b->index);
        if (!d->done)
            break;
        b->bu_qp = d->qp;
        b->qp = beat_qp(p, b, d->qp);
        b->bu_start = b->index < s->slice_mbs && b->index == d->offset;
        b->position = d->position;
        b->guard = d->guard;
        b->guard_unmet = d->unmet;
        b->done = 1;
        p->qp_sum += b->qp;
        p->beats_done++;
        p->beat_index++;
        compare_beat(b);
        changed = 1;
    }
    return changed;
}

/* Completion */

static int apply_job(picture *p)
{
    epoch *e = p->epoch;
    stream_context *stream = &model.streams[p->stream];
    const rc_config *c;
    const picture *slot;
    model_state state;
    int t = 0, act_valid = 0, pic_act = 0, underflow = 0, updated;
    int64_t T = 0, extra = 0, S, stuffing = 0, meanq = 0;
    int64_t mbs = p->mbs, qp_sum = p->qp_sum;
    uint32_t *r = p->report;

    if (!p->job_made || p->job_applied || !p->plan_done || !p->issue_done || p->beats_done != p->mbs)
        return 0;
    if (!e->started || e->history_length != p->index + 1)
        return 0;

    c = &stream->versions[p->job_version].config;
    state = e->history[p->index];
    slot = state.pops < e->plans_done ? e->pictures[state.pops] : NULL;
    if (slot) {
        T = slot->target;
        t = slot->pic_type;
        extra = slot->extra_bits;
        act_valid = slot->act_valid;
        pic_act = slot->pic_act;
        state.pops++;
    }

    S = p->job_lost ? T : 8 * (int64_t)p->job_bytes + extra;
    if (c->mode == MODE_CBR) {
        int64_t fullness = state.cpb - S + c->rate_bits;
        underflow = S > state.cpb;
        stuffing = max64(fullness - c->cpb_size, 0);
        state.cpb = sat_signed(fullness - stuffing, 40);
    } else if (c->mode == MODE_VBR) {
        underflow = S > state.cpb;
        state.cpb = sat_signed(min64(state.cpb - S + c->peak_bits, c->cpb_size), 40);
        state.debt = sat_signed(state.debt - asr(state.debt, c->vbr_decay) + (S - c->rate_bits), 40);
    }

    /* A synthetic close carries no issue sums */
    if (p->closed_by_abandon)
        mbs = qp_sum = 0;
    if (mbs > 0)
        meanq = floor_div(256 * (qp_sum + 12 * mbs), mbs) - 3072;
    updated = (c->mode == MODE_CBR || c->mode == MODE_VBR) && !p->job_lost && !p->job_invalid &&
              !p->job_aborted && mbs > 0;
    if (updated) {
        int alpha = c->alpha > 64 ? c->alpha : 64;
        int64_t nonmb = max64(8 * (int64_t)p->job_bytes - p->job_mb_bits, 0);
        int64_t ql = asr((meanq - 1024) * 683, 12);
        int64_t observed = rc_model_log2(p->job_mb_bits) + asr(alpha * ql, 8);
        int64_t base = base_complexity(&state, t);
        state.NM[t] = sat32(state.NMv[t] ? state.NM[t] + asr(nonmb - state.NM[t], 2) : nonmb);
        state.NMv[t] = 1;
        if (act_valid && state.Av[t])
            base += asr(c->act_weight * ((int64_t)pic_act - state.A[t]), 8);
        /* one octave at most, so a picture with almost no macroblock bits cannot
           pull the model far down */
        int64_t step = observed - base < -256 ? -256 : (observed - base > 256 ? 256 : observed - base);
        state.L[t] = sat_signed(state.Lv[t] ? base + asr(c->smooth * step, 8) : observed, 20);
        state.Lv[t] = 1;
        if (act_valid) {
            state.A[t] = pic_act;
            state.Av[t] = 1;
        }
        if ((t == PIC_I || t == PIC_B) && state.Lv[PIC_P]) {
            state.D[t] = sat_signed(state.L[t] - state.L[PIC_P], 16);
            state.Dv[t] = 1;
        }
    }

    GROW(e->history, e->history_length, e->history_capacity);
    e->history[e->history_length++] = state;
    p->job_applied = 1;

    if (underflow) {
        set_err_between(ERR_CPB_UNDERFLOW, p->stream, p->job_edge, model.edge);
        model.counters[CNT_UNDERFLOWS]++;
    }
    if (stuffing > 0) {
        model.counters[CNT_OVERFLOWS]++;
        model.counters[CNT_STUFFING] += sat32(stuffing);
    }

    memset(r, 0, sizeof p->report);
    put(r, 0, 8, (uint64_t)p->stream);
    put(r, 8, 2, (uint64_t)t);
    put(r, 10, 1, (uint64_t)p->job_lost);
    put(r, 11, 1, (uint64_t)p->job_invalid);
    put(r, 12, 1, (uint64_t)p->job_aborted);
    put(r, 13, 1, (uint64_t)underflow);
    put(r, 14, 1, (uint64_t)updated);
    put(r, 16, 16, stream->versions[p->job_version].gen);
    put(r, 32, 32, p->job_position);
    put(r, 64, 32, sat32(S));
    put(r, 96, 32, p->job_mb_bits);
    put(r, 128, 32, (uint64_t)T);
    put(r, 160, 32, sat32(stuffing));
    put(r, 192, 40, (uint64_t)state.cpb);
    put(r, 232, 15, (uint64_t)meanq);
    compare_report(p);
    return 1;
}

/* Resolution. The feedback side and the request checks run as transfers
   arrive; plans, decisions and completions wait here until a checked beat
   has told us the position (and for a plan the completions and generation)
   they were made at, because only then do we know which history to read. */

static void check_complete(picture *p)
{
    if (p->complete || !p->job_applied || !p->issue_done || p->beats_done != p->mbs ||
        p->slices_partitioned != p->slice_count || p->decisions_done != p->decision_count)
        return;
    for (size_t i = 0; i < p->slice_count; i++)
        if (!p->slices[i]->resolved)
            return;
    p->complete = 1;
    free_picture_detail(p);
}

static int advance(picture *p)
{
    int changed = resolve_plan(p, 0);
    if (!p->plan_done)
        return changed;
    partition(p);
    changed |= resolve_decisions(p, 0);
    changed |= resolve_beats(p);
    changed |= apply_job(p);
    check_complete(p);
    return changed;
}

static void progress(void)
{
    int changed;
    do {
        size_t kept = 0;
        changed = 0;
        for (size_t i = 0; i < model.pending_count; i++)
            changed |= advance(model.pending[i]);
        for (size_t i = 0; i < model.pending_count; i++)
            if (!model.pending[i]->complete)
                model.pending[kept++] = model.pending[i];
        model.pending_count = kept;
    } while (changed);
    trim();
}

static void force_job(picture *p);

static void force_plan(picture *p)
{
    epoch *e = p->epoch;
    if (p->plan_done)
        return;
    if (p->index > 0)
        force_plan(e->pictures[p->index - 1]);
    for (size_t j = e->started ? e->history_length - 1 : 0; j < e->jobs_made && j < p->index; j++)
        force_job(e->pictures[j]);
    resolve_plan(p, 1);
}

static void force_decisions(picture *p, size_t limit)
{
    force_plan(p);
    partition(p);
    resolve_decisions(p, limit);
    resolve_beats(p);
}

static void force_job(picture *p)
{
    epoch *e = p->epoch;
    if (p->job_applied)
        return;
    force_plan(p);
    if (p->index > 0)
        force_job(e->pictures[p->index - 1]);
    force_decisions(p, SIZE_MAX);
    apply_job(p);
}

/* Requests */

static picture *open_picture(stream_context *stream, const slice *s)
{
    epoch *e = stream->epoch;
    picture *p = calloc(1, sizeof *p);
    if (!p)
        abort();
    p->number = model.picture_number++;
    p->stream = s->stream;
    p->epoch = e;
    p->index = e->picture_count;
    p->pic_seq = stream->pic_seq;
    stream->pic_seq = (stream->pic_seq + 1) & 3;
    p->pic_type = s->pic_type;
    p->idr = s->idr;
    p->act_valid = s->act_valid;
    p->pic_act = s->pic_act;
    p->pic_mbs = s->pic_mbs;
    p->width_mbs = s->width_mbs;
    p->extra_bits = s->extra_bits;
    p->version_index = stream->version_count - 1;
    GROW(e->pictures, e->picture_count, e->picture_capacity);
    e->pictures[e->picture_count++] = p;
    GROW(model.pending, model.pending_count, model.pending_capacity);
    model.pending[model.pending_count++] = p;
    return p;
}

static void add_slice(picture *p, slice *s)
{
    s->picture = p;
    s->m_start = p->next_m;
    p->next_m += s->slice_mbs;
    GROW(p->slices, p->slice_count, p->slice_capacity);
    p->slices[p->slice_count++] = s;
    if (s->last)
        p->closed = 1;
}

static void request_one(const uint32_t *req)
{
    slice *s = calloc(1, sizeof *s);
    stream_context *stream;
    int error = -1;
    if (!s)
        abort();
    s->number = model.request_number++;
    s->stream = (int)field(req, 0, 8);
    s->pic_type = (int)field(req, 8, 2);
    s->idr = (int)field(req, 10, 1);
    s->first = (int)field(req, 11, 1);
    s->last = (int)field(req, 12, 1);
    s->act_valid = (int)field(req, 13, 1);
    s->pic_act = (int)field(req, 14, 13);
    s->pic_mbs = (uint32_t)field(req, 32, 18);
    s->width_mbs = (uint32_t)field(req, 50, 10);
    s->first_mb = (uint32_t)field(req, 64, 18);
    s->slice_mbs = (uint32_t)field(req, 82, 18);
    s->extra_bits = (uint32_t)field(req, 100, 28);
    s->edge = model.edge;
    model.counters[CNT_REQUESTS]++;
    stream = s->stream < model.num_streams ? &model.streams[s->stream] : NULL;

    /* checks in the order of the error table */
    if (!stream)
        error = ERR_REQ_STREAM;
    else if (s->pic_type == 3)
        error = ERR_REQ_TYPE;
    else if (s->pic_mbs == 0 || s->slice_mbs == 0 || s->width_mbs == 0 || s->width_mbs > s->pic_mbs ||
             s->first_mb + s->slice_mbs > s->pic_mbs)
        error = ERR_REQ_RANGE;
    else if (s->first == stream->open)
        error = ERR_REQ_ORDER;
    else if (s->first && (!stream->committed || !current_config(stream)->enable))
        error = ERR_REQ_DISABLED;

    if (error >= 0) {
        s->error_event = set_err_between(error, s->stream, model.edge, UINT64_MAX);
        s->error = 1;
        s->err_code = error + 1;
        s->error_qp = ERROR_SLICE_QP;
        if (error != ERR_REQ_STREAM && error != ERR_REQ_TYPE && stream->committed)
            s->error_qp = clip_config(current_config(stream), s->pic_type, current_config(stream)->qp_const[s->pic_type]);
        s->resolved = 1;
        s->qp = s->error_qp;
    } else if (s->first) {
        picture *p = open_picture(stream, s);
        add_slice(p, s);
        stream->open = !s->last;
        stream->open_picture = stream->open ? p : NULL;
    } else {
        picture *p = stream->open_picture;
        add_slice(p, s);
        if (s->last) {
            stream->open = 0;
            stream->open_picture = NULL;
        }
        partition(p);
    }
    if (stream)
        stream->held++;

    GROW(model.slices, model.slice_count, model.slice_capacity);
    model.slices[model.slice_count++] = s;
    dispatch();
    progress();
}

static void activity_one(const uint32_t *act, int last)
{
    slice *s;
    beat b;
    if (model.act_next >= slice_end()) {
        fail("activity beat with no request left to take it");
        return;
    }
    s = slice_at(model.act_next);
    memset(&b, 0, sizeof b);
    b.slice = s;
    b.index = s->beats;
    b.la = rc_model_log2(act[0] & 0xFFFF);
    b.roi_mode = (int)((act[0] >> 16) & 3);
    b.roi_qp = sext(act[0] >> 18, 7);
    b.last = last != 0;
    if (s->beats == 0)
        s->first_beat = beat_end();
    s->beats++;
    if (b.last ? s->beats != s->slice_mbs : s->beats == s->slice_mbs)
        set_err(ERR_ACT_COUNT, s->stream);

    if (s->error) {
        b.done = 1;
        b.qp = b.bu_qp = s->error_qp;
        b.bu_start = b.index == 0;
    } else {
        picture *p = s->picture;
        stream_context *stream = &model.streams[p->stream];
        if (!p->mean_taken) {
            p->mean_taken = 1;
            p->mean_valid = p->act_valid || stream->mean_valid;
            p->mean = p->act_valid ? p->pic_act : stream->mean;
        }
        p->mbs++;
        p->act_sum += b.la;
    }
    GROW(model.beats, model.beat_count, model.beat_capacity);
    model.beats[model.beat_count++] = b;

    if (b.last) {
        s->ended = 1;
        model.act_next++;
        if (!s->error) {
            s->picture->slices_ended++;
            check_issue_done(s->picture);
        }
        retire_abandoned();
        dispatch();
    }
    progress();
}

static void stat_one(const uint32_t *rec)
{
    int kind = (int)(rec[0] & 3);
    int stream = (int)((rec[0] >> 2) & 255);
    uint32_t address = (uint32_t)field(rec, 10, 18);
    size_t fit = model.queue_count;

    model.position++;
    model.counters[CNT_RECORDS]++;
    if (kind == 1 || kind == 2)
        for (fit = 0; fit < model.queue_count; fit++)
            if (entry_fits(&model.queue[fit], kind, stream, address))
                break;
    if (fit == model.queue_count) {
        set_err(ERR_STAT_STRAY, stream);
    } else {
        for (; fit > 0; fit--)
            retire_head(RETIRE_LOST, 0, 0, 1);
        if (kind == 1) {
            entry *head = &model.queue[0];
            uint32_t bits = (uint32_t)field(rec, 28, 20);
            if (!head->error) {
                head->mb_sum += bits;
                head->mb_records++;
                head->picture->bits += bits;
                head->picture->records++;
                record_bits(head->picture);
            }
        } else {
            int aborted = field(rec, 10, 1) || field(rec, 11, 1);
            retire_head(aborted ? RETIRE_ABORTED : RETIRE_DONE, (uint32_t)field(rec, 12, 32),
                        (uint32_t)field(rec, 44, 18), 1);
        }
    }
    retire_abandoned();
    dispatch();
    progress();
}

/* Commands */

static void reset_one(int num_streams, int slices_in_flight)
{
    free_all();
    model.num_streams = num_streams < 1 ? 1 : num_streams > MAX_STREAMS ? MAX_STREAMS : num_streams;
    model.trace = getenv("AKB_RC_MODEL_TRACE") != NULL;
    model.slices_in_flight = slices_in_flight < 1 ? 1 : slices_in_flight;
}

/* The access can have waited up to 16 cycles before the edge it completed at */
static void refuse(int stream)
{
    set_err_between(ERR_CMD_REFUSED, stream, model.edge > 16 ? model.edge - 16 : 0, model.edge);
}

static void commit_one(int stream, const uint32_t *cfg)
{
    stream_context *context;
    if (stream < 0 || stream >= model.num_streams) {
        refuse(stream);
        return;
    }
    context = &model.streams[stream];
    GROW(context->versions, context->version_count, context->version_capacity);
    context->gen++;
    context->versions[context->version_count].gen = context->gen;
    context->versions[context->version_count].config = decode_config(cfg);
    context->version_count++;
    if (!context->committed) {
        context->committed = 1;
        context->mean_valid = 0;
        new_epoch(context);
    }
}

static int init_one(int stream)
{
    stream_context *context;
    if (stream < 0 || stream >= model.num_streams) {
        refuse(stream);
        return 0;
    }
    context = &model.streams[stream];
    if (!context->committed || context->open || context->in_flight > 0 || context->held > 0) {
        refuse(stream);
        return 0;
    }
    context->mean_valid = 0;
    new_epoch(context);
    return 1;
}

static int read_one(int stream)
{
    if (stream < 0 || stream >= model.num_streams || !model.streams[stream].committed) {
        refuse(stream);
        return 0;
    }
    return 1;
}

/* A first slice that is not dispatched yet leaves its picture open */
static void abandon_stream(int stream)
{
    stream_context *context = &model.streams[stream];
    for (size_t i = 0; i < model.queue_count; i++)
        if (model.queue[i].stream == stream)
            model.queue[i].abandoned = 1;
    if (context->open && context->open_picture->slices[0]->dispatched) {
        entry e;
        picture *p = context->open_picture;
        memset(&e, 0, sizeof e);
        e.picture = p;
        e.stream = stream;
        e.last = 1;
        e.synthetic = 1;
        e.abandoned = 1;
        GROW(model.queue, model.queue_count, model.queue_capacity);
        model.queue[model.queue_count++] = e;
        context->open = 0;
        context->open_picture = NULL;
        p->closed = 1;
        p->closed_by_abandon = 1;
        check_issue_done(p);
    }
}

/* ABANDON of one stream, or FLUSH_ALL for a negative stream. A deferred
   request is taken out of the queue first and dispatched again after the
   marks, so it is not marked and its picture stays open. */
static void abandon_one(int stream, slice *deferred)
{
    if (deferred) {
        model.queue_count--;
        model.dispatch_next--;
        deferred->dispatched = 0;
        model.streams[deferred->stream].in_flight -= deferred->first;
        model.streams[deferred->stream].held++;
    }
    if (stream >= 0)
        abandon_stream(stream);
    else
        for (int s = 0; s < model.num_streams; s++)
            abandon_stream(s);
    retire_abandoned();
    dispatch();
    progress();
}

/* The newest request, when it has no response yet and the command can order
   it either way. In the block it may still wait for its plan or its check,
   while the model dispatched it at once. */
static slice *deferrable(int stream)
{
    slice *s;
    if (model.sqp_next >= slice_end())
        return NULL;
    s = slice_at(slice_end() - 1);
    if (s->error || !s->dispatched || model.queue_count == 0 ||
        model.queue[model.queue_count - 1].slice != s || model.dispatch_next != slice_end())
        return NULL;
    if (stream < 0 || stream == s->stream)
        return s;

    /* another stream's marks do not move the entry, only its synthetic entry does */
    return model.streams[stream].open ? s : NULL;
}

/* Checks */

static int check_sqp_one(const uint32_t *sqp)
{
    slice *s;
    if (model.sqp_next >= slice_end()) {
        fail("sqp beat with no request waiting for it");
        return end_check();
    }
    s = slice_at(model.sqp_next++);
    s->answered = 1;
    s->observed = 1;
    memcpy(s->observed_words, sqp, sizeof s->observed_words);
    if (s->error)
        model.errors[s->error_event].latest = model.edge;
    if (!s->dispatched)
        fail("sqp of request %zu (stream %d): sent before the request could be dispatched", s->number,
             s->stream);
    if (!s->error && s->first) {
        picture *p = s->picture;
        p->plan_observed = 1;
        p->observed_position = (uint32_t)field(sqp, 32, 32);
        p->observed_gen = (uint16_t)field(sqp, 64, 16);
        p->observed_completions = (uint16_t)field(sqp, 80, 16);
    } else if (!s->error && !s->resolved && s->partitioned) {
        observe_position(&s->picture->decisions[s->decision_first], (uint32_t)field(sqp, 32, 32));
    }
    compare_slice(s);
    progress();
    return end_check();
}

static int check_mbqp_one(const uint32_t *mbqp, int last)
{
    beat *b;
    if (model.mbqp_next >= beat_end()) {
        fail("mbqp beat with no activity beat waiting for it");
        return end_check();
    }
    b = beat_at(model.mbqp_next++);
    b->answered = 1;
    b->observed = 1;
    b->observed_last = last != 0;
    b->observed_words[0] = mbqp[0];
    b->observed_words[1] = mbqp[1];
    if (!b->slice->error && !b->done && b->slice->partitioned)
        observe_position(decision_of(b->slice, b->index), (uint32_t)field(mbqp, 24, 32));
    compare_beat(b);
    progress();
    return end_check();
}

static int check_rpt_one(const uint32_t *rpt)
{
    picture *p;
    if (model.report_next >= report_end()) {
        fail("report with no completion made by the model");
        return end_check();
    }
    p = report_at(model.report_next++);
    p->report_taken = 1;
    p->report_observed = 1;
    memcpy(p->observed_report, rpt, sizeof p->observed_report);
    compare_report(p);
    progress();
    return end_check();
}


static int finish_one(void)
{
    int before = model.failures;
    for (size_t i = 0; i < model.pending_count; i++) {
        picture *p = model.pending[i];
        if (p->job_made)
            force_job(p);
        else
            force_decisions(p, SIZE_MAX);
    }
    progress();
    for (uint64_t i = model.slice_base; i < model.sqp_next; i++) {
        slice *s = slice_at(i);
        if (s->observed && !s->compared)
            fail("sqp of request %zu (stream %d): never decided", s->number, s->stream);
    }
    for (uint64_t i = model.beat_base; i < model.mbqp_next; i++) {
        beat *b = beat_at(i);
        if (b->observed && !b->compared)
            fail("mbqp of request %zu beat %u: never decided", b->slice->number, b->index);
    }
    for (uint64_t i = model.report_base; i < model.report_next; i++) {
        picture *p = report_at(i);
        if (p->report_observed && !p->report_compared)
            fail("report of picture %zu (stream %d): never completed", p->number, p->stream);
    }
    return model.failures - before;
}

int rc_model_pending(void)
{
    int count = 0;
    for (uint64_t i = model.slice_base; i < model.sqp_next; i++)
        count += slice_at(i)->observed && !slice_at(i)->compared;
    for (uint64_t i = model.beat_base; i < model.mbqp_next; i++)
        count += beat_at(i)->observed && !beat_at(i)->compared;
    for (uint64_t i = model.report_base; i < model.report_next; i++)
        count += report_at(i)->report_observed && !report_at(i)->report_compared;
    return count;
}


/* Registers */

uint32_t rc_model_err_bits(void) { return model.err; }

static void clear_err_one(uint32_t bits)
{
    model.err &= ~bits;
    if (model.err == 0)
        model.error_count = 0;
}


/* An error can be the first when no other was surely found before it. Of
   errors found in one cycle the lowest bit wins, so a tie accepts both. */
static int check_err_first_one(uint32_t value)
{
    uint64_t first_latest = UINT64_MAX;
    if (model.error_count == 0)
        return !(value >> 31);
    for (size_t i = 0; i < model.error_count; i++)
        if (model.errors[i].latest < first_latest)
            first_latest = model.errors[i].latest;
    if (!(value >> 31))
        return 0;
    for (size_t i = 0; i < model.error_count; i++) {
        const error_event *e = &model.errors[i];
        if (e->earliest <= first_latest && (value & 15) == (uint32_t)e->bit + 1 &&
            ((value >> 8) & 255) == (uint32_t)e->stream)
            return 1;
    }
    return 0;
}

uint32_t rc_model_counter(int index) { return index >= 0 && index < COUNTERS ? model.counters[index] : 0; }


/* Decisions at the current position. A run without the RTL takes the
   first candidate, which dispatched every waiting request before the marks. */

static void keep_first(void);

int rc_model_next_sqp(uint32_t *sqp)
{
    slice *s;
    keep_first();
    if (model.sqp_next >= slice_end())
        return 0;
    s = slice_at(model.sqp_next);
    if (!s->dispatched)
        return 0;
    if (!s->error) {
        picture *p = s->picture;
        force_plan(p);
        partition(p);
        if (!s->first && s->partitioned)
            force_decisions(p, s->decision_first + 1);
        if (!s->resolved)
            return 0;
    }
    model.sqp_next++;
    s->answered = 1;
    slice_words(s, sqp);
    progress();
    return 1;
}

int rc_model_next_mbqp(uint32_t *mbqp, int *last)
{
    beat *b;
    keep_first();
    if (model.mbqp_next >= beat_end())
        return 0;
    b = beat_at(model.mbqp_next);
    if (!b->slice->dispatched)
        return 0;
    if (!b->done) {
        slice *s = b->slice;
        picture *p = s->picture;
        force_plan(p);
        partition(p);
        if (!p->plan_done)
            return 0;
        force_decisions(p, (size_t)(decision_of(s, b->index) - p->decisions) + 1);
        if (!b->done)
            return 0;
    }
    model.mbqp_next++;
    b->answered = 1;
    beat_words(b, mbqp);
    *last = b->last;
    progress();
    return 1;
}

int rc_model_next_rpt(uint32_t *rpt)
{
    picture *p;
    keep_first();
    if (model.report_next >= report_end())
        return 0;
    p = report_at(model.report_next);
    force_job(p);
    if (!p->job_applied)
        return 0;
    model.report_next++;
    p->report_taken = 1;
    memcpy(rpt, p->report, sizeof p->report);
    progress();
    return 1;
}

/* Candidates */

static void *duplicate(const void *from, size_t size)
{
    void *to;
    if (!from)
        return NULL;
    to = malloc(size ? size : 1);
    if (!to)
        abort();
    memcpy(to, from, size);
    return to;
}

#define DUPLICATE(array, capacity) duplicate((array), (capacity) * sizeof *(array))
#define COPY_OF(pointer) ((pointer) ? (pointer)->copy : NULL)

/* Deep copy of one state. Every picture is held by its epoch and every live
   slice by the slice list, so the copies are made there first and the other
   pointers are then moved over through the copy links. */
static model_data *clone_model(model_data *from)
{
    model_data *to = duplicate(from, sizeof *from);

    to->epochs = DUPLICATE(from->epochs, from->epoch_capacity);
    for (size_t i = 0; i < from->epoch_count; i++) {
        epoch *e = from->epochs[i], *n = duplicate(e, sizeof *e);
        e->copy = n;
        to->epochs[i] = n;
        n->history = DUPLICATE(e->history, e->history_capacity);
        n->pictures = DUPLICATE(e->pictures, e->picture_capacity);
        for (size_t j = 0; j < e->picture_count; j++) {
            picture *p = e->pictures[j], *q = duplicate(p, sizeof *p);
            p->copy = q;
            n->pictures[j] = q;
            q->epoch = n;
            q->slices = DUPLICATE(p->slices, p->slice_capacity);
            q->decisions = DUPLICATE(p->decisions, p->decision_capacity);
            q->points = DUPLICATE(p->points, p->point_capacity);
        }
    }

    to->slices = DUPLICATE(from->slices, from->slice_capacity);
    for (size_t i = 0; i < from->slice_count; i++) {
        slice *s = from->slices[i], *n = duplicate(s, sizeof *s);
        s->copy = n;
        to->slices[i] = n;
        n->picture = COPY_OF(s->picture);
    }

    for (size_t i = 0; i < to->epoch_count; i++) {
        epoch *e = to->epochs[i];
        for (size_t j = 0; j < e->picture_count; j++) {
            picture *q = e->pictures[j];
            /* a complete picture keeps its counts but not its lists */
            for (size_t k = 0; q->slices && k < q->slice_count; k++)
                q->slices[k] = q->slices[k]->copy;
            for (size_t k = 0; q->decisions && k < q->decision_count; k++)
                q->decisions[k].slice = COPY_OF(q->decisions[k].slice);
        }
    }

    to->beats = DUPLICATE(from->beats, from->beat_capacity);
    for (size_t i = 0; i < to->beat_count; i++)
        to->beats[i].slice = COPY_OF(to->beats[i].slice);
    to->queue = DUPLICATE(from->queue, from->queue_capacity);
    for (size_t i = 0; i < to->queue_count; i++) {
        to->queue[i].slice = COPY_OF(to->queue[i].slice);
        to->queue[i].picture = COPY_OF(to->queue[i].picture);
    }
    to->reports = DUPLICATE(from->reports, from->report_capacity);
    for (size_t i = 0; i < to->report_count; i++)
        to->reports[i] = to->reports[i]->copy;
    to->pending = DUPLICATE(from->pending, from->pending_capacity);
    for (size_t i = 0; i < to->pending_count; i++)
        to->pending[i] = to->pending[i]->copy;
    to->errors = DUPLICATE(from->errors, from->error_capacity);
    for (int i = 0; i < MAX_STREAMS; i++) {
        stream_context *stream = &to->streams[i];
        stream->versions = DUPLICATE(stream->versions, stream->version_capacity);
        stream->epoch = COPY_OF(stream->epoch);
        stream->open_picture = COPY_OF(stream->open_picture);
    }
    return to;
}

static void drop_candidate(model_data *candidate)
{
    current = candidate;
    free_all();
    if (candidate != &first_instance)
        free(candidate);
}

static void keep_first(void)
{
    for (int i = 1; i < candidate_count; i++)
        drop_candidate(candidates[i]);
    candidate_count = 1;
    current = candidates[0];
}

#define SAME(field) (a->field == b->field)
#define NUMBER_OF(pointer) ((pointer) ? (long long)(pointer)->number : -1)

static int same_picture(const picture *a, const picture *b)
{
    return SAME(number) && SAME(plan_done) && SAME(qp) && SAME(target) && SAME(position) && SAME(cfg_gen) &&
           SAME(completions) && SAME(slice_count) && SAME(closed) && SAME(closed_by_abandon) && SAME(issue_done) &&
           SAME(mbs) && SAME(beats_done) && SAME(qp_sum) && SAME(act_sum) && SAME(bits) && SAME(records) &&
           SAME(bytes) && SAME(lost) && SAME(invalid) && SAME(aborted) && SAME(job_made) && SAME(job_applied) &&
           SAME(job_position) && SAME(report_taken) && SAME(decisions_done) && SAME(complete) &&
           !memcmp(a->report, b->report, sizeof a->report);
}

/* Two candidates whose forks no longer show in anything still to come.
   Merging only ever drops a candidate, so a miss here costs a false
   failure, never a false pass. */
static int same_future(const model_data *a, const model_data *b)
{
    if (!SAME(position) || !SAME(err) || memcmp(a->counters, b->counters, sizeof a->counters) ||
        !SAME(slice_base) || !SAME(slice_count) || !SAME(sqp_next) || !SAME(act_next) || !SAME(dispatch_next) ||
        !SAME(beat_count) || !SAME(mbqp_next) || !SAME(queue_count) || !SAME(report_count) ||
        !SAME(report_next) || !SAME(pending_count) || !SAME(epoch_count) || !SAME(failures))
        return 0;
    for (size_t i = 0; i < a->queue_count; i++) {
        const entry *x = &a->queue[i], *y = &b->queue[i];
        if (NUMBER_OF(x->slice) != NUMBER_OF(y->slice) || NUMBER_OF(x->picture) != NUMBER_OF(y->picture) ||
            x->abandoned != y->abandoned || x->synthetic != y->synthetic || x->mb_sum != y->mb_sum ||
            x->mb_records != y->mb_records)
            return 0;
    }
    for (size_t i = 0; i < a->slice_count; i++) {
        const slice *x = a->slices[i], *y = b->slices[i];
        if (x->dispatched != y->dispatched || x->retired != y->retired || x->resolved != y->resolved ||
            x->qp != y->qp || x->compared != y->compared || NUMBER_OF(x->picture) != NUMBER_OF(y->picture))
            return 0;
    }
    for (size_t i = 0; i < a->report_count; i++)
        if (!same_picture(a->reports[i], b->reports[i]))
            return 0;
    for (size_t i = 0; i < a->pending_count; i++)
        if (!same_picture(a->pending[i], b->pending[i]))
            return 0;
    for (int s = 0; s < a->num_streams; s++) {
        const stream_context *x = &a->streams[s], *y = &b->streams[s];
        const epoch *ex = x->epoch, *ey = y->epoch;
        if (x->open != y->open || NUMBER_OF(x->open_picture) != NUMBER_OF(y->open_picture) ||
            x->in_flight != y->in_flight || x->held != y->held || x->pic_seq != y->pic_seq ||
            x->mean_valid != y->mean_valid || x->mean != y->mean || (ex == NULL) != (ey == NULL))
            return 0;
        if (ex && (ex->history_length != ey->history_length || ex->picture_count != ey->picture_count ||
                   ex->plans_done != ey->plans_done || ex->jobs_made != ey->jobs_made ||
                   memcmp(ex->lastqp, ey->lastqp, sizeof ex->lastqp) ||
                   memcmp(ex->history, ey->history, ex->history_length * sizeof *ex->history)))
            return 0;
    }
    return 1;
}

/* Keeps the candidates with the fewest failures, merges those that have
   become alike, then closes every fork on which the survivors agree */
static void settle(void)
{
    int least = candidates[0]->failures, kept = 0;
    for (int i = 1; i < candidate_count; i++)
        if (candidates[i]->failures < least)
            least = candidates[i]->failures;
    for (int i = 0; i < candidate_count; i++) {
        if (candidates[i]->failures == least)
            candidates[kept++] = candidates[i];
        else
            drop_candidate(candidates[i]);
    }
    candidate_count = kept;

    kept = 1;
    for (int i = 1; i < candidate_count; i++) {
        int merged = 0;
        for (int j = 0; j < kept && !merged; j++) {
            if (!same_future(candidates[j], candidates[i]))
                continue;
            for (int k = 0; k < fork_count; k++)
                if ((candidates[j]->orders ^ candidates[i]->orders) >> k & 1)
                    forks[k].state = FORK_EITHER;
            merged = 1;
        }
        if (merged)
            drop_candidate(candidates[i]);
        else
            candidates[kept++] = candidates[i];
    }
    candidate_count = kept;
    current = candidates[0];

    for (int k = 0; k < fork_count; k++) {
        uint64_t bit = (uint64_t)1 << k;
        int after = 0;
        if (forks[k].state != FORK_OPEN)
            continue;
        for (int i = 0; i < candidate_count; i++)
            after += (candidates[i]->orders & bit) != 0;
        if (after != 0 && after != candidate_count)
            continue;
        forks[k].state = after ? FORK_AFTER : FORK_BEFORE;
        if (current->trace)
            printf("MODEL command at edge %llu: the request of stream %d was dispatched %s the marks\n",
                   (unsigned long long)forks[k].edge, forks[k].stream, after ? "after" : "before");
    }
}

static void abandon_all(int stream)
{
    int count = candidate_count, forked = 0;
    last_fork = left_waiting = -1;
    for (int i = 0; i < count; i++) {
        slice *s;
        current = candidates[i];
        s = deferrable(stream);
        if (model.dispatch_next < slice_end()) {
            slice *waiting = slice_at(model.dispatch_next);
            if (!waiting->error && waiting->first && (stream < 0 || stream == waiting->stream))
                left_waiting = waiting->stream;
        }
        if (s && candidate_count < MAX_CANDIDATES && fork_count < MAX_FORKS) {
            model_data *after = clone_model(current);
            after->orders |= (uint64_t)1 << fork_count;
            candidates[candidate_count++] = after;
            if (!forked) {
                forks[fork_count].state = FORK_OPEN;
                forks[fork_count].stream = s->stream;
                forks[fork_count].affected = stream < 0 || stream == s->stream;
                forks[fork_count].edge = current->edge;
                forked = 1;
            }
            current = after;
            abandon_one(stream, after->slices[after->slice_count - 1]);
            current = candidates[i];
        }
        abandon_one(stream, NULL);
    }
    if (forked)
        last_fork = fork_count++;
    settle();
}

void rc_model_reset(int num_streams, int slices_in_flight)
{
    keep_first();
    if (current != &first_instance) {
        drop_candidate(current);
        candidates[0] = current = &first_instance;
    }
    fork_count = 0;
    last_fork = left_waiting = -1;
    reset_one(num_streams, slices_in_flight);
}

#define EACH_CANDIDATE(statement)                                              \
    do {                                                                       \
        for (int each = 0; each < candidate_count; each++) {                   \
            current = candidates[each];                                        \
            statement;                                                         \
        }                                                                      \
        settle();                                                              \
    } while (0)

void rc_model_refuse(int stream) { EACH_CANDIDATE(refuse(stream)); }

void rc_model_commit(int stream, const uint32_t *cfg) { EACH_CANDIDATE(commit_one(stream, cfg)); }

int rc_model_init(int stream)
{
    EACH_CANDIDATE(model.result = init_one(stream));
    return model.result;
}

int rc_model_read(int stream)
{
    EACH_CANDIDATE(model.result = read_one(stream));
    return model.result;
}

void rc_model_abandon(int stream)
{
    last_fork = left_waiting = -1;
    if (stream < 0 || stream >= model.num_streams)
        EACH_CANDIDATE(refuse(stream));
    else
        abandon_all(stream);
}

void rc_model_flush_all(void) { abandon_all(-1); }

void rc_model_request(const uint32_t *req) { EACH_CANDIDATE(request_one(req)); }

void rc_model_activity(const uint32_t *act, int last) { EACH_CANDIDATE(activity_one(act, last)); }

void rc_model_stat(const uint32_t *rec) { EACH_CANDIDATE(stat_one(rec)); }

int rc_model_check_sqp(const uint32_t *sqp)
{
    EACH_CANDIDATE(model.result = check_sqp_one(sqp));
    return model.result;
}

int rc_model_check_mbqp(const uint32_t *mbqp, int last)
{
    EACH_CANDIDATE(model.result = check_mbqp_one(mbqp, last));
    return model.result;
}

int rc_model_check_rpt(const uint32_t *rpt)
{
    EACH_CANDIDATE(model.result = check_rpt_one(rpt));
    return model.result;
}

/* Forks the survivors still disagree on stay open until the end, where
   both orders matched every beat */
int rc_model_finish(void)
{
    int before = model.failures;
    EACH_CANDIDATE(finish_one());
    if (candidate_count == 1)
        for (int k = 0; k < fork_count; k++)
            if (forks[k].state == FORK_OPEN)
                forks[k].state = FORK_EITHER;
    return model.failures - before;
}

void rc_model_clear_err(uint32_t bits) { EACH_CANDIDATE(clear_err_one(bits)); }

void rc_model_edge(uint64_t cycle)
{
    for (int i = 0; i < candidate_count; i++)
        candidates[i]->edge = cycle;
}

void rc_model_write_counter(int index, uint32_t value)
{
    if (index >= 0 && index < COUNTERS)
        for (int i = 0; i < candidate_count; i++)
            candidates[i]->counters[index] = value;
}

int rc_model_check_err_first(uint32_t value)
{
    for (int i = 0; i < candidate_count; i++) {
        current = candidates[i];
        if (check_err_first_one(value)) {
            current = candidates[0];
            return 1;
        }
    }
    current = candidates[0];
    return 0;
}

int rc_model_failures(void) { return model.failures; }

/* With more than one candidate left every one of them has failed, so each
   message is given with the orders that candidate took */
const char *rc_model_error(void)
{
    size_t used = 0;
    if (candidate_count == 1)
        return model.message;
    used += (size_t)snprintf(combined_message, sizeof combined_message,
                             "no order of the requests waiting at ABANDON or FLUSH_ALL matches");
    for (int i = 0; i < candidate_count && used < sizeof combined_message; i++) {
        used += (size_t)snprintf(combined_message + used, sizeof combined_message - used, "%s", i ? "; " : ": ");
        for (int k = 0; k < fork_count && used < sizeof combined_message; k++)
            if (forks[k].state == FORK_OPEN)
                used += (size_t)snprintf(combined_message + used, sizeof combined_message - used,
                                         "stream %d %s at edge %llu, ", forks[k].stream,
                                         candidates[i]->orders >> k & 1 ? "after" : "before",
                                         (unsigned long long)forks[k].edge);
        if (used < sizeof combined_message)
            used += (size_t)snprintf(combined_message + used, sizeof combined_message - used, "%s",
                                     candidates[i]->message);
    }
    return combined_message;
}

int rc_model_undecided_stream(void)
{
    if (left_waiting >= 0)
        return left_waiting;
    if (last_fork < 0 || !forks[last_fork].affected || forks[last_fork].state == FORK_BEFORE)
        return -1;
    return forks[last_fork].stream;
}

void rc_model_orders(uint32_t *before, uint32_t *after, uint32_t *either)
{
    *before = *after = *either = 0;
    for (int k = 0; k < fork_count; k++) {
        *before += forks[k].state == FORK_BEFORE;
        *after += forks[k].state == FORK_AFTER;
        *either += forks[k].state == FORK_OPEN || forks[k].state == FORK_EITHER;
    }
}
