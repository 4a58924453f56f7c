/* Content model and quantizer of the system scenario */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "akb_sys_content.h"

struct sys_content {
  sys_content_cfg cfg;
  uint64_t seed;
  uint64_t walk;
  int pic_size;
  int bit_depth;
  int picture;
  int pic_type;
  double scene;
  double *mb_scale;
};

/* The scene never leaves 1/8 to 8 times the configured complexity. A free
   walk with cuts in both directions wanders off over a few hundred pictures
   and would leave the rate control nothing it can meet. */
#define SCENE_RANGE 3.0

static uint64_t splitmix(uint64_t *state)
{
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

/* uniform in (0, 1) */
static double uniform(uint64_t *state)
{
  return ((double)(splitmix(state) >> 11) + 0.5) / 9007199254740992.0;
}

static double gaussian(uint64_t *state)
{
  double u = uniform(state);
  double v = uniform(state);
  return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

/* Generator state of one block, from its place only */
static uint64_t block_state(const sys_content *c, int mb_addr, int block)
{
  uint64_t state = c->seed;
  uint64_t key = ((uint64_t)(uint32_t)c->picture << 32) ^ ((uint64_t)(uint32_t)mb_addr << 8) ^ (uint64_t)(block + 1);
  state ^= splitmix(&key);
  splitmix(&state);
  return state;
}

sys_content *sys_content_new(const sys_content_cfg *cfg, uint64_t seed, int width_mbs, int height_mbs,
                             int bit_depth)
{
  sys_content *c = (sys_content *)calloc(1, sizeof(*c));
  if (!c)
    return NULL;
  c->cfg = *cfg;
  c->seed = seed;
  c->walk = seed ^ 0x5851f42d4c957f2dull;
  c->pic_size = width_mbs * height_mbs;
  c->bit_depth = bit_depth;
  c->scene = log2(cfg->complexity > 0.0 ? cfg->complexity : 1.0);
  c->mb_scale = (double *)calloc((size_t)(c->pic_size > 0 ? c->pic_size : 1), sizeof(double));
  if (!c->mb_scale) {
    free(c);
    return NULL;
  }
  return c;
}

void sys_content_free(sys_content *c)
{
  if (!c)
    return;
  free(c->mb_scale);
  free(c);
}

void sys_content_picture(sys_content *c, int pic_type)
{
  const sys_content_cfg *cfg = &c->cfg;
  double home = log2(cfg->complexity > 0.0 ? cfg->complexity : 1.0);

  /* scene walk and cuts */
  if (c->picture > 0) {
    c->scene += cfg->drift * gaussian(&c->walk);
    if (uniform(&c->walk) < cfg->cut_rate) {
      double factor = cfg->cut_min + (cfg->cut_max - cfg->cut_min) * uniform(&c->walk);
      double step = log2(factor > 1.0 ? factor : 1.0);
      c->scene += uniform(&c->walk) < 0.5 ? step : -step;
    }
    if (c->scene > home + SCENE_RANGE)
      c->scene = 2.0 * (home + SCENE_RANGE) - c->scene;
    if (c->scene < home - SCENE_RANGE)
      c->scene = 2.0 * (home - SCENE_RANGE) - c->scene;
  }
  c->picture++;
  c->pic_type = pic_type;

  /* macroblock scales */
  for (int a = 0; a < c->pic_size; a++) {
    uint64_t state = block_state(c, a, -1);
    c->mb_scale[a] = exp2(c->scene + cfg->mb_spread * gaussian(&state));
  }
}

uint32_t sys_content_activity(const sys_content *c, int mb_addr)
{
  if (mb_addr < 0 || mb_addr >= c->pic_size)
    return 0;
  double a = c->mb_scale[mb_addr] * c->mb_scale[mb_addr];
  if (a < 1.0)
    return 1;
  if (a > 65535.0)
    return 65535;
  return (uint32_t)lround(a);
}

typedef struct {
  const sys_content *content;
  int mb_addr;
  double step;
  double rounding;
  int limit;
} quantizer;

/* Laplacian coefficients of one block, standard deviation sigma / (1 + n /
   spread) at scan position n, quantized into levels[start..end-1] */
static int quantize_block(const quantizer *q, int block, int16_t *levels, int start, int end, double sigma,
                          double spread)
{
  uint64_t state = block_state(q->content, q->mb_addr, block);
  int nonzero = 0;
  for (int n = start; n < end; n++) {
    double b = sigma / (1.0 + n / spread) / 1.4142135623730951;
    double magnitude = -b * log(uniform(&state));
    int negative = uniform(&state) < 0.5;
    double level = floor(magnitude / q->step + q->rounding);
    if (level > q->limit)
      level = q->limit;
    levels[n] = (int16_t)(negative ? -level : level);
    nonzero |= level != 0.0;
  }
  return nonzero;
}

/* block numbers of the generator, one per transform block */
enum { BLOCK_LUMA = 0, BLOCK_LUMA8 = 16, BLOCK_DC = 20, BLOCK_CHROMA_DC = 21, BLOCK_CHROMA_AC = 23 };

int sys_content_quantize(sys_content *c, const akb_slice *s, akb_mb *mb, int mb_addr, int qp, int *qp_pred)
{
  const akb_stream *st = s->stream;
  int offset = 6 * (st->bit_depth - 8);
  if (qp < -offset)
    qp = -offset;
  if (qp > 51)
    qp = 51;

  /* no mb_qp_delta, no residual */
  if (mb->skip || mb->cls == AKB_MB_PCM || mb_addr < 0 || mb_addr >= c->pic_size) {
    mb->qp = *qp_pred;
    return 0;
  }

  int intra = mb->cls == AKB_MB_I4 || mb->cls == AKB_MB_I8 || mb->cls == AKB_MB_I16;
  double scale = c->mb_scale[mb_addr] * exp2(st->bit_depth - 8);
  if (intra)
    scale *= c->cfg.intra_factor;
  if (c->pic_type == 2)
    scale *= c->cfg.b_factor;
  quantizer q;
  q.content = c;
  q.mb_addr = mb_addr;
  q.step = 0.625 * exp2((qp + offset) / 6.0);
  q.rounding = intra ? 1.0 / 3.0 : 1.0 / 6.0;
  q.limit = st->level_limit < 32767 ? st->level_limit : 32767;

  memset(mb->dc, 0, sizeof(mb->dc));
  memset(mb->ac, 0, sizeof(mb->ac));
  memset(mb->l8, 0, sizeof(mb->l8));
  memset(mb->cdc, 0, sizeof(mb->cdc));
  memset(mb->cac, 0, sizeof(mb->cac));

  /* luma */
  mb->cbp_luma = 0;
  if (mb->cls == AKB_MB_I16) {
    quantize_block(&q, BLOCK_DC, mb->dc, 0, 16, 2.0 * scale, 1.0);
    int ac = 0;
    for (int b = 0; b < 16; b++)
      ac |= quantize_block(&q, BLOCK_LUMA + b, mb->ac[b], 1, 16, scale, 1.0);
    mb->cbp_luma = ac ? 15 : 0;
  } else if (mb->t8x8) {
    for (int k = 0; k < 4; k++)
      if (quantize_block(&q, BLOCK_LUMA8 + k, mb->l8[k], 0, 64, 2.0 * scale, 2.0))
        mb->cbp_luma |= 1 << k;
  } else {
    for (int b = 0; b < 16; b++)
      if (quantize_block(&q, BLOCK_LUMA + b, mb->ac[b], 0, 16, scale, 1.0))
        mb->cbp_luma |= 1 << (b / 4);
  }

  /* chroma */
  mb->cbp_chroma = 0;
  if (st->chroma_format) {
    int blocks = st->chroma_format == 2 ? 8 : 4;
    int dc = 0;
    int ac = 0;
    for (int comp = 0; comp < 2; comp++) {
      dc |= quantize_block(&q, BLOCK_CHROMA_DC + comp, mb->cdc[comp], 0, blocks, scale, 1.0);
      for (int b = 0; b < blocks; b++)
        ac |= quantize_block(&q, BLOCK_CHROMA_AC + 8 * comp + b, mb->cac[comp][b], 1, 16, 0.5 * scale, 1.0);
    }
    mb->cbp_chroma = ac ? 2 : (dc ? 1 : 0);
  }

  /* legal header for the new pattern */
  if (!intra && !mb->cbp_luma)
    mb->t8x8 = 0;
  if (mb->cls == AKB_MB_I16) {
    int type_offset = s->kind == SLICE_I ? 0 : (s->kind == SLICE_P ? 5 : 23);
    mb->mb_type = type_offset + 1 + mb->i16_mode + 4 * mb->cbp_chroma + (mb->cbp_luma ? 12 : 0);
  }

  /* mb_qp_delta, wrapped into -(26 + QpBdOffsetY / 2) .. 25 + QpBdOffsetY / 2 */
  if (!mb->cbp_luma && !mb->cbp_chroma && mb->cls != AKB_MB_I16) {
    mb->qp_delta = 0;
    mb->qp = *qp_pred;
    return 0;
  }
  int span = 52 + offset;
  int low = -(26 + offset / 2);
  int delta = qp - *qp_pred;
  delta = ((delta - low) % span + span) % span + low;
  mb->qp_delta = delta;
  mb->qp = qp;
  *qp_pred = qp;
  return 1;
}
