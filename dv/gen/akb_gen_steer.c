/* Levels and motion vector differences chosen on the model's coder state, for long runs of outstanding bits */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_gen_priv.h"
#include "../model/akb_model.h"

/*
 * We code the slice once with every level at 15 and every mvd component at
 * 9, and keep the model's bin trace. Only the bins of the values themselves
 * depend on what we pick: every other regular bin keeps its context state
 * from the trace. A beam search then walks the slice value by value and tries
 * each magnitude and sign on copies of the coder (codIRange, codILow,
 * bitsOutstanding, the level and mvd contexts and the neighbouring mvds that
 * select them), keeping the copies most likely to carry the run on. Once
 * the best copy holds a run of the target length we keep its choices, then
 * pick values that put a bit, so that the run is resolved inside the slice,
 * and start on the next run.
 */

#define BEAM 16
#define CONTEXTS 80
#define MVD_CONTEXTS 59

/* ctxIdxOffset of coeff_abs_level_minus1, ITU-T H.264 table 9-34, and
   ctxBlockCatOffset, table 9-40 */
#define CTX_ABS 227
#define CTX_ABS_8X8 426
#define CTX_MVD_X 40
#define CTX_MVD_Y 47
static const int abs_cat_offset[5] = {0, 10, 20, 30, 39};

/* A level (cat 0 to 5) or an mvd component (cat MVD) */
enum { MVD = 6 };

typedef struct {
  int16_t *level;
  int *mvd;
  int cat;
  int index;
  int raster;
  int component;
  int has_top;
} value_slot;

/* One traced step, or one value in place of its prefix, suffix and sign */
typedef struct {
  int step;
  int level;
} item;

typedef struct {
  int parent;
  int level;
  int16_t value;
} choice;

typedef struct {
  akb_model_engine engine;
  uint8_t state[CONTEXTS];
  uint8_t mps[CONTEXTS];
  uint16_t mvd_abs[16][2];
  uint16_t mvd_top[4][2];
  int greater;
  int equal;
  int choice;
  uint32_t tie;
  int ahead;
  int run_start;
  int magnitude;
} coder;

typedef struct {
  akb_gen *g;
  const akb_model_bin *bins;
  value_slot *values;
  item *items;
  int item_count;
  int kmax;
  int umax;
  choice *choices;
  int choice_count;
  int choice_cap;
  coder *next;
  int next_count;
  int next_cap;
  int *seen;
  int stamp;
  int item;
  int probing;
  int probe_hits;
  uint64_t probe_floor;
  uint64_t longest;
} search;

/* Index of a level or mvd context in a coder's copy */
static int context_index(int ctx)
{
  if (ctx < CTX_ABS)
    return MVD_CONTEXTS + ctx - CTX_MVD_X;
  return ctx >= CTX_ABS_8X8 ? ctx - CTX_ABS_8X8 + 49 : ctx - CTX_ABS;
}

/* Raster 4x4 block of luma4x4BlkIdx */
static int raster_of(int block)
{
  int x = ((block >> 2) & 1) * 2 + (block & 1);
  int y = ((block >> 3) & 1) * 2 + ((block >> 1) & 1);
  return 4 * y + x;
}

typedef struct {
  value_slot *slots;
  int count;
  int cap;
  int index;
} slot_list;

static value_slot *add_slot(slot_list *l, int cat)
{
  if (l->count == l->cap) {
    l->cap = l->cap ? 2 * l->cap : 1024;
    l->slots = (value_slot *)realloc(l->slots, sizeof(value_slot) * (size_t)l->cap);
  }
  value_slot *n = &l->slots[l->count++];
  memset(n, 0, sizeof(*n));
  n->cat = cat;
  n->index = l->index++;
  return n;
}

static void take_level(slot_list *l, int16_t *p, int cat)
{
  if (*p)
    add_slot(l, cat)->level = p;
}

/* Values of the slice in coding order, the order of their bypass bins. We
   steer mvds only in P_8x8 macroblocks of 4x4 partitions one macroblock
   wide, so that the top neighbour is the macroblock before. */
static int value_slots(const akb_slice *s, value_slot **out)
{
  int chroma_blocks = s->stream->chroma_format == 2 ? 8 : 4;
  slot_list l = {NULL, 0, 0, 0};

  for (int i = 0; i < s->mb_count; i++) {
    akb_mb *mb = &s->mbs[i];
    if (mb->skip || mb->cls == AKB_MB_PCM)
      continue;
    if (mb->cls == AKB_MB_P) {
      if (mb->mb_type != 3 || s->stream->width_mbs != 1) {
        fprintf(stderr, "akb_gen: steering takes P_8x8 macroblocks in pictures one macroblock wide only\n");
        exit(1);
      }
      for (int blk = 0; blk < 16; blk++)
        for (int component = 0; component < 2; component++) {
          value_slot *n = add_slot(&l, MVD);
          n->mvd = &mb->mvd[0][blk][component];
          n->index = 2 * blk + component;
          n->raster = raster_of(blk);
          n->component = component;
          n->has_top = i > 0;
        }
    }
    l.index = 0;
    if (mb->cls == AKB_MB_I16)
      for (int n = 15; n >= 0; n--)
        take_level(&l, &mb->dc[n], 0);
    for (int q = 0; q < 4; q++) {
      if (!((mb->cbp_luma >> q) & 1))
        continue;
      if (mb->t8x8) {
        l.index = 0;
        for (int n = 63; n >= 0; n--)
          take_level(&l, &mb->l8[q][n], 5);
        continue;
      }
      for (int k = 4 * q; k < 4 * q + 4; k++) {
        l.index = 0;
        for (int n = 15; n >= 0; n--)
          take_level(&l, &mb->ac[k][n], mb->cls == AKB_MB_I16 ? 1 : 2);
      }
    }
    if (!s->stream->chroma_format || !mb->cbp_chroma)
      continue;
    for (int comp = 0; comp < 2; comp++) {
      l.index = 0;
      for (int n = chroma_blocks - 1; n >= 0; n--)
        take_level(&l, &mb->cdc[comp][n], 3);
    }
    if (mb->cbp_chroma == 2)
      for (int comp = 0; comp < 2; comp++)
        for (int b = 0; b < chroma_blocks; b++) {
          l.index = 0;
          for (int n = 15; n >= 1; n--)
            take_level(&l, &mb->cac[comp][b][n], 4);
        }
  }
  *out = l.slots;
  return l.count;
}

static int base_context(const value_slot *l)
{
  return l->cat == 5 ? CTX_ABS_8X8 : CTX_ABS + abs_cat_offset[l->cat];
}

/* ctxIdx of prefix bin k of an mvd component, clause 9.3.3.1.1.7 */
static int mvd_context(const value_slot *l, const coder *c, int k)
{
  int offset = l->component ? CTX_MVD_Y : CTX_MVD_X;
  if (k)
    return offset + (k < 4 ? 2 + k : 6);
  int x = l->raster & 3;
  int y = l->raster >> 2;
  int sum = x ? c->mvd_abs[l->raster - 1][l->component] : 0;
  sum += y ? c->mvd_abs[l->raster - 4][l->component] : c->mvd_top[x][l->component];
  return offset + (sum < 3 ? 0 : sum > 32 ? 2 : 1);
}

/* ctxIdx of prefix bin k of a level, clause 9.3.3.1.3 */
static int prefix_context(const value_slot *l, int greater, int equal, int k)
{
  int cap = l->cat == 3 ? 3 : 4;
  if (k == 0)
    return base_context(l) + (greater ? 0 : (1 + equal > 4 ? 4 : 1 + equal));
  return base_context(l) + 5 + (greater > cap ? cap : greater);
}

static void offer(search *x, const coder *c)
{
  if (x->probing) {
    x->probe_hits += c->engine.outstanding >= x->probe_floor;
    return;
  }
  if (x->next_count == x->next_cap) {
    x->next_cap = x->next_cap ? 2 * x->next_cap : 1024;
    x->next = (coder *)realloc(x->next, sizeof(coder) * (size_t)x->next_cap);
  }
  coder *n = &x->next[x->next_count++];
  *n = *c;
  n->tie = akb_rand(x->g);
}

static int add_choice(search *x, int parent, int level, int value)
{
  if (x->probing)
    return -1;
  if (x->choice_count == x->choice_cap) {
    x->choice_cap = x->choice_cap ? 2 * x->choice_cap : 4096;
    x->choices = (choice *)realloc(x->choices, sizeof(choice) * (size_t)x->choice_cap);
  }
  choice *c = &x->choices[x->choice_count];
  c->parent = parent;
  c->level = level;
  c->value = (int16_t)value;
  return x->choice_count++;
}

/* Sets the neighbour data a chosen value leaves behind */
static void settle(coder *c, const value_slot *l, int value)
{
  if (l->cat == MVD)
    c->mvd_abs[l->raster][l->component] = (uint16_t)abs(value);
  else if (abs(value) == 1)
    c->equal++;
  else
    c->greater++;
}

static void finish(search *x, const coder *from, coder *c, int slot, int value)
{
  settle(c, &x->values[slot], value);
  c->magnitude = abs(value);
  c->choice = add_choice(x, from->choice, slot, value);
  offer(x, c);
}

/* Exp-Golomb suffixes (k from k0) and signs of a value that has run through
   its prefix, by depth-first search over (codILow, position in the code).
   The first path to a position stands for every other path to it, and a
   path that puts a bit is dropped. */
enum { PHASE_UNARY, PHASE_SUFFIX, PHASE_SIGN };

typedef struct {
  search *x;
  const coder *from;
  const coder *start;
  int slot;
  int k0;
  int umax;
  int base;
} suffix_walk;

static void walk(suffix_walk *w, akb_model_engine e, int phase, int u, int left, int value)
{
  static const akb_model_bin bypass = {.kind = AKB_BIN_BYPASS};
  int key = ((phase * 16 + u) * 16 + left) * 1024 + (int)e.low;
  if (w->x->seen[key] == w->x->stamp)
    return;
  w->x->seen[key] = w->x->stamp;

  for (int bin = 0; bin < 2; bin++) {
    akb_model_engine next = e;
    int k = w->k0 + u;
    if (phase == PHASE_UNARY && bin && u >= w->umax)
      continue;
    if (akb_model_bin_code(&next, &bypass, bin, NULL, NULL))
      continue;
    if (phase == PHASE_SIGN) {
      int magnitude = w->base + (1 << w->k0) * ((1 << u) - 1) + value;
      coder c = *w->from;
      c.engine = next;
      finish(w->x, w->start, &c, w->slot, bin ? -magnitude : magnitude);
    } else if (phase == PHASE_UNARY && bin) {
      walk(w, next, PHASE_UNARY, u + 1, 0, 0);
    } else if (phase == PHASE_UNARY) {
      walk(w, next, k ? PHASE_SUFFIX : PHASE_SIGN, u, k, 0);
    } else {
      walk(w, next, left > 1 ? PHASE_SUFFIX : PHASE_SIGN, u, left - 1, 2 * value + bin);
    }
  }
}

/* Every magnitude and sign of one value from one coder. A level has a
   prefix of up to 14 bins and an Exp-Golomb suffix of order 0 from 15 on, an
   mvd component up to 9 bins and order 3 from 9 on, and zero has no sign. */
static void try_value(search *x, const coder *from, int slot)
{
  static const akb_model_bin decision = {.kind = AKB_BIN_DECISION};
  static const akb_model_bin bypass = {.kind = AKB_BIN_BYPASS};
  const value_slot *l = &x->values[slot];
  int mvd = l->cat == MVD;
  int cut = mvd ? 9 : 14;
  coder c = *from;

  if (mvd && l->index == 0) {
    for (int i = 0; i < 4; i++)
      for (int component = 0; component < 2; component++)
        c.mvd_top[i][component] = l->has_top ? c.mvd_abs[12 + i][component] : 0;
    memset(c.mvd_abs, 0, sizeof(c.mvd_abs));
  }
  if (!mvd && l->index == 0)
    c.greater = c.equal = 0;
  for (int k = 0; k < cut; k++) {
    int ctx = context_index(mvd ? mvd_context(l, &c, k) : prefix_context(l, c.greater, c.equal, k));

    /* a zero at bin k: magnitude k for an mvd, k + 1 for a level */
    coder stop = c;
    if (akb_model_bin_code(&stop.engine, &decision, 0, &stop.state[ctx], &stop.mps[ctx]))
      stop.run_start = x->item;
    int magnitude = mvd ? k : k + 1;
    for (int sign = 0; sign < (magnitude ? 2 : 1); sign++) {
      coder done = stop;
      if (magnitude && akb_model_bin_code(&done.engine, &bypass, sign, NULL, NULL))
        done.run_start = x->item;
      finish(x, from, &done, slot, sign ? -magnitude : magnitude);
    }
    if (akb_model_bin_code(&c.engine, &decision, 1, &c.state[ctx], &c.mps[ctx]))
      c.run_start = x->item;
  }

  suffix_walk w = {x, &c, from, slot, mvd ? 3 : 0, mvd ? x->umax : x->kmax, mvd ? 9 : 15};
  x->stamp++;
  walk(&w, c.engine, PHASE_UNARY, 0, 0, 0);
}

/* A candidate that ends a block must also come through the bins up to the
   next level and leave that level some value that puts no bit. */
static int lookahead(search *x, coder c, int t)
{
  int u = t + 1;
  for (; u < x->item_count && x->items[u].level < 0; u++) {
    const akb_model_bin *step = &x->bins[x->items[u].step];
    if (akb_model_bin_code(&c.engine, step, step->bin, NULL, NULL))
      return 0;
  }
  if (u == t + 1 || u >= x->item_count)
    return 1;
  x->probing = 1;
  x->probe_hits = 0;
  x->probe_floor = c.engine.outstanding;
  try_value(x, &c, x->items[u].level);
  x->probing = 0;
  return x->probe_hits > 0;
}

/* A coder whose interval holds both sides of the window's midpoint codes
   on without a PutBit as long as each fixed bin keeps the midpoint, but
   inside a run every other bin is forced by the same rule, so only the start
   of a run is ours to choose. We prefer such coders, then the older run, then
   the larger value, which trains the contexts towards long suffixes, then the
   midpoint low in the interval, since a most probable symbol keeps the lower
   part. */
static int straddles(const coder *c)
{
  return c->engine.low < 512 && c->engine.low + c->engine.range > 513;
}

static int better(const coder *a, const coder *b)
{
  if (a->ahead != b->ahead)
    return a->ahead > b->ahead;
  if (straddles(a) != straddles(b))
    return straddles(a);
  if (a->run_start != b->run_start)
    return a->run_start < b->run_start;
  uint64_t margin_a = (uint64_t)(512 - (int)a->engine.low) * b->engine.range;
  uint64_t margin_b = (uint64_t)(512 - (int)b->engine.low) * a->engine.range;
  if (a->magnitude != b->magnitude)
    return a->magnitude > b->magnitude;
  if (straddles(a) && margin_a != margin_b)
    return margin_a < margin_b;
  return a->tie > b->tie;
}

static int compare_coders(const void *a, const void *b)
{
  return better((const coder *)a, (const coder *)b) ? -1 : better((const coder *)b, (const coder *)a) ? 1 : 0;
}

/* The best BEAM of the candidates, at most one for each (codILow, codIRange) */
static int select_beam(search *x, coder *beam, int width, int t)
{
  int block_end = t + 1 < x->item_count && x->items[t + 1].level < 0;
  for (int i = 0; i < x->next_count; i++)
    x->next[i].ahead = !block_end || lookahead(x, x->next[i], t);
  qsort(x->next, (size_t)x->next_count, sizeof(coder), compare_coders);
  int count = 0;
  for (int i = 0; i < x->next_count && count < width; i++) {
    int same = 0;
    for (int j = 0; j < count && !same; j++)
      same = beam[j].engine.low == x->next[i].engine.low && beam[j].engine.range == x->next[i].engine.range &&
             beam[j].greater == x->next[i].greater && beam[j].equal == x->next[i].equal;
    if (!same)
      beam[count++] = x->next[i];
  }
  x->next_count = 0;
  return count;
}

/* Writes the values on the path of a coder */
static void commit(search *x, const coder *c)
{
  for (int n = c->choice; n >= 0; n = x->choices[n].parent) {
    const value_slot *l = &x->values[x->choices[n].level];
    if (l->mvd)
      *l->mvd = x->choices[n].value;
    else
      *l->level = x->choices[n].value;
  }
  if (c->engine.longest_run > x->longest)
    x->longest = c->engine.longest_run;
}

static void run_search(search *x, const coder *start, uint64_t target)
{
  coder *beam = (coder *)malloc(sizeof(coder) * BEAM);
  int width = 1;
  int release = 0;
  uint64_t goal = target + (uint64_t)akb_rand_range(x->g, 0, (int)target);

  beam[0] = *start;
  for (int t = 0; t < x->item_count; t++) {
    const item *it = &x->items[t];
    x->item = t;
    if (it->level < 0) {
      for (int i = 0; i < width; i++) {
        coder *c = &beam[i];
        const akb_model_bin *step = &x->bins[it->step];
        if (akb_model_bin_code(&c->engine, step, step->bin, NULL, NULL)) {
          c->run_start = t;
          release = 0;
        }
      }
      continue;
    }

    for (int i = 0; i < width; i++)
      try_value(x, &beam[i], it->level);

    /* while releasing, the candidate with the fewest outstanding bits */
    if (release) {
      coder *low = &x->next[0];
      for (int i = 1; i < x->next_count; i++)
        if (x->next[i].engine.outstanding < low->engine.outstanding)
          low = &x->next[i];
      release = low->engine.outstanding >= beam[0].engine.outstanding;
      beam[0] = *low;
      x->next_count = 0;
      continue;
    }
    width = select_beam(x, beam, BEAM, t);
    int longest = 0;
    for (int i = 1; i < width; i++)
      if (beam[i].engine.outstanding > beam[longest].engine.outstanding)
        longest = i;
    if (beam[longest].engine.outstanding < goal)
      continue;

    /* long enough: keep this path and resolve the run */
    beam[0] = beam[longest];
    commit(x, &beam[0]);
    x->choice_count = 0;
    beam[0].choice = -1;
    beam[0].engine.longest_run = beam[0].engine.outstanding;
    width = 1;
    release = 1;
    goal = target + (uint64_t)akb_rand_range(x->g, 0, (int)target);
  }

  int best = 0;
  for (int i = 1; i < width; i++)
    if (beam[i].engine.longest_run > beam[best].engine.longest_run)
      best = i;
  commit(x, &beam[best]);
  free(beam);
}

void akb_steer_slice(akb_gen *g, akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_model *m = akb_model_new(g->cfg.build_max_width, g->cfg.build_cabac, g->cfg.build_8x8, g->cfg.build_422);
  akb_record r;
  search x;
  coder start;

  memset(&x, 0, sizeof(x));
  memset(&start, 0, sizeof(start));
  x.g = g;
  int level_count = value_slots(s, &x.values);

  /* template slice through the model */
  akb_record_init(&r, 0);
  akb_pack_slice(&r, s, NULL);
  akb_model_trace(m, 1);
  for (int i = 0; i < r.count; i++)
    akb_model_push_beat(m, r.beats[i].w, r.last[i]);
  int bin_count = akb_model_trace_count(m);
  akb_model_bin *bins = (akb_model_bin *)malloc(sizeof(akb_model_bin) * (size_t)(bin_count ? bin_count : 1));
  memcpy(bins, akb_model_trace_bins(m), sizeof(akb_model_bin) * (size_t)bin_count);
  x.bins = bins;

  /* the level and mvd contexts as the slice starts them */
  for (int i = 0; i < CONTEXTS; i++) {
    int ctx = i < 49 ? CTX_ABS + i : i < MVD_CONTEXTS ? CTX_ABS_8X8 + i - 49 : CTX_MVD_X + i - MVD_CONTEXTS;
    if (ctx > CTX_MVD_Y + 6 && ctx < CTX_ABS)
      continue;
    int init = akb_model_context_init(ctx, s->slice_qp, s->cabac_init_idc, s->kind == SLICE_I);
    start.state[i] = (uint8_t)(init & 63);
    start.mps[i] = (uint8_t)(init >> 6);
  }

  /* items: each value takes the prefix bins before its bypass bins */
  x.items = (item *)malloc(sizeof(item) * (size_t)(bin_count ? bin_count : 1));
  int level = 0;
  for (int i = 0; i < bin_count;) {
    if (bins[i].kind != AKB_BIN_BYPASS) {
      x.items[x.item_count].step = i++;
      x.items[x.item_count++].level = -1;
      continue;
    }
    int count = 0;
    while (i + count < bin_count && bins[i + count].kind == AKB_BIN_BYPASS)
      count++;
    const value_slot *l = level < level_count ? &x.values[level] : NULL;
    int prefix = l && l->cat == MVD ? 9 : 14;
    int ok = l && count == (l->cat == MVD ? 5 : 2) && x.item_count >= prefix;
    for (int k = 0; ok && k < prefix; k++) {
      const akb_model_bin *b = &bins[x.items[x.item_count - prefix + k].step];
      int want = l->cat == MVD ? (l->component ? CTX_MVD_Y : CTX_MVD_X) + (k < 4 ? 2 + k : 6)
                               : prefix_context(l, l->index, 0, k);
      ok = b->kind == AKB_BIN_DECISION && b->bin == 1 && (b->ctx == want || (l->cat == MVD && k == 0 && b->ctx >= want - 2 && b->ctx <= want));
    }
    if (!ok) {
      fprintf(stderr, "akb_gen: steering cannot match value %d of %d to the bins at %d\n", level, level_count, i);
      exit(1);
    }
    x.item_count -= prefix;
    x.items[x.item_count].step = i;
    x.items[x.item_count++].level = level++;
    i += count;
  }
  if (level != level_count) {
    fprintf(stderr, "akb_gen: steering matched %d of %d values\n", level, level_count);
    exit(1);
  }

  /* longest suffix whose every value fits the level limit */
  while (x.kmax < 14 && 13 + (2 << (x.kmax + 1)) <= st->level_limit)
    x.kmax++;
  x.umax = 6;
  x.seen = (int *)calloc(3 * 16 * 16 * 1024, sizeof(int));
  start.choice = -1;
  run_search(&x, &start, (uint64_t)g->cfg.outstanding_run);

  /* the steered slice through a fresh model, which has the last word */
  akb_model_reset(m);
  akb_model_trace(m, 0);
  r.count = 0;
  akb_pack_slice(&r, s, NULL);
  for (int i = 0; i < r.count; i++)
    akb_model_push_beat(m, r.beats[i].w, r.last[i]);
  uint64_t reached = akb_model_count(m, "LONGEST_RUN");
  if (reached != x.longest)
    fprintf(stderr, "akb_gen: steering expected a run of %llu bits, the model reached %llu\n",
            (unsigned long long)x.longest, (unsigned long long)reached);
  if (reached > g->longest_run)
    g->longest_run = reached;
  if (getenv("AKB_TRACE"))
    fprintf(stderr, "akb_gen: slice %d of stream %d: %d values, longest run %llu bits\n", s->slice_id, st->tag,
            level_count, (unsigned long long)reached);

  free(x.seen);
  free(x.items);
  free(x.choices);
  free(x.next);
  free(x.values);
  free(bins);
  free(r.beats);
  free(r.last);
  akb_model_free(m);
}
