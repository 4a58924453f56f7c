/* Residual blocks chosen on the model's coder state, for long runs of outstanding bits */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_gen_priv.h"
#include "../model/akb_model.h"

/*
 * While a run of outstanding bits is open, the coder's interval holds the
 * midpoint of its window, and a bin keeps the run only if it takes the part
 * of the interval that holds the midpoint. Every bin of a run is therefore
 * forced, and a bin whose value is fixed ends the run with a chance of about
 * rLPS / codIRange. We fix as few bins as we can: the slice is coded once
 * as a template with every level at 15, and only its header and
 * coded_block_flag bins are replayed from the model's bin trace. The
 * significance map, the levels and their signs of every block are chosen
 * bin by bin on the coder state, so that they follow the midpoint while a
 * run is open, and keep the blocks dense with large levels otherwise. A run
 * that reaches its goal is then ended by bins that put a bit. Intra slices
 * go further: every bin of the macroblock layer is chosen, and the records
 * follow from the chosen values.
 */

#define ATTEMPTS 4
#define RETRIES 64
#define WARM_PERCENT 50

/* ctxIdxOffset, ITU-T H.264 table 9-34, and ctxBlockCatOffset, table 9-40 */
#define CTX_SIG 105
#define CTX_LAST 166
#define CTX_ABS 227
#define CTX_END 276
static const int map_cat_offset[5] = {0, 15, 29, 44, 47};
static const int abs_cat_offset[5] = {0, 10, 20, 30, 39};

typedef struct {
  int16_t *levels;
  int cat;
  int count;
} block;

/* A residual block (block >= 0) or one fixed step of the trace */
typedef struct {
  int step;
  int block;
} item;

/* every context of frame macroblocks with 4x4 transforms, by ctxIdx */
#define CTX_COUNT 460
#define CTX_TERMINATE 276

typedef struct {
  akb_model_engine engine;
  uint8_t state[CTX_COUNT];
  uint8_t mps[CTX_COUNT];
} coder;

enum { BUILD, RELEASE };

typedef struct {
  akb_gen *g;
  const akb_model_bin *bins;
  item *items;
  int item_count;
  block *blocks;
  int block_count;
  int chroma_per_8x8;
  int umax;
  int mode;
  uint64_t target;
  uint64_t goal;
  int short_run;
  uint64_t short_length;
  uint64_t short_floor;
  int retry_limit;
  int warm;
  int perturb;
  coder c;
  akb_model_bin *log;
  int log_count;
} search;

typedef struct {
  block *blocks;
  int count;
  int cap;
} block_list;

static void take_block(block_list *l, int16_t *levels, int count, int cat)
{
  int coded = 0;
  for (int i = 0; i < count; i++)
    coded |= levels[i] != 0;
  if (!coded)
    return;
  if (l->count == l->cap) {
    l->cap = l->cap ? 2 * l->cap : 256;
    l->blocks = (block *)realloc(l->blocks, sizeof(block) * (size_t)l->cap);
  }
  block *b = &l->blocks[l->count++];
  b->levels = levels;
  b->count = count;
  b->cat = cat;
}

/* Coded blocks of the slice in coding order */
static int slice_blocks(const akb_slice *s, block **out)
{
  int chroma_blocks = s->stream->chroma_format == 2 ? 8 : 4;
  block_list l = {NULL, 0, 0};

  for (int i = 0; i < s->mb_count; i++) {
    akb_mb *mb = &s->mbs[i];
    if (mb->skip || mb->cls == AKB_MB_PCM)
      continue;
    if (mb->t8x8) {
      fprintf(stderr, "akb_gen: steering takes 4x4 transforms only\n");
      exit(1);
    }
    int i16 = mb->cls == AKB_MB_I16;
    if (i16)
      take_block(&l, mb->dc, 16, 0);
    for (int q = 0; q < 4; q++)
      if ((mb->cbp_luma >> q) & 1)
        for (int k = 4 * q; k < 4 * q + 4; k++)
          take_block(&l, mb->ac[k] + i16, 16 - i16, i16 ? 1 : 2);
    if (!s->stream->chroma_format || !mb->cbp_chroma)
      continue;
    for (int comp = 0; comp < 2; comp++)
      take_block(&l, mb->cdc[comp], chroma_blocks, 3);
    if (mb->cbp_chroma == 2)
      for (int comp = 0; comp < 2; comp++)
        for (int b = 0; b < chroma_blocks; b++)
          take_block(&l, mb->cac[comp][b] + 1, 15, 4);
  }
  *out = l.blocks;
  return l.count;
}

static int straddles(const akb_model_engine *e)
{
  return e->low < 512 && e->low + e->range > 512;
}

static void new_goal(search *x)
{
  x->mode = BUILD;
  x->goal = x->target + (uint64_t)akb_rand_range(x->g, 0, (int)x->target);
}

/* Bookkeeping before a bin that puts a bit, or not */
static void ended(search *x, int puts)
{
  if (!puts)
    return;
  if (x->mode == RELEASE)
    new_goal(x);
  else if (x->c.engine.outstanding >= x->short_floor && x->c.engine.outstanding < x->target) {
    x->short_run = 1;
    if (x->c.engine.outstanding > x->short_length)
      x->short_length = x->c.engine.outstanding;
  }
}

/* One chosen bin, a decision on ctx or a bypass bin (ctx < 0). Building,
   we take the value that keeps the run, else the one that keeps the
   midpoint inside the interval, else the preferred one. Releasing, we take
   a value that puts a bit. */
static int choose_bin(search *x, int ctx, int preferred, int allowed)
{
  static const akb_model_bin decision = {.kind = AKB_BIN_DECISION};
  static const akb_model_bin bypass = {.kind = AKB_BIN_BYPASS};
  static const akb_model_bin terminate = {.kind = AKB_BIN_TERMINATE};
  const akb_model_bin *step = ctx < 0 ? &bypass : ctx == CTX_TERMINATE ? &terminate : &decision;
  int adaptive = step == &decision;
  coder *c = &x->c;
  akb_model_engine engine[2];
  uint8_t state[2];
  uint8_t mps[2];
  int puts[2];
  int score[2];

  for (int bin = 0; bin < 2; bin++) {
    engine[bin] = c->engine;
    state[bin] = adaptive ? c->state[ctx] : 0;
    mps[bin] = adaptive ? c->mps[ctx] : 0;
    puts[bin] = akb_model_bin_code(&engine[bin], step, bin, &state[bin], &mps[bin]);
    int open = x->warm && c->engine.outstanding > 0;
    if (x->mode == RELEASE)
      score[bin] = 4 * (puts[bin] > 0);
    else if (open)
      score[bin] = 4 * !puts[bin] + 2 * straddles(&engine[bin]);
    else
      score[bin] = 0;
    score[bin] += bin == preferred;
    if (!((allowed >> bin) & 1))
      score[bin] = -1;
  }
  int bin = score[1] > score[0];
  if (x->perturb > 0 && allowed == 3) {
    x->perturb--;
    bin = akb_rand_range(x->g, 0, 1);
  }

  ended(x, puts[bin]);
  c->engine = engine[bin];
  if (adaptive) {
    c->state[ctx] = state[bin];
    c->mps[ctx] = mps[bin];
  }
  if (x->log) {
    akb_model_bin *entry = &x->log[x->log_count++];
    entry->kind = step->kind;
    entry->ctx = (uint16_t)(adaptive ? ctx : 0);
    entry->bin = (uint8_t)bin;
  }
  if (x->mode == BUILD && c->engine.outstanding >= x->goal)
    x->mode = RELEASE;
  return bin;
}

/* ctxIdxInc of a significance map flag, clause 9.3.3.1.3 */
static int map_increment(const search *x, const block *b, int index)
{
  if (b->cat != 3)
    return index;
  index /= x->chroma_per_8x8;
  return index < 2 ? index : 2;
}

/* One residual block: significance map, then levels in reverse order with
   a unary prefix of up to 14 bins, an Exp-Golomb suffix and the sign */
static void code_block(search *x, const block *b)
{
  int significant[16];
  int last = 0;

  memset(significant, 0, sizeof(significant));
  for (int i = 0; i < b->count - 1 && !last; i++) {
    int inc = map_increment(x, b, i);
    significant[i] = choose_bin(x, CTX_SIG + map_cat_offset[b->cat] + inc, 1, 3);
    if (significant[i])
      last = choose_bin(x, CTX_LAST + map_cat_offset[b->cat] + inc, 0, 3);
  }
  if (!last)
    significant[b->count - 1] = 1;

  int greater = 0;
  int equal = 0;
  int base = CTX_ABS + abs_cat_offset[b->cat];
  int cap = b->cat == 3 ? 3 : 4;
  for (int i = b->count - 1; i >= 0; i--) {
    b->levels[i] = 0;
    if (!significant[i])
      continue;
    int magnitude = 1;
    for (int k = 0; k < 14; k++) {
      int inc = k ? 5 + (greater < cap ? greater : cap) : greater ? 0 : (equal < 3 ? 1 + equal : 4);
      if (!choose_bin(x, base + inc, 1, 3))
        break;
      magnitude++;
    }
    if (magnitude == 15) {
      int u = 0;
      while (choose_bin(x, -1, 0, u < x->umax ? 3 : 1))
        u++;
      int suffix = 0;
      for (int k = 0; k < u; k++)
        suffix = 2 * suffix + choose_bin(x, -1, akb_rand_range(x->g, 0, 1), 3);
      magnitude += (1 << u) - 1 + suffix;
    }
    int negative = choose_bin(x, -1, akb_rand_range(x->g, 0, 1), 3);
    b->levels[i] = (int16_t)(negative ? -magnitude : magnitude);
    if (magnitude > 1)
      greater++;
    else
      equal++;
  }
}

/* Items of the trace: the bins of each block's significance map and
   levels are one item, every other bin a fixed step */
static void match_items(search *x, int bin_count)
{
  const akb_model_bin *bins = x->bins;
  int next = 0;

  for (int i = 0; i < bin_count;) {
    int ctx = bins[i].ctx;
    if (bins[i].kind != AKB_BIN_DECISION || ctx < CTX_SIG || ctx >= CTX_END) {
      x->items[x->item_count].step = i++;
      x->items[x->item_count++].block = -1;
      continue;
    }
    const block *b = next < x->block_count ? &x->blocks[next] : NULL;
    int span = b ? 2 * (b->count - 1) + 16 * b->count : 0;
    int ok = b && ctx == CTX_SIG + map_cat_offset[b->cat] && i + span <= bin_count;
    for (int k = 0; ok && k < span; k++)
      ok = bins[i + k].kind == AKB_BIN_BYPASS || (bins[i + k].ctx >= CTX_SIG && bins[i + k].ctx < CTX_END);
    if (!ok) {
      fprintf(stderr, "akb_gen: steering cannot match block %d of %d to the bins at %d\n", next, x->block_count, i);
      exit(1);
    }
    x->items[x->item_count].step = i;
    x->items[x->item_count++].block = next++;
    i += span;
  }
  if (next != x->block_count) {
    fprintf(stderr, "akb_gen: steering matched %d of %d blocks\n", next, x->block_count);
    exit(1);
  }
}

/* We keep the state at the last block that starts outside a run. A run
   that ends short of the target sends us back there, and a few bins after
   it then take random values, up to RETRIES times. Runs are followed only
   in the second half of the slice's blocks, so that the first half trains
   the contexts towards dense blocks of large levels. */
static uint64_t run_search(search *x, const akb_slice *s)
{
  memset(&x->c, 0, sizeof(x->c));
  for (int ctx = CTX_SIG; ctx < CTX_END; ctx++) {
    int init = akb_model_context_init(ctx, s->slice_qp, s->cabac_init_idc, s->kind == SLICE_I);
    x->c.state[ctx] = (uint8_t)(init & 63);
    x->c.mps[ctx] = (uint8_t)(init >> 6);
  }
  new_goal(x);

  coder saved = x->c;
  uint64_t saved_goal = x->goal;
  int saved_item = -1;
  int retries = 0;
  for (int t = 0; t < x->item_count;) {
    const item *it = &x->items[t];
    if (it->block >= 0 && t != saved_item && x->mode == BUILD && !x->c.engine.outstanding) {
      saved = x->c;
      saved_goal = x->goal;
      saved_item = t;
      retries = 0;
    }

    x->short_run = 0;
    x->warm = it->block >= x->block_count * WARM_PERCENT / 100;
    if (it->block >= 0) {
      code_block(x, &x->blocks[it->block]);
    } else {
      const akb_model_bin *step = &x->bins[it->step];
      akb_model_engine e = x->c.engine;
      int puts = akb_model_bin_code(&e, step, step->bin, NULL, NULL);
      ended(x, puts);
      x->c.engine = e;
    }

    if (x->short_run && saved_item >= 0 && retries < RETRIES) {
      x->c = saved;
      x->mode = BUILD;
      x->goal = saved_goal;
      t = saved_item;
      retries++;
      x->perturb = 1 + retries % 8;
      continue;
    }
    t++;
  }
  return x->c.engine.longest_run;
}

/* Intra slices: every bin of the macroblock layer is chosen */

/* ctxIdxOffset of the header syntax elements, table 9-34 */
#define CTX_MB_TYPE 3
#define CTX_QP_DELTA 60
#define CTX_CHROMA_MODE 64
#define CTX_CODED 85
#define MAX_BINS_PER_MB 40000

/* Runs of outstanding bits a few bits long come and go all the time. Only
   a longer run that ends short sends the intra search back, but then up to
   INTRA_RETRIES times, because the run's length is fixed once it starts. */
#define SHORT_FLOOR 16
#define INTRA_RETRIES 500

typedef struct {
  int x;
  int y;
} position;

static int nonzero(const int16_t *levels, int count)
{
  for (int i = 0; i < count; i++)
    if (levels[i])
      return 1;
  return 0;
}

static int luma_index(int bx, int by)
{
  return 4 * (2 * (by >> 1) + (bx >> 1)) + 2 * (by & 1) + (bx & 1);
}

/* condTermFlagN of coded_block_flag, clause 9.3.3.1.1.9, with every
   macroblock Intra 16x16 and a missing neighbour an unavailable one */
static int coded_dc(const akb_mb *n)
{
  return !n || nonzero(n->dc, 16);
}

static int coded_ac(const akb_mb *n, int blk)
{
  if (!n)
    return 1;
  return ((n->cbp_luma >> (blk >> 2)) & 1) && nonzero(n->ac[blk] + 1, 15);
}

static int coded_chroma_dc(const akb_mb *n, int comp, int count)
{
  return !n || (n->cbp_chroma && nonzero(n->cdc[comp], count));
}

static int coded_chroma_ac(const akb_mb *n, int comp, int b)
{
  return !n || (n->cbp_chroma == 2 && nonzero(n->cac[comp][b] + 1, 15));
}

static void clear_block(int16_t *levels, int count)
{
  memset(levels, 0, sizeof(int16_t) * (size_t)count);
}

/* One block behind its coded_block_flag, or cleared */
static void code_coded_block(search *x, int16_t *levels, int count, int cat, int increment)
{
  if (!choose_bin(x, CTX_CODED + 4 * cat + increment, 1, 3)) {
    clear_block(levels, count);
    return;
  }
  block b = {levels, cat, count};
  code_block(x, &b);
}

/* A unary value bin by bin, where legal(v) says whether v may end it */
static int legal_qp_delta(const akb_stream *st, int qp_pred, int mapped)
{
  int offset = 6 * (st->bit_depth - 8);
  int delta = mapped & 1 ? (mapped + 1) / 2 : -mapped / 2;
  if (delta < -(26 + offset / 2) || delta > 25 + offset / 2)
    return 0;
  return qp_pred + delta >= st->qp_min && qp_pred + delta <= st->qp_max;
}

static int code_qp_delta(search *x, const akb_stream *st, int qp_pred, int previous_nonzero)
{
  int offset = 6 * (st->bit_depth - 8);
  int top = 2 * (26 + offset / 2);
  int mapped = 0;
  for (;;) {
    int stop = legal_qp_delta(st, qp_pred, mapped);
    int more = 0;
    for (int v = mapped + 1; v <= top && !more; v++)
      more = legal_qp_delta(st, qp_pred, v);
    int ctx = CTX_QP_DELTA + (mapped == 0 ? previous_nonzero : mapped == 1 ? 2 : 3);
    if (!choose_bin(x, ctx, 0, stop | more << 1))
      break;
    mapped++;
  }
  return mapped & 1 ? (mapped + 1) / 2 : -mapped / 2;
}

/* One Intra 16x16 macroblock; left and top are null where unavailable */
static void code_intra_mb(search *x, const akb_slice *s, akb_mb *mb, const akb_mb *previous, const akb_mb *left,
                          const akb_mb *top, int corner, int *qp)
{
  const akb_stream *st = s->stream;
  int chroma_blocks = st->chroma_format == 2 ? 8 : 4;
  int legal[4] = {top != NULL, left != NULL, 1, top && left && corner};

  /* mb_type, table 9-36 */
  choose_bin(x, CTX_MB_TYPE + (left != NULL) + (top != NULL), 1, 2);
  choose_bin(x, CTX_TERMINATE, 0, 1);
  int luma = choose_bin(x, CTX_MB_TYPE + 3, 1, 3);
  int chroma = choose_bin(x, CTX_MB_TYPE + 4, 1, st->chroma_format ? 3 : 1);
  if (chroma)
    chroma += choose_bin(x, CTX_MB_TYPE + 5, 1, 3);
  int high = choose_bin(x, CTX_MB_TYPE + 6, 1, (legal[0] || legal[1]) | (legal[2] || legal[3]) << 1);
  int low = choose_bin(x, CTX_MB_TYPE + 7, 0, legal[2 * high] | legal[2 * high + 1] << 1);
  mb->i16_mode = 2 * high + low;
  mb->cbp_luma = luma ? 15 : 0;
  mb->cbp_chroma = chroma;
  mb->mb_type = 1 + mb->i16_mode + 4 * chroma + 12 * luma;

  /* intra_chroma_pred_mode, truncated unary */
  mb->chroma_mode = 0;
  if (st->chroma_format) {
    int allowed[4] = {1, left != NULL, top != NULL, top && left && corner};
    int increment = (left && left->chroma_mode) + (top && top->chroma_mode);
    for (int v = 0; v < 3; v++) {
      int more = 0;
      for (int w = v + 1; w < 4; w++)
        more |= allowed[w];
      if (!choose_bin(x, CTX_CHROMA_MODE + (v ? 3 : increment), 0, allowed[v] | more << 1))
        break;
      mb->chroma_mode = v + 1;
    }
  }

  mb->qp_delta = code_qp_delta(x, st, *qp, previous && previous->qp_delta);
  *qp += mb->qp_delta;
  mb->qp = *qp;

  /* luma DC and AC */
  code_coded_block(x, mb->dc, 16, 0, coded_dc(left) + 2 * coded_dc(top));
  for (int blk = 0; blk < 16; blk++) {
    if (!luma) {
      clear_block(mb->ac[blk], 16);
      continue;
    }
    int bx = ((blk >> 2) & 1) * 2 + (blk & 1);
    int by = ((blk >> 3) & 1) * 2 + ((blk >> 1) & 1);
    int a = bx ? coded_ac(mb, luma_index(bx - 1, by)) : coded_ac(left, luma_index(3, by));
    int b = by ? coded_ac(mb, luma_index(bx, by - 1)) : coded_ac(top, luma_index(bx, 3));
    mb->ac[blk][0] = 0;
    code_coded_block(x, mb->ac[blk] + 1, 15, 1, a + 2 * b);
  }

  /* chroma DC and AC */
  for (int comp = 0; comp < 2; comp++) {
    clear_block(mb->cdc[comp], 8);
    for (int b = 0; b < 8; b++)
      clear_block(mb->cac[comp][b], 16);
  }
  if (!chroma)
    return;
  for (int comp = 0; comp < 2; comp++)
    code_coded_block(x, mb->cdc[comp], chroma_blocks, 3,
                     coded_chroma_dc(left, comp, chroma_blocks) + 2 * coded_chroma_dc(top, comp, chroma_blocks));
  if (chroma != 2)
    return;
  for (int comp = 0; comp < 2; comp++)
    for (int b = 0; b < chroma_blocks; b++) {
      int a = b & 1 ? coded_chroma_ac(mb, comp, b - 1) : coded_chroma_ac(left, comp, b + 1);
      int t = b >= 2 ? coded_chroma_ac(mb, comp, b - 2) : coded_chroma_ac(top, comp, chroma_blocks - 2 + b);
      code_coded_block(x, mb->cac[comp][b] + 1, 15, 4, a + 2 * t);
    }
}

static const akb_mb *neighbour(const akb_slice *s, int index, int dx, int dy)
{
  int width = s->stream->width_mbs;
  int address = s->first_mb + index;
  int x = address % width + dx;
  int target = address + dx + dy * width;
  if (x < 0 || x >= width || target < s->first_mb)
    return NULL;
  return &s->mbs[target - s->first_mb];
}

/* The whole slice on a fresh coder. We keep the state at the last
   macroblock that starts outside a run, and go back there as the residual
   search does. */
static uint64_t intra_search(search *x, akb_slice *s)
{
  static const akb_model_bin restart = {.kind = AKB_BIN_RESTART};

  memset(&x->c, 0, sizeof(x->c));
  for (int ctx = 0; ctx < CTX_COUNT; ctx++) {
    if (ctx == CTX_TERMINATE)
      continue;
    int init = akb_model_context_init(ctx, s->slice_qp, s->cabac_init_idc, 1);
    x->c.state[ctx] = (uint8_t)(init & 63);
    x->c.mps[ctx] = (uint8_t)(init >> 6);
  }
  akb_model_bin_code(&x->c.engine, &restart, 0, NULL, NULL);
  x->log_count = 0;
  new_goal(x);

  coder saved = x->c;
  uint64_t saved_goal = x->goal;
  int saved_log = 0;
  int saved_mb = -1;
  int retries = 0;
  uint64_t try_rng = 0;
  int try_perturb = 0;
  uint64_t best_rng = 0;
  int best_perturb = 0;
  uint64_t best_length = 0;
  for (int i = 0; i < s->mb_count;) {
    if (i != saved_mb && x->mode == BUILD && !x->c.engine.outstanding) {
      saved = x->c;
      saved_goal = x->goal;
      saved_log = x->log_count;
      saved_mb = i;
      retries = x->c.engine.longest_run >= x->target ? x->retry_limit + 1 : 0;
      try_rng = x->g->rng;
      try_perturb = x->perturb;
      best_length = 0;
    }

    x->short_run = 0;
    x->short_length = 0;
    x->warm = i >= s->mb_count * WARM_PERCENT / 100;
    int qp = i ? s->mbs[i - 1].qp : s->slice_qp;
    const akb_mb *left = neighbour(s, i, -1, 0);
    const akb_mb *top = neighbour(s, i, 0, -1);
    int corner = neighbour(s, i, -1, -1) != NULL;
    code_intra_mb(x, s, &s->mbs[i], i ? &s->mbs[i - 1] : NULL, left, top, corner, &qp);
    choose_bin(x, CTX_TERMINATE, 0, i + 1 < s->mb_count ? 1 : 2);

    /* retry from the saved macroblock, and after the last retry replay
       the one that came closest */
    int failed = x->warm && x->c.engine.longest_run < x->target && (x->short_run || !x->c.engine.outstanding);
    if (failed && saved_mb >= 0 && retries <= x->retry_limit) {
      if (x->short_length > best_length) {
        best_length = x->short_length;
        best_rng = try_rng;
        best_perturb = try_perturb;
      }
      x->c = saved;
      x->mode = BUILD;
      x->goal = saved_goal;
      x->log_count = saved_log;
      i = saved_mb;
      retries++;
      x->perturb = 1 + retries % 8;
      if (retries > x->retry_limit) {
        x->g->rng = best_rng;
        x->perturb = best_perturb;
      }
      try_rng = x->g->rng;
      try_perturb = x->perturb;
      continue;
    }
    i++;
  }
  return x->c.engine.longest_run;
}

static int intra_only(const akb_slice *s)
{
  if (s->kind != SLICE_I || s->stream->chroma_format == 3)
    return 0;
  for (int i = 0; i < s->mb_count; i++)
    if (s->mbs[i].skip || s->mbs[i].cls != AKB_MB_I16 || s->mbs[i].t8x8)
      return 0;
  return 1;
}

/* The model's bins against ours, restarts and the slice header aside */
static void compare_bins(const search *x, const akb_model_bin *bins, int count)
{
  int k = 0;
  for (int i = 0; i < count; i++) {
    if (bins[i].kind == AKB_BIN_RESTART)
      continue;
    const akb_model_bin *ours = k < x->log_count ? &x->log[k] : NULL;
    int same = ours && ours->kind == bins[i].kind && ours->bin == bins[i].bin &&
               (bins[i].kind != AKB_BIN_DECISION || ours->ctx == bins[i].ctx);
    if (!same) {
      fprintf(stderr, "akb_gen: steering differs from the model at bin %d (ctx %d)\n", k, bins[i].ctx);
      exit(1);
    }
    k++;
  }
  if (k != x->log_count) {
    fprintf(stderr, "akb_gen: steering coded %d bins, the model %d\n", x->log_count, k);
    exit(1);
  }
}

static void steer_intra_slice(akb_gen *g, akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_model *m = akb_model_new(g->cfg.build_max_width, g->cfg.build_cabac, g->cfg.build_8x8, g->cfg.build_422);
  search x;

  memset(&x, 0, sizeof(x));
  x.g = g;
  x.target = (uint64_t)g->cfg.outstanding_run;
  x.chroma_per_8x8 = st->chroma_format == 2 ? 2 : 1;
  x.short_floor = SHORT_FLOOR;
  x.retry_limit = INTRA_RETRIES;
  x.log = (akb_model_bin *)calloc((size_t)s->mb_count * MAX_BINS_PER_MB, sizeof(akb_model_bin));
  int limit = st->bit_depth >= 8 ? 32767 : (1 << (7 + st->bit_depth)) - 1;
  while (x.umax < 14 && 13 + (2 << (x.umax + 1)) <= limit)
    x.umax++;

  size_t size = sizeof(akb_mb) * (size_t)s->mb_count;
  akb_mb *best = (akb_mb *)malloc(size);
  akb_model_bin *best_log = (akb_model_bin *)malloc(sizeof(akb_model_bin) * (size_t)s->mb_count * MAX_BINS_PER_MB);
  int best_count = 0;
  uint64_t longest = 0;
  for (int attempt = 0; attempt < ATTEMPTS && longest < x.target; attempt++) {
    uint64_t reached = intra_search(&x, s);
    if (attempt == 0 || reached > longest) {
      longest = reached;
      memcpy(best, s->mbs, size);
      memcpy(best_log, x.log, sizeof(akb_model_bin) * (size_t)x.log_count);
      best_count = x.log_count;
    }
  }
  memcpy(s->mbs, best, size);
  memcpy(x.log, best_log, sizeof(akb_model_bin) * (size_t)best_count);
  x.log_count = best_count;
  free(best);
  free(best_log);

  /* the steered slice through a fresh model, which has the last word */
  akb_record r;
  akb_record_init(&r, 0);
  akb_pack_slice(&r, s, NULL);
  akb_model_trace(m, 1);
  for (int i = 0; i < r.count; i++)
    akb_model_push_beat(m, r.beats[i].w, r.last[i]);
  compare_bins(&x, akb_model_trace_bins(m), akb_model_trace_count(m));
  uint64_t reached = akb_model_count(m, "LONGEST_RUN");
  if (reached != longest)
    fprintf(stderr, "akb_gen: steering expected a run of %llu bits, the model reached %llu\n",
            (unsigned long long)longest, (unsigned long long)reached);
  if (reached > g->longest_run)
    g->longest_run = reached;
  if (getenv("AKB_TRACE"))
    fprintf(stderr, "akb_gen: intra slice %d of stream %d: %d macroblocks, longest run %llu bits\n", s->slice_id,
            st->tag, s->mb_count, (unsigned long long)reached);

  free(x.log);
  free(r.beats);
  free(r.last);
  akb_model_free(m);
}

void akb_steer_slice(akb_gen *g, akb_slice *s)
{
  if (intra_only(s)) {
    steer_intra_slice(g, s);
    return;
  }

  const akb_stream *st = s->stream;
  akb_model *m = akb_model_new(g->cfg.build_max_width, g->cfg.build_cabac, g->cfg.build_8x8, g->cfg.build_422);
  akb_record r;
  search x;

  memset(&x, 0, sizeof(x));
  x.g = g;
  x.target = (uint64_t)g->cfg.outstanding_run;
  x.chroma_per_8x8 = st->chroma_format == 2 ? 2 : 1;
  x.short_floor = 1;
  x.block_count = slice_blocks(s, &x.blocks);
  if (!x.block_count) {
    akb_model_free(m);
    return;
  }

  /* template slice through the model */
  akb_record_init(&r, 0);
  akb_pack_slice(&r, s, NULL);
  akb_model_trace(m, 1);
  for (int i = 0; i < r.count; i++)
    akb_model_push_beat(m, r.beats[i].w, r.last[i]);
  int bin_count = akb_model_trace_count(m);
  akb_model_bin *bins = (akb_model_bin *)malloc(sizeof(akb_model_bin) * (size_t)bin_count);
  memcpy(bins, akb_model_trace_bins(m), sizeof(akb_model_bin) * (size_t)bin_count);
  x.bins = bins;
  x.items = (item *)malloc(sizeof(item) * (size_t)bin_count);
  match_items(&x, bin_count);

  /* the longest suffix whose every level fits 2^(7 + BitDepth) and the
     record's 16 bits */
  int limit = st->bit_depth >= 8 ? 32767 : (1 << (7 + st->bit_depth)) - 1;
  while (x.umax < 14 && 13 + (2 << (x.umax + 1)) <= limit)
    x.umax++;

  /* a few passes with other random suffixes and signs, keeping the best */
  size_t size = sizeof(akb_mb) * (size_t)s->mb_count;
  akb_mb *best = (akb_mb *)malloc(size);
  uint64_t longest = 0;
  for (int attempt = 0; attempt < ATTEMPTS && longest < x.target; attempt++) {
    uint64_t reached = run_search(&x, s);
    if (attempt == 0 || reached > longest) {
      longest = reached;
      memcpy(best, s->mbs, size);
    }
  }
  memcpy(s->mbs, best, size);
  free(best);

  /* the steered slice through a fresh model, which has the last word */
  akb_model_reset(m);
  akb_model_trace(m, 0);
  r.count = 0;
  akb_pack_slice(&r, s, NULL);
  for (int i = 0; i < r.count; i++)
    akb_model_push_beat(m, r.beats[i].w, r.last[i]);
  uint64_t reached = akb_model_count(m, "LONGEST_RUN");
  if (reached != longest)
    fprintf(stderr, "akb_gen: steering expected a run of %llu bits, the model reached %llu\n",
            (unsigned long long)longest, (unsigned long long)reached);
  if (reached > g->longest_run)
    g->longest_run = reached;
  if (getenv("AKB_TRACE"))
    fprintf(stderr, "akb_gen: slice %d of stream %d: %d blocks, longest run %llu bits\n", s->slice_id, st->tag,
            x.block_count, (unsigned long long)reached);

  free(x.items);
  free(x.blocks);
  free(bins);
  free(r.beats);
  free(r.last);
  akb_model_free(m);
}
