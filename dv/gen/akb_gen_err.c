/* Illegal records for the error cases, each placed before a legal slice */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_gen_priv.h"

static int stream_index(akb_gen *g, const akb_slice *s)
{
  return (int)(s->stream - g->streams);
}

static akb_record *copy_record(akb_gen *g, const akb_record *src, int stream)
{
  akb_record *r = akb_new_record(g, stream);
  for (int i = 0; i < src->count; i++) {
    akb_beat *b = akb_record_add(r);
    *b = src->beats[i];
    r->last[i] = src->last[i];
  }
  return r;
}

static akb_record *pack_copy(akb_gen *g, const akb_slice *s, int *mb_index)
{
  akb_record *r = akb_new_record(g, stream_index(g, s));
  akb_pack_slice(r, s, mb_index);
  return r;
}

/* A slice with its own macroblocks, for the caller to spoil and free */
static akb_slice copy_slice(const akb_slice *s)
{
  akb_slice copy = *s;
  copy.mbs = (akb_mb *)malloc(sizeof(akb_mb) * (size_t)s->mb_count);
  memcpy(copy.mbs, s->mbs, sizeof(akb_mb) * (size_t)s->mb_count);
  return copy;
}

static void truncate_at(akb_record *r, int beat)
{
  r->count = beat + 1;
  r->last[beat] = 1;
}

/* Beat offsets inside a macroblock record */
typedef struct {
  int luma;
  int chroma_dc;
  int chroma_ac;
  int total;
} mb_layout;

static mb_layout layout_of(const akb_slice *s, const akb_mb *mb)
{
  mb_layout l;
  int motion = 0;
  int inter = mb->cls == AKB_MB_P || mb->cls == AKB_MB_B;
  if (inter && !(s->kind == SLICE_B && mb->mb_type == 0))
    motion = 2 * (akb_mb_uses_list(s, mb, 0) + akb_mb_uses_list(s, mb, 1));
  int luma_beats = 0;
  for (int q = 0; q < 4; q++)
    luma_beats += 4 * ((mb->cbp_luma >> q) & 1);
  l.luma = 1 + motion + (mb->cls == AKB_MB_I16);
  l.chroma_dc = l.luma + luma_beats;
  l.chroma_ac = l.chroma_dc + (mb->cbp_chroma ? 2 : 0);
  l.total = l.chroma_ac + (mb->cbp_chroma == 2 ? 2 * (s->stream->chroma_format == 2 ? 8 : 4) : 0);
  return l;
}

static int type_offset(const akb_slice *s)
{
  return s->kind == SLICE_I ? 0 : (s->kind == SLICE_P ? 5 : 23);
}

/* An Intra 16x16 DC macroblock with every block present */
static void make_i16(akb_gen *g, const akb_slice *s, akb_mb *mb)
{
  const akb_stream *st = s->stream;
  memset(mb, 0, sizeof(*mb));
  mb->junk_cbp = -1;
  mb->cls = AKB_MB_I16;
  mb->i16_mode = 2;
  mb->cbp_luma = 15;
  mb->cbp_chroma = st->chroma_format ? 2 : 0;
  mb->mb_type = type_offset(s) + 1 + 2 + 4 * mb->cbp_chroma + 12;
  akb_gen_block_levels(g, st, mb->dc, 0, 16, 0);
  for (int k = 0; k < 16; k++)
    akb_gen_block_levels(g, st, mb->ac[k], 1, 16, 0);
  int chroma_blocks = st->chroma_format == 2 ? 8 : 4;
  for (int c = 0; c < 2 && st->chroma_format; c++) {
    akb_gen_block_levels(g, st, mb->cdc[c], 0, chroma_blocks, 0);
    for (int b = 0; b < chroma_blocks; b++)
      akb_gen_block_levels(g, st, mb->cac[c][b], 1, 16, 0);
  }
}

static int pick_mb(akb_gen *g, const akb_slice *s, int (*want)(const akb_slice *, const akb_mb *))
{
  int found[1024];
  int n = 0;
  for (int i = 0; i < s->mb_count && n < 1024; i++)
    if (want(s, &s->mbs[i]))
      found[n++] = i;
  return n ? found[akb_rand_range(g, 0, n - 1)] : -1;
}

static int want_coded(const akb_slice *s, const akb_mb *mb)
{
  (void)s;
  return !mb->skip;
}

static int want_cbp_header(const akb_slice *s, const akb_mb *mb)
{
  (void)s;
  return !mb->skip && mb->cls != AKB_MB_I16 && mb->cls != AKB_MB_PCM;
}

static int want_ref(const akb_slice *s, const akb_mb *mb)
{
  if (mb->skip || (mb->cls != AKB_MB_P && mb->cls != AKB_MB_B))
    return 0;
  if (s->kind == SLICE_P)
    return mb->mb_type != 4 && s->num_ref[0] > 1;
  return mb->mb_type != 0 && mb->mb_type != 22 &&
         ((akb_mb_uses_list(s, mb, 0) && s->num_ref[0] > 1) || (akb_mb_uses_list(s, mb, 1) && s->num_ref[1] > 1));
}

static int want_qp(const akb_slice *s, const akb_mb *mb)
{
  (void)s;
  return !mb->skip && mb->cls != AKB_MB_PCM && (mb->cbp_luma || mb->cbp_chroma || mb->cls == AKB_MB_I16);
}

static int want_no_8x8(const akb_slice *s, const akb_mb *mb)
{
  if (mb->skip || mb->cls == AKB_MB_PCM)
    return 0;
  if (mb->cls == AKB_MB_I16)
    return 1;
  if (!s->stream->transform_8x8)
    return 1;
  return (mb->cls == AKB_MB_P || mb->cls == AKB_MB_B) && mb->cbp_luma == 0;
}

static int want_level_beat(const akb_slice *s, const akb_mb *mb)
{
  (void)s;
  return !mb->skip && mb->cls != AKB_MB_PCM && ((mb->cls == AKB_MB_I16 && mb->cbp_luma) || mb->cbp_chroma);
}

static int want_8x8_sub(const akb_slice *s, const akb_mb *mb)
{
  return !mb->skip && ((s->kind == SLICE_P && mb->cls == AKB_MB_P && mb->mb_type >= 3) ||
                       (s->kind == SLICE_B && mb->cls == AKB_MB_B && mb->mb_type == 22));
}

static void error_kind(akb_gen *g, const akb_slice *s, const akb_record *legal, const int *mb_index)
{
  static const int bad_kinds[] = {0, 4, 7, 15};
  int stream = stream_index(g, s);
  int variant = akb_rand_range(g, 0, 2);
  if (variant == 0 || variant == 1) {
    akb_record *r = akb_new_record(g, stream);
    akb_beat *b = akb_record_add(r);
    if (variant == 0) {
      akb_bits_set(b, 0, 4, (uint64_t)bad_kinds[akb_rand_range(g, 0, 3)]);
      akb_bits_set(b, 4, 8, (uint64_t)s->stream->tag);
    } else {
      akb_bits_set(b, 0, 4, 3);
      akb_bits_set(b, 4, 1, 1);
    }
    r->last[0] = 1;
    return;
  }
  akb_record *r = copy_record(g, legal, stream);
  int k = akb_rand_range(g, 0, s->mb_count - 1);
  akb_bits_set(&r->beats[mb_index[k]], 0, 4, (uint64_t)bad_kinds[akb_rand_range(g, 0, 3)]);
  g->error_mb = k;
}

static void error_framing(akb_gen *g, const akb_slice *s, const akb_record *legal, const int *mb_index)
{
  int stream = stream_index(g, s);
  int variant = akb_rand_range(g, 0, 2);
  if (!strcmp(g->cfg.special, "descriptor_framing"))
    variant = 2;
  if (variant == 1) {
    akb_entry_list l;
    memset(&l, 0, sizeof(l));
    akb_sps_entries(s->stream, &l);
    akb_record *r = akb_new_record(g, stream);
    akb_pack_ps(r, s->stream->tag, 7, 3, &l);
    free(l.items);
    r->last[r->count - 1] = 0;
    truncate_at(r, akb_rand_range(g, 0, r->count - 2));
    return;
  }
  akb_record *r = copy_record(g, legal, stream);
  int candidates[1024];
  int n = 0;
  for (int i = 0; i < s->mb_count && n < 1024; i++) {
    int end = i + 1 < s->mb_count ? mb_index[i + 1] : legal->count;
    if (end - mb_index[i] > 1)
      candidates[n++] = i;
  }
  if (variant == 0 && n) {
    int i = candidates[akb_rand_range(g, 0, n - 1)];
    int end = i + 1 < s->mb_count ? mb_index[i + 1] : legal->count;
    truncate_at(r, akb_rand_range(g, mb_index[i], end - 2));
    g->error_mb = i;
  } else {
    truncate_at(r, akb_rand_range(g, 0, 1));
  }
}

static void error_unsupported(akb_gen *g, const akb_slice *s, const akb_record *legal)
{
  akb_record *r = copy_record(g, legal, stream_index(g, s));
  akb_beat *b = &r->beats[0];
  const akb_case *c = &g->cfg;
  int variant;
  if (!c->build_cabac && c->entropy)
    variant = akb_rand_range(g, 6, 7);
  else if (!c->build_8x8 && akb_chance(g, 0.5))
    variant = 10;
  else if (!c->build_422 && akb_chance(g, 0.5))
    variant = 11;
  else if (c->build_max_width < 512 && akb_chance(g, 0.5))
    variant = 5;
  else
    variant = akb_rand_range(g, 0, 7);
  r->variant = variant;
  switch (variant) {
  case 0: {
    static const int sp_si[] = {3, 4, 8, 9};
    akb_bits_set(b, 73, 4, (uint64_t)sp_si[akb_rand_range(g, 0, 3)]);
    break;
  }
  case 1:
    akb_bits_set(b, 145, 1, 1);
    break;
  case 2:
    akb_bits_set(b, 146, 1, 1);
    break;
  case 3:
    akb_bits_set(b, 27, 2, 3);
    break;
  case 4:
    akb_bits_set(b, akb_chance(g, 0.5) ? 29 : 32, 3, (uint64_t)akb_rand_range(g, 3, 7));
    break;
  case 5:
    if (c->build_max_width < 1024) {
      akb_bits_set(b, 35, 10, (uint64_t)akb_rand_range(g, c->build_max_width, 1023 < c->build_max_width + 8 ? 1023 : c->build_max_width + 8));
      akb_bits_set(b, 45, 10, 0);
      akb_bits_set(b, 55, 18, 0);
      break;
    }
    /* fall through */
  case 6:
  case 7:
    /* a CABAC slice is an error only when the build leaves CABAC out */
    if (!c->build_cabac) {
      akb_bits_set(b, 159, 1, 1);
      akb_bits_set(b, 160, 2, (uint64_t)(variant == 7 ? akb_rand_range(g, 0, 2) : 0));
    } else {
      akb_bits_set(b, 146, 1, 1);
    }
    break;
  case 10:
    akb_bits_set(b, 187, 1, 1);
    break;
  default:
    if (akb_chance(g, 0.5)) {
      akb_bits_set(b, 27, 2, 2);
    } else {
      akb_bits_set(b, 29, 3, (uint64_t)akb_rand_range(g, 1, 2));
      akb_bits_set(b, 32, 3, (uint64_t)akb_rand_range(g, 1, 2));
    }
    break;
  }
}

static void error_desc_field(akb_gen *g, const akb_slice *s, const akb_record *legal)
{
  akb_record *r = copy_record(g, legal, stream_index(g, s));
  akb_beat *b0 = &r->beats[0];
  akb_beat *b1 = &r->beats[1];
  const akb_stream *st = s->stream;
  int offset = 6 * (st->bit_depth - 8);
  int variant = akb_rand_range(g, 0, 12);
  r->variant = variant;
  switch (variant) {
  case 0:
    akb_bits_set(b0, 12, 5, akb_chance(g, 0.5) ? 2 : 20);
    break;
  case 1:
    akb_bits_set(b0, 12, 5, 5);
    akb_bits_set(b0, 17, 2, 0);
    break;
  case 2:
    akb_bits_set(b0, 73, 4, (uint64_t)akb_rand_range(g, 10, 15));
    break;
  case 3:
    akb_bits_set(b0, 55, 18, (uint64_t)(st->pic_size + akb_rand_range(g, 0, 3)));
    break;
  case 4:
    if (st->log2_max_frame_num < 16) {
      akb_bits_set(b0, 85, 16, (uint64_t)((1 << st->log2_max_frame_num) + akb_rand_range(g, 0, 3)));
      break;
    }
    /* fall through */
  case 5:
    akb_bits_set(b0, 101, 4, (uint64_t)akb_rand_range(g, 13, 15));
    break;
  case 6:
    akb_bits_set(b0, 121, 2, 3);
    break;
  case 7:
    if (st->poc_type == 0 && st->log2_max_poc_lsb < 16) {
      akb_bits_set(b0, 123, 16, (uint64_t)((1 << st->log2_max_poc_lsb) + akb_rand_range(g, 0, 3)));
      break;
    }
    /* fall through */
  case 8:
    akb_bits_set(b0, 162, 7, (uint64_t)(akb_chance(g, 0.5) ? 26 : (-(27 + offset)) & 0x7f));
    break;
  case 9:
    akb_bits_set(b0, 169, 7, (uint64_t)((51 - st->pic_init_qp + akb_rand_range(g, 1, 5)) & 0x7f));
    break;
  case 10:
    akb_bits_set(b0, 176, 1, 1);
    akb_bits_set(b0, 177, 2, 3);
    break;
  case 11:
    akb_bits_set(b0, 176, 1, 1);
    akb_bits_set(b0, 177, 2, 0);
    akb_bits_set(b0, akb_chance(g, 0.5) ? 179 : 183, 4, (uint64_t)(akb_chance(g, 0.5) ? 7 : 8 + akb_rand_range(g, 0, 1)));
    break;
  default:
    if (akb_chance(g, 0.5))
      akb_bits_set(b0, akb_rand_range(g, 199, 255), 1, 1);
    else
      akb_bits_set(b1, akb_rand_range(g, 96, 255), 1, 1);
    break;
  }
}

static void error_entry(akb_gen *g, const akb_slice *s)
{
  akb_slice copy = *s;
  akb_entry_list tail;
  memset(&tail, 0, sizeof(tail));
  for (int i = 0; i < s->tail.count; i++)
    akb_entry_add(&tail, s->tail.items[i].value, s->tail.items[i].width, s->tail.items[i].coding);
  if (!tail.count || akb_chance(g, 0.3))
    akb_entry_add(&tail, 0, 1, 0);
  copy.tail = tail;
  int e = akb_rand_range(g, 0, tail.count - 1);
  g->error_entry = e;
  akb_entry *en = &tail.items[e];
  int variant = akb_rand_range(g, 0, 7);
  int reserved_bit = -1;
  switch (variant) {
  case 0:
    en->coding = 3;
    break;
  case 1:
    en->coding = 0;
    en->width = 0;
    break;
  case 2:
    en->coding = 0;
    en->width = akb_rand_range(g, 33, 63);
    break;
  case 3:
    en->coding = 0;
    en->width = akb_rand_range(g, 1, 31);
    en->value = (1u << en->width) + (akb_rand(g) & ((1u << en->width) - 1));
    break;
  case 4:
    en->coding = akb_rand_range(g, 1, 2);
    en->width = akb_rand_range(g, 1, 32);
    break;
  case 5:
    en->coding = 1;
    en->width = 0;
    en->value = 0xffffffffu;
    break;
  case 6:
    en->coding = 2;
    en->width = 0;
    en->value = 0x80000000u;
    break;
  default:
    reserved_bit = akb_chance(g, 0.5) ? akb_rand_range(g, 38, 39) : akb_rand_range(g, 42, 63);
    break;
  }

  int *mb_index = (int *)calloc((size_t)s->mb_count + 1, sizeof(int));
  akb_record *r = pack_copy(g, &copy, mb_index);
  if (reserved_bit >= 0)
    akb_bits_set(&r->beats[2 + e / 4], 64 * (e % 4) + reserved_bit, 1, 1);
  free(mb_index);
  free(tail.items);
}

static void error_mb_addr(akb_gen *g, const akb_slice *s)
{
  akb_slice copy = *s;
  const akb_stream *st = s->stream;
  int m = akb_rand_range(g, 1, st->pic_size < 3 ? st->pic_size : 3);
  copy.first_mb = st->pic_size - m;
  copy.mb_count = m + akb_rand_range(g, 1, 2);
  copy.mbs = (akb_mb *)calloc((size_t)copy.mb_count, sizeof(akb_mb));
  for (int i = 0; i < copy.mb_count; i++) {
    if (s->kind == SLICE_I) {
      akb_mb *mb = &copy.mbs[i];
      mb->cls = AKB_MB_I16;
      mb->junk_cbp = -1;
      mb->i16_mode = 2;
      mb->mb_type = 3;
    } else {
      copy.mbs[i].skip = 1;
      copy.mbs[i].cls = s->kind == SLICE_P ? AKB_MB_PSKIP : AKB_MB_BSKIP;
    }
  }
  pack_copy(g, &copy, NULL);
  free(copy.mbs);
}

static void error_mb_type(akb_gen *g, const akb_slice *s, const akb_record *legal, const int *mb_index)
{
  akb_record *r = copy_record(g, legal, stream_index(g, s));
  int k;
  if (s->kind == SLICE_I) {
    k = akb_rand_range(g, 0, s->mb_count - 1);
    g->error_mb = k;
    akb_beat *h = &r->beats[mb_index[k]];
    if (akb_chance(g, 0.4))
      akb_bits_set(h, 4, 1, 1);
    else
      akb_bits_set(h, 5, 6, (uint64_t)akb_rand_range(g, 26, 63));
    return;
  }
  /* P_8x8ref0 exists only in CAVLC */
  k = s->stream->cabac && s->kind == SLICE_P ? pick_mb(g, s, want_8x8_sub) : -1;
  if (k >= 0 && akb_chance(g, 0.7)) {
    g->error_mb = k;
    akb_beat *h = &r->beats[mb_index[k]];
    akb_bits_set(h, 4, 1, 0);
    akb_bits_set(h, 5, 6, 4);
    r->variant = 1;
    return;
  }
  k = pick_mb(g, s, want_8x8_sub);
  if (k >= 0 && akb_chance(g, 0.5)) {
    g->error_mb = k;
    int first_bad = s->kind == SLICE_P ? 4 : 13;
    akb_bits_set(&r->beats[mb_index[k]], 25 + 4 * akb_rand_range(g, 0, 3), 4,
                 (uint64_t)akb_rand_range(g, first_bad, 15));
    return;
  }
  k = akb_rand_range(g, 0, s->mb_count - 1);
  g->error_mb = k;
  akb_beat *h = &r->beats[mb_index[k]];
  akb_bits_set(h, 4, 1, 0);
  akb_bits_set(h, 5, 6, (uint64_t)akb_rand_range(g, s->kind == SLICE_P ? 31 : 49, 63));
}

static int (*const field_wants[5])(const akb_slice *, const akb_mb *) = {want_cbp_header, want_ref, want_qp,
                                                                         want_coded, want_no_8x8};

static void error_mb_field(akb_gen *g, const akb_slice *s, const akb_record *legal, const int *mb_index)
{
  const akb_stream *st = s->stream;
  int offset = 6 * (st->bit_depth - 8);
  for (int attempt = 0; attempt < 20; attempt++) {
    int variant = akb_rand_range(g, 0, 4);
    int k = pick_mb(g, s, field_wants[variant]);
    if (k < 0)
      continue;
    g->error_mb = k;
    akb_record *r = copy_record(g, legal, stream_index(g, s));
    akb_beat *h = &r->beats[mb_index[k]];
    switch (variant) {
    case 0:
      akb_bits_set(h, 16, 2, st->chroma_format ? 3 : (uint64_t)akb_rand_range(g, 1, 3));
      break;
    case 1: {
      const akb_mb *mb = &s->mbs[k];
      int list = akb_mb_uses_list(s, mb, 0) && s->num_ref[0] > 1 ? 0 : 1;
      int part = 0;
      if (s->kind == SLICE_B && akb_part_count(s, mb) == 2 && !((akb_b_part_pred(mb->mb_type, 0) >> list) & 1))
        part = 1;
      akb_bits_set(h, (list ? 127 : 107) + 5 * part, 5, (uint64_t)akb_rand_range(g, s->num_ref[list], 31));
      break;
    }
    case 2: {
      int bad = akb_chance(g, 0.5) ? -(27 + offset / 2) : 26 + offset / 2;
      akb_bits_set(h, 18, 7, (uint64_t)bad & 0x7f);
      break;
    }
    case 3:
      akb_bits_set(h, akb_rand_range(g, 147, 255), 1, 1);
      break;
    default:
      akb_bits_set(h, 11, 1, 1);
      break;
    }
    return;
  }
  /* no macroblock fits: an Intra 16x16 one with the 8x8 flag */
  akb_slice copy = copy_slice(s);
  int k = akb_rand_range(g, 0, s->mb_count - 1);
  g->error_mb = k;
  make_i16(g, s, &copy.mbs[k]);
  int *mb_index2 = (int *)calloc((size_t)s->mb_count + 1, sizeof(int));
  akb_record *r = pack_copy(g, &copy, mb_index2);
  akb_bits_set(&r->beats[mb_index2[k]], 11, 1, 1);
  free(mb_index2);
  free(copy.mbs);
}

static void error_level(akb_gen *g, const akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_slice copy = copy_slice(s);
  int k = pick_mb(g, s, want_level_beat);
  if (k < 0) {
    k = akb_rand_range(g, 0, s->mb_count - 1);
    make_i16(g, s, &copy.mbs[k]);
  }
  g->error_mb = k;
  int *mb_index = (int *)calloc((size_t)s->mb_count + 1, sizeof(int));
  akb_record *r = pack_copy(g, &copy, mb_index);
  const akb_mb *mb = &copy.mbs[k];
  mb_layout l = layout_of(&copy, mb);
  int chroma_blocks = st->chroma_format == 2 ? 8 : 4;
  int base = mb_index[k];
  int options[3];
  int n = 0;
  if (mb->cls == AKB_MB_I16 && mb->cbp_luma)
    options[n++] = 0;
  if (mb->cbp_chroma)
    options[n++] = 1;
  if (mb->cbp_chroma == 2)
    options[n++] = 2;
  int value = akb_rand_range(g, 1, 100) * (akb_chance(g, 0.5) ? -1 : 1);
  switch (options[akb_rand_range(g, 0, n - 1)]) {
  case 0:
    akb_bits_set(&r->beats[base + l.luma + akb_rand_range(g, 0, 15)], 0, 16, (uint64_t)(uint16_t)value);
    break;
  case 1:
    akb_bits_set(&r->beats[base + l.chroma_dc + akb_rand_range(g, 0, 1)], 16 * akb_rand_range(g, chroma_blocks, 15),
                 16, (uint64_t)(uint16_t)value);
    break;
  default:
    akb_bits_set(&r->beats[base + l.chroma_ac + akb_rand_range(g, 0, 2 * chroma_blocks - 1)], 0, 16,
                 (uint64_t)(uint16_t)value);
    break;
  }
  free(mb_index);
  free(copy.mbs);
}

static void error_pcm(akb_gen *g, const akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_slice copy = copy_slice(s);
  int k = akb_rand_range(g, 0, s->mb_count - 1);
  akb_mb *mb = &copy.mbs[k];
  g->error_mb = k;
  memset(mb, 0, sizeof(*mb));
  mb->junk_cbp = -1;
  mb->cls = AKB_MB_PCM;
  mb->mb_type = type_offset(s) + 25;
  int n = 256 + (st->chroma_format ? 2 * 64 * (st->chroma_format == 2 ? 2 : 1) : 0);
  for (int i = 0; i < n; i++)
    mb->pcm[i] = (uint16_t)akb_rand_range(g, 0, (1 << st->bit_depth) - 1);
  mb->pcm[akb_rand_range(g, 0, n - 1)] = (uint16_t)akb_rand_range(g, 1 << st->bit_depth, 65535);
  pack_copy(g, &copy, NULL);
  free(copy.mbs);
}

static int want_8x8_coded(const akb_slice *s, const akb_mb *mb)
{
  (void)s;
  return !mb->skip && mb->t8x8 && mb->cbp_luma;
}

/* A coded 8x8 quadrant without a nonzero level in a CABAC slice. A slice of
   another stream is turned into one at its first macroblock, so nothing before
   it can break a CABAC rule first. */
static void error_empty_8x8(akb_gen *g, const akb_slice *s)
{
  int native = s->stream->cabac && s->stream->transform_8x8;
  akb_slice copy = copy_slice(s);
  int k = native ? pick_mb(g, s, want_8x8_coded) : 0;
  if (k < 0 || !native) {
    k = native ? akb_rand_range(g, 0, s->mb_count - 1) : 0;
    akb_mb *mb = &copy.mbs[k];
    memset(mb, 0, sizeof(*mb));
    mb->junk_cbp = -1;
    mb->cls = AKB_MB_I8;
    mb->mb_type = type_offset(s);
    mb->t8x8 = 1;
    mb->cbp_luma = 1 << akb_rand_range(g, 0, 3);
    mb->chroma_mode = 0;
    for (int i = 0; i < 4; i++)
      mb->prev_flag[i] = 1;
  }
  g->error_mb = k;
  akb_mb *mb = &copy.mbs[k];
  int coded[4];
  int n = 0;
  for (int q = 0; q < 4; q++)
    if ((mb->cbp_luma >> q) & 1)
      coded[n++] = q;
  memset(mb->l8[coded[akb_rand_range(g, 0, n - 1)]], 0, sizeof(mb->l8[0]));
  akb_record *r = pack_copy(g, &copy, NULL);
  akb_bits_set(&r->beats[0], 159, 1, 1);
  akb_bits_set(&r->beats[0], 187, 1, 1);
  free(copy.mbs);
}

/* Any level of the macroblock beyond limit */
static int level_above(const akb_mb *mb, int limit)
{
  const int16_t *all[5] = {mb->dc, &mb->ac[0][0], &mb->l8[0][0], &mb->cdc[0][0], &mb->cac[0][0][0]};
  const int sizes[5] = {16, 256, 256, 16, 256};
  if (mb->skip || mb->cls == AKB_MB_PCM)
    return 0;
  for (int a = 0; a < 5; a++)
    for (int i = 0; i < sizes[a]; i++)
      if (all[a][i] > limit || all[a][i] < -limit)
        return 1;
  return 0;
}

static void error_level_prefix(akb_gen *g, const akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_slice copy = copy_slice(s);
  int k = akb_rand_range(g, 0, s->mb_count - 1);
  make_i16(g, s, &copy.mbs[k]);
  g->error_mb = k;
  for (int i = 0; i < k; i++)
    if (level_above(&copy.mbs[i], 2063))
      g->error_mb = -1;
  int v = akb_rand_range(g, 2600, 32767);
  copy.mbs[k].dc[akb_rand_range(g, 0, 15)] = (int16_t)(akb_chance(g, 0.5) ? -v : v);
  int *mb_index = (int *)malloc(sizeof(int) * (size_t)s->mb_count);
  akb_record *r = pack_copy(g, &copy, mb_index);
  akb_bits_set(&r->beats[0], 159, 1, 0);
  /* With special = coder_then_ingress a later macroblock of the same slice
     also gets an illegal mb_type, so the slice meets the coder's error and
     then an ingress error. */
  if (!strcmp(g->cfg.special, "coder_then_ingress") && k + 1 < s->mb_count) {
    int j = akb_rand_range(g, k + 1, s->mb_count - 1);
    akb_beat *h = &r->beats[mb_index[j]];
    akb_bits_set(h, 4, 1, 0);
    akb_bits_set(h, 5, 6, 63);
  }
  free(mb_index);
  if (st->profile != 66 && st->profile != 77 && st->profile != 88) {
    static const int limited[] = {66, 77, 88};
    akb_bits_set(&r->beats[0], 19, 8, (uint64_t)limited[akb_rand_range(g, 0, 2)]);
  }
  free(copy.mbs);
}

static void error_ps_header(akb_gen *g, const akb_slice *s)
{
  static const int bad_types[] = {0, 1, 5, 6, 9, 31};
  akb_entry_list l;
  memset(&l, 0, sizeof(l));
  akb_sps_entries(s->stream, &l);
  akb_record *r = akb_new_record(g, stream_index(g, s));
  int variant = akb_rand_range(g, 0, 2);
  if (variant == 1)
    l.count = 0;
  akb_pack_ps(r, s->stream->tag, 7, 3, &l);
  if (variant == 0)
    akb_bits_set(&r->beats[0], 12, 5, (uint64_t)bad_types[akb_rand_range(g, 0, 5)]);
  else if (variant == 2)
    akb_bits_set(&r->beats[0], akb_chance(g, 0.5) ? akb_rand_range(g, 19, 31) : akb_rand_range(g, 42, 255), 1, 1);
  free(l.items);
}

void akb_make_error(akb_gen *g, int code, const akb_slice *s, const akb_record *legal, const int *mb_index)
{
  int first = g->record_count;
  g->error_mb = -1;
  g->error_entry = -1;
  switch (code) {
  case ERR_KIND:
    error_kind(g, s, legal, mb_index);
    break;
  case ERR_FRAMING:
    error_framing(g, s, legal, mb_index);
    break;
  case ERR_UNSUPPORTED:
    error_unsupported(g, s, legal);
    break;
  case ERR_EMPTY_8X8:
    if (g->cfg.build_cabac)
      error_empty_8x8(g, s);
    else
      akb_bits_set(&copy_record(g, legal, stream_index(g, s))->beats[0], 159, 1, 1);
    break;
  case ERR_DESC_FIELD:
    error_desc_field(g, s, legal);
    break;
  case ERR_ENTRY:
    error_entry(g, s);
    break;
  case ERR_MB_ADDR:
    error_mb_addr(g, s);
    break;
  case ERR_MB_TYPE:
    error_mb_type(g, s, legal, mb_index);
    break;
  case ERR_MB_FIELD:
    error_mb_field(g, s, legal, mb_index);
    break;
  case ERR_LEVEL:
    error_level(g, s);
    break;
  case ERR_PCM_SAMPLE:
    error_pcm(g, s);
    break;
  case ERR_LEVEL_PREFIX:
    error_level_prefix(g, s);
    break;
  default:
    error_ps_header(g, s);
    break;
  }
  for (int i = first; i < g->record_count; i++) {
    g->records[i].error = code;
    g->records[i].error_mb = g->error_mb;
    g->records[i].error_entry = g->error_entry;
  }
}
