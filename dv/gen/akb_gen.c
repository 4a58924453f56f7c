/* Case files, streams, pictures and the record sequence */
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_gen_priv.h"

/* xorshift64* */
uint32_t akb_rand(akb_gen *g)
{
  g->rng ^= g->rng >> 12;
  g->rng ^= g->rng << 25;
  g->rng ^= g->rng >> 27;
  return (uint32_t)((g->rng * 2685821657736338717ull) >> 32);
}

int akb_rand_range(akb_gen *g, int lo, int hi)
{
  if (hi <= lo)
    return lo;
  return lo + (int)(akb_rand(g) % (uint32_t)(hi - lo + 1));
}

int akb_chance(akb_gen *g, double p)
{
  if (p <= 0.0)
    return 0;
  return (akb_rand(g) % 1000000u) < (uint32_t)(p * 1000000.0);
}

/* Case file */
static const char *error_names[] = {
  "", "KIND", "FRAMING", "UNSUPPORTED", "DESC_FIELD", "ENTRY", "MB_ADDR", "MB_TYPE",
  "MB_FIELD", "LEVEL", "PCM_SAMPLE", "EMPTY_8X8", "LEVEL_PREFIX", "PS_HEADER"
};

int akb_error_code(const char *name)
{
  for (int i = 1; i <= ERR_PS_HEADER; i++)
    if (!strcmp(name, error_names[i]))
      return i;
  return 0;
}

static void case_defaults(akb_case *c)
{
  memset(c, 0, sizeof(*c));
  c->streams = 1;
  c->pictures = 3;
  c->width_min = 1;
  c->width_max = 6;
  c->height_min = 1;
  c->height_max = 3;
  c->chroma_formats[0] = 1;
  c->chroma_format_count = 1;
  c->bit_depths[0] = 8;
  c->bit_depth_count = 1;
  c->weight_i = 1;
  c->weight_p = 3;
  c->weight_b = 0;
  c->slices_min = 1;
  c->slices_max = 2;
  c->mid_row = 1;
  c->transform_8x8 = 2;
  c->pcm_rate = 0.03;
  c->skip_rate = 0.2;
  c->intra_rate = 0.15;
  c->escape_rate = 0.02;
  c->high_escape_rate = 0.0;
  c->all_skip_rate = 0.05;
  c->nonref_rate = 0.2;
  c->reorder_rate = 0.2;
  c->mmco_rate = 0.15;
  c->poc_types[0] = 0;
  c->poc_types[1] = 1;
  c->poc_types[2] = 2;
  c->poc_type_count = 3;
  c->qp_min = -99;
  c->qp_max = 51;
  c->max_refs = 4;
  c->build_max_width = 512;
  c->build_cabac = 1;
  c->build_8x8 = 1;
  c->build_422 = 1;
}

static int parse_list(const char *v, int *out, int max)
{
  int n = 0;
  const char *p = v;
  while (*p && n < max) {
    while (*p && !isdigit((unsigned char)*p) && *p != '-')
      p++;
    if (!*p)
      break;
    char *end;
    out[n++] = (int)strtol(p, &end, 10);
    p = end;
  }
  return n;
}

static void parse_range(const char *v, int *lo, int *hi)
{
  char *end;
  *lo = (int)strtol(v, &end, 10);
  *hi = *lo;
  const char *dots = strstr(v, "..");
  if (dots)
    *hi = (int)strtol(dots + 2, NULL, 10);
}

static int parse_case(akb_case *c, const char *path)
{
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "akb_gen: cannot open case %s\n", path);
    return -1;
  }
  char line[512];
  int lineno = 0;
  while (fgets(line, sizeof(line), f)) {
    lineno++;
    char *hash = strchr(line, '#');
    if (hash)
      *hash = 0;
    char *eq = strchr(line, '=');
    if (!eq)
      continue;
    *eq = 0;
    char key[128];
    char val[384];
    if (sscanf(line, " %127s", key) != 1)
      continue;
    char *v = eq + 1;
    while (isspace((unsigned char)*v))
      v++;
    snprintf(val, sizeof(val), "%s", v);
    for (int i = (int)strlen(val) - 1; i >= 0 && isspace((unsigned char)val[i]); i--)
      val[i] = 0;

    if (!strcmp(key, "streams"))
      c->streams = atoi(val);
    else if (!strcmp(key, "pictures"))
      c->pictures = atoi(val);
    else if (!strcmp(key, "width"))
      parse_range(val, &c->width_min, &c->width_max);
    else if (!strcmp(key, "height"))
      parse_range(val, &c->height_min, &c->height_max);
    else if (!strcmp(key, "chroma_format"))
      c->chroma_format_count = parse_list(val, c->chroma_formats, 3);
    else if (!strcmp(key, "bit_depth"))
      c->bit_depth_count = parse_list(val, c->bit_depths, 3);
    else if (!strcmp(key, "profile"))
      c->profile = atoi(val);
    else if (!strcmp(key, "picture_weights"))
      sscanf(val, "%d %d %d", &c->weight_i, &c->weight_p, &c->weight_b);
    else if (!strcmp(key, "idr_period"))
      c->idr_period = atoi(val);
    else if (!strcmp(key, "slices"))
      parse_range(val, &c->slices_min, &c->slices_max);
    else if (!strcmp(key, "coded_mbs"))
      c->coded_mbs = atoi(val);
    else if (!strcmp(key, "mid_row"))
      c->mid_row = atoi(val);
    else if (!strcmp(key, "transform_8x8"))
      c->transform_8x8 = atoi(val);
    else if (!strcmp(key, "pcm_rate"))
      c->pcm_rate = atof(val);
    else if (!strcmp(key, "skip_rate"))
      c->skip_rate = atof(val);
    else if (!strcmp(key, "intra_rate"))
      c->intra_rate = atof(val);
    else if (!strcmp(key, "escape_rate"))
      c->escape_rate = atof(val);
    else if (!strcmp(key, "high_escape_rate"))
      c->high_escape_rate = atof(val);
    else if (!strcmp(key, "all_skip_rate"))
      c->all_skip_rate = atof(val);
    else if (!strcmp(key, "nonref_rate"))
      c->nonref_rate = atof(val);
    else if (!strcmp(key, "reorder_rate"))
      c->reorder_rate = atof(val);
    else if (!strcmp(key, "mmco_rate"))
      c->mmco_rate = atof(val);
    else if (!strcmp(key, "junk_rate"))
      c->junk_rate = atof(val);
    else if (!strcmp(key, "reconstructable"))
      c->reconstructable = atoi(val);
    else if (!strcmp(key, "poc_type"))
      c->poc_type_count = parse_list(val, c->poc_types, 3);
    else if (!strcmp(key, "qp"))
      parse_range(val, &c->qp_min, &c->qp_max);
    else if (!strcmp(key, "max_refs"))
      c->max_refs = atoi(val);
    else if (!strcmp(key, "entropy"))
      c->entropy = atoi(val);
    else if (!strcmp(key, "outstanding_run"))
      c->outstanding_run = atoi(val);
    else if (!strcmp(key, "weighted"))
      c->weighted = atoi(val);
    else if (!strcmp(key, "special"))
      snprintf(c->special, sizeof(c->special), "%s", val);
    else if (!strcmp(key, "error")) {
      char *tok = strtok(val, " ,");
      while (tok && c->error_count < AKB_MAX_ERRORS) {
        if (!strcmp(tok, "all")) {
          for (int e = ERR_KIND; e <= ERR_PS_HEADER && c->error_count < AKB_MAX_ERRORS; e++)
            if (e != ERR_EMPTY_8X8)
              c->errors[c->error_count++] = e;
        } else {
          int code = akb_error_code(tok);
          if (!code) {
            fprintf(stderr, "akb_gen: %s:%d: unknown error %s\n", path, lineno, tok);
            fclose(f);
            return -1;
          }
          c->errors[c->error_count++] = code;
        }
        tok = strtok(NULL, " ,");
      }
    } else if (!strcmp(key, "build.MAX_WIDTH_MBS"))
      c->build_max_width = atoi(val);
    else if (!strcmp(key, "build.CABAC_EN"))
      c->build_cabac = atoi(val);
    else if (!strcmp(key, "build.TRANSFORM_8X8_EN"))
      c->build_8x8 = atoi(val);
    else if (!strcmp(key, "build.HIGH422_EN"))
      c->build_422 = atoi(val);
    else {
      fprintf(stderr, "akb_gen: %s:%d: unknown key %s\n", path, lineno, key);
      fclose(f);
      return -1;
    }
  }
  fclose(f);
  return 0;
}

/* Record list */
akb_record *akb_new_record(akb_gen *g, int stream)
{
  if (g->record_count == g->record_cap) {
    g->record_cap = g->record_cap ? g->record_cap * 2 : 64;
    g->records = (akb_record *)realloc(g->records, sizeof(akb_record) * g->record_cap);
  }
  akb_record *r = &g->records[g->record_count++];
  akb_record_init(r, stream);
  return r;
}

/* Stream set-up */
static void setup_stream(akb_gen *g, akb_stream *st, int index, const int *tags)
{
  akb_case *c = &g->cfg;
  memset(st, 0, sizeof(*st));
  st->tag = tags[index];
  st->chroma_format = c->chroma_formats[akb_rand_range(g, 0, c->chroma_format_count - 1)];
  st->bit_depth = c->bit_depths[akb_rand_range(g, 0, c->bit_depth_count - 1)];
  if (!c->build_422) {
    if (st->chroma_format == 2)
      st->chroma_format = 1;
    st->bit_depth = 8;
  }
  int max_w = c->width_max < c->build_max_width ? c->width_max : c->build_max_width;
  st->width_mbs = akb_rand_range(g, c->width_min, max_w);
  st->height_mbs = akb_rand_range(g, c->height_min, c->height_max);
  st->pic_size = st->width_mbs * st->height_mbs;
  st->reconstructable = c->reconstructable;
  st->worst = !strcmp(c->special, "worst_main") || !strcmp(c->special, "worst_high");
  st->direct_only = !strcmp(c->special, "direct_only");
  st->chroma_dc_full = !strcmp(c->special, "chroma_dc_full");
  st->light = !strcmp(c->special, "light");
  st->skip_rate = c->skip_rate;
  st->intra_rate = c->intra_rate;
  st->pcm_rate = c->pcm_rate;
  if (st->worst) {
    st->chroma_format = 1;
    st->bit_depth = 8;
    st->reconstructable = 0;
  }

  /* 8x8 transform and profile */
  st->transform_8x8 = c->transform_8x8 == 2 ? akb_rand_range(g, 0, 1) : c->transform_8x8;
  if (!c->build_8x8 || st->worst)
    st->transform_8x8 = 0;
  st->allow_b = c->weight_b > 0 && !st->reconstructable;
  st->cabac = c->build_cabac && (c->entropy == 2 ? akb_rand_range(g, 0, 1) : c->entropy);
  if (c->profile == 66 || c->profile == 77 || c->profile == 88) {
    st->chroma_format = 1;
    st->bit_depth = 8;
    st->transform_8x8 = 0;
    if (c->profile == 66)
      st->allow_b = 0;
  }
  int high = st->transform_8x8 || st->chroma_format != 1 || st->bit_depth > 8;
  if (c->profile) {
    st->profile = c->profile;
  } else if (st->chroma_format == 2) {
    st->profile = 122;
  } else if (st->bit_depth > 8) {
    st->profile = akb_chance(g, 0.5) ? 110 : 122;
  } else if (high) {
    st->profile = akb_chance(g, 0.7) ? 100 : 110;
  } else if (st->allow_b) {
    static const int pick[4] = {77, 88, 100, 77};
    st->profile = pick[akb_rand_range(g, 0, 3)];
  } else {
    static const int pick[5] = {66, 77, 88, 100, 66};
    st->profile = pick[akb_rand_range(g, 0, 4)];
  }
  if (!strcmp(c->special, "worst_main"))
    st->profile = 77;
  if (!strcmp(c->special, "worst_high"))
    st->profile = 100;
  st->level_limit = (st->profile == 66 || st->profile == 77 || st->profile == 88) ? 2063 : 32767;
  if (st->reconstructable)
    st->level_limit = 3;
  st->steer = st->cabac && c->outstanding_run > 0 && !st->reconstructable;
  st->level_idc = 51;

  st->log2_max_frame_num = akb_chance(g, 0.7) ? akb_rand_range(g, 4, 6) : akb_rand_range(g, 7, 16);
  st->poc_type = c->poc_types[akb_rand_range(g, 0, c->poc_type_count - 1)];
  st->log2_max_poc_lsb = akb_chance(g, 0.7) ? akb_rand_range(g, 4, 6) : akb_rand_range(g, 7, 16);
  st->delta_poc_always_zero = akb_rand_range(g, 0, 1);
  st->direct_8x8_inference = (st->profile == 88 || akb_chance(g, 0.7)) ? 1 : 0;
  st->num_ref_frames = akb_rand_range(g, 1, c->max_refs > 1 ? c->max_refs : 1);
  if (st->allow_b && st->num_ref_frames < 2)
    st->num_ref_frames = 2;

  int offset = 6 * (st->bit_depth - 8);
  st->qp_min = c->qp_min < -offset ? -offset : c->qp_min;
  st->qp_max = c->qp_max > 51 ? 51 : c->qp_max;
  if (st->qp_min > st->qp_max)
    st->qp_min = st->qp_max;
  st->pic_init_qp = akb_rand_range(g, st->qp_min, st->qp_max);
  st->chroma_qp_offset[0] = akb_chance(g, 0.5) ? 0 : akb_rand_range(g, -12, 12);
  st->chroma_qp_offset[1] = st->chroma_qp_offset[0];
  if (st->profile >= 100 && akb_chance(g, 0.5))
    st->chroma_qp_offset[1] = akb_rand_range(g, -12, 12);
  st->bottom_field_pic_order = akb_rand_range(g, 0, 1);
  st->deblock_control = st->reconstructable ? 1 : akb_chance(g, 0.75);
  if (c->weighted && !st->reconstructable) {
    st->weighted_pred = akb_rand_range(g, 0, 1);
    st->weighted_bipred = akb_rand_range(g, 0, 2);
  }
  st->num_ref_default[0] = akb_rand_range(g, 1, 3);
  st->num_ref_default[1] = akb_rand_range(g, 1, 2);
  st->sps_id = akb_rand_range(g, 0, 31);
  st->pps_id = akb_rand_range(g, 0, 255);

  st->seq.width_mbs = st->width_mbs;
  st->seq.height_mbs = st->height_mbs;
  st->seq.chroma_format = st->chroma_format;
  st->seq.bit_depth_luma = st->bit_depth;
  st->seq.bit_depth_chroma = st->bit_depth;
  st->seq.chroma_qp_offset[0] = st->chroma_qp_offset[0];
  st->seq.chroma_qp_offset[1] = st->chroma_qp_offset[1];
}

static int is_high_profile(int profile)
{
  return profile == 100 || profile == 110 || profile == 122 || profile == 244 || profile == 44 ||
         profile == 83 || profile == 86 || profile == 118 || profile == 128 || profile == 138 ||
         profile == 139 || profile == 134 || profile == 135;
}

#define U(l, v, n) akb_entry_add(l, (uint32_t)(v), n, 0)
#define UE(l, v) akb_entry_add(l, (uint32_t)(v), 0, 1)
#define SE(l, v) akb_entry_add(l, (uint32_t)(int32_t)(v), 0, 2)

void akb_sps_entries(const akb_stream *st, akb_entry_list *l)
{
  U(l, st->profile, 8);
  U(l, 0, 8);
  U(l, st->level_idc, 8);
  UE(l, st->sps_id);
  if (is_high_profile(st->profile)) {
    UE(l, st->chroma_format);
    UE(l, st->bit_depth - 8);
    UE(l, st->bit_depth - 8);
    U(l, 0, 1);
    U(l, 0, 1);
  }
  UE(l, st->log2_max_frame_num - 4);
  UE(l, st->poc_type);
  if (st->poc_type == 0) {
    UE(l, st->log2_max_poc_lsb - 4);
  } else if (st->poc_type == 1) {
    U(l, st->delta_poc_always_zero, 1);
    SE(l, 1);
    SE(l, 0);
    UE(l, 1);
    SE(l, 2);
  }
  UE(l, st->num_ref_frames);
  U(l, 0, 1);
  UE(l, st->width_mbs - 1);
  UE(l, st->height_mbs - 1);
  U(l, 1, 1);
  U(l, st->direct_8x8_inference, 1);
  U(l, 0, 1);
  U(l, 0, 1);
}

static void pps_entries(const akb_stream *st, akb_entry_list *l)
{
  UE(l, st->pps_id);
  UE(l, st->sps_id);
  U(l, st->cabac, 1);
  U(l, st->bottom_field_pic_order, 1);
  UE(l, 0);
  UE(l, st->num_ref_default[0] - 1);
  UE(l, st->num_ref_default[1] - 1);
  U(l, st->weighted_pred, 1);
  U(l, st->weighted_bipred, 2);
  SE(l, st->pic_init_qp - 26);
  SE(l, 0);
  SE(l, st->chroma_qp_offset[0]);
  U(l, st->deblock_control, 1);
  U(l, 0, 1);
  U(l, 0, 1);
  if (is_high_profile(st->profile)) {
    U(l, st->transform_8x8, 1);
    U(l, 0, 1);
    SE(l, st->chroma_qp_offset[1]);
  }
}

void akb_gen_pack_parameter_sets(akb_gen *g, int index, akb_record *sps, akb_record *pps)
{
  const akb_stream *st = &g->streams[index];
  akb_entry_list l;
  memset(&l, 0, sizeof(l));
  akb_record_init(sps, index);
  akb_sps_entries(st, &l);
  akb_pack_ps(sps, st->tag, 7, 3, &l);
  l.count = 0;
  akb_record_init(pps, index);
  pps_entries(st, &l);
  akb_pack_ps(pps, st->tag, 8, 3, &l);
  free(l.items);
}

static void emit_parameter_sets(akb_gen *g, int index)
{
  akb_record sps;
  akb_record pps;
  akb_gen_pack_parameter_sets(g, index, &sps, &pps);
  *akb_new_record(g, index) = sps;
  *akb_new_record(g, index) = pps;
}

/* Reference lists, most useful first */
static int build_list(const akb_stream *st, int cur_poc, int kind, int list, int *out)
{
  int n = 0;
  if (kind == SLICE_P) {
    for (int i = st->dpb_count - 1; i >= 0; i--)
      out[n++] = i;
    return n;
  }
  /* before: descending POC below the current, after: ascending above */
  int before[AKB_MAX_DPB];
  int after[AKB_MAX_DPB];
  int nb = 0;
  int na = 0;
  for (int i = 0; i < st->dpb_count; i++) {
    if (st->dpb[i].poc < cur_poc)
      before[nb++] = i;
    else
      after[na++] = i;
  }
  for (int a = 0; a < nb; a++)
    for (int b = a + 1; b < nb; b++)
      if (st->dpb[before[b]].poc > st->dpb[before[a]].poc) {
        int t = before[a];
        before[a] = before[b];
        before[b] = t;
      }
  for (int a = 0; a < na; a++)
    for (int b = a + 1; b < na; b++)
      if (st->dpb[after[b]].poc < st->dpb[after[a]].poc) {
        int t = after[a];
        after[a] = after[b];
        after[b] = t;
      }
  if (list == 0) {
    for (int i = 0; i < nb; i++)
      out[n++] = before[i];
    for (int i = 0; i < na; i++)
      out[n++] = after[i];
  } else {
    for (int i = 0; i < na; i++)
      out[n++] = after[i];
    for (int i = 0; i < nb; i++)
      out[n++] = before[i];
    if (n > 1) {
      int l0[AKB_MAX_DPB];
      build_list(st, cur_poc, kind, 0, l0);
      if (!memcmp(l0, out, sizeof(int) * n)) {
        int t = out[0];
        out[0] = out[1];
        out[1] = t;
      }
    }
  }
  return n;
}

static int in_dpb(const akb_stream *st, int decode_index)
{
  for (int i = 0; i < st->dpb_count; i++)
    if (st->dpb[i].decode_index == decode_index)
      return 1;
  return 0;
}

static void add_weight_table(akb_gen *g, const akb_slice *s, akb_entry_list *l)
{
  const akb_stream *st = s->stream;
  UE(l, akb_rand_range(g, 0, 7));
  if (st->chroma_format)
    UE(l, akb_rand_range(g, 0, 7));
  for (int list = 0; list < (s->kind == SLICE_B ? 2 : 1); list++) {
    for (int i = 0; i < s->num_ref[list]; i++) {
      int flag = akb_rand_range(g, 0, 1);
      U(l, flag, 1);
      if (flag) {
        SE(l, akb_rand_range(g, -20, 60));
        SE(l, akb_rand_range(g, -20, 20));
      }
      if (st->chroma_format) {
        flag = akb_rand_range(g, 0, 1);
        U(l, flag, 1);
        if (flag)
          for (int c = 0; c < 2; c++) {
            SE(l, akb_rand_range(g, -20, 60));
            SE(l, akb_rand_range(g, -20, 20));
          }
      }
    }
  }
}

static int pic_num(const akb_stream *st, int dpb_index, int frame_num)
{
  int f = st->dpb[dpb_index].frame_num;
  return f > frame_num ? f - (1 << st->log2_max_frame_num) : f;
}

/* Random reordering commands for one list and the list they make */
static void modify_list(akb_gen *g, akb_slice *s, int which, int *list)
{
  const akb_stream *st = s->stream;
  int max_pic_num = 1 << st->log2_max_frame_num;
  int len = s->num_ref[which];
  int count = akb_rand_range(g, 1, len + 1 < 4 ? len + 1 : 4);
  int pred = s->frame_num;
  int ref_idx = 0;
  for (int i = 0; i < count && ref_idx < len; i++) {
    int target = akb_rand_range(g, 0, st->dpb_count - 1);
    int num = pic_num(st, target, s->frame_num);
    int no_wrap = num < 0 ? num + max_pic_num : num;
    if (no_wrap < pred) {
      s->mod_idc[which][i] = 0;
      s->mod_diff[which][i] = pred - no_wrap - 1;
    } else if (no_wrap > pred) {
      s->mod_idc[which][i] = 1;
      s->mod_diff[which][i] = no_wrap - pred - 1;
    } else {
      s->mod_idc[which][i] = 0;
      s->mod_diff[which][i] = max_pic_num - 1;
    }
    pred = no_wrap;
    s->mod_count[which] = i + 1;

    int tmp[AKB_MAX_DPB + 1];
    memcpy(tmp, list, sizeof(int) * len);
    for (int c = len; c > ref_idx; c--)
      tmp[c] = tmp[c - 1];
    tmp[ref_idx++] = target;
    int n = ref_idx;
    for (int c = ref_idx; c <= len; c++)
      if (pic_num(st, tmp[c], s->frame_num) != num)
        tmp[n++] = tmp[c];
    memcpy(list, tmp, sizeof(int) * len);
  }
}

static void tail_entries(akb_gen *g, akb_slice *s)
{
  const akb_stream *st = s->stream;
  akb_entry_list *l = &s->tail;
  for (int list = 0; list < (s->kind == SLICE_B ? 2 : (s->kind == SLICE_P ? 1 : 0)); list++) {
    U(l, s->mod_count[list] > 0, 1);
    if (!s->mod_count[list])
      continue;
    for (int i = 0; i < s->mod_count[list]; i++) {
      UE(l, s->mod_idc[list][i]);
      UE(l, s->mod_diff[list][i]);
    }
    UE(l, 3);
  }
  if ((st->weighted_pred && s->kind == SLICE_P) || (st->weighted_bipred == 1 && s->kind == SLICE_B))
    add_weight_table(g, s, l);
  if (s->nal_ref_idc) {
    if (s->idr) {
      U(l, 0, 1);
      U(l, 0, 1);
    } else if (s->mmco_diff >= 0) {
      U(l, 1, 1);
      UE(l, 1);
      UE(l, s->mmco_diff);
      UE(l, 0);
    } else {
      U(l, 0, 1);
    }
  }
}

/* Pictures. The record path passes no plan: every slice is then packed,
   given its error if one is due, and appended to the records. With a plan
   the slices are kept there for the caller instead. */
static void decide_picture(akb_gen *g, akb_stream *st, int index, int idr, int forced_kind, akb_picture *plan)
{
  akb_case *c = &g->cfg;
  int max_frame_num = 1 << st->log2_max_frame_num;

  if (idr) {
    st->dpb_count = 0;
    st->pictures_since_idr = 0;
    st->frame_num_offset = 0;
    st->prev_frame_num = 0;
  }

  /* picture kind and reference marking */
  int kind = SLICE_I;
  if (!idr && st->dpb_count > 0) {
    if (forced_kind >= 0) {
      kind = forced_kind == SLICE_B && !st->allow_b ? SLICE_P : forced_kind;
    } else {
      int wb = st->allow_b ? c->weight_b : 0;
      int r = akb_rand_range(g, 0, c->weight_i + c->weight_p + wb - 1);
      kind = r < c->weight_i ? SLICE_I : (r < c->weight_i + c->weight_p ? SLICE_P : SLICE_B);
      if (kind == SLICE_B && !wb)
        kind = SLICE_P;
    }
  }
  int nal_ref_idc = akb_rand_range(g, 1, 3);
  if (!idr && st->prev_was_ref && akb_chance(g, c->nonref_rate))
    nal_ref_idc = 0;
  int frame_num = idr ? 0 : (st->prev_ref_frame_num + 1) % max_frame_num;
  if (!idr && st->prev_frame_num > frame_num)
    st->frame_num_offset += max_frame_num;
  int abs_frame_num = st->frame_num_offset + frame_num;
  int poc;
  if (st->poc_type == 0)
    poc = 2 * st->pictures_since_idr;
  else if (st->poc_type == 1)
    poc = nal_ref_idc ? 2 * abs_frame_num : 2 * (abs_frame_num - 1) + 1;
  else
    poc = nal_ref_idc ? 2 * abs_frame_num : 2 * abs_frame_num - 1;

  /* slice layout, over the coded part of the picture */
  int coded_mbs = c->coded_mbs > 0 && c->coded_mbs < st->pic_size ? c->coded_mbs : st->pic_size;
  int slice_count = akb_rand_range(g, c->slices_min, c->slices_max);
  if (slice_count > coded_mbs)
    slice_count = coded_mbs;
  int starts[64];
  int cut_rows = !c->mid_row && (coded_mbs - 1) / st->width_mbs + 1 >= slice_count;
  if (slice_count > 64)
    slice_count = 64;
  starts[0] = 0;
  for (int i = 1; i < slice_count; i++) {
    int ok;
    do {
      starts[i] = cut_rows ? st->width_mbs * akb_rand_range(g, 1, (coded_mbs - 1) / st->width_mbs)
                           : akb_rand_range(g, 1, coded_mbs - 1);
      ok = 1;
      for (int j = 0; j < i; j++)
        if (starts[j] == starts[i])
          ok = 0;
    } while (!ok);
  }
  for (int a = 0; a < slice_count; a++)
    for (int b = a + 1; b < slice_count; b++)
      if (starts[b] < starts[a]) {
        int t = starts[a];
        starts[a] = starts[b];
        starts[b] = t;
      }

  akb_mb_state *state = (akb_mb_state *)calloc((size_t)st->pic_size, sizeof(akb_mb_state));
  for (int i = 0; i < st->pic_size; i++)
    state[i].slice = -1;
  akb_frame *frame = st->reconstructable ? akb_frame_new(&st->seq) : NULL;
  int same_type = st->direct_only || akb_chance(g, 0.5);
  int mmco_target = -1;
  int mmco_diff = -1;
  if (!idr && nal_ref_idc && st->dpb_count > 0 && akb_chance(g, c->mmco_rate)) {
    mmco_target = akb_rand_range(g, 0, st->dpb_count - 1);
    mmco_diff = frame_num - pic_num(st, mmco_target, frame_num) - 1;
  }
  int used[64];
  int used_count = 0;
  if (plan) {
    plan->idr = idr;
    plan->kind = kind;
    plan->nal_ref_idc = nal_ref_idc;
    plan->poc = poc;
    plan->slice_count = slice_count;
    plan->slices = (akb_slice *)calloc((size_t)slice_count, sizeof(akb_slice));
  }

  for (int si = 0; si < slice_count; si++) {
    akb_slice s;
    memset(&s, 0, sizeof(s));
    s.stream = st;
    s.kind = kind;
    /* a forced kind holds for every slice */
    if (forced_kind < 0 && !same_type && kind != SLICE_I && akb_chance(g, 0.15))
      s.kind = SLICE_I;
    if (forced_kind < 0 && !same_type && kind == SLICE_B && akb_chance(g, 0.15))
      s.kind = SLICE_P;
    s.slice_type = s.kind + (same_type ? 5 : 0);
    s.idr = idr;
    s.nal_ref_idc = nal_ref_idc;
    s.first_mb = starts[si];
    s.mb_count = (si + 1 < slice_count ? starts[si + 1] : coded_mbs) - s.first_mb;
    s.frame_num = frame_num;
    s.idr_pic_id = st->idr_pic_id;
    s.poc_lsb = poc & ((1 << st->log2_max_poc_lsb) - 1);
    s.delta_poc_bottom = akb_rand_range(g, 0, 2);
    s.delta_poc[0] = 0;
    s.delta_poc[1] = akb_rand_range(g, 0, 2);
    s.slice_id = si;
    s.mmco_diff = mmco_diff;

    /* reference lists */
    int list[2][AKB_MAX_DPB];
    int len[2] = {0, 0};
    s.num_ref[0] = s.num_ref[1] = 1;
    if (s.kind != SLICE_I) {
      len[0] = build_list(st, poc, s.kind, 0, list[0]);
      int cap = c->max_refs < 32 ? c->max_refs : 32;
      s.num_ref[0] = akb_rand_range(g, 1, len[0] < cap ? len[0] : cap);
      if (s.kind == SLICE_B) {
        len[1] = build_list(st, poc, s.kind, 1, list[1]);
        s.num_ref[1] = akb_rand_range(g, 1, len[1] < cap ? len[1] : cap);
        s.direct_spatial = akb_rand_range(g, 0, 1);
        if (!s.direct_spatial)
          s.num_ref[0] = len[0];
      }
      for (int l = 0; l < (s.kind == SLICE_B ? 2 : 1); l++)
        if (akb_chance(g, c->reorder_rate))
          modify_list(g, &s, l, list[l]);

      /* temporal direct needs the co-located picture's references in list 0 */
      if (s.kind == SLICE_B && !s.direct_spatial) {
        const akb_ref_pic *col = &st->dpb[list[1][0]];
        for (int u = 0; u < col->used_count; u++)
          if (!in_dpb(st, col->used[u]))
            s.direct_spatial = 1;
      }
      s.override_flag = s.num_ref[0] != st->num_ref_default[0] ||
                        (s.kind == SLICE_B && s.num_ref[1] != st->num_ref_default[1]) || akb_chance(g, 0.3);
      for (int l = 0; l < 2; l++)
        for (int i = 0; i < s.num_ref[l] && l < (s.kind == SLICE_B ? 2 : 1); i++) {
          int d = st->dpb[list[l][i]].decode_index;
          int seen = 0;
          for (int u = 0; u < used_count; u++)
            seen |= used[u] == d;
          if (!seen && used_count < 64)
            used[used_count++] = d;
        }
    }
    s.slice_qp = akb_rand_range(g, st->qp_min, st->qp_max);
    if (st->cabac && s.kind != SLICE_I)
      s.cabac_init_idc = akb_rand_range(g, 0, 2);
    if (st->reconstructable) {
      s.disable_deblock = 1;
    } else if (st->deblock_control) {
      s.disable_deblock = akb_rand_range(g, 0, 2);
      if (s.disable_deblock != 1) {
        s.alpha_offset = akb_rand_range(g, -6, 6);
        s.beta_offset = akb_rand_range(g, -6, 6);
      }
    }
    tail_entries(g, &s);

    /* macroblocks */
    akb_frame *refs[AKB_MAX_DPB];
    int ref_count = 0;
    if (s.kind == SLICE_P)
      for (int i = 0; i < s.num_ref[0]; i++)
        refs[ref_count++] = st->dpb[list[0][i]].frame;
    s.mbs = (akb_mb *)calloc((size_t)s.mb_count, sizeof(akb_mb));
    akb_gen_slice_mbs(g, &s, state, frame, refs, ref_count);
    if (st->steer)
      akb_steer_slice(g, &s);
    if (plan) {
      plan->slices[si] = s;
      continue;
    }

    /* error injection before this slice */
    int *mb_index = (int *)calloc((size_t)s.mb_count + 1, sizeof(int));
    akb_record legal;
    akb_record_init(&legal, index);
    akb_pack_slice(&legal, &s, mb_index);
    for (int e = 0; e < g->cfg.error_count; e++) {
      if (g->error_slots[e] == g->errors_pending) {
        akb_make_error(g, g->cfg.errors[e], &s, &legal, mb_index);
      }
    }
    g->errors_pending++;
    akb_record *r = akb_new_record(g, index);
    *r = legal;
    free(mb_index);
    free(s.mbs);
    free(s.tail.items);
  }
  free(state);

  /* reference marking, by the operation or the sliding window */
  if (mmco_target >= 0) {
    memmove(&st->dpb[mmco_target], &st->dpb[mmco_target + 1], sizeof(akb_ref_pic) * (st->dpb_count - mmco_target - 1));
    st->dpb_count--;
  }
  if (nal_ref_idc) {
    if (st->dpb_count == st->num_ref_frames) {
      memmove(&st->dpb[0], &st->dpb[1], sizeof(akb_ref_pic) * (st->dpb_count - 1));
      st->dpb_count--;
    }
    akb_ref_pic *p = &st->dpb[st->dpb_count++];
    memset(p, 0, sizeof(*p));
    p->decode_index = st->decode_index;
    p->poc = poc;
    p->frame_num = frame_num;
    p->frame = frame;
    memcpy(p->used, used, sizeof(int) * used_count);
    p->used_count = used_count;
    st->prev_ref_frame_num = frame_num;
  }
  if (frame) {
    st->output = (akb_frame **)realloc(st->output, sizeof(akb_frame *) * (st->output_count + 1));
    st->output[st->output_count++] = frame;
  }
  if (idr) {
    int previous = st->idr_pic_id;
    do {
      st->idr_pic_id = akb_chance(g, 0.5) ? akb_rand_range(g, 0, 3) : akb_rand_range(g, 0, 65535);
    } while (st->idr_pic_id == previous);
  }
  st->prev_frame_num = frame_num;
  st->prev_was_ref = nal_ref_idc != 0;
  st->pictures_since_idr++;
  st->decode_index++;
}

static void gen_picture(akb_gen *g, akb_stream *st, int index, int pic_index)
{
  int idr = pic_index == 0 || (g->cfg.idr_period && pic_index % g->cfg.idr_period == 0);
  if (idr && pic_index > 0 && akb_chance(g, 0.5))
    emit_parameter_sets(g, index);
  decide_picture(g, st, index, idr, -1, NULL);
}

void akb_gen_plan_picture(akb_gen *g, int index, int idr, int kind, akb_picture *pic)
{
  akb_stream *st = &g->streams[index];
  memset(pic, 0, sizeof(*pic));
  decide_picture(g, st, index, idr || st->decode_index == 0, kind, pic);
}

void akb_gen_free_picture(akb_picture *pic)
{
  for (int i = 0; i < pic->slice_count; i++) {
    free(pic->slices[i].mbs);
    free(pic->slices[i].tail.items);
  }
  free(pic->slices);
  memset(pic, 0, sizeof(*pic));
}

/* Interleave the streams record by record, keeping each stream's order */
static void interleave(akb_gen *g)
{
  int n = g->record_count;
  akb_record *src = g->records;
  akb_record *dst = (akb_record *)malloc(sizeof(akb_record) * (n ? n : 1));
  int next[AKB_MAX_STREAMS];
  int left[AKB_MAX_STREAMS];
  memset(left, 0, sizeof(left));
  for (int i = 0; i < n; i++)
    left[src[i].stream]++;
  for (int s = 0; s < g->stream_count; s++)
    next[s] = 0;
  for (int k = 0; k < n; k++) {
    int active = 0;
    for (int s = 0; s < g->stream_count; s++)
      active += left[s] > 0;
    int pick = akb_rand_range(g, 0, active - 1);
    int s = 0;
    for (;; s++)
      if (left[s] > 0 && pick-- == 0)
        break;
    while (src[next[s]].stream != s)
      next[s]++;
    dst[k] = src[next[s]++];
    left[s]--;
  }
  free(src);
  g->records = dst;
  g->record_cap = n;
}

akb_gen *akb_gen_new(const char *case_path, uint32_t seed)
{
  akb_gen *g = (akb_gen *)calloc(1, sizeof(*g));
  case_defaults(&g->cfg);
  if (parse_case(&g->cfg, case_path) < 0) {
    free(g);
    return NULL;
  }
  akb_scan_init();
  g->rng = 0x9e3779b97f4a7c15ull ^ ((uint64_t)seed * 0xd1b54a32d192ed03ull);
  for (int i = 0; i < 4; i++)
    akb_rand(g);

  /* stream tags and error slots */
  g->stream_count = g->cfg.streams < 1 ? 1 : (g->cfg.streams > AKB_MAX_STREAMS ? AKB_MAX_STREAMS : g->cfg.streams);
  int tags[AKB_MAX_STREAMS];
  for (int i = 0; i < g->stream_count; i++) {
    int ok;
    do {
      tags[i] = akb_rand_range(g, 0, 255);
      ok = 1;
      for (int j = 0; j < i; j++)
        ok &= tags[j] != tags[i];
    } while (!ok);
  }
  for (int i = 0; i < g->stream_count; i++)
    setup_stream(g, &g->streams[i], i, tags);

  int total_slices_estimate = 0;
  for (int i = 0; i < g->stream_count; i++) {
    int per_picture = g->cfg.slices_min < g->streams[i].pic_size ? g->cfg.slices_min : g->streams[i].pic_size;
    total_slices_estimate += g->cfg.pictures * (per_picture > 1 ? per_picture : 1);
  }
  for (int e = 0; e < g->cfg.error_count; e++)
    g->error_slots[e] = akb_rand_range(g, total_slices_estimate > 1 ? 1 : 0, total_slices_estimate - 1);

  /* each stream: parameter sets, then pictures in decoding order */
  for (int i = 0; i < g->stream_count; i++)
    emit_parameter_sets(g, i);
  for (int p = 0; p < g->cfg.pictures; p++)
    for (int i = 0; i < g->stream_count; i++)
      gen_picture(g, &g->streams[i], i, p);
  interleave(g);
  return g;
}

int akb_gen_next_beat(akb_gen *g, uint32_t beat[8], int *tlast)
{
  while (g->cursor_record < g->record_count && g->cursor_beat >= g->records[g->cursor_record].count) {
    g->cursor_record++;
    g->cursor_beat = 0;
  }
  if (g->cursor_record >= g->record_count) {
    memset(beat, 0, sizeof(uint32_t) * 8);
    *tlast = 0;
    return 0;
  }
  const akb_record *r = &g->records[g->cursor_record];
  memcpy(beat, r->beats[g->cursor_beat].w, sizeof(uint32_t) * 8);
  *tlast = r->last[g->cursor_beat];
  g->cursor_beat++;
  return 1;
}

int akb_gen_build_param(akb_gen *g, const char *name)
{
  if (!strcmp(name, "MAX_WIDTH_MBS"))
    return g->cfg.build_max_width;
  if (!strcmp(name, "CABAC_EN"))
    return g->cfg.build_cabac;
  if (!strcmp(name, "TRANSFORM_8X8_EN"))
    return g->cfg.build_8x8;
  if (!strcmp(name, "HIGH422_EN"))
    return g->cfg.build_422;
  return -1;
}

void akb_gen_write_reference(akb_gen *g, const char *dir)
{
  char path[4096];
  for (int i = 0; i < g->stream_count; i++) {
    const akb_stream *st = &g->streams[i];
    snprintf(path, sizeof(path), "%s/stream_%d.info", dir, st->tag);
    FILE *f = fopen(path, "w");
    if (f) {
      fprintf(f, "%d %d %d %d %d %d\n", st->width_mbs * 16, st->height_mbs * 16, st->chroma_format, st->bit_depth,
              g->cfg.pictures, st->reconstructable);
      fclose(f);
    }
    if (!st->reconstructable)
      continue;
    snprintf(path, sizeof(path), "%s/stream_%d.yuv", dir, st->tag);
    f = fopen(path, "wb");
    if (!f)
      continue;
    for (int k = 0; k < st->output_count; k++)
      akb_frame_write(st->output[k], &st->seq, f);
    fclose(f);
  }
}

void akb_gen_free(akb_gen *g)
{
  if (!g)
    return;
  for (int i = 0; i < g->record_count; i++) {
    free(g->records[i].beats);
    free(g->records[i].last);
  }
  free(g->records);
  for (int i = 0; i < g->stream_count; i++) {
    for (int k = 0; k < g->streams[i].output_count; k++)
      akb_frame_free(g->streams[i].output[k]);
    free(g->streams[i].output);
  }
  free(g);
}
