/* Macroblock decisions: types, prediction modes, motion and levels */
#include <stdlib.h>
#include <string.h>

#include "akb_gen_priv.h"

typedef struct {
  akb_gen *g;
  akb_slice *s;
  akb_stream *st;
  akb_mb_state *state;
  int addr;
  int mbx;
  int mby;
  int force_pcm;
  int force_t8x8;
} mb_ctx;

typedef struct {
  int avail;
  int ref;
  int mv[2];
} motion_nb;

static int nb_mb(const mb_ctx *c, int dx, int dy)
{
  int nx = c->mbx + dx;
  int ny = c->mby + dy;
  if (nx < 0 || ny < 0 || nx >= c->st->width_mbs || ny >= c->st->height_mbs)
    return -1;
  int n = ny * c->st->width_mbs + nx;
  if (n >= c->addr || c->state[n].slice != c->state[c->addr].slice)
    return -1;
  return n;
}

/* macroblock and 4x4 raster block holding luma location (x, y) */
static int locate(const mb_ctx *c, int x, int y, int *blk)
{
  if (y > 15 || (x > 15 && y >= 0))
    return -1;
  int dx = x < 0 ? -1 : (x > 15 ? 1 : 0);
  int dy = y < 0 ? -1 : 0;
  int addr = (dx == 0 && dy == 0) ? c->addr : nb_mb(c, dx, dy);
  int xw = (x + 16) & 15;
  int yw = (y + 16) & 15;
  *blk = (xw >> 2) + 4 * (yw >> 2);
  return addr;
}

static void nb_motion(const mb_ctx *c, int x, int y, motion_nb *n)
{
  int blk;
  int addr = locate(c, x, y, &blk);
  n->avail = 0;
  n->ref = -1;
  n->mv[0] = n->mv[1] = 0;
  if (addr < 0)
    return;
  if (addr == c->addr && !((c->state[addr].done >> blk) & 1))
    return;
  n->avail = 1;
  n->ref = c->state[addr].ref[blk];
  if (n->ref >= 0) {
    n->mv[0] = c->state[addr].mv[blk][0];
    n->mv[1] = c->state[addr].mv[blk][1];
  }
}

static int median3(int a, int b, int c)
{
  int lo = a < b ? a : b;
  int hi = a < b ? b : a;
  return c < lo ? lo : (c > hi ? hi : c);
}

/* Luma motion vector prediction, hint 1/2 for 16x8 and 3/4 for 8x16 */
static void mv_pred(const mb_ctx *c, int x, int y, int w, int ref, int hint, int mvp[2])
{
  motion_nb a;
  motion_nb b;
  motion_nb cc;
  nb_motion(c, x - 1, y, &a);
  nb_motion(c, x, y - 1, &b);
  nb_motion(c, x + w, y - 1, &cc);
  if (!cc.avail)
    nb_motion(c, x - 1, y - 1, &cc);

  const motion_nb *pick = NULL;
  if (hint == 1 && b.ref == ref)
    pick = &b;
  else if (hint == 2 && a.ref == ref)
    pick = &a;
  else if (hint == 3 && a.ref == ref)
    pick = &a;
  else if (hint == 4 && cc.ref == ref)
    pick = &cc;
  if (pick) {
    mvp[0] = pick->mv[0];
    mvp[1] = pick->mv[1];
    return;
  }
  if (!b.avail && !cc.avail && a.avail) {
    b = a;
    cc = a;
  }
  int matches = (a.ref == ref) + (b.ref == ref) + (cc.ref == ref);
  if (matches == 1) {
    pick = a.ref == ref ? &a : (b.ref == ref ? &b : &cc);
    mvp[0] = pick->mv[0];
    mvp[1] = pick->mv[1];
    return;
  }
  mvp[0] = median3(a.mv[0], b.mv[0], cc.mv[0]);
  mvp[1] = median3(a.mv[1], b.mv[1], cc.mv[1]);
}

static void skip_mv(const mb_ctx *c, int mv[2])
{
  motion_nb a;
  motion_nb b;
  int blk;
  mv[0] = mv[1] = 0;
  if (locate(c, -1, 0, &blk) < 0 || locate(c, 0, -1, &blk) < 0)
    return;
  nb_motion(c, -1, 0, &a);
  nb_motion(c, 0, -1, &b);
  if ((a.ref == 0 && a.mv[0] == 0 && a.mv[1] == 0) || (b.ref == 0 && b.mv[0] == 0 && b.mv[1] == 0))
    return;
  mv_pred(c, 0, 0, 16, 0, 0, mv);
}

static void set_motion(const mb_ctx *c, akb_mb *mb, int x, int y, int w, int h, int ref, const int mv[2])
{
  akb_mb_state *cur = &c->state[c->addr];
  for (int by = y >> 2; by < (y + h) >> 2; by++)
    for (int bx = x >> 2; bx < (x + w) >> 2; bx++) {
      int k = bx + 4 * by;
      cur->ref[k] = ref;
      cur->mv[k][0] = mv[0];
      cur->mv[k][1] = mv[1];
      cur->done |= 1 << k;
      mb->ref[k] = ref;
      mb->mv[k][0] = mv[0];
      mb->mv[k][1] = mv[1];
    }
}

/* Levels */
static int level_abs(akb_gen *g, const akb_stream *st)
{
  if (st->reconstructable)
    return (g->high_qp || akb_chance(g, 0.7)) ? 1 : akb_rand_range(g, 2, st->level_limit);
  int limit = st->level_limit;
  double u = (akb_rand(g) % 100000) / 100000.0;
  if (u < g->cfg.escape_rate) {
    int hi = limit < 2063 ? limit : 2063;
    int r = akb_rand_range(g, 0, 2);
    if (r == 0)
      return akb_rand_range(g, 8, 16);
    if (r == 1)
      return akb_rand_range(g, 16, 300);
    return akb_rand_range(g, 300, hi);
  }
  if (u < g->cfg.escape_rate + g->cfg.high_escape_rate && limit > 2063) {
    if (akb_chance(g, 0.2))
      return limit;
    return akb_rand_range(g, 2064, limit);
  }
  int r = akb_rand_range(g, 0, 99);
  if (r < 60)
    return 1;
  if (r < 85)
    return akb_rand_range(g, 2, 3);
  return akb_rand_range(g, 4, 20);
}

void akb_gen_block_levels(akb_gen *g, const akb_stream *st, int16_t *levels, int start, int end, int dense)
{
  int n = end - start;
  int count;
  for (int i = start; i < end; i++)
    levels[i] = 0;
  int r = akb_rand_range(g, 0, 99);
  if (dense)
    count = n;
  else if (r < 15)
    count = 0;
  else if (r < 55)
    count = akb_rand_range(g, 1, n < 3 ? n : 3);
  else if (r < 85)
    count = akb_rand_range(g, 1, (n + 1) / 2);
  else
    count = akb_rand_range(g, 1, n);
  if (st->reconstructable && count > (g->high_qp ? 3 : 6))
    count = g->high_qp ? 3 : 6;
  for (int k = 0; k < count; k++) {
    int pos;
    do {
      pos = start + akb_rand_range(g, 0, n - 1);
    } while (levels[pos]);
    int v = level_abs(g, st);
    levels[pos] = (int16_t)(akb_chance(g, 0.5) ? -v : v);
  }
}

/* Levels that take the longest escape codes with all-zero suffixes */
static void worst_levels(const akb_stream *st, int16_t *levels, int start, int end)
{
  int total = end - start;
  int suffix_length = total > 10 ? 1 : 0;
  int high = st->level_limit > 2063;
  for (int i = 0; i < total; i++) {
    int level_code;
    if (high) {
      int prefix = 19;
      level_code = (15 << suffix_length) + (suffix_length == 0 ? 15 : 0) + (1 << (prefix - 3)) - 4096;
    } else {
      level_code = (15 << suffix_length) + (suffix_length == 0 ? 15 : 0);
    }
    if (i == 0)
      level_code += 2;
    int v = (level_code & 1) ? -((level_code + 1) >> 1) : (level_code + 2) >> 1;
    if (v > 32767)
      v = 32767;
    levels[end - 1 - i] = (int16_t)v;
    int a = v < 0 ? -v : v;
    if (suffix_length == 0)
      suffix_length = 1;
    if (a > (3 << (suffix_length - 1)) && suffix_length < 6)
      suffix_length++;
  }
}

/* Intra prediction modes */
static int nb_intra_mode(const mb_ctx *c, int x, int y, int *avail)
{
  int blk;
  int addr = locate(c, x, y, &blk);
  *avail = addr >= 0;
  if (addr < 0)
    return -1;
  int cls = c->state[addr].cls;
  if (cls != AKB_MB_I4 && cls != AKB_MB_I8)
    return 2;
  return c->state[addr].intra_mode[blk];
}

static int sample_avail(const mb_ctx *c, int x, int y)
{
  int blk;
  return locate(c, x, y, &blk) >= 0;
}

static int choose_nxn_mode(mb_ctx *c, int x, int y, int *flag, int *rem)
{
  int a_ok;
  int b_ok;
  int ma = nb_intra_mode(c, x - 1, y, &a_ok);
  int mb = nb_intra_mode(c, x, y - 1, &b_ok);
  int pred = (a_ok && b_ok) ? (ma < mb ? ma : mb) : 2;
  int at = sample_avail(c, x, y - 1);
  int al = sample_avail(c, x - 1, y);
  int ad = sample_avail(c, x - 1, y - 1);
  int legal[9] = {at, al, 1, at, at && al && ad, at && al && ad, at && al && ad, at, al};
  int mode;
  if (legal[pred] && (c->st->steer || akb_chance(c->g, 0.4))) {
    mode = pred;
  } else {
    do {
      mode = akb_rand_range(c->g, 0, 8);
    } while (!legal[mode]);
  }
  *flag = mode == pred;
  *rem = mode == pred ? 0 : (mode < pred ? mode : mode - 1);
  return mode;
}

static int choose_large_mode(mb_ctx *c, int chroma)
{
  int at = nb_mb(c, 0, -1) >= 0;
  int al = nb_mb(c, -1, 0) >= 0;
  int ad = nb_mb(c, -1, -1) >= 0;
  int legal[4];
  if (chroma) {
    legal[0] = 1;
    legal[1] = al;
    legal[2] = at;
  } else {
    legal[0] = at;
    legal[1] = al;
    legal[2] = 1;
  }
  legal[3] = at && al && ad;
  int mode;
  do {
    mode = akb_rand_range(c->g, 0, 3);
  } while (!legal[mode]);
  return mode;
}

/* QP change inside the legal range of the stream */
static int choose_qp_delta(mb_ctx *c, int qp_pred)
{
  const akb_stream *st = c->st;
  int offset = 6 * (st->bit_depth - 8);
  int lo = -(26 + offset / 2);
  int hi = 25 + offset / 2;
  if (st->steer || akb_chance(c->g, 0.6))
    return 0;
  int range = akb_chance(c->g, 0.8) ? 4 : hi;
  int d = akb_rand_range(c->g, -range, range);
  if (d < lo)
    d = lo;
  if (d > hi)
    d = hi;
  if (qp_pred + d < st->qp_min)
    d = st->qp_min - qp_pred;
  if (qp_pred + d > st->qp_max)
    d = st->qp_max - qp_pred;
  return d;
}

static int levels_nonzero(const int16_t *levels, int n)
{
  for (int i = 0; i < n; i++)
    if (levels[i])
      return 1;
  return 0;
}

/* Every level at 15, the smallest whose prefix runs to its 14 bins; the
   steering then picks the suffix and the sign of each */
static void steer_levels(const akb_stream *st, akb_mb *mb)
{
  int chroma_blocks = st->chroma_format == 2 ? 8 : 4;
  int first = mb->cls == AKB_MB_I16 ? 1 : 0;
  for (int n = 0; n < 16; n++)
    mb->dc[n] = mb->cls == AKB_MB_I16 ? 15 : 0;
  for (int q = 0; q < 4; q++)
    for (int n = 0; n < 64; n++) {
      int coded = (mb->cbp_luma >> q) & 1;
      mb->l8[q][n] = (int16_t)(coded && mb->t8x8 ? 15 : 0);
      mb->ac[4 * q + n / 16][n % 16] = (int16_t)(coded && !mb->t8x8 && n % 16 >= first ? 15 : 0);
    }
  for (int comp = 0; comp < 2; comp++)
    for (int b = 0; b < 8; b++) {
      mb->cdc[comp][b] = (int16_t)(mb->cbp_chroma && b < chroma_blocks ? 15 : 0);
      for (int n = 0; n < 16; n++)
        mb->cac[comp][b][n] = (int16_t)(mb->cbp_chroma == 2 && b < chroma_blocks && n ? 15 : 0);
    }
}

static void gen_residual(mb_ctx *c, akb_mb *mb)
{
  const akb_stream *st = c->st;
  int chroma_blocks = st->chroma_format == 2 ? 8 : 4;
  if (st->steer) {
    steer_levels(st, mb);
    return;
  }
  if (mb->cls == AKB_MB_I16) {
    akb_gen_block_levels(c->g, st, mb->dc, 0, 16, 0);
    if (st->worst)
      worst_levels(st, mb->dc, 0, 16);
  }
  for (int q = 0; q < 4; q++) {
    if (!((mb->cbp_luma >> q) & 1))
      continue;
    if (mb->t8x8) {
      akb_gen_block_levels(c->g, st, mb->l8[q], 0, 64, 0);
      /* CABAC cannot code a coded 8x8 block without a nonzero level */
      if (st->cabac && !levels_nonzero(mb->l8[q], 64))
        mb->l8[q][akb_rand_range(c->g, 0, 63)] = (int16_t)(akb_chance(c->g, 0.5) ? 1 : -1);
      continue;
    }
    for (int k = 4 * q; k < 4 * q + 4; k++) {
      int start = mb->cls == AKB_MB_I16 ? 1 : 0;
      akb_gen_block_levels(c->g, st, mb->ac[k], start, 16, 0);
      if (st->worst)
        worst_levels(st, mb->ac[k], start, 16);
    }
  }
  if (mb->cbp_chroma) {
    for (int comp = 0; comp < 2; comp++) {
      akb_gen_block_levels(c->g, st, mb->cdc[comp], 0, chroma_blocks, st->chroma_dc_full);
      if (st->worst)
        worst_levels(st, mb->cdc[comp], 0, chroma_blocks);
    }
  }
  if (mb->cbp_chroma == 2) {
    for (int comp = 0; comp < 2; comp++)
      for (int b = 0; b < chroma_blocks; b++) {
        akb_gen_block_levels(c->g, st, mb->cac[comp][b], 1, 16, 0);
        if (st->worst)
          worst_levels(st, mb->cac[comp][b], 1, 16);
      }
  }
}

static void gen_intra(mb_ctx *c, akb_mb *mb, int type_offset)
{
  akb_gen *g = c->g;
  const akb_stream *st = c->st;
  akb_mb_state *cur = &c->state[c->addr];
  int r = akb_rand_range(g, 0, 99);
  double pcm = st->pcm_rate;

  if (c->force_t8x8 >= 0 || st->steer)
    pcm = 0;
  if (c->force_pcm || (!st->worst && akb_chance(g, pcm))) {
    mb->cls = AKB_MB_PCM;
    mb->mb_type = type_offset + 25;
    int n = 256 + (st->chroma_format ? 2 * 64 * (st->chroma_format == 2 ? 2 : 1) : 0);
    int maxv = (1 << st->bit_depth) - 1;
    int style = akb_rand_range(g, 0, 3);
    int all_max = !strcmp(g->cfg.special, "pcm_max");
    for (int i = 0; i < n; i++) {
      if (all_max)
        mb->pcm[i] = (uint16_t)maxv;
      else if (style == 0)
        mb->pcm[i] = 0;
      else if (style == 1)
        mb->pcm[i] = (uint16_t)(akb_chance(g, 0.5) ? 0 : maxv);
      else
        mb->pcm[i] = (uint16_t)akb_rand_range(g, 0, maxv);
    }
    cur->cls = mb->cls;
    return;
  }

  if (st->light) {
    mb->cls = AKB_MB_I16;
    cur->cls = mb->cls;
    mb->i16_mode = 2;
    mb->mb_type = type_offset + 3;
    return;
  }

  if (!st->steer && (st->worst || r < 55 || c->force_t8x8 >= 0)) {
    mb->cls = AKB_MB_I4;
    if (c->force_t8x8 >= 0 ? c->force_t8x8 : st->transform_8x8 && !st->worst && !st->steer && akb_chance(g, 0.5)) {
      mb->cls = AKB_MB_I8;
      mb->t8x8 = 1;
    }
    mb->mb_type = type_offset;
    cur->cls = mb->cls;
    if (mb->cls == AKB_MB_I4) {
      for (int blk = 0; blk < 16; blk++) {
        int x = akb_blk_x(blk);
        int y = akb_blk_y(blk);
        int mode = choose_nxn_mode(c, x, y, &mb->prev_flag[blk], &mb->rem_mode[blk]);
        mb->intra_mode[blk] = mode;
        cur->intra_mode[(x >> 2) + y] = mode;
      }
    } else {
      for (int q = 0; q < 4; q++) {
        int x = (q & 1) * 8;
        int y = (q >> 1) * 8;
        int mode = choose_nxn_mode(c, x, y, &mb->prev_flag[q], &mb->rem_mode[q]);
        mb->intra_mode[q] = mode;
        for (int k = 0; k < 4; k++)
          cur->intra_mode[(x >> 2) + (k & 1) + y + 4 * (k >> 1)] = mode;
      }
    }
    mb->cbp_luma = akb_rand_range(g, c->force_t8x8 >= 0 ? 1 : 0, 15);
    mb->cbp_chroma = st->chroma_format ? akb_rand_range(g, 0, 2) : 0;
    if (st->worst || st->steer) {
      mb->cbp_luma = 15;
      mb->cbp_chroma = st->chroma_format ? 2 : 0;
    }
  } else {
    mb->cls = AKB_MB_I16;
    cur->cls = mb->cls;
    mb->i16_mode = st->steer ? 2 : choose_large_mode(c, 0);
    mb->cbp_luma = akb_chance(g, 0.5) ? 15 : 0;
    mb->cbp_chroma = st->chroma_format ? akb_rand_range(g, 0, 2) : 0;
    if (st->steer) {
      mb->cbp_luma = 15;
      mb->cbp_chroma = st->chroma_format ? 2 : 0;
    }
    mb->mb_type = type_offset + 1 + mb->i16_mode + 4 * mb->cbp_chroma + (mb->cbp_luma ? 12 : 0);
  }
  if (st->chroma_format)
    mb->chroma_mode = st->steer ? 0 : choose_large_mode(c, 1);
  if (st->chroma_dc_full && st->chroma_format && mb->cbp_chroma == 0)
    mb->cbp_chroma = 1;
  if (mb->cls == AKB_MB_I16)
    mb->mb_type = type_offset + 1 + mb->i16_mode + 4 * mb->cbp_chroma + (mb->cbp_luma ? 12 : 0);
}

static int motion_component(akb_gen *g, const akb_stream *st, int pred)
{
  if (st->reconstructable) {
    if (akb_chance(g, 0.3))
      return pred;
    return 8 * akb_rand_range(g, -6, 6);
  }
  int v = pred + akb_rand_range(g, -12, 12);
  if (v > 256 || v < -256)
    v = akb_rand_range(g, -8, 8);
  return v;
}

static void gen_p_inter(mb_ctx *c, akb_mb *mb)
{
  akb_gen *g = c->g;
  const akb_stream *st = c->st;
  int nref = c->s->num_ref[0];
  mb->cls = AKB_MB_P;
  c->state[c->addr].cls = AKB_MB_P;
  mb->mb_type = akb_rand_range(g, 0, st->cabac ? 3 : 4);
  int parts = mb->mb_type == 0 ? 1 : (mb->mb_type <= 2 ? 2 : 4);
  for (int p = 0; p < parts; p++) {
    mb->ref_idx[0][p] = mb->mb_type == 4 ? 0 : akb_rand_range(g, 0, nref - 1);
    if (mb->mb_type >= 3)
      mb->sub_type[p] = akb_rand_range(g, 0, 3);
  }
  for (int p = 0; p < parts; p++) {
    int ref = mb->ref_idx[0][p];
    if (mb->mb_type <= 2) {
      int x = mb->mb_type == 2 ? 8 * p : 0;
      int y = mb->mb_type == 1 ? 8 * p : 0;
      int w = mb->mb_type == 2 ? 8 : 16;
      int h = mb->mb_type == 1 ? 8 : 16;
      int hint = mb->mb_type == 1 ? 1 + p : (mb->mb_type == 2 ? 3 + p : 0);
      int mvp[2];
      int mv[2];
      mv_pred(c, x, y, w, ref, hint, mvp);
      mv[0] = motion_component(g, st, mvp[0]);
      mv[1] = motion_component(g, st, mvp[1]);
      int blk = mb->mb_type == 1 ? 8 * p : 4 * p;
      mb->mvd[0][blk][0] = mv[0] - mvp[0];
      mb->mvd[0][blk][1] = mv[1] - mvp[1];
      set_motion(c, mb, x, y, w, h, ref, mv);
      continue;
    }
    int shape = mb->sub_type[p];
    int x0 = (p & 1) * 8;
    int y0 = (p >> 1) * 8;
    int w = shape == 0 || shape == 1 ? 8 : 4;
    int h = shape == 0 || shape == 2 ? 8 : 4;
    for (int sp = 0; sp < akb_sub_part_count[shape]; sp++) {
      int k = akb_sub_first_blk[shape][sp];
      int x = x0 + (k & 1) * 4;
      int y = y0 + (k >> 1) * 4;
      int mvp[2];
      int mv[2];
      mv_pred(c, x, y, w, ref, 0, mvp);
      mv[0] = motion_component(g, st, mvp[0]);
      mv[1] = motion_component(g, st, mvp[1]);
      mb->mvd[0][4 * p + k][0] = mv[0] - mvp[0];
      mb->mvd[0][4 * p + k][1] = mv[1] - mvp[1];
      set_motion(c, mb, x, y, w, h, ref, mv);
    }
  }
}

static void gen_b_inter(mb_ctx *c, akb_mb *mb)
{
  akb_gen *g = c->g;
  const akb_stream *st = c->st;
  mb->cls = AKB_MB_B;
  c->state[c->addr].cls = AKB_MB_B;
  mb->mb_type = st->direct_only ? 0 : akb_rand_range(g, 0, 22);
  int parts = mb->mb_type <= 3 ? 1 : (mb->mb_type <= 21 ? 2 : 4);
  for (int p = 0; p < parts; p++) {
    int pred;
    if (mb->mb_type == 22) {
      mb->sub_type[p] = akb_rand_range(g, 0, 12);
      pred = akb_b_sub_pred(mb->sub_type[p]);
    } else {
      pred = akb_b_part_pred(mb->mb_type, p);
    }
    for (int list = 0; list < 2; list++)
      if ((pred >> list) & 1)
        mb->ref_idx[list][p] = akb_rand_range(g, 0, c->s->num_ref[list] - 1);
    int first[4] = {0, 0, 0, 0};
    int count = 1;
    if (mb->mb_type == 22) {
      int shape = akb_sub_shape(SLICE_B, mb->sub_type[p]);
      count = akb_sub_part_count[shape];
      for (int i = 0; i < count; i++)
        first[i] = 4 * p + akb_sub_first_blk[shape][i];
    } else if (parts == 2) {
      first[0] = (mb->mb_type & 1) ? 4 * p : 8 * p;
    }
    for (int list = 0; list < 2; list++)
      if ((pred >> list) & 1)
        for (int i = 0; i < count; i++) {
          mb->mvd[list][first[i]][0] = akb_rand_range(g, -16, 16);
          mb->mvd[list][first[i]][1] = akb_rand_range(g, -16, 16);
        }
  }
  for (int k = 0; k < 16; k++)
    c->state[c->addr].ref[k] = -1;
}

static int small_sub_parts(const akb_slice *s, const akb_mb *mb)
{
  int mb8x8 = (s->kind == SLICE_P && mb->mb_type >= 3) || (s->kind == SLICE_B && mb->mb_type == 22);
  if (!mb8x8)
    return 0;
  for (int i = 0; i < 4; i++) {
    if (s->kind == SLICE_B && mb->sub_type[i] == 0) {
      if (!s->stream->direct_8x8_inference)
        return 1;
    } else if (akb_sub_part_count[akb_sub_shape(s->kind, mb->sub_type[i])] > 1) {
      return 1;
    }
  }
  return 0;
}

/* Motion fields that the record format reads for this macroblock */
static void motion_fields_used(const akb_slice *s, const akb_mb *mb, int mvd_used[2][16], int ref_used[2][4])
{
  memset(mvd_used, 0, sizeof(int) * 32);
  memset(ref_used, 0, sizeof(int) * 8);
  if (mb->cls != AKB_MB_P && mb->cls != AKB_MB_B)
    return;
  int parts = akb_part_count(s, mb);
  for (int p = 0; p < parts; p++) {
    int pred;
    int first[4] = {0, 0, 0, 0};
    int count = 1;
    int mb8x8 = (s->kind == SLICE_P && mb->mb_type >= 3) || (s->kind == SLICE_B && mb->mb_type == 22);
    if (s->kind == SLICE_P)
      pred = 1;
    else if (mb8x8)
      pred = akb_b_sub_pred(mb->sub_type[p]);
    else
      pred = akb_b_part_pred(mb->mb_type, p);
    if (mb8x8) {
      int shape = akb_sub_shape(s->kind, mb->sub_type[p]);
      count = akb_sub_part_count[shape];
      for (int i = 0; i < count; i++)
        first[i] = 4 * p + akb_sub_first_blk[shape][i];
    } else if (parts == 2) {
      int vertical = s->kind == SLICE_P ? mb->mb_type == 2 : (mb->mb_type & 1);
      first[0] = vertical ? 4 * p : 8 * p;
    }
    for (int list = 0; list < 2; list++) {
      if (!((pred >> list) & 1))
        continue;
      ref_used[list][p] = !(s->kind == SLICE_P && mb->mb_type == 4);
      for (int i = 0; i < count; i++)
        mvd_used[list][first[i]] = 1;
    }
  }
}

static void fill_junk(akb_gen *g, const akb_slice *s, akb_mb *mb)
{
  int mvd_used[2][16];
  int ref_used[2][4];
  motion_fields_used(s, mb, mvd_used, ref_used);
  for (int list = 0; list < 2; list++) {
    for (int k = 0; k < 16; k++)
      if (!mvd_used[list][k]) {
        mb->mvd[list][k][0] = akb_rand_range(g, -32768, 32767);
        mb->mvd[list][k][1] = akb_rand_range(g, -32768, 32767);
      }
    for (int p = 0; p < 4; p++)
      if (!ref_used[list][p])
        mb->ref_idx[list][p] = akb_rand_range(g, 0, 31);
  }

  int intra_nxn = mb->cls == AKB_MB_I4 || mb->cls == AKB_MB_I8;
  int inter = mb->cls == AKB_MB_P || mb->cls == AKB_MB_B;
  if (!intra_nxn)
    for (int i = 0; i < 16; i++) {
      mb->prev_flag[i] = akb_rand_range(g, 0, 1);
      mb->rem_mode[i] = akb_rand_range(g, 0, 7);
    }
  else if (mb->cls == AKB_MB_I8)
    for (int i = 4; i < 16; i++) {
      mb->prev_flag[i] = akb_rand_range(g, 0, 1);
      mb->rem_mode[i] = akb_rand_range(g, 0, 7);
    }
  if (inter || !s->stream->chroma_format)
    mb->chroma_mode = akb_rand_range(g, 0, 3);
  if (!((s->kind == SLICE_P && mb->mb_type >= 3 && inter) || (s->kind == SLICE_B && mb->mb_type == 22 && inter)))
    for (int i = 0; i < 4; i++)
      mb->sub_type[i] = akb_rand_range(g, 0, 15);
  if (mb->cls != AKB_MB_I16 && !mb->cbp_luma && !mb->cbp_chroma)
    mb->qp_delta = akb_rand_range(g, -64, 63);
  if (mb->cls == AKB_MB_I16)
    mb->junk_cbp = akb_rand_range(g, 0, 63);
}

void akb_gen_slice_mbs(akb_gen *g, akb_slice *s, akb_mb_state *state, akb_frame *cur,
                       akb_frame *const *refs, int ref_count)
{
  akb_stream *st = s->stream;
  int qp = s->slice_qp;
  int all_skip = s->kind != SLICE_I && akb_chance(g, g->cfg.all_skip_rate);
  for (int i = 0; i < s->mb_count; i++) {
    mb_ctx c;
    akb_mb *mb = &s->mbs[i];
    memset(mb, 0, sizeof(*mb));
    c.g = g;
    c.s = s;
    c.st = st;
    c.state = state;
    c.addr = s->first_mb + i;
    c.mbx = c.addr % st->width_mbs;
    c.mby = c.addr / st->width_mbs;
    c.force_pcm = (!strcmp(g->cfg.special, "pcm_edges") && (i == 0 || i == s->mb_count / 2 || i == s->mb_count - 1)) ||
                  !strcmp(g->cfg.special, "pcm_max");
    c.force_t8x8 = !strcmp(g->cfg.special, "t8x8_checker") && st->transform_8x8 ? (c.mbx + c.mby) & 1 : -1;
    akb_mb_state *cs = &state[c.addr];
    memset(cs, 0, sizeof(*cs));
    cs->slice = s->slice_id;
    cs->cls = -1;
    for (int k = 0; k < 16; k++) {
      cs->ref[k] = -1;
      cs->intra_mode[k] = 2;
      mb->ref[k] = -1;
    }

    int type_offset = s->kind == SLICE_I ? 0 : (s->kind == SLICE_P ? 5 : 23);
    int skip = s->kind != SLICE_I && (all_skip || akb_chance(g, st->skip_rate));
    if ((st->direct_only && s->kind == SLICE_B) || c.force_pcm || c.force_t8x8 >= 0)
      skip = 0;
    mb->junk_cbp = -1;
    if (skip) {
      mb->skip = 1;
      if (akb_chance(g, g->cfg.junk_rate)) {
        mb->junk_skip = 1;
        for (int k = 0; k < 5; k++)
          mb->junk_bits[k] = akb_rand(g);
      }
      if (s->kind == SLICE_P) {
        int mv[2];
        mb->cls = AKB_MB_PSKIP;
        cs->cls = AKB_MB_PSKIP;
        skip_mv(&c, mv);
        set_motion(&c, mb, 0, 0, 16, 16, 0, mv);
      } else {
        mb->cls = AKB_MB_BSKIP;
        cs->cls = AKB_MB_BSKIP;
      }
      mb->qp = qp;
    } else {
      if (s->kind == SLICE_I || c.force_pcm || akb_chance(g, st->intra_rate))
        gen_intra(&c, mb, type_offset);
      else if (s->kind == SLICE_P)
        gen_p_inter(&c, mb);
      else
        gen_b_inter(&c, mb);

      if (mb->cls != AKB_MB_PCM && mb->cls != AKB_MB_I4 && mb->cls != AKB_MB_I8 && mb->cls != AKB_MB_I16) {
        mb->cbp_luma = akb_rand_range(g, 0, 15);
        mb->cbp_chroma = st->chroma_format ? akb_rand_range(g, 0, 2) : 0;
        if (st->steer) {
          mb->cbp_luma = 15;
          mb->cbp_chroma = st->chroma_format ? 2 : 0;
        }
        if (st->direct_only)
          mb->cbp_luma = mb->cbp_chroma = 0;
        if (st->chroma_dc_full && st->chroma_format && !mb->cbp_chroma)
          mb->cbp_chroma = 1;
        if (mb->cbp_luma && st->transform_8x8 && !small_sub_parts(s, mb) &&
            !(s->kind == SLICE_B && mb->mb_type == 0 && !st->direct_8x8_inference))
          mb->t8x8 = akb_chance(g, 0.5);

        /* neighbours alternate between the transform sizes */
        if (c.force_t8x8 >= 0) {
          if (!mb->cbp_luma)
            mb->cbp_luma = akb_rand_range(g, 1, 15);
          mb->t8x8 = !small_sub_parts(s, mb) && !(s->kind == SLICE_B && mb->mb_type == 0 && !st->direct_8x8_inference)
                         ? c.force_t8x8
                         : 0;
        }
      }
      if (mb->cls != AKB_MB_PCM && !st->light) {
        if (mb->cbp_luma || mb->cbp_chroma || mb->cls == AKB_MB_I16) {
          mb->qp_delta = choose_qp_delta(&c, qp);
          qp += mb->qp_delta;
        }
        /* above QP' 36 the decoder's 16-bit intermediates need smaller levels */
        g->high_qp = qp + 6 * (st->bit_depth - 8) > 36;
        gen_residual(&c, mb);
      }
      mb->qp = qp;
      if (akb_chance(g, g->cfg.junk_rate))
        fill_junk(g, s, mb);
    }
    cs->done = 0xffff;
    if (st->reconstructable && cur)
      akb_recon_mb(&st->seq, cur, state, c.addr, mb, refs, ref_count);
  }
}
