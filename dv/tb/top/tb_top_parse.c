#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/gv_cavlc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  PARSE_MAX_BYTES = 1 << 18,
  PARSE_MAX_MBS = 160 * 128,
  PARSE_MAX_SLICES = 4096,
  PCM_SAMPLE_BITS = 384 * 8
};

/* fields of tb_top_parsed */
enum {
  F_MB_COUNT,
  F_SLICES,
  F_PREFIX14,
  F_PREFIX15,
  F_PCM_MBS,
  F_MB_KIND,
  F_MB_BITS,
  F_MB_SLICE,
  F_MB_NAL_END,
  F_SLICE_FIRST,
  F_MB_QP
};

typedef struct {
  int valid;
  int log2_max_frame_num;
  int poc_type;
  int log2_max_poc_lsb;
  int width_mbs;
  int height_mbs;
} sps_t;

typedef struct {
  int valid;
  int bottom_field_poc;
  int weighted_pred;
  int pic_init_qp;
  int deblocking_control;
  int redundant_pic_cnt;
} pps_t;

typedef struct {
  int kind;
  int bits;
  int slice;
  int nal_end;
  int qp;
  int tc[GV_TC_SIZE];
} mb_t;

static unsigned char buffer[PARSE_MAX_BYTES];
static int buffer_size;
static int rbsp_bits[8 * PARSE_MAX_BYTES];
static int rbsp_to_nal[PARSE_MAX_BYTES];
static int pcm_scratch[64 + PCM_SAMPLE_BITS];
static sps_t sps[2];
static pps_t pps[2];
static mb_t mbs[PARSE_MAX_MBS];
static int mb_total;
static int slice_first[PARSE_MAX_SLICES];
static int slice_count;
static int prefix14;
static int prefix15;
static int pcm_mbs;
static char message[256];

typedef struct {
  const int *bits;
  int size;
  int pos;
  int overrun;
} reader_t;

static int get_bit(reader_t *r) {
  if (r->pos >= r->size) {
    r->overrun = 1;
    return 0;
  }
  return r->bits[r->pos++];
}

static int get_bits(reader_t *r, int count) {
  int value = 0;
  for (int i = 0; i < count; i++) value = (value << 1) | get_bit(r);
  return value;
}

static int get_ue(reader_t *r) {
  int zeros = 0;
  while (get_bit(r) == 0 && !r->overrun && zeros < 31) zeros++;
  return (int)((1u << zeros) - 1 + (unsigned)get_bits(r, zeros));
}

static int get_se(reader_t *r) {
  int code = get_ue(r);
  return (code & 1) ? (code + 1) / 2 : -(code / 2);
}

/* drops emulation prevention bytes; returns the RBSP bit count */
static int load_rbsp(const unsigned char *nal, int size) {
  int zeros = 0;
  int count = 0;
  for (int i = 5; i < size; i++) {
    if (zeros >= 2 && nal[i] == 3) {
      zeros = 0;
      continue;
    }
    for (int b = 0; b < 8; b++) rbsp_bits[8 * count + b] = (nal[i] >> (7 - b)) & 1;
    rbsp_to_nal[count++] = i;
    zeros = nal[i] == 0 ? zeros + 1 : 0;
  }
  return 8 * count;
}

/* position of rbsp_stop_one_bit */
static int stop_bit(int bits) {
  int pos = bits - 1;
  while (pos >= 0 && rbsp_bits[pos] == 0) pos--;
  return pos;
}

static int fail(const char *text, int value) {
  snprintf(message, sizeof(message), text, value);
  return -1;
}

static int parse_sps(reader_t *r, sps_t *s) {
  int profile = get_bits(r, 8);
  get_bits(r, 16);
  get_ue(r);
  if (profile != 66) return fail("SPS profile_idc %d, the parser takes Baseline only", profile);
  s->log2_max_frame_num = get_ue(r) + 4;
  s->poc_type = get_ue(r);
  if (s->poc_type == 0) s->log2_max_poc_lsb = get_ue(r) + 4;
  if (s->poc_type == 1) return fail("SPS pic_order_cnt_type %d", s->poc_type);
  get_ue(r);
  get_bit(r);
  s->width_mbs = get_ue(r) + 1;
  s->height_mbs = get_ue(r) + 1;
  if (!get_bit(r)) return fail("SPS frame_mbs_only_flag %d", 0);
  s->valid = !r->overrun;
  return r->overrun ? fail("SPS ends early (%d)", r->pos) : 0;
}

static int parse_pps(reader_t *r, pps_t *p) {
  get_ue(r);
  get_ue(r);
  if (get_bit(r)) return fail("PPS entropy_coding_mode_flag %d", 1);
  p->bottom_field_poc = get_bit(r);
  int groups = get_ue(r);
  if (groups != 0) return fail("PPS num_slice_groups_minus1 %d", groups);
  get_ue(r);
  get_ue(r);
  p->weighted_pred = get_bit(r);
  get_bits(r, 2);
  p->pic_init_qp = 26 + get_se(r);
  get_se(r);
  get_se(r);
  p->deblocking_control = get_bit(r);
  get_bit(r);
  p->redundant_pic_cnt = get_bit(r);
  p->valid = !r->overrun;
  return r->overrun ? fail("PPS ends early (%d)", r->pos) : 0;
}

/* level_prefix 14 and 15 of one block, from its levels as clause 9.2.2.1 codes them */
static void count_escapes(const int *coef, int count) {
  int level[16];
  int total = 0;
  for (int k = count - 1; k >= 0; k--)
    if (coef[k] != 0) level[total++] = coef[k];
  int ones = 0;
  while (ones < total && ones < 3 && (level[ones] == 1 || level[ones] == -1)) ones++;
  int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
  for (int i = ones; i < total; i++) {
    int magnitude = level[i] < 0 ? -level[i] : level[i];
    int code = level[i] > 0 ? 2 * magnitude - 2 : 2 * magnitude - 1;
    int prefix;
    if (i == ones && ones < 3) code -= 2;
    if (suffix_length == 0)
      prefix = code < 14 ? code : (code < 30 ? 14 : 15);
    else
      prefix = code < (15 << suffix_length) ? code >> suffix_length : 15;
    prefix14 += prefix == 14;
    prefix15 += prefix == 15;
    if (suffix_length == 0) suffix_length = 1;
    if (magnitude > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }
}

static void count_mb_escapes(const int *syn, const int *lvl) {
  int kind = syn[GV_SYN_KIND];
  if (kind == GV_MB_I_PCM || kind == GV_MB_P_SKIP) return;
  if (kind == GV_MB_I16) count_escapes(&lvl[16 * GV_BLK_LUMA_DC], 16);
  for (int b = 0; b < 16; b++) {
    const int *block = &lvl[16 * (GV_BLK_LUMA0 + b)];
    if (kind == GV_MB_I16)
      count_escapes(block + 1, 15);
    else
      count_escapes(block, 16);
  }
  count_escapes(&lvl[16 * GV_BLK_CB_DC], 4);
  count_escapes(&lvl[16 * GV_BLK_CR_DC], 4);
  for (int b = GV_BLK_CB0; b < GV_BLK_CB0 + 8; b++) count_escapes(&lvl[16 * b + 1], 15);
}

typedef struct {
  int stream;
  int cols;
  int rows;
  int slice_i;
  int first_mb;
  int slice;
  int stop;
  int qp;
} slice_ctx_t;

static void neighbour_totals(const slice_ctx_t *c, int addr, int *ctx) {
  int x = addr % c->cols;
  int y = addr / c->cols;
  ctx[GV_SYN_LEFT_AVAIL] = x > 0 && addr - 1 >= c->first_mb;
  ctx[GV_SYN_ABOVE_AVAIL] = y > 0 && addr - c->cols >= c->first_mb;
  if (ctx[GV_SYN_ABOVE_AVAIL]) {
    const int *tc = mbs[addr - c->cols].tc;
    for (int i = 0; i < 4; i++) ctx[GV_SYN_ABOVE_TC + GV_NBR_LUMA + i] = tc[GV_TC_LUMA_BOTTOM + i];
    for (int i = 0; i < 2; i++) {
      ctx[GV_SYN_ABOVE_TC + GV_NBR_CB + i] = tc[GV_TC_CB_BOTTOM + i];
      ctx[GV_SYN_ABOVE_TC + GV_NBR_CR + i] = tc[GV_TC_CR_BOTTOM + i];
    }
  }
  if (ctx[GV_SYN_LEFT_AVAIL]) {
    const int *tc = mbs[addr - 1].tc;
    for (int i = 0; i < 4; i++) ctx[GV_SYN_LEFT_TC + GV_NBR_LUMA + i] = tc[GV_TC_LUMA_RIGHT + i];
    for (int i = 0; i < 2; i++) {
      ctx[GV_SYN_LEFT_TC + GV_NBR_CB + i] = tc[GV_TC_CB_RIGHT + i];
      ctx[GV_SYN_LEFT_TC + GV_NBR_CR + i] = tc[GV_TC_CR_RIGHT + i];
    }
  }
}

static int mark_mb(const slice_ctx_t *c, int addr) {
  if (addr >= mb_total) return fail("slice data runs past the last MB (%d)", addr);
  if (mbs[addr].slice >= 0) return fail("MB %d is coded twice", addr);
  mbs[addr].slice = c->slice;
  return 0;
}

static void note_end(const reader_t *r, int addr) {
  mbs[addr].nal_end = (r->pos > 0 ? rbsp_to_nal[(r->pos - 1) / 8] : 4) + 1;
}

static int parse_mb(slice_ctx_t *c, reader_t *r, int addr) {
  static int syn[GV_SYN_SIZE];
  static int lvl[GV_LVL_SIZE];
  int ctx[GV_SYN_SIZE];
  int tc[GV_TC_SIZE];
  int start = r->pos;
  int used;

  if (mark_mb(c, addr) != 0) return -1;
  memset(ctx, 0, sizeof(ctx));
  ctx[GV_SYN_SLICE_I] = c->slice_i;
  neighbour_totals(c, addr, ctx);

  /* I_PCM: the parser takes mb_type and the samples without the alignment bits */
  int mb_type = get_ue(r);
  int type_bits = r->pos - start;
  if (mb_type == (c->slice_i ? 25 : 30)) {
    if (type_bits > 64) return fail("mb_type of MB %d is too long", addr);
    int aligned = (r->pos + 7) & ~7;
    if (aligned + PCM_SAMPLE_BITS > c->stop) return fail("I_PCM MB %d runs past the slice", addr);
    memcpy(pcm_scratch, &rbsp_bits[start], sizeof(int) * (size_t)type_bits);
    memcpy(&pcm_scratch[type_bits], &rbsp_bits[aligned], sizeof(int) * PCM_SAMPLE_BITS);
    used = gv_cavlc_parse(pcm_scratch, type_bits + PCM_SAMPLE_BITS, ctx, syn, lvl, tc);
    r->pos = aligned + PCM_SAMPLE_BITS;
    pcm_mbs++;
  } else {
    if (c->stop <= start) return fail("MB %d has no bits before the stop bit", addr);
    used = gv_cavlc_parse(&rbsp_bits[start], c->stop - start, ctx, syn, lvl, tc);
    r->pos = start + used;
  }
  if (used <= 0) return fail("macroblock_layer() of MB %d does not parse", addr);
  /* mb_qp_delta is coded for I16x16 and for MBs with a coded block pattern */
  if (syn[GV_SYN_KIND] == GV_MB_I16 || syn[GV_SYN_CBP_LUMA] || syn[GV_SYN_CBP_CHROMA])
    c->qp = (c->qp + syn[GV_SYN_QP_DELTA] + 52) % 52;
  mbs[addr].kind = syn[GV_SYN_KIND];
  mbs[addr].bits = used;
  mbs[addr].qp = c->qp;
  memcpy(mbs[addr].tc, tc, sizeof(tc));
  count_mb_escapes(syn, lvl);
  note_end(r, addr);
  return 0;
}

static int parse_slice(reader_t *r, slice_ctx_t *c, int nal_type, int nal_ref_idc) {
  const sps_t *s = &sps[c->stream];
  const pps_t *p = &pps[c->stream];
  if (!s->valid || !p->valid) return fail("slice with no SPS or PPS before it (stream %d)", c->stream);
  if (s->width_mbs != c->cols || s->height_mbs != c->rows)
    return fail("SPS width in MBs %d differs from the picture", s->width_mbs);

  /* slice header, clause 7.3.3 */
  c->first_mb = get_ue(r);
  int slice_type = get_ue(r) % 5;
  get_ue(r);
  get_bits(r, s->log2_max_frame_num);
  if (slice_type != 0 && slice_type != 2) return fail("slice_type %d", slice_type);
  c->slice_i = slice_type == 2;
  if (nal_type == 5) get_ue(r);
  if (s->poc_type == 0) {
    get_bits(r, s->log2_max_poc_lsb);
    if (p->bottom_field_poc) get_se(r);
  }
  if (p->redundant_pic_cnt) get_ue(r);
  if (!c->slice_i) {
    if (get_bit(r)) get_ue(r);
    if (get_bit(r)) {
      for (int idc = get_ue(r); idc != 3 && !r->overrun; idc = get_ue(r)) get_ue(r);
    }
    if (p->weighted_pred) return fail("weighted prediction in a P slice (%d)", 1);
  }
  if (nal_ref_idc != 0) {
    if (nal_type == 5) {
      get_bits(r, 2);
    } else if (get_bit(r)) {
      for (int op = get_ue(r); op != 0 && !r->overrun; op = get_ue(r)) {
        if (op == 1 || op == 3) get_ue(r);
        if (op == 2 || op == 3 || op == 6 || op == 4) get_ue(r);
      }
    }
  }
  c->qp = p->pic_init_qp + get_se(r);
  if (p->deblocking_control && get_ue(r) != 1) {
    get_se(r);
    get_se(r);
  }
  if (r->overrun) return fail("slice header ends early (%d)", r->pos);
  if (c->first_mb >= mb_total) return fail("first_mb_in_slice %d past the picture", c->first_mb);

  /* slice data, clause 7.3.4, CAVLC */
  int addr = c->first_mb;
  int more = 1;
  while (more) {
    if (!c->slice_i) {
      int run = get_ue(r);
      if (r->overrun || r->pos > c->stop) return fail("mb_skip_run runs past the stop bit (%d)", addr);
      for (int i = 0; i < run; i++) {
        if (mark_mb(c, addr) != 0) return -1;
        mbs[addr].kind = GV_MB_P_SKIP;
        mbs[addr].bits = 0;
        mbs[addr].qp = c->qp;
        memset(mbs[addr].tc, 0, sizeof(mbs[addr].tc));
        note_end(r, addr);
        addr++;
      }
      if (run > 0) more = r->pos < c->stop;
    }
    if (more) {
      if (parse_mb(c, r, addr) != 0) return -1;
      addr++;
    }
    more = r->pos < c->stop;
  }
  if (r->pos != c->stop) return fail("slice data ends at bit %d, not at the stop bit", r->pos);
  return 0;
}

static int parse_nal(int stream, const unsigned char *nal, int size, int cols, int rows) {
  int nal_type = nal[4] & 0x1f;
  int nal_ref_idc = (nal[4] >> 5) & 3;
  int bits = load_rbsp(nal, size);
  reader_t r = {rbsp_bits, bits, 0, 0};
  if (nal_type == 7) return parse_sps(&r, &sps[stream]);
  if (nal_type == 8) return parse_pps(&r, &pps[stream]);
  if (nal_type != 1 && nal_type != 5) return fail("NAL unit type %d", nal_type);
  if (slice_count >= PARSE_MAX_SLICES) return fail("more than %d slices", PARSE_MAX_SLICES);
  slice_ctx_t c;
  memset(&c, 0, sizeof(c));
  c.stream = stream;
  c.cols = cols;
  c.rows = rows;
  c.slice = slice_count;
  c.stop = stop_bit(bits);
  if (c.stop < 0) return fail("slice NAL unit %d has no stop bit", slice_count);
  r.size = c.stop;
  int result = parse_slice(&r, &c, nal_type, nal_ref_idc);
  slice_first[slice_count++] = c.first_mb;
  return result;
}

/* the picture's bytes, one call a byte, then tb_top_parse_picture */
void tb_top_parse_byte(int value) {
  if (buffer_size < PARSE_MAX_BYTES) buffer[buffer_size] = (unsigned char)value;
  buffer_size++;
}

/* returns 0, or -1 with the reason in tb_top_parse_error */
int tb_top_parse_picture(int stream, int cols, int rows) {
  int size = buffer_size;
  buffer_size = 0;
  slice_count = 0;
  prefix14 = 0;
  prefix15 = 0;
  pcm_mbs = 0;
  message[0] = '\0';
  mb_total = cols * rows;
  if (stream < 0 || stream > 1) return fail("stream %d", stream);
  if (size > PARSE_MAX_BYTES) return fail("picture of %d bytes is too large to parse", size);
  if (mb_total <= 0 || mb_total > PARSE_MAX_MBS) return fail("%d MBs", mb_total);
  for (int m = 0; m < mb_total; m++) {
    memset(&mbs[m], 0, sizeof(mbs[m]));
    mbs[m].slice = -1;
  }

  int begin = -1;
  for (int i = 0; i + 3 < size; i++) {
    if (buffer[i] || buffer[i + 1] || buffer[i + 2] || buffer[i + 3] != 1) continue;
    if (begin >= 0 && parse_nal(stream, &buffer[begin], i - begin, cols, rows) != 0) return -1;
    begin = i;
  }
  if (begin < 0) return fail("no start code in %d bytes", size);
  if (parse_nal(stream, &buffer[begin], size - begin, cols, rows) != 0) return -1;
  for (int m = 0; m < mb_total; m++)
    if (mbs[m].slice < 0) return fail("MB %d is in no slice", m);
  return 0;
}

const char *tb_top_parse_error(void) { return message; }

int tb_top_parsed(int field, int index) {
  int mb = index >= 0 && index < mb_total;
  switch (field) {
    case F_MB_COUNT: return mb_total;
    case F_SLICES: return slice_count;
    case F_PREFIX14: return prefix14;
    case F_PREFIX15: return prefix15;
    case F_PCM_MBS: return pcm_mbs;
    case F_MB_KIND: return mb ? mbs[index].kind : -1;
    case F_MB_BITS: return mb ? mbs[index].bits : -1;
    case F_MB_SLICE: return mb ? mbs[index].slice : -1;
    case F_MB_NAL_END: return mb ? mbs[index].nal_end : -1;
    case F_SLICE_FIRST: return index >= 0 && index < slice_count ? slice_first[index] : -1;
    case F_MB_QP: return mb ? mbs[index].qp : -1;
    default: return -1;
  }
}

/* after a reset of the block or of the stream */
void tb_top_parse_reset(int stream) {
  if (stream < 0 || stream > 1) return;
  memset(&sps[stream], 0, sizeof(sps[stream]));
  memset(&pps[stream], 0, sizeof(pps[stream]));
}

#ifdef __cplusplus
}
#endif
