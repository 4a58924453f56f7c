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
 * that reaches its goal is then ended by bins that put a bit.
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

typedef struct {
  akb_model_engine engine;
  uint8_t state[CTX_END - CTX_SIG];
  uint8_t mps[CTX_END - CTX_SIG];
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
  int warm;
  int perturb;
  coder c;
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
  else if (x->c.engine.outstanding && x->c.engine.outstanding < x->target)
    x->short_run = 1;
}

/* One chosen bin, a decision on ctx or a bypass bin (ctx < 0). Building,
   we take the value that keeps the run, else the one that keeps the
   midpoint inside the interval, else the preferred one. Releasing, we take
   a value that puts a bit. */
static int choose_bin(search *x, int ctx, int preferred, int allowed)
{
  static const akb_model_bin decision = {.kind = AKB_BIN_DECISION};
  static const akb_model_bin bypass = {.kind = AKB_BIN_BYPASS};
  const akb_model_bin *step = ctx < 0 ? &bypass : &decision;
  coder *c = &x->c;
  akb_model_engine engine[2];
  uint8_t state[2];
  uint8_t mps[2];
  int puts[2];
  int score[2];

  for (int bin = 0; bin < 2; bin++) {
    engine[bin] = c->engine;
    state[bin] = ctx < 0 ? 0 : c->state[ctx - CTX_SIG];
    mps[bin] = ctx < 0 ? 0 : c->mps[ctx - CTX_SIG];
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
  if (ctx >= 0) {
    c->state[ctx - CTX_SIG] = state[bin];
    c->mps[ctx - CTX_SIG] = mps[bin];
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
    x->c.state[ctx - CTX_SIG] = (uint8_t)(init & 63);
    x->c.mps[ctx - CTX_SIG] = (uint8_t)(init >> 6);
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

void akb_steer_slice(akb_gen *g, akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_model *m = akb_model_new(g->cfg.build_max_width, g->cfg.build_cabac, g->cfg.build_8x8, g->cfg.build_422);
  akb_record r;
  search x;

  memset(&x, 0, sizeof(x));
  x.g = g;
  x.target = (uint64_t)g->cfg.outstanding_run;
  x.chroma_per_8x8 = st->chroma_format == 2 ? 2 : 1;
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
