/* System scenario: slice scheduler, pre-analysis, quantizer pipeline, record generator and host */
#include "akb_sys.h"

#include <ctype.h>
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_gen.h"
#include "akb_gen_priv.h"
#include "akb_model.h"
#include "akb_rc_figures.h"
#include "akb_sys_content.h"

#define MAX_STREAMS 16
#define MAX_KEYS 256
#define MAX_LINES 4096
#define LINE_SIZE 256

enum { PIC_I = 0, PIC_P = 1, PIC_B = 2 };
enum { GOP_IPPP, GOP_IBBP, GOP_INTRA };
enum { FAULT_NONE, FAULT_DESC, FAULT_MB };
enum { PACKET_SPS, PACKET_PPS, PACKET_SLICE };

/* ---------------------------------------------------------------------- */
/* random numbers */

static uint64_t rng_state;

static uint64_t rng_next(void)
{
    uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static int rng_range(int lo, int hi)
{
    if (hi <= lo) return lo;
    return lo + (int)(rng_next() % (uint64_t)(hi - lo + 1));
}

static int rng_pct(int pct)
{
    return pct > 0 && (int)(rng_next() % 100) < pct;
}

static int clampi(int x, int lo, int hi)
{
    return x < lo ? lo : x > hi ? hi : x;
}

/* ---------------------------------------------------------------------- */
/* case file */

typedef struct {
    char key[64];
    char value[192];
} sys_key;

static sys_key keys[MAX_KEYS];
static int key_count;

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
        if (!*k) continue;
        if (key_count == MAX_KEYS) {
            fclose(f);
            return -1;
        }
        snprintf(keys[key_count].key, sizeof keys[0].key, "%s", k);
        snprintf(keys[key_count].value, sizeof keys[0].value, "%s", v);
        key_count++;
    }
    fclose(f);
    return 0;
}

static const char *case_value(const char *key)
{
    for (int i = 0; i < key_count; i++)
        if (strcmp(keys[i].key, key) == 0) return keys[i].value;
    return NULL;
}

/* A key of stream N is looked up as sN.KEY first, then as KEY */
static const char *stream_value(int index, const char *key)
{
    char name[96];
    const char *v;
    if (index >= 0) {
        snprintf(name, sizeof name, "s%d.%s", index, key);
        v = case_value(name);
        if (v) return v;
    }
    return case_value(key);
}

static int value_draw(const char *v, int dlo, int dhi)
{
    int lo = dlo, hi = dhi;
    if (v) {
        const char *dots = strstr(v, "..");
        lo = hi = atoi(v);
        if (dots) hi = atoi(dots + 2);
        if (hi < lo) hi = lo;
    }
    return rng_range(lo, hi);
}

static int case_draw(int index, const char *key, int dlo, int dhi)
{
    return value_draw(stream_value(index, key), dlo, dhi);
}

static int case_int(const char *key, int dflt)
{
    const char *v = case_value(key);
    return v ? atoi(v) : dflt;
}

static double case_real(int index, const char *key, double dflt)
{
    const char *v = stream_value(index, key);
    return v ? atof(v) : dflt;
}

/* one word of a space-separated list, drawn at random */
static void case_pick(int index, const char *key, const char *dflt, char *out, int size)
{
    const char *v = stream_value(index, key);
    char words[16][32];
    int n = 0;
    if (!v) v = dflt;
    while (*v && n < 16) {
        int len = 0;
        while (*v && isspace((unsigned char)*v)) v++;
        while (*v && !isspace((unsigned char)*v) && len < 31) words[n][len++] = *v++;
        words[n][len] = 0;
        if (len) n++;
    }
    snprintf(out, size, "%s", n ? words[rng_next() % n] : "");
}

/* ---------------------------------------------------------------------- */
/* messages */

static char lines[MAX_LINES][LINE_SIZE];
static int line_count;
static char targets[MAX_LINES][LINE_SIZE];
static int target_count;
static int run_failures, end_failures;
static char last_error[LINE_SIZE];

static void note(const char *fmt, ...)
{
    va_list ap;
    if (line_count == MAX_LINES) return;
    va_start(ap, fmt);
    vsnprintf(lines[line_count++], LINE_SIZE, fmt, ap);
    va_end(ap);
}

static void fail(const char *fmt, ...)
{
    va_list ap;
    char text[LINE_SIZE - 8];
    va_start(ap, fmt);
    vsnprintf(text, sizeof text, fmt, ap);
    va_end(ap);
    snprintf(last_error, sizeof last_error, "%s", text);
    run_failures++;
    note("FAIL %s", text);
}

static void add_target(const char *line)
{
    if (target_count == MAX_LINES) return;
    snprintf(targets[target_count++], LINE_SIZE, "%s", line);
}

/* ---------------------------------------------------------------------- */
/* streams and pictures */

typedef struct {
    int kind;                /* PACKET_SPS, PACKET_PPS or PACKET_SLICE */
    int picture;
    int length;              /* expected bytes of a parameter set */
    int spoiled;             /* a slice that the encoder must abort */
} sys_expect;

/* what the figures and end checks keep of a picture */
typedef struct {
    int type, idr, fault, fault_slice;
    int extra_bits;
    int packets_expected, packets_seen;
    int64_t slice_bytes;
    unsigned char *data;     /* packets for the stream file */
    size_t length, size;
    int reported;
    uint32_t pic_bits, stuffing, target;
    int64_t cpb;
    int lost_flag, aborted_flag, invalid_flag, mean_qp;
    int after_rejected;      /* follows at once a picture whose only slice was rejected */
} sys_pic_log;

typedef struct {
    int index;
    akb_picture plan;
    akb_record sps, pps;
    uint32_t *act;
    int pic_act_valid, pic_act;
    int fault_mb;            /* index in its slice of the spoiled macroblock */
    int sps_length, pps_length;
    int slices_released;     /* slices whose last record has been made */
} sys_picture;

typedef struct {
    int id;
    int index;
    rc_cfg cfg;
    uint32_t cfg_words[12];
    int width, height, pic_mbs, fps;
    int gop, gop_length, b_frames, idr_period;
    int pictures, planned, requested_pictures;
    int roi_pct, pic_act_pct;
    akb_gen *gen;
    sys_content *analysis;   /* runs ahead, at planning */
    sys_content *coder;      /* follows, at quantizing */
    int coder_picture;       /* picture that the coder instance holds */
    int *types;              /* picture types in coding order */
    int *idrs;
    sys_picture *open;       /* picture whose slices are being requested */
    int open_slice;
    int desc_faults, mb_faults, fault_from, fault_to;
    int desc_placed, mb_placed;
    int only_slice_faults, only_slice_placed;
    int follow;              /* the next request must open this stream's next picture */
    int followers_exact;

    sys_pic_log *log;
    int written;             /* pictures flushed to the file */
    int reports;
    FILE *file;

    sys_expect *expect;
    int expect_head, expect_count, expect_size;
    unsigned char *packet;
    size_t packet_length, packet_size;
    int packet_open;
    int packet_aborted;

    long exact_checked, exact_failed;
} sys_stream;

/* picture size as the CPB takes it: the slice packets plus the extra bits */
static int64_t picture_bits(const sys_pic_log *log)
{
    return 8 * log->slice_bytes + log->extra_bits;
}

/* ---------------------------------------------------------------------- */
/* slices in request order */

typedef struct {
    sys_stream *st;
    sys_picture *pic;
    int slice_index, first, last;
    uint32_t req[4];
    int act_sent;
    int slice_qp, sqp_seen;
    int mbqp_seen;
    int qp_pred;
    int exact_qp;
    int step;                /* record steps: parameter sets, descriptor, macroblocks */
    int mb_next;
} sys_slice;

typedef struct {
    sys_slice *slice;
    int mb;
    int qp;
    int64_t ready;
} sys_stage;

static sys_stream streams[MAX_STREAMS];
static int stream_count;
static char out_dir[1024];
static unsigned run_seed;
static int gap_pct, stall_pct, pipe_depth, pipe_latency, burst_pct;
static int rate_pictures;
static akb_model *sizer;     /* private encoder model for packet sizes */

static sys_slice **slices;
static long slice_count, slice_size;
static long req_next, act_next, sqp_next, mbqp_next, rec_next;
static int req_offered;

static sys_stage *stages;
static int pipe_head, pipe_count;

static akb_record out;       /* beats of the record being sent */
static int out_cursor;
static long beats_sent, packets_seen, reports_seen;

/* ---------------------------------------------------------------------- */
/* parameter sets through the private encoder model */

static int packet_length_of(const akb_record *r)
{
    int length = -1;
    for (int i = 0; i < r->count; i++) akb_model_push_beat(sizer, r->beats[i].w, r->last[i]);
    while (akb_model_nal_ready(sizer)) {
        length = akb_model_nal_len(sizer);
        akb_model_nal_pop(sizer);
    }
    while (akb_model_stat_ready(sizer)) akb_model_stat_pop(sizer);
    return length;
}

static void free_record(akb_record *r)
{
    free(r->beats);
    free(r->last);
    memset(r, 0, sizeof *r);
}

/* ---------------------------------------------------------------------- */
/* picture types and the generator */

static int gen_kind(int type)
{
    return type == PIC_I ? SLICE_I : type == PIC_B ? SLICE_B : SLICE_P;
}

static int pic_type_of(int kind)
{
    return kind == SLICE_I ? PIC_I : kind == SLICE_B ? PIC_B : PIC_P;
}

static void plan_types(sys_stream *st)
{
    int pos = 0;
    st->types = malloc(sizeof(int) * st->pictures);
    st->idrs = malloc(sizeof(int) * st->pictures);
    for (int i = 0; i < st->pictures; i++) {
        int idr = i == 0 || (st->idr_period > 0 && i % st->idr_period == 0);
        int type;
        if (idr) pos = 0;
        if (st->gop == GOP_INTRA || pos == 0) type = PIC_I;
        else if (st->gop == GOP_IBBP) type = (pos - 1) % (st->b_frames + 1) == 0 ? PIC_P : PIC_B;
        else type = PIC_P;
        pos++;
        if (st->gop_length > 0 && pos >= st->gop_length) pos = 0;
        st->types[i] = type;
        st->idrs[i] = idr;
    }
}

static int write_gen_case(sys_stream *st, const char *path, int entropy)
{
    FILE *f = fopen(path, "w");
    char prefix[16];
    if (!f) return -1;
    fprintf(f, "streams = 1\npictures = 0\nwidth = %d\nheight = %d\nentropy = %d\n", st->width, st->height, entropy);
    fprintf(f, "picture_weights = 1 3 1\nidr_period = 0\npcm_rate = 0\n");
    snprintf(prefix, sizeof prefix, "s%d.enc.", st->index);
    for (int pass = 0; pass < 2; pass++)
        for (int i = 0; i < key_count; i++) {
            const char *k = keys[i].key;
            if (pass == 0 && strncmp(k, "enc.", 4) == 0) fprintf(f, "%s = %s\n", k + 4, keys[i].value);
            if (pass == 1 && strncmp(k, prefix, strlen(prefix)) == 0)
                fprintf(f, "%s = %s\n", k + strlen(prefix), keys[i].value);
        }
    fclose(f);
    return 0;
}

static uint32_t gen_seed(int index)
{
    return run_seed * 2654435761u + (unsigned)index;
}

static uint64_t content_seed(int index)
{
    return (uint64_t)run_seed * 1000003u + (uint64_t)index * 7777u + 5u;
}

static void content_cfg(int index, sys_content_cfg *c)
{
    c->complexity = case_real(index, "content.complexity", 64.0);
    c->intra_factor = case_real(index, "content.intra_factor", 1.6);
    c->b_factor = case_real(index, "content.b_factor", 0.7);
    c->mb_spread = case_real(index, "content.mb_spread", 0.5);
    c->drift = case_real(index, "content.drift", 0.02);
    c->cut_rate = case_real(index, "content.cut_rate", 0.003);
    c->cut_min = case_real(index, "content.cut_min", 1.5);
    c->cut_max = case_real(index, "content.cut_max", 2.5);
}

/* Quantizes a whole slice at one QP and packs it, for the calibration */
static void pack_whole_slice(sys_content *content, akb_slice *s, akb_record *r, int qp)
{
    int qp_pred = qp;
    s->slice_qp = qp;
    akb_record_init(r, 0);
    akb_pack_slice_head(r, s);
    for (int i = 0; i < s->mb_count; i++) {
        sys_content_quantize(content, s, &s->mbs[i], s->first_mb + i, qp, &qp_pred);
        akb_pack_mb(r, s, &s->mbs[i]);
    }
    r->last[r->count - 1] = 1;
}

/* Picture sizes at the target QP, measured on a private copy of the stream:
   the same generator case and seeds, and the stream's own picture types, give
   the same pictures and content. The content walks away from where it
   starts, so a rate test calibrates on every picture of the run
   (calibration_pictures) to keep its streams near the target QP. */
static void calibrate(sys_stream *st, const char *gen_case, int target_qp, double *bits, double *ps_bits)
{
    akb_gen *g = akb_gen_new(gen_case, gen_seed(st->index));
    sys_content_cfg cc;
    sys_content *content;
    double sum[3] = {0}, count[3] = {0};
    int samples = clampi(case_int("calibration_pictures", 24), 1, st->pictures);
    akb_record sps, pps;

    content_cfg(st->index, &cc);
    g->streams[0].tag = st->id;
    content = sys_content_new(&cc, content_seed(st->index), st->width, st->height, g->streams[0].bit_depth);
    akb_gen_pack_parameter_sets(g, 0, &sps, &pps);
    *ps_bits = 8.0 * (packet_length_of(&sps) + packet_length_of(&pps));
    free_record(&sps);
    free_record(&pps);
    for (int i = 0; i < samples; i++) {
        int type = st->types[i];
        akb_picture pic;
        akb_gen_plan_picture(g, 0, st->idrs[i], gen_kind(type), &pic);
        type = pic_type_of(pic.kind);
        sys_content_picture(content, type);
        for (int k = 0; k < pic.slice_count; k++) {
            akb_record r;
            pack_whole_slice(content, &pic.slices[k], &r, target_qp);
            sum[type] += 8.0 * packet_length_of(&r);
            free_record(&r);
        }
        count[type]++;
        akb_gen_free_picture(&pic);
    }
    for (int t = 0; t < 3; t++) bits[t] = count[t] > 0 ? sum[t] / count[t] : 0;
    if (bits[PIC_P] == 0) bits[PIC_P] = bits[PIC_I];
    if (bits[PIC_B] == 0) bits[PIC_B] = bits[PIC_P];
    sys_content_free(content);
    akb_gen_free(g);
}

static void draw_cfg(sys_stream *st, const char *gen_case)
{
    rc_cfg *c = &st->cfg;
    char word[32];
    int qd, target_qp, n[3] = {0};
    double w[3], bpm = 0, ps_bits = 0, weight = 0;

    memset(c, 0, sizeof *c);
    c->enable = 1;
    case_pick(st->index, "modes", "cqp cbr vbr", word, sizeof word);
    c->mode = strcmp(word, "cqp") == 0 ? MODE_CQP : strcmp(word, "vbr") == 0 ? MODE_VBR : MODE_CBR;
    c->bit_depth = st->gen->streams[0].bit_depth == 8 ? 0 : st->gen->streams[0].bit_depth == 9 ? 1 : 2;
    qd = rc_qp_offset(c->bit_depth);
    case_pick(st->index, "bu_size", "0", word, sizeof word);
    c->bu_size = strcmp(word, "row") == 0 ? st->width : atoi(word);
    c->bu_step = case_draw(st->index, "bu_step", 1, 2);
    c->bu_tol = case_draw(st->index, "bu_tol", 16, 64);

    /* rate from the sizes the stream really has at the target QP */
    target_qp = case_draw(st->index, "target_qp", 28, 32);
    calibrate(st, gen_case, target_qp, w, &ps_bits);
    for (int i = 0; i < st->pictures; i++) n[st->types[i]]++;
    {
        int idrs = 0;
        for (int i = 0; i < st->pictures; i++) idrs += st->idrs[i];
        if (n[PIC_I] > 0) w[PIC_I] += ps_bits * idrs / n[PIC_I];
    }
    for (int t = 0; t < 3; t++) {
        bpm += n[t] * w[t];
        weight += n[t];
    }
    bpm /= weight;
    for (int t = 0; t < 3; t++) c->ratio[t] = clampi((int)lround(256.0 * log2(w[t] / bpm)), -2048, 2047);
    c->rate_bits = (uint32_t)fmax(64.0, bpm * case_draw(st->index, "rate_pct", 100, 100) / 100.0);
    c->peak_bits = c->mode == MODE_VBR
                       ? (uint32_t)((uint64_t)c->rate_bits * case_draw(st->index, "peak_pct", 150, 200) / 100)
                       : c->rate_bits;
    {
        uint32_t arrival = c->mode == MODE_VBR ? c->peak_bits : c->rate_bits;
        uint64_t size = (uint64_t)arrival * st->fps * case_draw(st->index, "cpb_tenths", 5, 15) / 10;
        if (size < 2ull * arrival) size = 2ull * arrival;
        if (size > 0xFFFFFFFFull) size = 0xFFFFFFFFull;
        c->cpb_size = (uint32_t)size;
        c->cpb_init = (uint32_t)(size * case_draw(st->index, "cpb_init_pct", 40, 90) / 100);
    }
    c->tmin = clampi(st->pic_mbs * case_draw(st->index, "tmin_per_mb", 1, 4), 0, 0xFFFFFF);
    c->max_dqp = case_draw(st->index, "max_dqp", 3, 10);
    c->alpha = case_draw(st->index, "alpha", 240, 272);
    c->smooth = case_draw(st->index, "smooth", 64, 160);
    c->act_weight = case_draw(st->index, "act_weight", 0, 256);
    c->gain = case_draw(st->index, "gain", 128, 256);
    c->aq_strength = case_draw(st->index, "aq_strength", 0, 0);
    c->aq_limit = case_draw(st->index, "aq_limit", 2, 8);
    c->vbr_decay = case_draw(st->index, "vbr_decay", 3, 6);
    for (int t = 0; t < 3; t++) {
        c->qp_min[t] = clampi(case_draw(st->index, "qp_low", -qd, -qd), -64, 51);
        c->qp_max[t] = case_draw(st->index, "qp_high", 51, 51);
        c->qp_const[t] =
            clampi(case_draw(st->index, "qp_const", 26, 34) + (t == PIC_B ? 2 : t == PIC_I ? -2 : 0), -qd, 51);
        c->qp_init[t] = clampi(case_draw(st->index, "qp_init", 28, 32), -qd, 51);
    }
    rc_cfg_pack(c, st->cfg_words);
    note("NOTE s%d %s %dx%d gop %s, rate %u, sizes at QP %d: I %.0f P %.0f B %.0f bits", st->id,
         c->mode == MODE_CQP ? "cqp" : c->mode == MODE_CBR ? "cbr" : "vbr", st->width, st->height,
         st->gop == GOP_INTRA ? "intra" : st->gop == GOP_IBBP ? "ibbp" : "ippp", c->rate_bits, target_qp, w[0], w[1],
         w[2]);
}

static int setup_stream(sys_stream *st, int index, int id)
{
    char word[32], path[1200];
    sys_content_cfg cc;
    int entropy;

    memset(st, 0, sizeof *st);
    st->index = index;
    st->id = id;
    st->width = case_draw(index, "width", 4, 6);
    st->height = case_draw(index, "height", 3, 4);
    st->pic_mbs = st->width * st->height;
    st->fps = clampi(case_draw(index, "fps", 30, 30), 1, 240);
    case_pick(index, "gop", "ippp ibbp", word, sizeof word);
    st->gop = strcmp(word, "intra") == 0 ? GOP_INTRA : strcmp(word, "ibbp") == 0 ? GOP_IBBP : GOP_IPPP;
    st->gop_length = case_draw(index, "gop_length", 15, 30);
    st->b_frames = case_draw(index, "b_frames", 1, 2);
    case_pick(index, "idr_period", "0", word, sizeof word);
    st->idr_period = atoi(word);
    st->pictures = case_draw(index, "pictures", 10, 20);
    st->roi_pct = case_draw(index, "roi_pct", 0, 0);
    st->pic_act_pct = case_draw(index, "pic_act_pct", 50, 50);
    st->desc_faults = case_draw(index, "desc_faults", 0, 0);
    st->mb_faults = case_draw(index, "mb_faults", 0, 0);
    st->only_slice_faults = case_draw(index, "only_slice_faults", 0, 0);
    st->fault_from = case_draw(index, "fault_from", 5, 5);
    st->fault_to = st->pictures - case_draw(index, "fault_margin", 3, 3);
    case_pick(index, "entropy", "cavlc cabac", word, sizeof word);
    entropy = strcmp(word, "cabac") == 0;
    plan_types(st);

    snprintf(path, sizeof path, "%s/enc_stream_%d.case", out_dir, id);
    if (write_gen_case(st, path, entropy) != 0) {
        fprintf(stderr, "sys_env: cannot write %s\n", path);
        return -1;
    }
    st->gen = akb_gen_new(path, gen_seed(index));
    if (!st->gen) return -1;
    st->gen->streams[0].tag = id;

    content_cfg(index, &cc);
    {
        uint64_t seed = content_seed(index);
        int depth = st->gen->streams[0].bit_depth;
        st->analysis = sys_content_new(&cc, seed, st->width, st->height, depth);
        st->coder = sys_content_new(&cc, seed, st->width, st->height, depth);
    }
    st->coder_picture = -1;
    draw_cfg(st, path);

    st->log = calloc((size_t)st->pictures, sizeof *st->log);
    snprintf(path, sizeof path, "%s/stream_%d.264", out_dir, id);
    st->file = fopen(path, "wb");
    if (!st->file) {
        fprintf(stderr, "sys_env: cannot write %s\n", path);
        return -1;
    }
    return 0;
}

/* ---------------------------------------------------------------------- */
/* expected packets per stream */

static void expect_push(sys_stream *st, int kind, int picture, int length, int spoiled)
{
    sys_expect *e;
    if (st->expect_count == st->expect_size) {
        int size = st->expect_size ? 2 * st->expect_size : 64;
        sys_expect *grown = malloc(sizeof *grown * size);
        for (int i = 0; i < st->expect_count; i++) grown[i] = st->expect[(st->expect_head + i) % st->expect_size];
        free(st->expect);
        st->expect = grown;
        st->expect_head = 0;
        st->expect_size = size;
    }
    e = &st->expect[(st->expect_head + st->expect_count++) % st->expect_size];
    e->kind = kind;
    e->picture = picture;
    e->length = length;
    e->spoiled = spoiled;
}

/* ---------------------------------------------------------------------- */
/* slice scheduler */

static void slice_push(sys_slice *s)
{
    if (slice_count == slice_size) {
        slice_size = slice_size ? 2 * slice_size : 1024;
        slices = realloc(slices, sizeof *slices * slice_size);
    }
    slices[slice_count++] = s;
}

static uint32_t make_act(sys_stream *st, int mb_addr)
{
    uint32_t activity = sys_content_activity(st->analysis, mb_addr) & 0xFFFF;
    int mode = 0, roi = 0;
    if (rng_pct(st->roi_pct)) {
        int qd = rc_qp_offset(st->cfg.bit_depth);
        mode = rng_range(1, 2);
        roi = mode == 2 ? rng_range(-qd, 51) : rng_range(-6, 6);
    }
    return activity | (uint32_t)mode << 16 | (uint32_t)(roi & 127) << 18;
}

static int has_coded_mb(const akb_slice *s)
{
    for (int i = 0; i < s->mb_count; i++)
        if (!s->mbs[i].skip && s->mbs[i].cls != AKB_MB_PCM) return 1;
    return 0;
}

/* A spoiled slice goes into a non-reference picture, so that the stream
   files can leave the picture out and still decode. */
static void place_fault(sys_stream *st, sys_picture *p, sys_pic_log *log)
{
    int index = p->index;
    int want_desc = st->desc_placed < st->desc_faults;
    int want_mb = st->mb_placed < st->mb_faults;
    if (p->plan.nal_ref_idc != 0 || index < st->fault_from || index > st->fault_to) return;
    if (!want_desc && !want_mb) return;

    /* A picture whose only slice is rejected is followed at once by the
       stream's next picture, whose records start at the same addresses. The
       engine must pair the rejected record with the rejected slice and leave
       the next picture exact. The rejected pictures of one slice that the
       case asks for come before any other. */
    if (want_desc && (p->plan.slice_count == 1 || st->only_slice_placed >= st->only_slice_faults) &&
        (!want_mb || rng_pct(50))) {
        log->fault = FAULT_DESC;
        log->fault_slice = rng_range(0, p->plan.slice_count - 1);
        st->desc_placed++;
        st->fault_from = index + 2;
        if (p->plan.slice_count == 1) {
            st->only_slice_placed++;
            st->follow = 1;
            st->log[index + 1].after_rejected = 1;
        }
        note("NOTE s%d picture %d slice %d of %d: rejected descriptor", st->id, index, log->fault_slice,
             p->plan.slice_count);
        return;
    }
    if (want_desc && !want_mb) return;
    for (int tries = 0; tries < 8; tries++) {
        int k = rng_range(0, p->plan.slice_count - 1);
        const akb_slice *s = &p->plan.slices[k];
        if (!has_coded_mb(s)) continue;
        do {
            p->fault_mb = rng_range(0, s->mb_count - 1);
        } while (s->mbs[p->fault_mb].skip || s->mbs[p->fault_mb].cls == AKB_MB_PCM);
        log->fault = FAULT_MB;
        log->fault_slice = k;
        st->mb_placed++;
        st->fault_from = index + 2;
        note("NOTE s%d picture %d slice %d: spoiled macroblock %d", st->id, index, k, s->first_mb + p->fault_mb);
        return;
    }
}

static sys_picture *plan_picture(sys_stream *st)
{
    sys_picture *p = calloc(1, sizeof *p);
    sys_pic_log *log = &st->log[st->planned];
    int type, n = st->pic_mbs;
    long act_sum = 0;

    p->index = st->planned++;
    akb_gen_plan_picture(st->gen, 0, st->idrs[p->index], gen_kind(st->types[p->index]), &p->plan);
    type = pic_type_of(p->plan.kind);
    log->type = type;
    log->idr = p->plan.idr;
    sys_content_picture(st->analysis, type);
    p->act = malloc(sizeof(uint32_t) * n);
    for (int i = 0; i < n; i++) {
        p->act[i] = make_act(st, i);
        act_sum += rc_log2(p->act[i] & 0xFFFF);
    }
    p->pic_act_valid = rng_pct(st->pic_act_pct);
    p->pic_act = (int)(act_sum / n);

    /* parameter sets ahead of every IDR picture */
    if (p->plan.idr) {
        akb_gen_pack_parameter_sets(st->gen, 0, &p->sps, &p->pps);
        p->sps_length = packet_length_of(&p->sps);
        p->pps_length = packet_length_of(&p->pps);
        log->extra_bits = 8 * (p->sps_length + p->pps_length);
        if (p->sps_length <= 0 || p->pps_length <= 0)
            fail("s%d picture %d: the encoder model made no parameter-set packet", st->id, p->index);
        log->packets_expected += 2;
    }
    place_fault(st, p, log);
    log->packets_expected += p->plan.slice_count - (log->fault == FAULT_DESC);
    return p;
}

static void pack_request(sys_slice *s)
{
    sys_stream *st = s->st;
    sys_picture *p = s->pic;
    const akb_slice *as = &p->plan.slices[s->slice_index];
    const sys_pic_log *log = &st->log[p->index];
    uint32_t *w = s->req;
    int type = log->type;
    int slice_mbs = as->mb_count;
    w[0] = (uint32_t)(st->id & 255) | (uint32_t)(type & 3) << 8 | (uint32_t)(log->idr & 1) << 10 |
           (uint32_t)(s->first & 1) << 11 | (uint32_t)(s->last & 1) << 12 | (uint32_t)(p->pic_act_valid & 1) << 13 |
           (uint32_t)(p->pic_act & 0x1FFF) << 14;
    w[1] = (uint32_t)(st->pic_mbs & 0x3FFFF) | (uint32_t)(st->width & 0x3FF) << 18;
    w[2] = (uint32_t)(as->first_mb & 0x3FFFF) | (uint32_t)(slice_mbs & 0x3FFF) << 18;
    w[3] = (uint32_t)((slice_mbs >> 14) & 15) | (uint32_t)(log->extra_bits & 0xFFFFFFF) << 4;
}

static sys_stream *pick_stream(void)
{
    static int last = -1;
    int n = 0, pick;
    for (int i = 0; i < stream_count; i++)
        if (streams[i].follow && streams[i].planned < streams[i].pictures) {
            streams[i].follow = 0;
            last = i;
            return &streams[i];
        }
    if (last >= 0 && (streams[last].open || streams[last].planned < streams[last].pictures) && rng_pct(burst_pct))
        return &streams[last];
    for (int i = 0; i < stream_count; i++)
        if (streams[i].open || streams[i].planned < streams[i].pictures) n++;
    if (n == 0) return NULL;
    pick = rng_range(0, n - 1);
    for (int i = 0; i < stream_count; i++) {
        if (!(streams[i].open || streams[i].planned < streams[i].pictures)) continue;
        if (pick-- == 0) {
            last = i;
            return &streams[i];
        }
    }
    return NULL;
}

/* the next slice in request order, or NULL when every picture is out */
static sys_slice *next_slice(void)
{
    sys_stream *st = pick_stream();
    sys_slice *s;
    const rc_cfg *c;
    if (!st) return NULL;
    if (!st->open) {
        st->open = plan_picture(st);
        st->open_slice = 0;
    }
    s = calloc(1, sizeof *s);
    s->st = st;
    s->pic = st->open;
    s->slice_index = st->open_slice++;
    s->first = s->slice_index == 0;
    s->last = st->open_slice == st->open->plan.slice_count;
    c = &st->cfg;
    s->exact_qp = -999;
    if ((c->mode == MODE_CQP || c->mode == 3) && c->aq_strength == 0)
        s->exact_qp = rc_cfg_clip(c, st->log[s->pic->index].type, c->qp_const[st->log[s->pic->index].type]);
    pack_request(s);
    if (s->last) {
        st->open = NULL;
        st->requested_pictures++;
    }
    slice_push(s);
    return s;
}

static int all_planned(void)
{
    for (int i = 0; i < stream_count; i++)
        if (streams[i].open || streams[i].planned < streams[i].pictures) return 0;
    return 1;
}

/* ---------------------------------------------------------------------- */
/* interface: set-up */

int sys_env_open(const char *case_path, unsigned seed, const char *dir)
{
    int ids[MAX_STREAMS];
    if (load_case(case_path) != 0) {
        fprintf(stderr, "sys_env: cannot read case %s\n", case_path);
        return -1;
    }
    snprintf(out_dir, sizeof out_dir, "%s", dir);
    run_seed = seed;
    rng_state = 0x5DEECE66Dull * (seed + 1);
    for (const char *p = case_path; *p; p++) rng_state = rng_state * 31 + (unsigned char)*p;

    gap_pct = case_draw(-1, "gap_pct", 0, 0);
    stall_pct = case_draw(-1, "stall_pct", 0, 0);
    burst_pct = case_draw(-1, "burst_pct", 30, 30);
    rate_pictures = case_int("rate_pictures", 300);
    stream_count = clampi(case_int("streams", 1), 1, MAX_STREAMS);
    sizer = akb_model_new(512, 1, 1, 1);

    /* stream numbers: 0 up, or distinct ones drawn from 0 to 255 */
    for (int i = 0; i < stream_count; i++) {
        int ok;
        do {
            ids[i] = case_int("random_streams", 0) ? rng_range(0, 255) : i;
            ok = 1;
            for (int k = 0; k < i; k++) ok &= ids[k] != ids[i];
        } while (!ok);
    }
    for (int i = 0; i < stream_count; i++)
        if (setup_stream(&streams[i], i, ids[i]) != 0) return -1;

    /* the pipeline holds a few macroblocks to a row */
    {
        int narrow = streams[0].width;
        for (int i = 1; i < stream_count; i++)
            if (streams[i].width < narrow) narrow = streams[i].width;
        pipe_depth = clampi(case_draw(-1, "pipe_depth", 2, narrow), 1, 1024);
    }
    pipe_latency = case_draw(-1, "pipe_latency", 8, 40);
    stages = calloc((size_t)pipe_depth, sizeof *stages);
    note("NOTE pipeline %d macroblocks, %d cycles", pipe_depth, pipe_latency);
    return 0;
}

int sys_env_param(const char *name, int dflt)
{
    return case_int(name, dflt);
}

int sys_env_stream(int index, uint32_t *cfg)
{
    if (index < 0 || index >= stream_count) return -1;
    memcpy(cfg, streams[index].cfg_words, sizeof streams[index].cfg_words);
    return streams[index].id;
}

static sys_stream *stream_by_id(int id)
{
    for (int i = 0; i < stream_count; i++)
        if (streams[i].id == id) return &streams[i];
    return NULL;
}

/* ---------------------------------------------------------------------- */
/* interface: requests and activity */

int sys_env_next_req(int64_t cycle, uint32_t *req)
{
    (void)cycle;
    if (!req_offered) {
        if (req_next == slice_count && all_planned()) return 0;
        if (rng_pct(gap_pct)) return 0;
        if (req_next == slice_count && !next_slice()) return 0;
        req_offered = 1;
    }
    memcpy(req, slices[req_next]->req, sizeof slices[0]->req);
    return 1;
}

void sys_env_req_taken(int64_t cycle)
{
    (void)cycle;
    if (!req_offered) {
        fail("request taken while none was offered");
        return;
    }
    req_offered = 0;
    req_next++;
}

int sys_env_next_act(uint32_t *act, unsigned char *last)
{
    sys_slice *s;
    const akb_slice *as;
    if (act_next >= req_next || rng_pct(gap_pct)) return 0;
    s = slices[act_next];
    as = &s->pic->plan.slices[s->slice_index];
    *act = s->pic->act[as->first_mb + s->act_sent];
    *last = s->act_sent == as->mb_count - 1;
    if (++s->act_sent == as->mb_count) act_next++;
    return 1;
}

/* ---------------------------------------------------------------------- */
/* interface: engine outputs */

static int qp7(uint32_t word)
{
    int q = (int)(word & 127);
    return q >= 64 ? q - 128 : q;
}

void sys_env_on_sqp(const uint32_t *sqp, int64_t cycle)
{
    sys_slice *s;
    (void)cycle;
    if (sqp_next >= req_next) {
        fail("slice QP without a request");
        return;
    }
    s = slices[sqp_next++];
    if ((int)((sqp[0] >> 24) & 255) != s->st->id || ((sqp[0] >> 7) & 1))
        fail("slice QP of stream %u (error %u) for a request of stream %d", (sqp[0] >> 24) & 255, (sqp[0] >> 7) & 1,
             s->st->id);
    s->slice_qp = qp7(sqp[0]);
    s->sqp_seen = 1;
}

int sys_env_mbqp_room(int64_t cycle)
{
    (void)cycle;
    return pipe_count < pipe_depth && !rng_pct(stall_pct);
}

void sys_env_on_mbqp(const uint32_t *mbqp, unsigned char last, int64_t cycle)
{
    sys_slice *s;
    const akb_slice *as;
    sys_stage *stage;
    int qp = qp7(mbqp[0]);
    if (mbqp_next >= req_next || pipe_count == pipe_depth) {
        fail("macroblock QP without room or without a slice");
        return;
    }
    s = slices[mbqp_next];
    as = &s->pic->plan.slices[s->slice_index];
    if ((int)((mbqp[0] >> 16) & 255) != s->st->id) fail("macroblock QP of stream %u in a slice of stream %d",
                                                        (mbqp[0] >> 16) & 255, s->st->id);
    if ((last != 0) != (s->mbqp_seen == as->mb_count - 1))
        fail("macroblock QP tlast %d at beat %d of a slice of %d", last, s->mbqp_seen, as->mb_count);

    /* constant QP, no AQ and no region offset */
    if (s->exact_qp != -999) {
        int roi = (s->pic->act[as->first_mb + s->mbqp_seen] >> 16) & 3;
        if (roi == 0 || roi == 3) {
            s->st->exact_checked++;
            if (qp != s->exact_qp) s->st->exact_failed++;
        }
    }
    stage = &stages[(pipe_head + pipe_count++) % pipe_depth];
    stage->slice = s;
    stage->mb = s->mbqp_seen++;
    stage->qp = qp;
    stage->ready = cycle + pipe_latency;
    if (s->mbqp_seen == as->mb_count) mbqp_next++;
}

void sys_env_on_report(const uint32_t *rpt, int64_t cycle)
{
    sys_stream *st = stream_by_id((int)(rpt[0] & 255));
    sys_pic_log *log;
    (void)cycle;
    reports_seen++;
    if (!st) {
        fail("report of unknown stream %u", rpt[0] & 255);
        return;
    }
    if (st->reports >= st->requested_pictures) {
        fail("s%d: report %d of a picture not requested", st->id, st->reports);
        return;
    }
    log = &st->log[st->reports++];
    log->reported = 1;
    log->pic_bits = rpt[2];
    log->target = rpt[4];
    log->stuffing = rpt[5];
    log->cpb = (int64_t)((uint64_t)rpt[6] | (uint64_t)(rpt[7] & 255) << 32);
    if (log->cpb & (1ll << 39)) log->cpb -= 1ll << 40;
    log->lost_flag = (rpt[0] >> 10) & 1;
    log->invalid_flag = (rpt[0] >> 11) & 1;
    log->aborted_flag = (rpt[0] >> 12) & 1;
    log->mean_qp = (int)((rpt[7] >> 8) & 0x7FFF) - (int)(((rpt[7] >> 22) & 1) << 15);
    if ((int)((rpt[0] >> 8) & 3) != log->type)
        fail("s%d picture %d: report type %u, expected %d", st->id, st->reports - 1, (rpt[0] >> 8) & 3, log->type);
    /* a rejected descriptor comes back as a rejected record, so nothing is lost */
    if (log->lost_flag || log->aborted_flag != (log->fault != FAULT_NONE) || log->invalid_flag)
        fail("s%d picture %d: report flags lost %d aborted %d invalid %d, expected lost 0 aborted %d%s", st->id,
             st->reports - 1, log->lost_flag, log->aborted_flag, log->invalid_flag, log->fault != FAULT_NONE,
             log->after_rejected ? " (the picture after a rejected one-slice picture)" : "");
    else if (log->after_rejected)
        st->followers_exact++;
}

/* ---------------------------------------------------------------------- */
/* interface: records on s_axis */

/* the coder's content instance follows the pictures in coding order */
static void coder_seek(sys_stream *st, int picture)
{
    while (st->coder_picture < picture) {
        st->coder_picture++;
        sys_content_picture(st->coder, st->log[st->coder_picture].type);
    }
}

static void release_picture(sys_picture *p)
{
    akb_gen_free_picture(&p->plan);
    free_record(&p->sps);
    free_record(&p->pps);
    free(p->act);
    free(p);
}

static void append_record(const akb_record *r)
{
    for (int i = 0; i < r->count; i++) {
        akb_beat *b = akb_record_add(&out);
        *b = r->beats[i];
        out.last[out.count - 1] = r->last[i];
    }
}

/* Makes the next step of the slice at rec_next into out; 0 when it must wait */
static int make_records(int64_t cycle)
{
    sys_slice *s;
    sys_stream *st;
    sys_picture *p;
    sys_pic_log *log;
    akb_slice *as;

    if (rec_next >= req_next) return 0;
    s = slices[rec_next];
    st = s->st;
    p = s->pic;
    log = &st->log[p->index];
    as = &p->plan.slices[s->slice_index];
    out.count = 0;
    out_cursor = 0;

    if (s->step == 0) {
        s->step = 1;
        if (s->first && log->idr) {
            append_record(&p->sps);
            append_record(&p->pps);
            expect_push(st, PACKET_SPS, p->index, p->sps_length, 0);
            expect_push(st, PACKET_PPS, p->index, p->pps_length, 0);
            return 1;
        }
    }
    if (s->step == 1) {
        akb_record r;
        if (!s->sqp_seen) return 0;
        as->slice_qp = s->slice_qp;
        akb_record_init(&r, 0);
        akb_pack_slice_head(&r, as);
        /* slice_type 10 to 15 is outside the descriptor's legal values */
        if (log->fault == FAULT_DESC && log->fault_slice == s->slice_index)
            akb_bits_set(&r.beats[0], 73, 4, (uint64_t)rng_range(10, 15));
        else
            expect_push(st, PACKET_SLICE, p->index, 0, log->fault == FAULT_MB && log->fault_slice == s->slice_index);
        append_record(&r);
        free_record(&r);
        s->qp_pred = s->slice_qp;
        s->step = 2;
        return 1;
    }

    /* one macroblock as its QP leaves the pipeline */
    if (pipe_count == 0) return 0;
    {
        sys_stage *stage = &stages[pipe_head];
        akb_mb *mb;
        akb_record r;
        if (stage->ready > cycle) return 0;
        if (stage->slice != s || stage->mb != s->mb_next) {
            fail("pipeline out of order: slice %ld macroblock %d", rec_next, s->mb_next);
            return 0;
        }
        pipe_head = (pipe_head + 1) % pipe_depth;
        pipe_count--;
        coder_seek(st, p->index);
        mb = &as->mbs[s->mb_next];
        sys_content_quantize(st->coder, as, mb, as->first_mb + s->mb_next, stage->qp, &s->qp_pred);
        akb_record_init(&r, 0);
        akb_pack_mb(&r, as, mb);
        /* a reserved macroblock header bit makes the encoder abort the slice */
        if (log->fault == FAULT_MB && log->fault_slice == s->slice_index && p->fault_mb == s->mb_next)
            akb_bits_set(&r.beats[0], rng_range(147, 255), 1, 1);
        append_record(&r);
        free_record(&r);
        s->mb_next++;
        if (s->mb_next == as->mb_count) {
            out.last[out.count - 1] = 1;
            rec_next++;
            if (++p->slices_released == p->plan.slice_count) release_picture(p);
            free(s);
            slices[rec_next - 1] = NULL;
        }
    }
    return 1;
}

int sys_env_next_beat(int64_t cycle, uint32_t *beat, unsigned char *last)
{
    if (out_cursor >= out.count) {
        if (rng_pct(gap_pct)) return 0;
        if (!make_records(cycle)) return 0;
    }
    memcpy(beat, out.beats[out_cursor].w, sizeof out.beats[0].w);
    *last = out.last[out_cursor];
    out_cursor++;
    beats_sent++;
    return 1;
}

/* ---------------------------------------------------------------------- */
/* interface: packets on m_axis */

static void log_append(sys_pic_log *log, const unsigned char *data, size_t length)
{
    if (log->length + length > log->size) {
        log->size = (log->length + length) * 2;
        log->data = realloc(log->data, log->size);
    }
    memcpy(log->data + log->length, data, length);
    log->length += length;
}

/* pictures go to the file in order once every packet is in */
static void flush_pictures(sys_stream *st)
{
    while (st->written < st->requested_pictures) {
        sys_pic_log *log = &st->log[st->written];
        if (log->packets_seen < log->packets_expected) return;
        if (log->fault == FAULT_NONE && log->length > 0 && fwrite(log->data, 1, log->length, st->file) != log->length)
            fail("s%d: cannot write the stream file", st->id);
        free(log->data);
        log->data = NULL;
        st->written++;
    }
}

static void on_packet(sys_stream *st)
{
    sys_expect *e;
    sys_pic_log *log;
    packets_seen++;
    if (st->expect_count == 0) {
        fail("s%d: packet of %zu bytes that no record asked for", st->id, st->packet_length);
        return;
    }
    e = &st->expect[st->expect_head];
    st->expect_head = (st->expect_head + 1) % st->expect_size;
    st->expect_count--;
    log = &st->log[e->picture];
    log->packets_seen++;
    if (e->kind != PACKET_SLICE) {
        if (st->packet_aborted || (int)st->packet_length != e->length)
            fail("s%d picture %d: %s packet of %zu bytes%s, extra_bits count %d", st->id, e->picture,
                 e->kind == PACKET_SPS ? "SPS" : "PPS", st->packet_length, st->packet_aborted ? " aborted" : "",
                 e->length);
    } else {
        log->slice_bytes += (int64_t)st->packet_length;
        if (st->packet_aborted != e->spoiled)
            fail("s%d picture %d: slice packet %s, expected %s", st->id, e->picture,
                 st->packet_aborted ? "aborted" : "complete", e->spoiled ? "an abort" : "none");
    }
    log_append(log, st->packet, st->packet_length);
    flush_pictures(st);
}

void sys_env_on_nal_beat(const uint32_t *data, int keep, int user, int last, int64_t cycle)
{
    sys_stream *st = stream_by_id(user & 255);
    int bytes = 0;
    (void)cycle;
    if (!st) {
        fail("packet beat of unknown tag %d", user & 255);
        return;
    }
    if ((user >> 8) & 1) {
        if (st->packet_open) fail("s%d: packet start inside a packet", st->id);
        st->packet_open = 1;
        st->packet_length = 0;
        st->packet_aborted = 0;
    } else if (!st->packet_open) {
        fail("s%d: packet beat without a start", st->id);
        return;
    }
    while (bytes < 8 && ((keep >> bytes) & 1)) bytes++;
    if (st->packet_length + 8 > st->packet_size) {
        st->packet_size = st->packet_size ? 2 * st->packet_size : 4096;
        st->packet = realloc(st->packet, st->packet_size);
    }
    for (int i = 0; i < bytes; i++) st->packet[st->packet_length++] = (unsigned char)(data[i / 4] >> (8 * (i % 4)));
    if (last) {
        st->packet_aborted = (user >> 9) & 1;
        st->packet_open = 0;
        on_packet(st);
    }
}

/* ---------------------------------------------------------------------- */
/* interface: progress */

static int packets_left(void)
{
    for (int i = 0; i < stream_count; i++) {
        const sys_stream *st = &streams[i];
        if (st->written < st->pictures || st->expect_count > 0) return 1;
    }
    return 0;
}

static int reports_left(void)
{
    for (int i = 0; i < stream_count; i++)
        if (streams[i].reports < streams[i].pictures) return 1;
    return 0;
}

int sys_env_busy(void)
{
    return !all_planned() || req_next < slice_count || rec_next < slice_count || out_cursor < out.count ||
           packets_left() || reports_left();
}

const char *sys_env_state(void)
{
    static char text[512];
    long pictures = 0, requested = 0, written = 0;
    for (int i = 0; i < stream_count; i++) {
        pictures += streams[i].pictures;
        requested += streams[i].requested_pictures;
        written += streams[i].written;
    }
    snprintf(text, sizeof text,
             "pictures %ld requested %ld written %ld, slices %ld taken %ld act %ld sqp %ld mbqp %ld records %ld, "
             "pipeline %d, beats %ld, packets %ld, reports %ld",
             pictures, requested, written, slice_count, req_next, act_next, sqp_next, mbqp_next, rec_next, pipe_count,
             beats_sent, packets_seen, reports_seen);
    return text;
}

/* ---------------------------------------------------------------------- */
/* rate figures */

static int stream_clean(const sys_stream *st)
{
    for (int i = 0; i < st->pictures; i++)
        if (st->log[i].fault != FAULT_NONE || st->log[i].lost_flag || st->log[i].aborted_flag || !st->log[i].reported)
            return 0;
    return 1;
}

static void stream_figures(const sys_stream *st)
{
    rc_picture_figure *pictures = malloc(sizeof *pictures * (st->pictures > 0 ? st->pictures : 1));
    for (int i = 0; i < st->pictures; i++) {
        const sys_pic_log *log = &st->log[i];
        pictures[i].bits = picture_bits(log);
        pictures[i].stuffing = log->stuffing;
        pictures[i].target = log->target;
        pictures[i].cpb = log->cpb;
        pictures[i].type = log->type;
        pictures[i].mean_qp = log->mean_qp;
    }
    rc_rate_figures(add_target, &st->cfg, st->id, st->fps, pictures, st->pictures);
    free(pictures);
}

/* ---------------------------------------------------------------------- */
/* interface: end of run */

int sys_env_finish(void)
{
    static int done;
    if (done) return run_failures;
    done = 1;
    end_failures = 0;

    for (int i = 0; i < stream_count; i++) {
        sys_stream *st = &streams[i];
        int failures_before = run_failures;
        if (st->requested_pictures < st->pictures)
            fail("s%d: %d of %d pictures requested", st->id, st->requested_pictures, st->pictures);
        if (st->reports < st->pictures) fail("s%d: %d of %d reports", st->id, st->reports, st->pictures);
        if (st->written < st->pictures || st->expect_count > 0 || st->packet_open)
            fail("s%d: packets of %d of %d pictures in, %d packets still expected", st->id, st->written,
                 st->pictures, st->expect_count);

        /* A lost picture is charged its target, any other its bytes. A
           rejected slice adds no bytes, so a picture whose only slice was
           rejected is charged its extra bits alone. */
        for (int k = 0; k < st->reports; k++) {
            const sys_pic_log *log = &st->log[k];
            int64_t charged = log->lost_flag ? (int64_t)log->target : picture_bits(log);
            if (k < st->written && (int64_t)log->pic_bits != charged)
                fail("s%d picture %d: report pic_bits %u, the packets give %lld", st->id, k, log->pic_bits,
                     (long long)charged);
        }
        if (st->desc_placed < st->desc_faults || st->mb_placed < st->mb_faults ||
            st->only_slice_placed < st->only_slice_faults)
            fail("s%d: placed %d of %d rejected descriptors (%d of %d on one-slice pictures) and %d of %d spoiled "
                 "macroblocks", st->id, st->desc_placed, st->desc_faults, st->only_slice_placed, st->only_slice_faults,
                 st->mb_placed, st->mb_faults);
        if (st->followers_exact < st->only_slice_placed)
            fail("s%d: %d of the %d pictures after a rejected one-slice picture reported exact", st->id,
                 st->followers_exact, st->only_slice_placed);
        else if (st->only_slice_placed > 0)
            note("NOTE s%d: the %d pictures after a rejected one-slice picture reported exact", st->id,
                 st->followers_exact);
        end_failures += run_failures - failures_before;
        if (st->file) fclose(st->file);
        st->file = NULL;
    }

    for (int i = 0; i < stream_count; i++) {
        const sys_stream *st = &streams[i];
        if (st->cfg.mode == MODE_CBR || st->cfg.mode == MODE_VBR) {
            if (st->pictures >= rate_pictures && stream_clean(st))
                stream_figures(st);
            else
                note("NOTE s%d has no rate figures: %d pictures, %s", st->id, st->pictures,
                     stream_clean(st) ? "none lost or aborted" : "some lost or aborted");
        } else if (st->exact_checked > 0) {
            rc_target_line(add_target, "cqp_exact_misses", st->id, (double)st->exact_failed, 0, st->exact_failed == 0);
        }
    }
    return run_failures;
}

const char *sys_env_message(int index)
{
    return index >= 0 && index < line_count ? lines[index] : "";
}

const char *sys_env_target(int index)
{
    return index >= 0 && index < target_count ? targets[index] : "";
}

int sys_env_failures(void)
{
    return run_failures;
}

const char *sys_env_error(void)
{
    return last_error;
}
