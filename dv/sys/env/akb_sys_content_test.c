/* Self-test of the content model against the encoder's C model */
#define _POSIX_C_SOURCE 200809L
#include <stdio.h>
#include <stdlib.h>
#include <math.h>
#include <string.h>
#include <unistd.h>

#include "akb_sys_content.h"
#include "akb_model.h"

#define QP_LOW 10
#define QP_HIGH 45
#define QP_COUNT (QP_HIGH - QP_LOW + 1)
#define MID_LOW 16
#define MID_HIGH 34

static int failures;

static void fail(const char *what, const char *detail)
{
  if (failures < 20)
    printf("FAIL %s: %s\n", what, detail);
  failures++;
}

/* Generator case in a temporary file */
static akb_gen *open_generator(const char *text, uint32_t seed)
{
  const char *dir = getenv("TMPDIR") ? getenv("TMPDIR") : "/tmp";
  char path[4096];
  snprintf(path, sizeof(path), "%s/akb_sys_content_XXXXXX", dir);
  int fd = mkstemp(path);
  if (fd < 0) {
    fail("case file", path);
    return NULL;
  }
  FILE *f = fdopen(fd, "w");
  fputs(text, f);
  fclose(f);
  akb_gen *g = akb_gen_new(path, seed);
  unlink(path);
  if (!g)
    fail("case file", "the generator rejected the case");
  return g;
}

static int decode_qp(int pred, int delta, int offset)
{
  return (pred + delta + 52 + 2 * offset) % (52 + offset) - offset;
}

/* Levels against the coded block pattern */
static int levels_nonzero(const int16_t *levels, int n)
{
  for (int i = 0; i < n; i++)
    if (levels[i])
      return 1;
  return 0;
}

static int pattern_matches(const akb_stream *st, const akb_mb *mb)
{
  if (mb->skip || mb->cls == AKB_MB_PCM)
    return 1;
  for (int q = 0; q < 4; q++) {
    int nonzero = 0;
    if (mb->t8x8 && mb->cls != AKB_MB_I16)
      nonzero = levels_nonzero(mb->l8[q], 64);
    else
      for (int b = 4 * q; b < 4 * q + 4; b++)
        nonzero |= levels_nonzero(mb->ac[b], 16);
    if (mb->cls == AKB_MB_I16 ? (nonzero && mb->cbp_luma != 15) : (nonzero != ((mb->cbp_luma >> q) & 1)))
      return 0;
    if (mb->cls == AKB_MB_I16 && mb->ac[4 * q][0])
      return 0;
  }
  if (mb->cls == AKB_MB_I16 && mb->cbp_luma != 0 && mb->cbp_luma != 15)
    return 0;
  int blocks = st->chroma_format == 2 ? 8 : 4;
  int dc = 0;
  int ac = 0;
  for (int comp = 0; comp < 2 && st->chroma_format; comp++) {
    dc |= levels_nonzero(mb->cdc[comp], blocks);
    for (int b = 0; b < blocks; b++) {
      ac |= levels_nonzero(mb->cac[comp][b], 16);
      if (mb->cac[comp][b][0])
        return 0;
    }
  }
  return mb->cbp_chroma == (ac ? 2 : (dc ? 1 : 0));
}

typedef struct {
  akb_model *model;
  double bits;
  long mbs;
  long slices;
  long coded;
  long kept;
  long wrapped;
} coder;

/* Quantizes a planned slice with the QP of each macroblock, packs it, checks
   the mb_qp_delta of every header beat by the Recommendation's derivation and
   codes it on the model */
static void code_slice(coder *k, sys_content *content, const akb_slice *plan, const int *qps)
{
  const akb_stream *st = plan->stream;
  int offset = 6 * (st->bit_depth - 8);
  akb_slice s = *plan;
  s.mbs = (akb_mb *)malloc(sizeof(akb_mb) * (size_t)s.mb_count);
  memcpy(s.mbs, plan->mbs, sizeof(akb_mb) * (size_t)s.mb_count);
  s.slice_qp = qps[0] < -offset ? -offset : (qps[0] > 51 ? 51 : qps[0]);

  akb_record r;
  akb_record_init(&r, 0);
  akb_pack_slice_head(&r, &s);
  int pred = s.slice_qp;
  int decoded = s.slice_qp;
  char text[256];
  for (int i = 0; i < s.mb_count; i++) {
    akb_mb *mb = &s.mbs[i];
    int want = qps[i] < -offset ? -offset : (qps[i] > 51 ? 51 : qps[i]);
    int before = pred;
    int coded = sys_content_quantize(content, &s, mb, s.first_mb + i, qps[i], &pred);
    int head = r.count;
    akb_pack_mb(&r, &s, mb);

    /* what a decoder reads from the header beat */
    const akb_beat *h = &r.beats[head];
    int skip = (int)akb_bits_get(h, 4, 1);
    int mb_type = (int)akb_bits_get(h, 5, 6);
    int cbp = (int)akb_bits_get(h, 12, 6);
    int delta = (int)akb_bits_get(h, 18, 7);
    if (delta >= 64)
      delta -= 128;
    int intra_type = s.kind == SLICE_I ? mb_type : mb_type - (s.kind == SLICE_P ? 5 : 23);
    int i16 = !skip && intra_type >= 1 && intra_type <= 24;
    int pcm = !skip && intra_type == 25;
    int present = !skip && !pcm && (i16 || cbp != 0);
    if (present) {
      if (delta < -(26 + offset / 2) || delta > 25 + offset / 2) {
        snprintf(text, sizeof(text), "mb_qp_delta %d outside the range at bit depth %d", delta, st->bit_depth);
        fail("mb_qp_delta", text);
      }
      decoded = decode_qp(decoded, delta, offset);
      if (decoded != want) {
        snprintf(text, sizeof(text), "macroblock %d decodes to QP %d after %d, %d wanted (delta %d, %d bits)",
                 s.first_mb + i, decoded, before, want, delta, st->bit_depth);
        fail("mb_qp_delta", text);
      }
      k->coded++;
      if (want - before != delta)
        k->wrapped++;
    } else {
      k->kept++;
    }
    if (coded != present || pred != decoded || mb->qp != decoded) {
      snprintf(text, sizeof(text), "macroblock %d: returned %d, QP_Y %d, predictor %d, decoded %d (mb_qp_delta %s)",
               s.first_mb + i, coded, mb->qp, pred, decoded, present ? "coded" : "absent");
      fail("QP_Y,PRED", text);
    }
    if (!pattern_matches(st, mb)) {
      snprintf(text, sizeof(text), "macroblock %d of type %d: pattern %d/%d does not match its levels",
               s.first_mb + i, mb->mb_type, mb->cbp_luma, mb->cbp_chroma);
      fail("coded_block_pattern", text);
    }
  }
  r.last[r.count - 1] = 1;

  /* encoder's C model */
  uint32_t errors = akb_model_err_count(k->model);
  for (int b = 0; b < r.count; b++)
    akb_model_push_beat(k->model, r.beats[b].w, r.last[b]);
  if (akb_model_err_count(k->model) != errors) {
    snprintf(text, sizeof(text), "slice of %d macroblocks, kind %d, first error 0x%x at 0x%x", s.mb_count, s.kind,
             akb_model_err_first(k->model), akb_model_err_first_mb(k->model));
    fail("encoder error", text);
    akb_model_clear_errors(k->model);
  }
  while (akb_model_nal_ready(k->model)) {
    if (akb_model_nal_aborted(k->model))
      fail("encoder error", "aborted packet");
    akb_model_nal_pop(k->model);
  }
  while (akb_model_stat_ready(k->model)) {
    uint64_t stat = akb_model_stat_peek(k->model);
    if ((stat & 3) == 1) {
      k->bits += (double)((stat >> 28) & 0xfffff);
      k->mbs++;
    }
    akb_model_stat_pop(k->model);
  }
  k->slices++;
  free(r.beats);
  free(r.last);
  free(s.mbs);
}

/* Mean bits per macroblock against QP */
static const sys_content_cfg steady = {16.0, 2.0, 0.6, 0.5, 0.0, 0.0, 1.0, 1.0};

static void measure(int cabac, double table[3][QP_COUNT])
{
  char text[512];
  snprintf(text, sizeof(text),
           "streams = 1\npictures = 0\nwidth = 8\nheight = 6\nchroma_format = 1\nbit_depth = 8\n"
           "profile = 100\ntransform_8x8 = 2\nentropy = %d\npicture_weights = 1 2 2\nslices = 1..2\n"
           "pcm_rate = 0\nall_skip_rate = 0\nmax_refs = 2\n",
           cabac);
  akb_gen *g = open_generator(text, 11u + (uint32_t)cabac);
  if (!g)
    return;
  const akb_stream *st = &g->streams[0];
  sys_content *content = sys_content_new(&steady, 0x1234u + (uint64_t)cabac, st->width_mbs, st->height_mbs, 8);
  coder k;
  memset(&k, 0, sizeof(k));
  k.model = akb_model_new(512, 1, 1, 1);
  double sums[3][QP_COUNT];
  long counts[3][QP_COUNT];
  memset(sums, 0, sizeof(sums));
  memset(counts, 0, sizeof(counts));
  int qps[512];

  static const int kinds[4] = {SLICE_P, SLICE_B, SLICE_I, SLICE_B};
  for (int p = 0; p < 30; p++) {
    akb_picture pic;
    akb_gen_plan_picture(g, 0, p == 0, p == 0 ? SLICE_I : kinds[p % 4], &pic);
    int type = pic.kind == SLICE_I ? 0 : (pic.kind == SLICE_P ? 1 : 2);
    sys_content_picture(content, type);
    for (int qp = QP_LOW; qp <= QP_HIGH; qp++) {
      for (int i = 0; i < 512; i++)
        qps[i] = qp;
      for (int si = 0; si < pic.slice_count; si++) {
        double bits = k.bits;
        long mbs = k.mbs;
        code_slice(&k, content, &pic.slices[si], qps);
        sums[type][qp - QP_LOW] += k.bits - bits;
        counts[type][qp - QP_LOW] += k.mbs - mbs;
      }
    }
    akb_gen_free_picture(&pic);
  }
  for (int t = 0; t < 3; t++)
    for (int q = 0; q < QP_COUNT; q++)
      table[t][q] = counts[t][q] ? sums[t][q] / counts[t][q] : 0.0;
  printf("%s: %ld slices, %ld macroblocks, mb_qp_delta coded %ld, absent %ld\n", cabac ? "CABAC" : "CAVLC",
         k.slices, k.mbs, k.coded, k.kept);
  akb_model_free(k.model);
  sys_content_free(content);
  akb_gen_free(g);
}

static void check_slope(const char *name, double table[3][QP_COUNT])
{
  static const char *types = "IPB";
  char text[256];
  for (int t = 0; t < 3; t++) {
    for (int q = 0; q + 3 < QP_COUNT; q++)
      if (!(table[t][q + 3] < table[t][q])) {
        snprintf(text, sizeof(text), "%s %c: %.1f bits at QP %d, %.1f at QP %d", name, types[t], table[t][q],
                 q + QP_LOW, table[t][q + 3], q + 3 + QP_LOW);
        fail("bits against QP", text);
      }
    for (int qp = MID_LOW; qp + 6 <= MID_HIGH; qp += 6) {
      double ratio = table[t][qp - QP_LOW] / table[t][qp + 6 - QP_LOW];
      if (ratio < 1.4 || ratio > 2.6) {
        snprintf(text, sizeof(text), "%s %c: bits fall %.2f times from QP %d to %d", name, types[t], ratio, qp,
                 qp + 6);
        fail("bits against QP", text);
      }
    }
  }
}

/* Slope of log2(bits) over the mid range as the engine's alpha, 256 for
   bits that halve every 6 QP */
static double fit_alpha(const double *bits)
{
  double n = 0.0;
  double sx = 0.0;
  double sy = 0.0;
  double sxx = 0.0;
  double sxy = 0.0;
  for (int qp = MID_LOW; qp <= MID_HIGH; qp++) {
    double y = log2(bits[qp - QP_LOW]);
    n += 1.0;
    sx += qp;
    sy += y;
    sxx += (double)qp * qp;
    sxy += qp * y;
  }
  return -256.0 * 6.0 * (n * sxy - sx * sy) / (n * sxx - sx * sx);
}

static void print_table(double cavlc[3][QP_COUNT], double cabac[3][QP_COUNT])
{
  printf("\nmean bits per macroblock, 8x6 macroblocks 4:2:0 8-bit High, one QP per picture\n");
  printf("  QP  CAVLC I  CAVLC P  CAVLC B  CABAC I  CABAC P  CABAC B\n");
  for (int qp = QP_LOW; qp <= QP_HIGH; qp += 5) {
    int q = qp - QP_LOW;
    printf("  %2d %8.1f %8.1f %8.1f %8.1f %8.1f %8.1f\n", qp, cavlc[0][q], cavlc[1][q], cavlc[2][q], cabac[0][q],
           cabac[1][q], cabac[2][q]);
  }
  printf("\nfall over 6 QP, bits(QP) / bits(QP + 6)\n");
  printf("  QP  CAVLC I  CAVLC P  CAVLC B  CABAC I  CABAC P  CABAC B\n");
  for (int qp = QP_LOW; qp + 6 <= QP_HIGH; qp += 6) {
    int q = qp - QP_LOW;
    printf("  %2d", qp);
    for (int t = 0; t < 3; t++)
      printf(" %8.2f", cavlc[t][q] / cavlc[t][q + 6]);
    for (int t = 0; t < 3; t++)
      printf(" %8.2f", cabac[t][q] / cabac[t][q + 6]);
    printf("\n");
  }
  printf("\nalpha fitted over QP %d to %d\n", MID_LOW, MID_HIGH);
  printf("     %8.0f %8.0f %8.0f %8.0f %8.0f %8.0f\n", fit_alpha(cavlc[0]), fit_alpha(cavlc[1]), fit_alpha(cavlc[2]),
         fit_alpha(cabac[0]), fit_alpha(cabac[1]), fit_alpha(cabac[2]));
}

/* Wrap cases on one Intra 16x16 macroblock, which always codes mb_qp_delta */
static void wrap_cases(void)
{
  static const int cases[][4] = {
    {8, 51, 0, 1}, {8, 0, 51, -1}, {8, 26, 51, 25}, {8, 26, 0, -26}, {8, 51, 25, -26},
    {10, 51, -12, 1}, {10, -12, 51, -1}, {10, 20, -12, -32}, {10, 19, 51, 32 - 64}, {9, 51, -6, 1}, {9, 23, -6, -29}, {9, 40, -6, 12},
  };
  char text[256];
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    int depth = cases[i][0];
    int offset = 6 * (depth - 8);
    akb_stream st;
    memset(&st, 0, sizeof(st));
    st.chroma_format = 1;
    st.bit_depth = depth;
    st.level_limit = 32767;
    akb_slice s;
    memset(&s, 0, sizeof(s));
    s.stream = &st;
    s.kind = SLICE_I;
    akb_mb mb;
    memset(&mb, 0, sizeof(mb));
    mb.cls = AKB_MB_I16;
    mb.junk_cbp = -1;
    sys_content *content = sys_content_new(&steady, 7, 1, 1, depth);
    sys_content_picture(content, 0);
    int pred = cases[i][1];
    int coded = sys_content_quantize(content, &s, &mb, 0, cases[i][2], &pred);
    int qp = decode_qp(cases[i][1], mb.qp_delta, offset);
    if (!coded || mb.qp_delta != cases[i][3] || qp != cases[i][2] || pred != cases[i][2]) {
      snprintf(text, sizeof(text), "%d bits, QP %d after %d: mb_qp_delta %d (%d expected) decodes to %d",
               depth, cases[i][2], cases[i][1], mb.qp_delta, cases[i][3], qp);
      fail("wrap", text);
    }
    sys_content_free(content);
  }
}

/* Random streams and QP walks with jumps to both ends of the range */
static void sweep(uint32_t seed, coder *k)
{
  char text[512];
  snprintf(text, sizeof(text),
           "streams = 1\npictures = 0\nwidth = 1..9\nheight = 1..5\nchroma_format = 0 1 2\nbit_depth = 8 9 10\n"
           "entropy = 2\ntransform_8x8 = 2\npicture_weights = 1 3 2\nslices = 1..3\njunk_rate = 0.2\n"
           "weighted = 1\nidr_period = 7\n");
  akb_gen *g = open_generator(text, seed);
  if (!g)
    return;
  const akb_stream *st = &g->streams[0];
  int offset = 6 * (st->bit_depth - 8);
  sys_content_cfg cfg = {12.0, 2.5, 0.6, 0.8, 0.2, 0.1, 2.0, 4.0};
  sys_content *content = sys_content_new(&cfg, seed * 977u, st->width_mbs, st->height_mbs, st->bit_depth);
  uint64_t rng = seed;
  int qps[512];
  int qp = 26;
  for (int p = 0; p < 24; p++) {
    akb_picture pic;
    akb_gen_plan_picture(g, 0, p % 7 == 0, -1, &pic);
    sys_content_picture(content, pic.kind == SLICE_I ? 0 : (pic.kind == SLICE_P ? 1 : 2));
    for (int si = 0; si < pic.slice_count; si++) {
      for (int i = 0; i < pic.slices[si].mb_count; i++) {
        rng = rng * 6364136223846793005ull + 1442695040888963407ull;
        int r = (int)(rng >> 33) % 100;
        if (r < 8)
          qp = -offset;
        else if (r < 16)
          qp = 51;
        else if (r < 30)
          qp = -offset + (int)(rng >> 40) % (52 + offset);
        else
          qp += (int)(rng >> 45) % 7 - 3;
        qps[i] = qp;
      }
      code_slice(k, content, &pic.slices[si], qps);
    }
    akb_gen_free_picture(&pic);
  }
  sys_content_free(content);
  akb_gen_free(g);
}

int main(void)
{
  double cavlc[3][QP_COUNT];
  double cabac[3][QP_COUNT];
  memset(cavlc, 0, sizeof(cavlc));
  memset(cabac, 0, sizeof(cabac));
  measure(0, cavlc);
  measure(1, cabac);
  check_slope("CAVLC", cavlc);
  check_slope("CABAC", cabac);

  wrap_cases();
  coder k;
  memset(&k, 0, sizeof(k));
  k.model = akb_model_new(512, 1, 1, 1);
  for (uint32_t seed = 1; seed <= 24; seed++)
    sweep(seed, &k);
  printf("random QP walks: %ld slices, %ld macroblocks, mb_qp_delta coded %ld (%ld wrapped), absent %ld\n", k.slices,
         k.mbs, k.coded, k.wrapped, k.kept);
  if (k.wrapped == 0)
    fail("wrap", "no wrapped mb_qp_delta in the random walks");
  akb_model_free(k.model);

  print_table(cavlc, cabac);
  if (failures) {
    printf("\n%d checks failed\n", failures);
    return 1;
  }
  printf("\nall checks passed\n");
  return 0;
}
