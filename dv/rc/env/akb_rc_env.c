/* Scenario generator, content model and encoder model of the Akebia-RC testbench */
#include "akb_rc_env.h"

#include <ctype.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_rc_figures.h"
#include "../model/akb_rc_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define MAX_STREAMS 256
#define MAX_KEYS 128
#define MAX_ACTIONS 64
#define MAX_TARGETS 1024
#define STRAY_STREAM 255

enum { LOSS_NONE, LOSS_RECORDS, LOSS_SLICE_RECORD, LOSS_ABORT, LOSS_MBCOUNT, LOSS_REJECTED };
enum { PIC_I = 0, PIC_P = 1, PIC_B = 2 };
enum { GOP_IPPP, GOP_IBBP, GOP_INTRA };

/* ---------------------------------------------------------------------- */
/* random numbers */

/* Every stream of the scenario draws from its own generator, seeded by the
   case seed and the stream number, and the record delays draw from another.
   The order of the timing draws follows the traffic, so they must never
   share a generator with anything that shapes the pictures. */
typedef struct {
    uint64_t state;
} rc_random;

static rc_random schedule_random;   /* stream order, injected errors and commands */
static rc_random timing_random;     /* record delays */

static uint64_t mix64(uint64_t z)
{
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static void rng_seed(rc_random *r, uint64_t base, uint64_t tag)
{
    r->state = mix64(base ^ mix64(tag + 0x632BE59BD9B4E019ull));
}

static uint64_t rng_next(rc_random *r)
{
    return mix64(r->state += 0x9E3779B97F4A7C15ull);
}

static double rng_unit(rc_random *r)
{
    return (double)(rng_next(r) >> 11) / 9007199254740992.0;
}

static int rng_range(rc_random *r, int lo, int hi)
{
    if (hi <= lo) return lo;
    return lo + (int)(rng_next(r) % (uint64_t)(hi - lo + 1));
}

static int rng_pct(rc_random *r, int pct)
{
    return pct > 0 && (int)(rng_next(r) % 100) < pct;
}

/* rate in events per thousand */
static int rng_permille(rc_random *r, int rate)
{
    return rate > 0 && (int)(rng_next(r) % 1000) < rate;
}

static double rng_gauss(rc_random *r)
{
    double u = rng_unit(r) + 1e-12;
    double v = rng_unit(r);
    return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

/* ---------------------------------------------------------------------- */
/* case file */

typedef struct {
    char key[48];
    char value[208];
} rc_key;

static rc_key keys[MAX_KEYS];
static int key_count;

/* A key written sN.KEY applies to stream N alone, and wins over KEY while
   the generator draws for that stream */
static int key_stream = -1;

static const char *case_value(const char *key)
{
    if (key_stream >= 0) {
        char name[64];
        snprintf(name, sizeof name, "s%d.%s", key_stream, key);
        for (int i = 0; i < key_count; i++)
            if (strcmp(keys[i].key, name) == 0) return keys[i].value;
    }
    for (int i = 0; i < key_count; i++)
        if (strcmp(keys[i].key, key) == 0) return keys[i].value;
    return NULL;
}

static int case_int(const char *key, int dflt)
{
    const char *v = case_value(key);
    return v ? atoi(v) : dflt;
}

/* "a..b" or a single value */
static void case_range(const char *key, int dlo, int dhi, int *lo, int *hi)
{
    const char *v = case_value(key);
    const char *dots;
    *lo = dlo;
    *hi = dhi;
    if (!v) return;
    *lo = *hi = atoi(v);
    dots = strstr(v, "..");
    if (dots) *hi = atoi(dots + 2);
    if (*hi < *lo) *hi = *lo;
}

static int case_draw(rc_random *r, const char *key, int dlo, int dhi)
{
    int lo, hi;
    case_range(key, dlo, dhi, &lo, &hi);
    return rng_range(r, lo, hi);
}

/* one word of a space-separated list, drawn at random */
static int case_pick(rc_random *r, const char *key, const char *dflt, char *out, int size)
{
    const char *v = case_value(key);
    char words[16][32];
    int n = 0;
    const char *p;
    if (!v) v = dflt;
    p = v;
    while (*p && n < 16) {
        int len = 0;
        while (*p && isspace((unsigned char)*p)) p++;
        while (*p && !isspace((unsigned char)*p) && len < 31) words[n][len++] = *p++;
        words[n][len] = 0;
        if (len) n++;
    }
    if (n == 0) return 0;
    snprintf(out, size, "%s", words[rng_next(r) % n]);
    return 1;
}

static int case_has_word(const char *key, const char *word)
{
    const char *v = case_value(key);
    size_t len = strlen(word);
    while (v && *v) {
        while (*v && isspace((unsigned char)*v)) v++;
        if (strncmp(v, word, len) == 0 && (v[len] == 0 || isspace((unsigned char)v[len]))) return 1;
        while (*v && !isspace((unsigned char)*v)) v++;
    }
    return 0;
}

static int load_case(const char *path)
{
    FILE *f = fopen(path, "r");
    char line[512];
    if (!f) return -1;
    key_count = 0;
    while (fgets(line, sizeof line, f)) {
        char *hash = strchr(line, '#');
        char *eq, *k, *v, *end;
        if (hash) *hash = 0;
        eq = strchr(line, '=');
        if (!eq) continue;
        *eq = 0;
        k = line;
        v = eq + 1;
        while (isspace((unsigned char)*k)) k++;
        end = k + strlen(k);
        while (end > k && isspace((unsigned char)end[-1])) *--end = 0;
        while (isspace((unsigned char)*v)) v++;
        end = v + strlen(v);
        while (end > v && isspace((unsigned char)end[-1])) *--end = 0;
        if (!*k || key_count == MAX_KEYS) continue;
        snprintf(keys[key_count].key, sizeof keys[0].key, "%s", k);
        snprintf(keys[key_count].value, sizeof keys[0].value, "%s", v);
        key_count++;
    }
    fclose(f);
    return 0;
}

/* ---------------------------------------------------------------------- */
/* helpers */

static int clampi(int x, int lo, int hi)
{
    return x < lo ? lo : x > hi ? hi : x;
}

/* ---------------------------------------------------------------------- */
/* streams and pictures */

typedef struct {
    uint32_t pic_bits, stuffing, target;
    int64_t cpb;
    int underflow, lost, invalid, aborted, pic_type, mean_qp;
} rc_pic_report;

typedef struct {
    int id;
    rc_random random;     /* everything that shapes the stream's pictures */
    int in_use;           /* a stream of the scenario */
    int lossy;            /* may lose records, so it is never waited for */
    int committed;        /* since the last reset */
    int gen;
    rc_cfg cfg;
    rc_cfg first_cfg;
    int width, height, pic_mbs;
    int gop, gop_length, b_frames, idr_period;
    int pictures_left;
    int pic_index;        /* pictures started since the stream began */
    int gop_pos;
    double cplx[3];       /* bits per macroblock at QP 4 by type */
    double scene;
    double drift;         /* log2 of the slow change of the content */

    /* the open picture */
    int open;
    int pic_type, idr, pic_act_valid, pic_act, extra_bits;
    int slices, slice_index;
    int *slice_first, *slice_count;
    uint32_t *act;        /* activity beat of each macroblock */
    float *mb_cplx;

    /* counts since the last reset */
    long requests, answers, opened, reports, live;

    /* case checks */
    long guard_beats, guard_unmet_beats, rejected, rejected_followed;
    int picture_serial, picture_records, waited_serial, waited_records;

    /* figures */
    int dirty;
    int exact_checked, exact_failed;
    rc_pic_report *log;
    int log_count, log_size;
} rc_stream;

static rc_stream streams[MAX_STREAMS];
static int stream_count;
static int num_streams = 256;
static int slices_in_flight = 32;
static int fps = 30;
static int uncommitted_stream = -1;
static int disabled_stream = -1;
static long untaken_per_stream[MAX_STREAMS];
static long act_count_slices[2][2];
static long requests_by_number[MAX_STREAMS];
static long answers_by_number[MAX_STREAMS];

/* ---------------------------------------------------------------------- */
/* slices from request to their last record */

typedef struct {
    int stream;              /* request stream number */
    int env_stream;          /* index in streams, or -1 */
    uint32_t req[4];
    int first_mb, slice_mbs, pic_mbs, pic_type;
    int error, opens;
    int act_beats;
    uint32_t *act;
    float *cplx;
    float *noise;            /* the encoder's spread around the content model */
    uint8_t *skipped;
    int8_t *qp;
    int act_sent, qp_seen, qp_done;
    int loss, dropped;
    int picture_serial;
    int exact_qp;            /* expected QP of a constant-QP check, or -999 */
    int big;
    int64_t release;
    /* record emission */
    int strays;
    uint64_t stray[3];
    int header_bytes, mbcount_error;
    uint32_t packet_bytes;   /* a packet size that replaces the content model's, or 0 */
    int rec_index;
    uint32_t bit_sum;
    int mb_sent;
} rc_slice;

/* AKB_RC_SCENARIO=FILE lists every request taken, with a hash of its
   activity and content, and every macroblock record with its QP and bits.
   Two runs of one case and seed must list the same requests in the same
   order, and the same bits wherever a macroblock got the same QP. */
static FILE *scenario_file;

static uint64_t hash_bytes(uint64_t h, const void *data, size_t size)
{
    const unsigned char *p = data;
    for (size_t i = 0; i < size; i++) h = (h ^ p[i]) * 0x100000001B3ull;
    return h;
}

static void scenario_slice(const rc_slice *s)
{
    uint64_t act = 0xCBF29CE484222325ull, content = act;
    int mbs = s->slice_mbs > 0 ? s->slice_mbs : 1;
    if (!scenario_file) return;
    act = hash_bytes(act, s->act, sizeof *s->act * s->act_beats);
    content = hash_bytes(content, s->cplx, sizeof *s->cplx * mbs);
    content = hash_bytes(content, s->noise, sizeof *s->noise * mbs);
    content = hash_bytes(content, s->skipped, mbs);
    content = hash_bytes(content, &s->header_bytes, sizeof s->header_bytes);
    content = hash_bytes(content, &s->loss, sizeof s->loss);
    fprintf(scenario_file, "slice %d %d req %08x %08x %08x %08x act %016llx content %016llx\n", s->stream,
            s->picture_serial, s->req[0], s->req[1], s->req[2], s->req[3], (unsigned long long)act,
            (unsigned long long)content);
}

static rc_slice **ring;
static long ring_base, ring_count, ring_size;
static long taken_seq, act_seq, qp_seq, rec_seq;
static int64_t now_cycle, last_release;

static rc_slice *slice_at(long seq)
{
    return ring[seq - ring_base];
}

static void slice_push(rc_slice *s)
{
    long used = ring_count - ring_base;
    if (used == ring_size) {
        ring_size = ring_size ? 2 * ring_size : 256;
        ring = realloc(ring, sizeof *ring * ring_size);
    }
    ring[used] = s;
    ring_count++;
}

static void slice_free(rc_slice *s)
{
    free(s->act);
    free(s->cplx);
    free(s->noise);
    free(s->skipped);
    free(s->qp);
    free(s);
}

/* drop slices whose records are all out */
static void ring_compact(void)
{
    long keep = rec_seq < act_seq ? rec_seq : act_seq;
    long done;
    if (keep > taken_seq) keep = taken_seq;
    done = keep - ring_base;
    if (done < 64) return;
    for (long i = 0; i < done; i++) slice_free(ring[i]);
    memmove(ring, ring + done, sizeof *ring * (ring_count - keep));
    ring_base = keep;
}

static void ring_clear(void)
{
    for (long i = ring_base; i < ring_count; i++) slice_free(slice_at(i));
    ring_base = ring_count = taken_seq = act_seq = qp_seq = rec_seq = 0;
}

/* ---------------------------------------------------------------------- */
/* action queue */

typedef struct {
    int kind;
    uint32_t data[4];
    uint32_t cfg[12];
    int arg0, arg1;
    rc_slice *slice;
} rc_action;

static rc_action actions[MAX_ACTIONS];
static int action_head, action_count;
static int finished;
static int any_lossy;

/* The last action handed out is a wait. No activity may go ahead of the
   requests after it, or the wait would never see the block idle. */
static int wait_running;

static rc_action *action_push(int kind, int arg0, int arg1)
{
    rc_action *a = &actions[(action_head + action_count) % MAX_ACTIONS];
    memset(a, 0, sizeof *a);
    a->kind = kind;
    a->arg0 = arg0;
    a->arg1 = arg1;
    action_count++;
    return a;
}

/* ---------------------------------------------------------------------- */
/* configuration of a stream */

static void draw_cfg(rc_stream *st, rc_cfg *c)
{
    rc_random *r = &st->random;
    char word[32];
    int qd, qp_low, target_qp;
    double w[3], n[3], bpm;
    memset(c, 0, sizeof *c);
    c->enable = 1;
    c->mode = MODE_CBR;
    if (case_pick(r, "modes", "cqp cbr vbr", word, sizeof word))
        c->mode = strcmp(word, "cqp") == 0 ? MODE_CQP : strcmp(word, "vbr") == 0 ? MODE_VBR : MODE_CBR;
    c->bit_depth = case_draw(r, "bit_depth", 0, 0);
    qd = rc_qp_offset(c->bit_depth);
    c->bu_size = 0;
    if (case_pick(r, "bu_size", "0 row", word, sizeof word))
        c->bu_size = strcmp(word, "row") == 0 ? st->width : atoi(word);
    c->bu_step = case_draw(r, "bu_step", 1, 2);
    c->bu_tol = case_draw(r, "bu_tol", 16, 64);

    /* rate near a QP the content model reaches */
    n[PIC_I] = 1;
    n[PIC_P] = st->gop == GOP_INTRA ? 0 : st->gop_length > 0 ? st->gop_length - 1 : 60;
    n[PIC_B] = 0;
    if (st->gop == GOP_IBBP) {
        n[PIC_B] = n[PIC_P] * st->b_frames / (st->b_frames + 1);
        n[PIC_P] -= n[PIC_B];
    }
    /* Picture sizes at the target QP include the bits outside the
       macroblocks (slice headers, padding, extra bits), which no QP can
       reduce, so the ratios and the rate are taken from whole pictures. */
    target_qp = case_draw(r, "target_qp", 24, 36);
    {
        int slices_lo, slices_hi;
        double overhead;
        case_range("slices", 1, 2, &slices_lo, &slices_hi);
        overhead = (slices_lo + slices_hi) / 2.0 * (8.0 * (4 + 17.5) + 4) + 32;
        for (int t = 0; t < 3; t++)
            w[t] = st->pic_mbs * st->cplx[t] * pow(2.0, -(target_qp - 4) / 6.0) * 1.1 + overhead;
    }
    bpm = (n[0] * w[0] + n[1] * w[1] + n[2] * w[2]) / (n[0] + n[1] + n[2]);
    for (int t = 0; t < 3; t++) c->ratio[t] = clampi((int)lround(256.0 * log2(w[t] / bpm)), -2048, 2047);
    c->rate_bits = (uint32_t)fmax(16.0, bpm);
    c->peak_bits = c->mode == MODE_VBR ? (uint32_t)((uint64_t)c->rate_bits * case_draw(r, "peak_pct", 150, 200) / 100)
                                       : c->rate_bits;
    {
        uint64_t size = (uint64_t)(c->mode == MODE_VBR ? c->peak_bits : c->rate_bits) * fps *
                        case_draw(r, "cpb_tenths", 5, 15) / 10;
        uint64_t floor_size = (uint64_t)(c->mode == MODE_VBR ? c->peak_bits : c->rate_bits) * 2;
        if (size < floor_size) size = floor_size;
        if (size > 0xFFFFFFFFull) size = 0xFFFFFFFFull;
        c->cpb_size = (uint32_t)size;
        c->cpb_init = (uint32_t)(size * case_draw(r, "cpb_init_pct", 40, 90) / 100);
    }
    c->tmin = clampi(st->pic_mbs * case_draw(r, "tmin_per_mb", 1, 4), 0, 0xFFFFFF);
    c->max_dqp = case_draw(r, "max_dqp", 3, 10);
    c->alpha = case_draw(r, "alpha", 240, 272);
    c->smooth = case_draw(r, "smooth", 64, 160);
    c->act_weight = case_draw(r, "act_weight", 0, 256);
    c->gain = case_draw(r, "gain", 128, 256);
    c->aq_strength = case_draw(r, "aq_strength", 0, 24);
    c->aq_limit = case_draw(r, "aq_limit", 2, 8);
    c->vbr_decay = case_draw(r, "vbr_decay", 3, 6);
    qp_low = case_draw(r, "qp_low", -qd, -qd);
    for (int t = 0; t < 3; t++) {
        c->qp_min[t] = clampi(qp_low, -64, 51);
        c->qp_max[t] = case_draw(r, "qp_high", 51, 51);
        c->qp_const[t] = clampi(case_draw(r, "qp_const", 22, 36) + (t == PIC_B ? 2 : t == PIC_I ? -2 : 0), -qd, 51);
        c->qp_init[t] = clampi(case_draw(r, "qp_init", 26, 34), -qd, 51);
    }
}

/* ---------------------------------------------------------------------- */
/* pictures and their requests */

static void pack_req(uint32_t *w, int stream, int type, int idr, int first, int last, int pav, int pic_act,
                     int pic_mbs, int width, int first_mb, int slice_mbs, int extra_bits)
{
    w[0] = (uint32_t)(stream & 255) | (uint32_t)(type & 3) << 8 | (uint32_t)(idr & 1) << 10 |
           (uint32_t)(first & 1) << 11 | (uint32_t)(last & 1) << 12 | (uint32_t)(pav & 1) << 13 |
           (uint32_t)(pic_act & 0x1FFF) << 14;
    w[1] = (uint32_t)(pic_mbs & 0x3FFFF) | (uint32_t)(width & 0x3FF) << 18;
    w[2] = (uint32_t)(first_mb & 0x3FFFF) | (uint32_t)(slice_mbs & 0x3FFF) << 18;
    w[3] = (uint32_t)((slice_mbs >> 14) & 15) | (uint32_t)(extra_bits & 0xFFFFFFF) << 4;
}

static uint32_t make_act(rc_random *r, double level, int roi_rate, int bit_depth)
{
    int activity = clampi((int)lround(256.0 * pow(2.0, level)), 0, 65535);
    int mode = 0, roi = 0;
    if (rng_pct(r, roi_rate)) {
        mode = rng_range(r, 1, 3);
        roi = mode == 2 ? rng_range(r, -rc_qp_offset(bit_depth) - 2, 53) : rng_range(r, -8, 8);
    }
    if (rng_pct(r, 2)) activity = rng_pct(r, 50) ? 0 : 65535;
    return (uint32_t)activity | (uint32_t)mode << 16 | (uint32_t)(roi & 127) << 18;
}

/* Sizes in slice_mbs that leave the later slices of the picture a size in
   the same range, or 0 when there are none */
static int share_window(int left, int later, int *lo, int *hi)
{
    int most = left - later;
    case_range("slice_mbs", 1, most, lo, hi);
    if (*lo < left - later * *hi) *lo = left - later * *hi;
    if (*hi > left - later * *lo) *hi = left - later * *lo;
    *lo = clampi(*lo, 1, most);
    *hi = clampi(*hi, 1, most);
    return *lo <= *hi;
}

static int sized_share(rc_random *r, int left, int later)
{
    int lo, hi;
    if (!share_window(left, later, &lo, &hi)) return clampi(left / (later + 1), 1, left - later);
    return rng_range(r, lo, hi);
}

/* Move the slice end so that its last basic unit holds one of the counts
   in slice_last_unit, the drawn count first. Ends that keep the share
   inside the window of slice_mbs are taken first, then the end nearest the
   share with the drawn count. */
static int short_tail_share(rc_random *r, int unit, int first, int share, int left, int later)
{
    const char *list = case_value("slice_last_unit");
    char *end;
    int counts[16], n = 0, pick, most = left - later, lo = 1, hi = most, nearest = 0;
    while (list && *list && n < 16) {
        long count = strtol(list, &end, 10);
        if (end == list) break;
        counts[n++] = clampi((int)count, 1, unit);
        list = end;
    }
    if (n == 0) return share;
    pick = rng_range(r, 0, n - 1);
    if (case_value("slice_mbs") && !share_window(left, later, &lo, &hi)) lo = hi = share;

    /* the last unit starts on a multiple of the unit inside the slice */
    for (int k = 0; k < n; k++) {
        int count = counts[(pick + k) % n], picked = 0, seen = 0;
        for (int start = (first / unit + 1) * unit; start + count - first <= most; start += unit) {
            int size = start + count - first;
            if (size >= lo && size <= hi && rng_range(r, 0, seen++) == 0) picked = size;
            if (k == 0 && (nearest == 0 || abs(size - share) < abs(nearest - share))) nearest = size;
        }
        if (picked) return picked;
    }
    return nearest ? nearest : share;
}

static void start_picture(rc_stream *st)
{
    rc_random *r = &st->random;
    int n = st->pic_mbs;
    int slices, roi_rate = case_int("roi_pct", 5);
    int follows = case_int("act_follows_content", 0);
    double spread = case_int("act_spread_pct", 80) / 100.0;
    double level = 0;
    long act_sum = 0;

    if (case_int("width_steps", 0)) {
        int lo, hi;
        case_range("width", 1, 8, &lo, &hi);
        st->width = lo + st->pic_index % (hi - lo + 1);
        st->pic_mbs = n = st->width * st->height;
    }

    /* type in coding order */
    if (st->gop == GOP_INTRA || st->gop_pos == 0) st->pic_type = PIC_I;
    else if (st->gop == GOP_IBBP) st->pic_type = (st->gop_pos - 1) % (st->b_frames + 1) == 0 ? PIC_P : PIC_B;
    else st->pic_type = PIC_P;
    st->idr = st->pic_index == 0 || (st->idr_period > 0 && st->pic_index % st->idr_period == 0);
    if (st->idr) {
        st->pic_type = PIC_I;
        st->gop_pos = 0;
    }
    st->gop_pos++;
    if (st->gop_length > 0 && st->gop_pos >= st->gop_length) st->gop_pos = 0;

    /* Scene cuts switch between two content levels; the drift around the
       level pulls back toward it, so that a long stream stays codable. */
    if (rng_pct(r, case_int("scene_cut_pct", 3)) || st->pic_index == case_int("cut_at", -1)) {
        double factor = case_draw(r, "scene_cut_tenths", 30, 60) / 10.0;
        st->scene = st->scene > 1.5 ? 1.0 : factor;
    }
    st->drift = 0.9 * st->drift + 0.1 * rng_gauss(r);
    if (follows) level = log2(st->scene) + st->drift;
    /* slices */
    slices = clampi(case_draw(r, "slices", 1, 2), 1, n);
    free(st->slice_first);
    free(st->slice_count);
    st->slice_first = malloc(sizeof(int) * slices);
    st->slice_count = malloc(sizeof(int) * slices);
    {
        int left = n, unit = case_int("slice_ends_on_unit", 0) ? st->cfg.bu_size : 0;
        int sized = case_value("slice_mbs") != NULL;
        int tail = case_value("slice_last_unit") != NULL && st->cfg.bu_size > 0;
        if (tail) unit = 0;
        for (int i = 0; i < slices; i++) {
            int share;
            if (sized && i < slices - 1) {
                share = sized_share(r, left, slices - 1 - i);
            } else {
                share = i == slices - 1 ? left : rng_range(r, 1, left - (slices - 1 - i));
                if (i < slices - 1 && rng_pct(r, 50)) share = clampi(left / (slices - i), 1, left - (slices - 1 - i));
            }
            if (tail && i < slices - 1) share = short_tail_share(r, st->cfg.bu_size, n - left, share, left, slices - 1 - i);

            /* move the slice's last macroblock onto a unit start, so that its
               last basic unit is one macroblock */
            if (unit > 0 && i < slices - 1) {
                int first = n - left, last = first + share - 1, most = n - (slices - i);
                int up = (last + unit - 1) / unit * unit, down = last / unit * unit;
                if (up <= most) share = up - first + 1;
                else if (down >= first) share = down - first + 1;
            }
            st->slice_first[i] = n - left;
            st->slice_count[i] = share;
            left -= share;
        }
    }
    st->slices = slices;
    st->slice_index = 0;

    /* macroblocks */
    free(st->act);
    free(st->mb_cplx);
    st->act = malloc(sizeof(uint32_t) * n);
    st->mb_cplx = malloc(sizeof(float) * n);
    for (int i = 0; i < n; i++) {
        double g = spread * rng_gauss(r);
        st->act[i] = make_act(r, level + g + 0.2 * rng_gauss(r), roi_rate, st->cfg.bit_depth);
        st->mb_cplx[i] = (float)(st->cplx[st->pic_type] * st->scene * pow(2.0, st->drift + 0.5 * g));
        act_sum += rc_log2(st->act[i] & 0xFFFF);
    }
    st->pic_act_valid = rng_pct(r, case_int("pic_act_pct", 50));
    st->pic_act = (int)(act_sum / n);

    st->extra_bits = st->idr ? rng_range(r, 200, 800) : rng_range(r, 0, 64);
    if (rng_pct(r, case_int("extra_pct", 0)))
        st->extra_bits = (int)fmin((double)case_draw(r, "extra_pct_of_rate", 20, 80) * st->cfg.rate_bits / 100.0, 0xFFFFFFF);
    st->open = 1;
    st->pic_index++;
    st->pictures_left--;
    st->picture_serial++;
    st->picture_records = 0;
}

static rc_slice *new_slice(int stream, rc_stream *st, int first_mb, int slice_mbs, int pic_mbs, int act_beats)
{
    rc_slice *s = calloc(1, sizeof *s);
    s->stream = stream;
    s->env_stream = st ? st->id : -1;
    s->first_mb = first_mb;
    s->slice_mbs = slice_mbs;
    s->pic_mbs = pic_mbs;
    s->act_beats = act_beats < 1 ? 1 : act_beats;
    s->act = malloc(sizeof(uint32_t) * s->act_beats);
    s->qp = calloc(s->act_beats, 1);
    s->cplx = malloc(sizeof(float) * (slice_mbs > 0 ? slice_mbs : 1));
    s->noise = malloc(sizeof(float) * (slice_mbs > 0 ? slice_mbs : 1));
    s->skipped = calloc(slice_mbs > 0 ? slice_mbs : 1, 1);
    s->exact_qp = -999;
    s->big = pic_mbs >= 64;
    return s;
}

/* What the encoder will make of the slice is drawn with the slice, so that
   its records come out the same whenever they leave. A macroblock's bits
   then depend on its content and the QP it is given alone. */
static void draw_encoder(rc_random *r, rc_slice *s)
{
    for (int k = 0; k < s->slice_mbs; k++) {
        s->noise[k] = (float)(0.85 + 0.3 * rng_unit(r));
        s->skipped[k] = (uint8_t)rng_pct(r, 10);
    }
    s->header_bytes = rng_range(r, 5, 30);
    if (s->loss == LOSS_ABORT) s->mb_sent = rng_range(r, 0, s->slice_mbs > 0 ? s->slice_mbs - 1 : 0);
    if (s->loss == LOSS_MBCOUNT) s->mbcount_error = rng_pct(r, 50) ? 1 : -1;

    /* stray records ahead of the slice's own */
    if (rng_permille(r, case_int("stray_rate", 0))) {
        s->strays = rng_range(r, 1, 2);
        for (int k = 0; k < s->strays; k++) {
            uint64_t w = rng_next(r) & 0x3FFFFFFFFFFFFFFFull;
            switch (rng_range(r, 0, 3)) {
            case 0: w = (w & ~3ull); break;
            case 1: w = w | 3; break;
            case 2: w = (w & ~0x3FFull) | 1 | (uint64_t)STRAY_STREAM << 2; w &= 0x1FFFFFFFFFFFFull; break;
            default: w = (w & ~0x3FFull) | 2 | (uint64_t)STRAY_STREAM << 2; w &= 0x3FFFFFFFFFFFFFFFull; break;
            }
            s->stray[k] = w;
        }
    }
}

/* activity beats of a slice that end early or late */
static int wrong_act_beats(rc_random *r, int count)
{
    if (count > 1 && rng_pct(r, 50)) return count - rng_range(r, 1, count - 1 < 3 ? count - 1 : 3);
    return count + rng_range(r, 1, 3);
}

/* the next slice of an open picture */
static void push_slice_request(rc_stream *st)
{
    rc_random *r = &st->random;
    int i = st->slice_index;
    int first = st->slice_first[i], count = st->slice_count[i];
    int beats = count;
    rc_slice *s;
    rc_action *a;

    if (rng_permille(r, case_int("act_count_rate", 0))) beats = clampi(count + (rng_pct(r, 50) ? -rng_range(r, 1, 3) : rng_range(r, 1, 3)), 1, count + 3);
    s = new_slice(st->id, st, first, count, st->pic_mbs, beats);
    s->pic_type = st->pic_type;
    s->opens = i == 0;
    s->picture_serial = st->picture_serial;
    for (int k = 0; k < beats; k++)
        s->act[k] = k < count ? st->act[first + k] : make_act(r, rng_gauss(r), 0, 0);
    for (int k = 0; k < count; k++) s->cplx[k] = st->mb_cplx[first + k];
    if (st->cfg.mode == MODE_CQP && st->cfg.aq_strength == 0)
        s->exact_qp = rc_cfg_clip(&st->cfg, st->pic_type, st->cfg.qp_const[st->pic_type]);
    pack_req(s->req, st->id, st->pic_type, st->idr, i == 0, i == st->slices - 1, st->pic_act_valid, st->pic_act,
             st->pic_mbs, st->width, first, count, st->extra_bits);

    /* record faults */
    if (st->lossy && rng_permille(r, case_int("lost_rate", 0))) s->loss = rng_pct(r, 50) ? LOSS_RECORDS : LOSS_SLICE_RECORD;
    else if (rng_permille(r, case_int("abort_rate", 0))) s->loss = LOSS_ABORT;
    else if (rng_permille(r, case_int("mbcount_rate", 0))) s->loss = LOSS_MBCOUNT;
    else if (rng_permille(r, case_int("rejected_rate", 0))) s->loss = LOSS_REJECTED;
    draw_encoder(r, s);

    /* packets of more than 2^24 bytes, and pictures whose byte sum
       saturates */
    if (st->pic_type == PIC_I && rng_pct(r, case_int("huge_bytes_pct", 0)))
        s->packet_bytes = (uint32_t)case_draw(r, "huge_bytes", 16777217, 41943040);
    if (st->pic_index - 1 == case_int("saturate_at", -1))
        s->packet_bytes = 0x80000000u | (uint32_t)(rng_next(r) & 0x7FFFFFFF);

    st->slice_index++;
    if (st->slice_index == st->slices) st->open = 0;
    a = action_push(RC_ACT_REQ, 0, st->id);
    a->slice = s;
}

/* a request that the block must answer as an error slice */
static void push_error_request(const char *name)
{
    rc_random *r = &schedule_random;
    rc_stream *st = &streams[rng_range(r, 0, stream_count - 1)];
    int stream = st->id, type = rng_range(r, 0, 2), first = 1, last = 1;
    int pic_mbs = st->pic_mbs, width = st->width, first_mb = 0, count = clampi(rng_range(r, 1, 8), 1, st->pic_mbs);
    int beats;
    rc_slice *s;
    rc_action *a;

    if (strcmp(name, "REQ_STREAM") == 0) {
        if (num_streams >= STRAY_STREAM) return;
        stream = rng_range(r, num_streams, STRAY_STREAM - 1);
    } else if (strcmp(name, "REQ_TYPE") == 0) {
        type = 3;
    } else if (strcmp(name, "REQ_RANGE") == 0) {
        switch (rng_range(r, 0, 3)) {
        case 0: pic_mbs = 0; break;
        case 1: width = 0; break;
        case 2: width = pic_mbs + 1; break;
        default: first_mb = pic_mbs - count + 1; break;
        }
        if (rng_pct(r, 30) && uncommitted_stream >= 0) stream = uncommitted_stream;
    } else if (strcmp(name, "REQ_ORDER") == 0) {
        /* a first slice inside an open picture, or a later slice outside one */
        first = st->open;
        last = rng_pct(r, 50);
        if (!st->open && rng_pct(r, 50)) last = 1;
    } else if (strcmp(name, "REQ_DISABLED") == 0) {
        if (disabled_stream >= 0 && (uncommitted_stream < 0 || rng_pct(r, 50))) stream = disabled_stream;
        else if (uncommitted_stream >= 0) stream = uncommitted_stream;
        else return;
        pic_mbs = 16;
        width = 4;
        count = rng_range(r, 1, 16);
    } else {
        return;
    }
    if (width > 1023) width = 1023;
    beats = rng_pct(r, case_int("error_act_count_pct", 0)) ? wrong_act_beats(r, count) : count;
    s = new_slice(stream, NULL, first_mb, count, pic_mbs, beats);
    s->error = 1;
    s->pic_type = type;
    for (int k = 0; k < beats; k++) s->act[k] = make_act(r, rng_gauss(r), 20, 2);
    for (int k = 0; k < count; k++) s->cplx[k] = 300.0f;
    draw_encoder(r, s);
    pack_req(s->req, stream, type, 0, first, last, rng_pct(r, 50), rng_range(r, 0, 4095), pic_mbs, width, first_mb, count, 0);
    a = action_push(RC_ACT_REQ, 0, stream);
    a->slice = s;
}

/* ---------------------------------------------------------------------- */
/* commands */

static void push_commit(const rc_cfg *c, int stream)
{
    rc_action *a = action_push(RC_ACT_CMD, RC_OP_COMMIT, stream);
    rc_cfg_pack(c, a->cfg);
}

static void push_refused_command(void)
{
    rc_random *r = &schedule_random;
    rc_action *a;
    int op = rng_range(r, 0, 5), stream;
    if (op == 0 || rng_pct(r, 30)) {
        op = rng_pct(r, 50) ? 0 : rng_range(r, 6, 7);
        stream = rng_range(r, 0, stream_count - 1);
    } else if ((op == RC_OP_INIT || op == RC_OP_READ) && uncommitted_stream >= 0 && rng_pct(r, 50)) {
        stream = uncommitted_stream;
    } else if (num_streams < 256) {
        stream = rng_range(r, num_streams, 255);
    } else {
        op = 7;
        stream = 0;
    }
    a = action_push(RC_ACT_CMD, op, stream);
    a->data[0] = 1;
}

/* the block forgets the stream: it starts again with an IDR */
static void restart_stream(rc_stream *st)
{
    st->open = 0;
    st->pic_index = 0;
    st->gop_pos = 0;
}

/* ---------------------------------------------------------------------- */
/* groups of requests in a fixed order */

#define MAX_ROLES 8
#define MAX_GROUP_SLICES 16
#define MAX_GROUP_ORDERS 4

typedef struct {
    char name[32];
    int streams[MAX_STREAMS];
    int count;
} rc_role;

static rc_role roles[MAX_ROLES];
static int role_count;
static int group_roles[MAX_GROUP_ORDERS][MAX_GROUP_SLICES];
static int group_slices[MAX_GROUP_ORDERS];
static int group_orders, group_repeat;
static long group_count, group_index;

static int next_word(const char **p, char *out, int size)
{
    int len = 0;
    while (**p && isspace((unsigned char)**p)) (*p)++;
    while (**p && !isspace((unsigned char)**p)) {
        if (len < size - 1) out[len++] = **p;
        (*p)++;
    }
    out[len] = 0;
    return len > 0;
}

/* With stream_order = groups, each group sends one request for every word
   of group, the next slice of the stream that plays the word's role. The
   streams of the roles (group.ROLE) take every combination in turn, the
   first role changing slowest. Orders written one after the other and
   split by | are sent in turn for every combination, each order for
   group_repeat groups. */
static int load_groups(void)
{
    const char *order = case_value("stream_order");
    const char *list = case_value("group");
    char word[32], key[48];
    long combinations = 1;
    role_count = 0;
    group_orders = 1;
    group_slices[0] = 0;
    group_count = group_index = 0;
    if (!order || strcmp(order, "groups") != 0) return 0;
    while (list && next_word(&list, word, sizeof word)) {
        int r = 0, o = group_orders - 1;
        if (strcmp(word, "|") == 0) {
            if (group_slices[o] == 0 || group_orders == MAX_GROUP_ORDERS) return -1;
            group_slices[group_orders++] = 0;
            continue;
        }
        while (r < role_count && strcmp(roles[r].name, word) != 0) r++;
        if (group_slices[o] == MAX_GROUP_SLICES || (r == role_count && r == MAX_ROLES)) return -1;
        if (r == role_count) {
            const char *ids;
            snprintf(roles[r].name, sizeof roles[r].name, "%s", word);
            snprintf(key, sizeof key, "group.%s", word);
            ids = case_value(key);
            roles[r].count = 0;
            while (ids && next_word(&ids, word, sizeof word)) {
                const char *dots = strstr(word, "..");
                int lo = atoi(word), hi = dots ? atoi(dots + 2) : lo;
                for (int id = lo; id <= hi; id++) {
                    if (id < 0 || id >= stream_count || roles[r].count == MAX_STREAMS) return -1;
                    roles[r].streams[roles[r].count++] = id;
                }
            }
            if (roles[r].count == 0) return -1;
            combinations *= roles[r].count;
            role_count++;
        }
        group_roles[o][group_slices[o]++] = r;
    }
    if (group_slices[group_orders - 1] == 0) return -1;
    group_repeat = clampi(case_int("group_repeat", 1), 1, 1000000);
    group_count = combinations * group_orders * group_repeat;
    return 0;
}

static rc_stream *group_stream(int role)
{
    long combination = group_index / group_repeat / group_orders;
    for (int r = role_count - 1; r > role; r--) combination /= roles[r].count;
    return &streams[roles[role].streams[combination % roles[role].count]];
}

/* With group_idle set, every group starts on an idle block */
static void plan_group(void)
{
    int o = group_index / group_repeat % group_orders;
    if (case_int("group_idle", 0)) action_push(RC_ACT_WAIT, RC_WAIT_ALL, 0);
    for (int k = 0; k < group_slices[o]; k++) {
        rc_stream *st = group_stream(group_roles[o][k]);
        key_stream = st->id;
        if (!st->open) start_picture(st);
        push_slice_request(st);
    }
    key_stream = -1;
    group_index++;
}

/* ---------------------------------------------------------------------- */
/* scenario */

static int any_active(void)
{
    if (group_count > 0) return group_index < group_count;
    for (int i = 0; i < stream_count; i++)
        if (streams[i].open || streams[i].pictures_left > 0) return 1;
    return 0;
}

static rc_stream *pick_stream(void)
{
    static int last = -1;
    rc_random *r = &schedule_random;
    int n = 0, pick;

    /* a wait for an idle block needs every picture closed first */
    if (case_int("idle_between", 0))
        for (int i = 0; i < stream_count; i++)
            if (streams[i].open) return &streams[i];
    if (case_value("stream_order") && strcmp(case_value("stream_order"), "sequential") == 0)
        for (int i = 0; i < stream_count; i++)
            if (streams[i].open || streams[i].pictures_left > 0) return &streams[i];
    if (last >= 0 && (streams[last].open || streams[last].pictures_left > 0) && rng_pct(r, case_int("burst_pct", 30)))
        return &streams[last];
    for (int i = 0; i < stream_count; i++)
        if (streams[i].open || streams[i].pictures_left > 0) n++;
    pick = rng_range(r, 0, n - 1);
    for (int i = 0; i < stream_count; i++) {
        if (!(streams[i].open || streams[i].pictures_left > 0)) continue;
        if (pick-- == 0) {
            last = i;
            return &streams[i];
        }
    }
    return NULL;
}

static void plan_stream_actions(void);

static void plan_actions(void)
{
    plan_stream_actions();
    key_stream = -1;
}

static void plan_stream_actions(void)
{
    rc_random *r = &schedule_random;
    rc_stream *st;
    char word[32];

    if (!any_active()) {
        if (!finished) {
            if (any_lossy) {
                action_push(RC_ACT_WAIT, RC_WAIT_RECORDS, 0);
                action_push(RC_ACT_CMD, RC_OP_FLUSH_ALL, 0);
            }
            action_push(RC_ACT_WAIT, RC_WAIT_ALL, 0);
            finished = 1;
        } else {
            action_push(RC_ACT_DONE, 0, 0);
        }
        return;
    }
    if (group_count > 0) {
        plan_group();
        return;
    }

    /* injected errors and refused commands */
    if (rng_permille(r, case_int("error_rate", 0)) && case_pick(r, "errors", "", word, sizeof word)) {
        push_error_request(word);
        if (action_count) return;
    }
    if (rng_permille(r, case_int("bad_cmd_rate", 0))) {
        push_refused_command();
        return;
    }
    if (rng_permille(r, case_int("flush_rate", 0))) {
        action_push(RC_ACT_CMD, RC_OP_FLUSH_ALL, 0);
        for (int i = 0; i < stream_count; i++) {
            streams[i].open = 0;
            streams[i].dirty = 1;
        }
        return;
    }

    /* from here on the stream's own draws */
    st = pick_stream();
    r = &st->random;
    key_stream = st->id;
    if (!st->open) {
        if (!st->lossy && rng_permille(r, case_int("commit_rate", 0))) {
            rc_cfg c;
            action_push(RC_ACT_WAIT, RC_WAIT_STREAM, st->id);
            draw_cfg(st, &c);
            if (rng_pct(r, case_int("disable_pct", 0))) c.enable = 0;
            st->cfg = c;
            st->gen++;
            st->dirty = 1;
            push_commit(&c, st->id);
            if (!c.enable) {
                /* a picture of a disabled stream: one error slice, then enabled again */
                rc_action *a;
                rc_slice *s = new_slice(st->id, NULL, 0, 1, st->pic_mbs, 1);
                s->error = 1;
                s->act[0] = make_act(r, 0.0, 0, 0);
                s->cplx[0] = 100.0f;
                draw_encoder(r, s);
                pack_req(s->req, st->id, PIC_P, 0, 1, 1, 0, 0, st->pic_mbs, st->width, 0, 1, 0);
                a = action_push(RC_ACT_REQ, 0, st->id);
                a->slice = s;
                action_push(RC_ACT_WAIT, RC_WAIT_STREAM, st->id);
                st->cfg.enable = 1;
                st->gen++;
                push_commit(&st->cfg, st->id);
                return;
            }
        } else if (!st->lossy && rng_permille(r, case_int("init_rate", 0))) {
            action_push(RC_ACT_WAIT, RC_WAIT_STREAM, st->id);
            action_push(RC_ACT_CMD, RC_OP_INIT, st->id);
            st->dirty = 1;
        }
        if (rng_permille(r, case_int("read_rate", 0))) {
            rc_action *a = action_push(RC_ACT_CMD, RC_OP_READ, st->id);
            rc_cfg_pack(&st->cfg, a->cfg);
            a->data[1] = (uint32_t)st->gen;
        }
        if (case_int("idle_between", 0)) action_push(RC_ACT_WAIT, RC_WAIT_ALL, 0);
        if (case_int("plan_mid_picture", 0) && st->pic_index > 0) {
            st->waited_serial = st->picture_serial;
            st->waited_records = st->picture_records;
            action_push(RC_ACT_WAIT, RC_WAIT_PART, st->id);
        }
        start_picture(st);
    } else {
        if (rng_permille(r, case_int("abandon_rate", 0))) {
            action_push(RC_ACT_CMD, RC_OP_ABANDON, st->id);
            st->open = 0;
            st->dirty = 1;
            return;
        }
        if (rng_permille(r, case_int("init_busy_rate", 0))) {
            rc_action *a = action_push(RC_ACT_CMD, RC_OP_INIT, st->id);
            a->data[0] = 1;
        }
    }
    push_slice_request(st);
}

static void setup_streams(uint64_t seed_base)
{
    char word[32];
    int lossy_pct = case_int("lossy_pct", 0);

    stream_count = clampi(case_int("streams", 1), 1, num_streams);
    for (int i = 0; i < stream_count; i++) {
        rc_stream *st = &streams[i];
        rc_random *r = &st->random;
        memset(st, 0, sizeof *st);
        rng_seed(r, seed_base, (uint64_t)i);
        key_stream = i;
        st->id = i;
        st->in_use = 1;
        st->width = case_draw(r, "width", 1, 8);
        st->height = case_draw(r, "height", 1, 4);
        st->pic_mbs = st->width * st->height;
        st->gop = GOP_IPPP;
        if (case_pick(r, "gop", "ippp ibbp intra", word, sizeof word))
            st->gop = strcmp(word, "intra") == 0 ? GOP_INTRA : strcmp(word, "ibbp") == 0 ? GOP_IBBP : GOP_IPPP;
        st->gop_length = case_draw(r, "gop_length", 8, 30);
        st->b_frames = case_draw(r, "b_frames", 1, 3);
        st->idr_period = case_draw(r, "idr_period", 0, 0);
        st->pictures_left = case_draw(r, "pictures", 3, 6);
        st->cplx[PIC_P] = case_draw(r, "complexity", 150, 1500);
        st->cplx[PIC_I] = st->cplx[PIC_P] * case_draw(r, "i_tenths", 25, 60) / 10.0;
        st->cplx[PIC_B] = st->cplx[PIC_P] * case_draw(r, "b_tenths", 4, 8) / 10.0;
        st->scene = 1.0;
        st->lossy = rng_pct(r, lossy_pct);
        any_lossy |= st->lossy;
        st->dirty = st->lossy;
        draw_cfg(st, &st->cfg);
        st->first_cfg = st->cfg;
    }
    key_stream = -1;
    uncommitted_stream = -1;
    disabled_stream = -1;
    if (case_has_word("errors", "REQ_DISABLED") || case_int("uncommitted", 0)) {
        if (stream_count + 1 < num_streams) {
            uncommitted_stream = num_streams - 1 < STRAY_STREAM - 1 ? num_streams - 1 : STRAY_STREAM - 1;
            disabled_stream = stream_count;
        } else if (stream_count < num_streams) {
            uncommitted_stream = stream_count;
        }
    }
}

static void push_initial_commits(void)
{
    for (int i = 0; i < stream_count; i++) {
        streams[i].gen++;
        push_commit(&streams[i].cfg, i);
    }
    if (disabled_stream >= 0) {
        rc_cfg c = streams[0].cfg;
        c.enable = 0;
        push_commit(&c, disabled_stream);
    }
}

/* ---------------------------------------------------------------------- */
/* interface */

int rc_env_open(const char *case_path, unsigned seed)
{
    uint64_t base;
    if (load_case(case_path) != 0) return -1;
    base = 0x5DEECE66Dull * (seed + 1);
    for (const char *p = case_path; *p; p++) base = base * 31 + (unsigned char)*p;
    rng_seed(&schedule_random, base, MAX_STREAMS);
    rng_seed(&timing_random, base, MAX_STREAMS + 1);
    num_streams = clampi(case_int("build.NUM_STREAMS", 256), 1, 256);
    slices_in_flight = clampi(case_int("build.SLICES_IN_FLIGHT", 32), 4, 64);
    fps = clampi(case_int("fps", 30), 1, 240);
    setup_streams(base);
    if (load_groups() != 0) return -1;
    if (getenv("AKB_RC_SCENARIO") && !scenario_file) scenario_file = fopen(getenv("AKB_RC_SCENARIO"), "w");
    push_initial_commits();
    return 0;
}

int rc_env_param(const char *name)
{
    if (strcmp(name, "NUM_STREAMS") == 0) return num_streams;
    if (strcmp(name, "SLICES_IN_FLIGHT") == 0) return slices_in_flight;
    if (strcmp(name, "streams") == 0) return stream_count;
    if (strcmp(name, "uncommitted") == 0) return uncommitted_stream;
    if (strcmp(name, "groups") == 0) return (int)group_count;
    return case_int(name, 0);
}

void rc_env_reset(void)
{
    ring_clear();
    for (int i = 0; i < action_count; i++) {
        rc_action *a = &actions[(action_head + i) % MAX_ACTIONS];
        if (a->slice) slice_free(a->slice);
    }
    action_head = action_count = 0;
    memset(untaken_per_stream, 0, sizeof untaken_per_stream);
    memset(requests_by_number, 0, sizeof requests_by_number);
    memset(answers_by_number, 0, sizeof answers_by_number);
    last_release = 0;
    wait_running = 0;
    for (int i = 0; i < stream_count; i++) {
        rc_stream *st = &streams[i];
        if (st->open) st->pictures_left++;
        restart_stream(st);
        st->requests = st->answers = st->opened = st->reports = st->live = 0;
        st->gen = 0;
        st->dirty = 1;
    }
    finished = 0;
    push_initial_commits();
}

/* the slice of a request action joins the ring when the request is handed out */
static void hand_out(rc_action *a)
{
    rc_slice *s = a->slice;
    if (!s) return;
    memcpy(a->data, s->req, sizeof s->req);
    if (s->env_stream >= 0) streams[s->env_stream].live++;
    untaken_per_stream[s->stream]++;
    slice_push(s);
    a->slice = NULL;
}

int rc_env_next_action(uint32_t *data, uint32_t *cfg, int *arg0, int *arg1)
{
    rc_action *a;
    if (action_count == 0) plan_actions();
    a = &actions[action_head];
    hand_out(a);
    memcpy(data, a->data, sizeof a->data);
    memcpy(cfg, a->cfg, sizeof a->cfg);
    *arg0 = a->arg0;
    *arg1 = a->arg1;
    wait_running = a->kind == RC_ACT_WAIT;
    if (a->kind != RC_ACT_DONE) {
        action_head = (action_head + 1) % MAX_ACTIONS;
        action_count--;
    }
    return a->kind;
}

static int stream_quiet(int id)
{
    rc_stream *st = &streams[id];
    return requests_by_number[id] == answers_by_number[id] && st->opened == st->reports && st->live == 0 &&
           untaken_per_stream[id] == 0;
}

int rc_env_wait_done(int kind, int stream)
{
    if (kind == RC_WAIT_STREAM) return stream_quiet(stream);
    if (kind == RC_WAIT_PART) {
        rc_stream *st = &streams[stream];
        return 2 * st->waited_records >= st->pic_mbs || st->live == 0;
    }
    if (kind == RC_WAIT_RECORDS) {
        for (int i = 0; i < MAX_STREAMS; i++)
            if (requests_by_number[i] != answers_by_number[i]) return 0;
        return rec_seq == ring_count;
    }
    for (int i = 0; i < MAX_STREAMS; i++)
        if (requests_by_number[i] != answers_by_number[i]) return 0;
    for (int i = 0; i < stream_count; i++)
        if (!stream_quiet(i)) return 0;
    return rec_seq == ring_count;
}

void rc_env_req_taken(void)
{
    rc_slice *s;
    if (taken_seq == ring_count) return;
    s = slice_at(taken_seq++);
    scenario_slice(s);
    untaken_per_stream[s->stream]--;
    requests_by_number[s->stream]++;
    if (s->env_stream >= 0 && s->opens) streams[s->env_stream].opened++;
}

/* slices of the stream (or of every stream) retire as lost: no more records */
static void drop_records(int stream)
{
    for (long q = rec_seq; q < ring_count; q++) {
        rc_slice *s = slice_at(q);
        if (stream < 0 || s->stream == stream) s->dropped = 1;
    }
}

void rc_env_cmd_done(int op, int stream, int refused)
{
    if (refused) return;
    if (op == RC_OP_ABANDON) drop_records(stream);
    if (op == RC_OP_FLUSH_ALL) drop_records(-1);
}

/* With act_ahead set, the activity of a request goes out as soon as the
   request is next in line, before the block has taken it. */
int rc_env_next_act(uint32_t *act, unsigned char *last)
{
    rc_slice *s;
    long offered = taken_seq;
    if (case_int("act_ahead", 0)) {
        while (act_seq < ring_count && slice_at(act_seq)->act_sent == slice_at(act_seq)->act_beats) act_seq++;
        if (act_seq == ring_count && !wait_running) {
            if (action_count == 0) plan_actions();
            if (actions[action_head].kind == RC_ACT_REQ) hand_out(&actions[action_head]);
        }
        offered = ring_count;
    }
    while (act_seq < offered && slice_at(act_seq)->act_sent == slice_at(act_seq)->act_beats) act_seq++;
    if (act_seq >= offered) return 0;
    s = slice_at(act_seq);
    *act = s->act[s->act_sent];
    *last = s->act_sent == s->act_beats - 1;
    s->act_sent++;
    return 1;
}

void rc_env_on_sqp(const uint32_t *sqp)
{
    answers_by_number[(sqp[0] >> 24) & 255]++;
}

void rc_env_on_mbqp(const uint32_t *mbqp, unsigned char last, int64_t cycle)
{
    rc_slice *s;
    int qp = (int)(mbqp[0] & 127);
    if (qp >= 64) qp -= 128;
    now_cycle = cycle;
    if (qp_seq >= taken_seq) return;
    s = slice_at(qp_seq);
    if (s->qp_seen < s->act_beats) s->qp[s->qp_seen] = (int8_t)qp;
    if (s->env_stream >= 0) {
        streams[s->env_stream].guard_beats += (mbqp[1] >> 24) & 1;
        streams[s->env_stream].guard_unmet_beats += (mbqp[1] >> 25) & 1;
    }

    /* constant QP, no AQ and no region offset */
    if (s->exact_qp != -999 && s->qp_seen < s->act_beats) {
        int roi = (s->act[s->qp_seen] >> 16) & 3;
        if (roi == 0 || roi == 3) {
            rc_stream *st = &streams[s->env_stream];
            st->exact_checked++;
            if (qp != s->exact_qp) st->exact_failed++;
        }
    }
    s->qp_seen++;
    if (last) {
        rc_random *r = &timing_random;
        int64_t delay = case_draw(r, "delay", 0, 40);
        if (s->qp_seen == s->act_beats && s->act_beats != s->slice_mbs)
            act_count_slices[(mbqp[0] >> 8) & 1][s->act_beats > s->slice_mbs]++;
        if (rng_permille(r, case_int("long_delay_rate", 20))) delay = case_draw(r, "long_delay", 200, 2000);
        s->release = now_cycle + delay > last_release ? now_cycle + delay : last_release;
        last_release = s->release;
        s->qp_done = 1;
        qp_seq++;
    }
}

static uint64_t mb_record(rc_slice *s, int i)
{
    int seen = s->qp_seen < s->act_beats ? s->qp_seen : s->act_beats;
    int qp = s->qp[i < seen ? i : seen - 1];
    double bits = s->cplx[i] * pow(2.0, -(qp - 4) / 6.0) * s->noise[i];
    uint32_t b = (uint32_t)lround(fmin(fmax(bits, 0.0), 1048575.0));
    s->bit_sum = s->bit_sum + b < s->bit_sum ? 0xFFFFFFFFu : s->bit_sum + b;
    if (scenario_file)
        fprintf(scenario_file, "mb %d %d %d qp %d bits %u\n", s->stream, s->picture_serial, s->first_mb + i, qp, b);
    return 1 | (uint64_t)(s->stream & 255) << 2 | (uint64_t)((s->first_mb + i) & 0x3FFFF) << 10 |
           (uint64_t)b << 28 | (uint64_t)s->skipped[i] << 48;
}

/* The encoder rejected the descriptor: no packet, one slice record with
   nothing in it */
static uint64_t rejected_record(rc_slice *s)
{
    rc_stream *st = s->env_stream >= 0 ? &streams[s->env_stream] : NULL;
    if (st) {
        st->rejected++;
        for (long q = rec_seq + 1; q < taken_seq; q++) {
            rc_slice *later = slice_at(q);
            if (later->stream == s->stream && later->opens && !later->error) {
                st->rejected_followed++;
                break;
            }
        }
    }
    return 2 | (uint64_t)(s->stream & 255) << 2 | 1ull << 11;
}

static uint64_t slice_record(rc_slice *s, int aborted, int mbs)
{
    uint64_t bytes = (s->bit_sum + 7ull) / 8 + 4 + (uint64_t)s->header_bytes;
    if (s->packet_bytes) bytes = s->packet_bytes;
    if (bytes > 0xFFFFFFFFull) bytes = 0xFFFFFFFFull;
    return 2 | (uint64_t)(s->stream & 255) << 2 | (uint64_t)(aborted & 1) << 10 | bytes << 12 |
           (uint64_t)(mbs & 0x3FFFF) << 44;
}

/* records of the slice at the head, in encoder order; 0 when it has no more */
static int slice_next_record(rc_slice *s, uint64_t *rec)
{
    int mbs = s->slice_mbs;
    int k = s->rec_index++;
    if (k < s->strays) {
        *rec = s->stray[k];
        return 1;
    }
    k -= s->strays;
    if (s->dropped || s->loss == LOSS_RECORDS) return 0;
    if (s->loss == LOSS_REJECTED) {
        if (k > 0) return 0;
        *rec = rejected_record(s);
        return 1;
    }
    if (s->loss == LOSS_ABORT) mbs = s->mb_sent;
    if (k < mbs) {
        *rec = mb_record(s, k);
        if (s->env_stream >= 0) {
            rc_stream *st = &streams[s->env_stream];
            if (s->picture_serial == st->picture_serial) st->picture_records++;
            else if (s->picture_serial == st->waited_serial) st->waited_records++;
        }
        return 1;
    }
    if (k > mbs || s->loss == LOSS_SLICE_RECORD) return 0;
    if (s->loss == LOSS_ABORT) *rec = slice_record(s, 1, mbs);
    else if (s->loss == LOSS_MBCOUNT) *rec = slice_record(s, 0, mbs + s->mbcount_error);
    else *rec = slice_record(s, 0, mbs);
    return 1;
}

/* With record_lag set, a macroblock's record may leave once the QPs of that
   many later macroblocks of its slice are out, before the slice ends */
static int record_early(rc_slice *s, int lag)
{
    int k = s->rec_index - s->strays, mbs = s->slice_mbs;
    if (lag < 0 || s->dropped || s->loss == LOSS_RECORDS || s->loss == LOSS_REJECTED) return 0;
    if (k < 0) return 1;
    if (s->loss == LOSS_ABORT) mbs = s->mb_sent;
    return k < mbs && k + lag < s->qp_seen;
}

int rc_env_next_stat(int64_t cycle, uint32_t *rec, int *measure)
{
    int lag = case_int("record_lag", -1);
    now_cycle = cycle;
    while (rec_seq < qp_seq || (lag >= 0 && rec_seq < taken_seq)) {
        rc_slice *s = slice_at(rec_seq);
        uint64_t r;
        if ((rec_seq >= qp_seq || (s->release > cycle && !s->dropped)) && !record_early(s, lag)) return 0;
        if (slice_next_record(s, &r)) {
            rec[0] = (uint32_t)r;
            rec[1] = (uint32_t)(r >> 32);
            *measure = s->big && (r & 3) != 0 && (r & 3) != 3 && ((r >> 2) & 255) != STRAY_STREAM;
            return 1;
        }
        if (s->env_stream >= 0) streams[s->env_stream].live--;
        rec_seq++;
        ring_compact();
    }
    return 0;
}

void rc_env_on_report(const uint32_t *rpt)
{
    int id = (int)(rpt[0] & 255);
    rc_stream *st;
    rc_pic_report *r;
    if (id >= stream_count) return;
    st = &streams[id];
    st->reports++;
    if (st->log_count == st->log_size) {
        st->log_size = st->log_size ? 2 * st->log_size : 64;
        st->log = realloc(st->log, sizeof *st->log * st->log_size);
    }
    r = &st->log[st->log_count++];
    r->pic_bits = rpt[2];
    r->target = rpt[4];
    r->stuffing = rpt[5];
    r->cpb = (int64_t)((uint64_t)rpt[6] | (uint64_t)(rpt[7] & 255) << 32);
    if (r->cpb & (1ll << 39)) r->cpb -= 1ll << 40;
    r->underflow = (rpt[0] >> 13) & 1;
    r->lost = (rpt[0] >> 10) & 1;
    r->invalid = (rpt[0] >> 11) & 1;
    r->aborted = (rpt[0] >> 12) & 1;
    r->pic_type = (rpt[0] >> 8) & 3;
    r->mean_qp = (int)((rpt[7] >> 8) & 0x7FFF) - (int)(((rpt[7] >> 22) & 1) << 15);
    if (r->lost) st->dirty = 1;
    if (getenv("AKB_RC_TRACE"))
        printf("report stream %d type %u: bits %u target %u mb_bits %u stuffing %u cpb %lld mean_qp %d flags %x\n", id,
               (rpt[0] >> 8) & 3, r->pic_bits, r->target, rpt[3], r->stuffing, (long long)r->cpb,
               (int)((rpt[7] >> 8) & 0x7FFF) - (int)(((rpt[7] >> 22) & 1) << 15), (rpt[0] >> 10) & 31);
}

int rc_env_act_count_slices(int error, int late)
{
    return (int)act_count_slices[error != 0][late != 0];
}

int rc_env_busy(void)
{
    return !finished || action_count > 0 || rec_seq < ring_count;
}

const char *rc_env_state(void)
{
    static char text[512];
    int open = 0;
    long answers = 0, requests = 0, opened = 0, reports = 0;
    for (int i = 0; i < MAX_STREAMS; i++) {
        requests += requests_by_number[i];
        answers += answers_by_number[i];
    }
    for (int i = 0; i < stream_count; i++) {
        open += streams[i].open;
        opened += streams[i].opened;
        reports += streams[i].reports;
    }
    snprintf(text, sizeof text,
             "requests %ld answered %ld, pictures %ld reported %ld, open %d, slices %ld taken %ld act %ld qp %ld records %ld",
             requests, answers, opened, reports, open, ring_count, taken_seq, act_seq, qp_seq, rec_seq);
    return text;
}

/* ---------------------------------------------------------------------- */
/* rate figures */

static char targets[MAX_TARGETS][128];
static int target_count = -1;

static void add_target(const char *line)
{
    if (target_count < MAX_TARGETS) snprintf(targets[target_count++], sizeof targets[0], "%s", line);
}

static void stream_figures(rc_stream *st, int min_pictures)
{
    int n = st->log_count;
    rc_picture_figure *pictures;

    if (st->dirty || n < min_pictures || st->first_cfg.mode == MODE_CQP) return;
    pictures = malloc(sizeof *pictures * (n > 0 ? n : 1));
    for (int i = 0; i < n; i++) {
        const rc_pic_report *r = &st->log[i];
        pictures[i].bits = r->pic_bits;
        pictures[i].stuffing = r->stuffing;
        pictures[i].target = r->target;
        pictures[i].cpb = r->cpb;
        pictures[i].type = r->pic_type;
        pictures[i].mean_qp = r->mean_qp;
    }
    rc_rate_figures(add_target, &st->first_cfg, st->id, fps, pictures, n);
    free(pictures);
}

/* Points a case asks to see. Each count that must be reached fails while
   it is zero, so a case whose point never happened fails too. */
static void case_checks(rc_stream *st)
{
    int underflows = 0, lost = 0, invalid = 0;
    for (int i = 0; i < st->log_count; i++) {
        underflows += st->log[i].underflow;
        lost += st->log[i].lost;
        invalid += st->log[i].invalid;
    }
    if (case_int("expect.guard", 0)) {
        rc_target_line(add_target, "guard_beats", st->id, st->guard_beats, 1, st->guard_beats >= 1);
        rc_target_line(add_target, "guard_unmet_beats", st->id, st->guard_unmet_beats, 0, 1);
    }
    if (case_int("expect.no_underflow", 0))
        rc_target_line(add_target, "underflows", st->id, underflows, 0, underflows == 0);
    if (case_int("expect.projection", 0)) {
        uint32_t partial, moved, over_moved;
        rc_model_projection_counts(st->id, &partial, &moved, &over_moved);
        rc_target_line(add_target, "plans_with_records_back", st->id, partial, 1, partial >= 1);
        rc_target_line(add_target, "plans_moved", st->id, moved, 1, moved >= 1);
        rc_target_line(add_target, "plans_moved_by_overshoot", st->id, over_moved, 1, over_moved >= 1);
    }
    if (case_int("expect.rejected", 0)) {
        rc_target_line(add_target, "rejected_slices", st->id, st->rejected, 1, st->rejected >= 1);
        rc_target_line(add_target, "rejected_followed", st->id, st->rejected_followed, 1, st->rejected_followed >= 1);
        rc_target_line(add_target, "lost_pictures", st->id, lost, 0, lost == 0);
        rc_target_line(add_target, "invalid_pictures", st->id, invalid, 0, invalid == 0);
    }
}

const char *rc_env_target(int index)
{
    if (scenario_file) fflush(scenario_file);
    if (target_count < 0) {
        int min_pictures = case_int("rate_pictures", 300);
        target_count = 0;
        for (int i = 0; i < stream_count; i++) {
            rc_stream *st = &streams[i];
            stream_figures(st, min_pictures);
            case_checks(st);
            if (st->exact_checked > 0)
                rc_target_line(add_target, "cqp_exact_misses", st->id, st->exact_failed, 0, st->exact_failed == 0);
        }
    }
    return index >= 0 && index < target_count ? targets[index] : "";
}
