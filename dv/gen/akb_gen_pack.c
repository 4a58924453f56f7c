/* Record packing: parameter sets, slice descriptors and macroblocks */
#include <stdlib.h>
#include <string.h>

#include "akb_gen_priv.h"

const int akb_sub_first_blk[4][4] = {{0, 0, 0, 0}, {0, 2, 0, 0}, {0, 1, 0, 0}, {0, 1, 2, 3}};
const int akb_sub_part_count[4] = {1, 2, 2, 4};

/* prediction of the two partitions of B 16x8 and 8x16, 1 L0, 2 L1, 3 Bi */
static const int b_pair_pred[9][2] = {
  {1, 1}, {2, 2}, {1, 2}, {2, 1}, {1, 3}, {2, 3}, {3, 1}, {3, 2}, {3, 3}
};

static const int b_sub_pred[13] = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};

int akb_b_part_pred(int mb_type, int part)
{
  if (mb_type >= 1 && mb_type <= 3)
    return mb_type;
  if (mb_type >= 4 && mb_type <= 21)
    return b_pair_pred[(mb_type - 4) / 2][part];
  return 0;
}

int akb_b_sub_pred(int sub_type) { return b_sub_pred[sub_type]; }

int akb_sub_shape(int kind, int sub_type)
{
  if (kind == SLICE_P)
    return sub_type;
  if (sub_type <= 3)
    return 0;
  if (sub_type <= 9)
    return (sub_type & 1) ? 2 : 1;
  return 3;
}

int akb_part_count(const akb_slice *s, const akb_mb *mb)
{
  int t = mb->mb_type;
  if (s->kind == SLICE_P) {
    if (t == 0)
      return 1;
    return t <= 2 ? 2 : 4;
  }
  if (t <= 3)
    return 1;
  return t <= 21 ? 2 : 4;
}

int akb_mb_uses_list(const akb_slice *s, const akb_mb *mb, int list)
{
  if (mb->skip || mb->cls != (s->kind == SLICE_P ? AKB_MB_P : AKB_MB_B))
    return 0;
  if (s->kind == SLICE_P)
    return list == 0;
  int mask = 0;
  if (mb->mb_type == 22) {
    for (int i = 0; i < 4; i++)
      mask |= b_sub_pred[mb->sub_type[i]];
  } else {
    for (int i = 0; i < akb_part_count(s, mb); i++)
      mask |= akb_b_part_pred(mb->mb_type, i);
  }
  return (mask >> list) & 1;
}

void akb_record_init(akb_record *r, int stream)
{
  memset(r, 0, sizeof(*r));
  r->stream = stream;
  r->error_mb = -1;
  r->error_entry = -1;
}

akb_beat *akb_record_add(akb_record *r)
{
  if (r->count == r->cap) {
    r->cap = r->cap ? r->cap * 2 : 16;
    r->beats = (akb_beat *)realloc(r->beats, sizeof(akb_beat) * r->cap);
    r->last = (uint8_t *)realloc(r->last, r->cap);
  }
  memset(&r->beats[r->count], 0, sizeof(akb_beat));
  r->last[r->count] = 0;
  return &r->beats[r->count++];
}

void akb_bits_set(akb_beat *b, int lo, int width, uint64_t value)
{
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    uint32_t m = 1u << (bit & 31);
    if ((value >> i) & 1)
      b->w[bit >> 5] |= m;
    else
      b->w[bit >> 5] &= ~m;
  }
}

uint64_t akb_bits_get(const akb_beat *b, int lo, int width)
{
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    v |= (uint64_t)((b->w[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return v;
}

void akb_entry_add(akb_entry_list *l, uint32_t value, int width, int coding)
{
  if (l->count == l->cap) {
    l->cap = l->cap ? l->cap * 2 : 16;
    l->items = (akb_entry *)realloc(l->items, sizeof(akb_entry) * l->cap);
  }
  l->items[l->count].value = value;
  l->items[l->count].width = width;
  l->items[l->count].coding = coding;
  l->count++;
}

static void pack_entries(akb_record *r, const akb_entry_list *l)
{
  akb_beat *b = NULL;
  for (int e = 0; e < l->count; e++) {
    if (e % 4 == 0)
      b = akb_record_add(r);
    int lo = 64 * (e % 4);
    akb_bits_set(b, lo, 32, l->items[e].value);
    akb_bits_set(b, lo + 32, 6, (uint64_t)l->items[e].width);
    akb_bits_set(b, lo + 40, 2, (uint64_t)l->items[e].coding);
  }
}

void akb_pack_ps(akb_record *r, int tag, int nal_type, int nal_ref_idc, const akb_entry_list *entries)
{
  akb_beat *h = akb_record_add(r);
  akb_bits_set(h, 0, 4, 1);
  akb_bits_set(h, 4, 8, (uint64_t)tag);
  akb_bits_set(h, 12, 5, (uint64_t)nal_type);
  akb_bits_set(h, 17, 2, (uint64_t)nal_ref_idc);
  akb_bits_set(h, 32, 10, (uint64_t)entries->count);
  pack_entries(r, entries);
  r->last[r->count - 1] = 1;
}

static void set_signed(akb_beat *b, int lo, int width, int value)
{
  akb_bits_set(b, lo, width, (uint64_t)(int64_t)value & ((1ull << width) - 1));
}

void akb_pack_slice_head(akb_record *r, const akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_beat *b0 = akb_record_add(r);
  akb_bits_set(b0, 0, 4, 2);
  akb_bits_set(b0, 4, 8, (uint64_t)st->tag);
  akb_bits_set(b0, 12, 5, s->idr ? 5 : 1);
  akb_bits_set(b0, 17, 2, (uint64_t)s->nal_ref_idc);
  akb_bits_set(b0, 19, 8, (uint64_t)st->profile);
  akb_bits_set(b0, 27, 2, (uint64_t)st->chroma_format);
  akb_bits_set(b0, 29, 3, (uint64_t)(st->bit_depth - 8));
  akb_bits_set(b0, 32, 3, (uint64_t)(st->bit_depth - 8));
  akb_bits_set(b0, 35, 10, (uint64_t)(st->width_mbs - 1));
  akb_bits_set(b0, 45, 10, (uint64_t)(st->height_mbs - 1));
  akb_bits_set(b0, 55, 18, (uint64_t)s->first_mb);
  akb_bits_set(b0, 73, 4, (uint64_t)s->slice_type);
  akb_bits_set(b0, 77, 8, (uint64_t)st->pps_id);
  akb_bits_set(b0, 85, 16, (uint64_t)s->frame_num);
  akb_bits_set(b0, 101, 4, (uint64_t)(st->log2_max_frame_num - 4));
  akb_bits_set(b0, 105, 16, (uint64_t)s->idr_pic_id);
  akb_bits_set(b0, 121, 2, (uint64_t)st->poc_type);
  akb_bits_set(b0, 123, 16, (uint64_t)s->poc_lsb);
  akb_bits_set(b0, 139, 4, (uint64_t)(st->log2_max_poc_lsb - 4));
  akb_bits_set(b0, 143, 1, (uint64_t)st->bottom_field_pic_order);
  akb_bits_set(b0, 144, 1, (uint64_t)st->delta_poc_always_zero);
  akb_bits_set(b0, 147, 1, (uint64_t)s->direct_spatial);
  akb_bits_set(b0, 148, 1, (uint64_t)s->override_flag);
  akb_bits_set(b0, 149, 5, (uint64_t)(s->num_ref[0] - 1));
  akb_bits_set(b0, 154, 5, (uint64_t)(s->num_ref[1] - 1));
  akb_bits_set(b0, 159, 1, (uint64_t)st->cabac);
  akb_bits_set(b0, 160, 2, (uint64_t)s->cabac_init_idc);
  set_signed(b0, 162, 7, st->pic_init_qp - 26);
  set_signed(b0, 169, 7, s->slice_qp - st->pic_init_qp);
  akb_bits_set(b0, 176, 1, (uint64_t)st->deblock_control);
  akb_bits_set(b0, 177, 2, (uint64_t)s->disable_deblock);
  set_signed(b0, 179, 4, s->alpha_offset);
  set_signed(b0, 183, 4, s->beta_offset);
  akb_bits_set(b0, 187, 1, (uint64_t)st->transform_8x8);
  akb_bits_set(b0, 188, 1, (uint64_t)st->direct_8x8_inference);
  akb_bits_set(b0, 189, 10, (uint64_t)s->tail.count);

  akb_beat *b1 = akb_record_add(r);
  set_signed(b1, 0, 32, s->delta_poc_bottom);
  set_signed(b1, 32, 32, s->delta_poc[0]);
  set_signed(b1, 64, 32, s->delta_poc[1]);

  pack_entries(r, &s->tail);
}

void akb_pack_slice(akb_record *r, const akb_slice *s, int *mb_beat_index)
{
  akb_pack_slice_head(r, s);
  for (int i = 0; i < s->mb_count; i++) {
    if (mb_beat_index)
      mb_beat_index[i] = r->count;
    akb_pack_mb(r, s, &s->mbs[i]);
  }
  r->last[r->count - 1] = 1;
}

static void pack_levels(akb_record *r, const int16_t *levels, int count)
{
  akb_beat *b = akb_record_add(r);
  for (int n = 0; n < count; n++)
    akb_bits_set(b, 16 * n, 16, (uint16_t)levels[n]);
}

void akb_pack_mb(akb_record *r, const akb_slice *s, const akb_mb *mb)
{
  const akb_stream *st = s->stream;
  akb_beat *h = akb_record_add(r);
  akb_bits_set(h, 0, 4, 3);
  if (mb->skip) {
    akb_bits_set(h, 4, 1, 1);
    if (mb->junk_skip)
      for (int i = 0; i < 5; i++)
        akb_bits_set(h, 5 + 32 * i, i < 4 ? 32 : 14, mb->junk_bits[i]);
    return;
  }
  akb_bits_set(h, 5, 6, (uint64_t)mb->mb_type);
  akb_bits_set(h, 11, 1, (uint64_t)mb->t8x8);
  if (mb->cls == AKB_MB_I16 && mb->junk_cbp >= 0) {
    akb_bits_set(h, 12, 6, (uint64_t)mb->junk_cbp);
  } else {
    akb_bits_set(h, 12, 4, (uint64_t)mb->cbp_luma);
    akb_bits_set(h, 16, 2, (uint64_t)mb->cbp_chroma);
  }
  set_signed(h, 18, 7, mb->qp_delta);
  for (int i = 0; i < 4; i++)
    akb_bits_set(h, 25 + 4 * i, 4, (uint64_t)mb->sub_type[i]);
  for (int i = 0; i < 16; i++) {
    akb_bits_set(h, 41 + i, 1, (uint64_t)mb->prev_flag[i]);
    akb_bits_set(h, 57 + 3 * i, 3, (uint64_t)mb->rem_mode[i]);
  }
  akb_bits_set(h, 105, 2, (uint64_t)mb->chroma_mode);
  for (int i = 0; i < 4; i++) {
    akb_bits_set(h, 107 + 5 * i, 5, (uint64_t)mb->ref_idx[0][i]);
    akb_bits_set(h, 127 + 5 * i, 5, (uint64_t)mb->ref_idx[1][i]);
  }

  int chroma_blocks = st->chroma_format == 2 ? 8 : 4;

  /* I_PCM samples */
  if (mb->cls == AKB_MB_PCM) {
    int n = 256 + (st->chroma_format ? 2 * 64 * (st->chroma_format == 2 ? 2 : 1) : 0);
    for (int i = 0; i < n; i += 16) {
      akb_beat *b = akb_record_add(r);
      for (int k = 0; k < 16; k++)
        akb_bits_set(b, 16 * k, 16, mb->pcm[i + k]);
    }
    return;
  }

  /* motion beats */
  int inter = mb->cls == AKB_MB_P || mb->cls == AKB_MB_B;
  if (inter && !(s->kind == SLICE_B && mb->mb_type == 0)) {
    for (int list = 0; list < 2; list++) {
      if (!akb_mb_uses_list(s, mb, list))
        continue;
      for (int half = 0; half < 2; half++) {
        akb_beat *b = akb_record_add(r);
        for (int n = 0; n < 8; n++) {
          int blk = half * 8 + n;
          akb_bits_set(b, 32 * n, 16, (uint16_t)mb->mvd[list][blk][0]);
          akb_bits_set(b, 32 * n + 16, 16, (uint16_t)mb->mvd[list][blk][1]);
        }
      }
    }
  }

  /* residual beats */
  if (mb->cls == AKB_MB_I16)
    pack_levels(r, mb->dc, 16);
  for (int q = 0; q < 4; q++) {
    if (!((mb->cbp_luma >> q) & 1))
      continue;
    for (int k = 0; k < 4; k++) {
      if (mb->t8x8)
        pack_levels(r, &mb->l8[q][16 * k], 16);
      else
        pack_levels(r, mb->ac[4 * q + k], 16);
    }
  }
  if (mb->cbp_chroma) {
    pack_levels(r, mb->cdc[0], chroma_blocks);
    pack_levels(r, mb->cdc[1], chroma_blocks);
  }
  if (mb->cbp_chroma == 2)
    for (int c = 0; c < 2; c++)
      for (int b = 0; b < chroma_blocks; b++)
        pack_levels(r, mb->cac[c][b], 16);
}
