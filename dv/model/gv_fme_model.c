#include "gv_fme_model.h"

#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

static int pic_width = 64;
static int pic_height = 64;
static unsigned char ref_luma[GV_FME_MAX_HEIGHT][GV_FME_MAX_WIDTH];
static unsigned char ref_chroma[2][GV_FME_MAX_HEIGHT / 2][GV_FME_MAX_WIDTH / 2];
static unsigned char src_luma[GV_FME_MAX_HEIGHT][GV_FME_MAX_WIDTH];

static int call_args[GV_FME_ARG_COUNT];
static int call_res[GV_FME_RES_COUNT];
static unsigned char call_pred[48][16];

static const int lambda_table[52] = {
    1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  2,
    2,  2,  2,  3,  3,  3,  4,  4,  5,  5,  6,  7,  7,  8,  9,  10, 12, 13,
    15, 17, 19, 21, 23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83};

static unsigned rand_state = 1;

static unsigned next_rand(void) {
  rand_state ^= rand_state << 13;
  rand_state ^= rand_state >> 17;
  rand_state ^= rand_state << 5;
  return rand_state;
}

static int clip_pixel(int value) { return value < 0 ? 0 : (value > 255 ? 255 : value); }

static int clamp(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

/* arithmetic shift also for negative values */
static int asr(int value, int shift) { return value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift); }

static int ref_at(int x, int y) {
  return ref_luma[clamp(y, 0, pic_height - 1)][clamp(x, 0, pic_width - 1)];
}

/* six-tap sums, unrounded */
static int tap6(int e, int f, int g, int h, int i, int j) {
  return e - 5 * f + 20 * g + 20 * h - 5 * i + j;
}

static int half_h1(int x, int y) {
  return tap6(ref_at(x - 2, y), ref_at(x - 1, y), ref_at(x, y), ref_at(x + 1, y), ref_at(x + 2, y),
              ref_at(x + 3, y));
}

static int half_v1(int x, int y) {
  return tap6(ref_at(x, y - 2), ref_at(x, y - 1), ref_at(x, y), ref_at(x, y + 1), ref_at(x, y + 2),
              ref_at(x, y + 3));
}

static int half_b(int x, int y) { return clip_pixel((half_h1(x, y) + 16) >> 5); }

static int half_h(int x, int y) { return clip_pixel((half_v1(x, y) + 16) >> 5); }

static int half_j(int x, int y) {
  int j1 = tap6(half_h1(x, y - 2), half_h1(x, y - 1), half_h1(x, y), half_h1(x, y + 1),
                half_h1(x, y + 2), half_h1(x, y + 3));
  return clip_pixel((j1 + 512) >> 10);
}

static int avg(int p, int q) { return (p + q + 1) >> 1; }

/* sample at quarter-pel position (4x + xf, 4y + yf) of the reference, clause 8.4.2.2.1 */
static int luma_sample(int x, int y, int xf, int yf) {
  int g = ref_at(x, y);
  switch (yf * 4 + xf) {
    case 0: return g;
    case 1: return avg(g, half_b(x, y));
    case 2: return half_b(x, y);
    case 3: return avg(ref_at(x + 1, y), half_b(x, y));
    case 4: return avg(g, half_h(x, y));
    case 5: return avg(half_b(x, y), half_h(x, y));
    case 6: return avg(half_b(x, y), half_j(x, y));
    case 7: return avg(half_b(x, y), half_h(x + 1, y));
    case 8: return half_h(x, y);
    case 9: return avg(half_h(x, y), half_j(x, y));
    case 10: return half_j(x, y);
    case 11: return avg(half_j(x, y), half_h(x + 1, y));
    case 12: return avg(ref_at(x, y + 1), half_h(x, y));
    case 13: return avg(half_h(x, y), half_b(x, y + 1));
    case 14: return avg(half_j(x, y), half_b(x, y + 1));
    default: return avg(half_h(x + 1, y), half_b(x, y + 1));
  }
}

int gv_fme_model_luma_pred(int x, int y, int mv_x, int mv_y) {
  return luma_sample(x + asr(mv_x, 2), y + asr(mv_y, 2), mv_x & 3, mv_y & 3);
}

/* clause 8.4.2.2.2 with the luma vector as an eighth-pel chroma vector */
int gv_fme_model_chroma_pred(int plane, int x, int y, int mv_x, int mv_y) {
  int xf = mv_x & 7;
  int yf = mv_y & 7;
  int cx = x + asr(mv_x, 3);
  int cy = y + asr(mv_y, 3);
  int last_x = pic_width / 2 - 1;
  int last_y = pic_height / 2 - 1;
  const unsigned char(*c)[GV_FME_MAX_WIDTH / 2] = ref_chroma[plane];
  int a = c[clamp(cy, 0, last_y)][clamp(cx, 0, last_x)];
  int b = c[clamp(cy, 0, last_y)][clamp(cx + 1, 0, last_x)];
  int d0 = c[clamp(cy + 1, 0, last_y)][clamp(cx, 0, last_x)];
  int d1 = c[clamp(cy + 1, 0, last_y)][clamp(cx + 1, 0, last_x)];
  return ((8 - xf) * (8 - yf) * a + xf * (8 - yf) * b + (8 - xf) * yf * d0 + xf * yf * d1 + 32) >> 6;
}

int gv_fme_model_sample(int plane, int x, int y) {
  if (plane == GV_FME_PLANE_LUMA) return ref_at(x, y);
  if (plane == GV_FME_PLANE_SRC) return src_luma[clamp(y, 0, pic_height - 1)][clamp(x, 0, pic_width - 1)];
  return ref_chroma[plane - 1][clamp(y, 0, pic_height / 2 - 1)][clamp(x, 0, pic_width / 2 - 1)];
}

void gv_fme_model_picture(int width, int height, int kind, int seed, int shift_x, int shift_y) {
  int x, y, p;
  int phase_x, phase_y;
  pic_width = clamp(width, 16, GV_FME_MAX_WIDTH);
  pic_height = clamp(height, 16, GV_FME_MAX_HEIGHT);
  rand_state = (unsigned)seed * 2654435761u + 0x9e3779b9u;
  if (rand_state == 0) rand_state = 1;
  phase_x = next_rand() & 63;
  phase_y = next_rand() & 63;

  for (y = 0; y < pic_height; y++) {
    for (x = 0; x < pic_width; x++) {
      int value;
      if (kind == GV_FME_PIC_RANDOM) {
        value = next_rand() & 255;
      } else if (kind == GV_FME_PIC_FLAT) {
        value = 128;
      } else {
        value = 128 + ((x + phase_x) * 3 + (y + phase_y) * 2) % 96 - 48 + (int)(next_rand() % 9) - 4;
        value += ((x / 7 + y / 5) & 1) ? 20 : -20;
      }
      ref_luma[y][x] = (unsigned char)clip_pixel(value);
    }
  }

  for (p = 0; p < 2; p++) {
    for (y = 0; y < pic_height / 2; y++) {
      for (x = 0; x < pic_width / 2; x++) {
        ref_chroma[p][y][x] = (unsigned char)(kind == GV_FME_PIC_RANDOM ? (int)(next_rand() & 255)
                                                                         : clip_pixel(ref_at(2 * x, 2 * y) / 2 + 64 * p));
      }
    }
  }

  /* the shifted copy is the reference moved by a known quarter-pel vector */
  for (y = 0; y < pic_height; y++) {
    for (x = 0; x < pic_width; x++) {
      int value;
      if (kind == GV_FME_PIC_SHIFT) {
        value = gv_fme_model_luma_pred(x, y, shift_x, shift_y);
      } else if (kind == GV_FME_PIC_RANDOM) {
        value = next_rand() & 255;
      } else {
        value = clip_pixel(ref_at(x, y) + (int)(next_rand() % 7) - 3);
      }
      src_luma[y][x] = (unsigned char)value;
    }
  }
}

static void pred_block(int mb_x, int mb_y, int mv_x, int mv_y, int pred[16][16]) {
  int i, j;
  for (j = 0; j < 16; j++)
    for (i = 0; i < 16; i++) pred[j][i] = gv_fme_model_luma_pred(16 * mb_x + i, 16 * mb_y + j, mv_x, mv_y);
}

static int satd_of(int mb_x, int mb_y, const int pred[16][16]) {
  int total = 0;
  int bx, by, i, k;
  for (by = 0; by < 4; by++) {
    for (bx = 0; bx < 4; bx++) {
      int d[4][4], t[4][4];
      for (k = 0; k < 4; k++)
        for (i = 0; i < 4; i++)
          d[k][i] = src_luma[16 * mb_y + 4 * by + k][16 * mb_x + 4 * bx + i] - pred[4 * by + k][4 * bx + i];
      for (k = 0; k < 4; k++) {
        int s0 = d[k][0] + d[k][1], s1 = d[k][0] - d[k][1];
        int s2 = d[k][2] + d[k][3], s3 = d[k][2] - d[k][3];
        t[k][0] = s0 + s2;
        t[k][1] = s1 + s3;
        t[k][2] = s0 - s2;
        t[k][3] = s1 - s3;
      }
      for (i = 0; i < 4; i++) {
        int s0 = t[0][i] + t[1][i], s1 = t[0][i] - t[1][i];
        int s2 = t[2][i] + t[3][i], s3 = t[2][i] - t[3][i];
        total += abs(s0 + s2) + abs(s1 + s3) + abs(s0 - s2) + abs(s1 - s3);
      }
    }
  }
  return total >> 1;
}

int gv_fme_model_satd(int mb_x, int mb_y, int mv_x, int mv_y) {
  int pred[16][16];
  pred_block(mb_x, mb_y, mv_x, mv_y, pred);
  return satd_of(mb_x, mb_y, pred);
}

/* length of the signed exp-Golomb code, clause 9.1.1 */
static int se_bits(int value) {
  unsigned code = value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value);
  int bits = 1;
  code += 1;
  while (code > 1) {
    code >>= 1;
    bits += 2;
  }
  return bits;
}

static int median3(int a, int b, int c) {
  int lo = a < b ? a : b;
  int hi = a < b ? b : a;
  return c < lo ? lo : (c > hi ? hi : c);
}

typedef struct {
  int avail, inter, x, y;
} nbr_t;

static void write_chroma(int first_word, int mb_x, int mb_y, int mv_x, int mv_y) {
  int i, j;
  for (j = 0; j < 8; j++)
    for (i = 0; i < 8; i++) {
      call_pred[first_word + j][i] = (unsigned char)gv_fme_model_chroma_pred(0, 8 * mb_x + i, 8 * mb_y + j, mv_x, mv_y);
      call_pred[first_word + j][8 + i] = (unsigned char)gv_fme_model_chroma_pred(1, 8 * mb_x + i, 8 * mb_y + j, mv_x, mv_y);
    }
}

void gv_fme_model_mb(const int *args, int *res) {
  static const int offsets[8][2] = {{-1, -1}, {0, -1}, {1, -1}, {-1, 0}, {1, 0}, {-1, 1}, {0, 1}, {1, 1}};
  int mb_x = args[GV_FME_ARG_MB_X];
  int mb_y = args[GV_FME_ARG_MB_Y];
  int qp = args[GV_FME_ARG_QP];
  int lambda = lambda_table[qp > 51 ? 51 : (qp < 0 ? 0 : qp)];
  int work = args[GV_FME_ARG_WORK];
  nbr_t n[4], a, b, c;
  int ok[3], mvx[3], mvy[3], count = 0, which = 0, k;
  int mvp_x, mvp_y, skip_x, skip_y;
  int pred[16][16];
  int best_x, best_y, best_cost, centre_x, centre_y, cand = 0;
  int i, j;

  for (k = 0; k < 4; k++) {
    n[k].avail = args[GV_FME_ARG_NBR + 4 * k] != 0;
    n[k].inter = args[GV_FME_ARG_NBR + 4 * k + 1] != 0;
    n[k].x = n[k].inter ? args[GV_FME_ARG_NBR + 4 * k + 2] : 0;
    n[k].y = n[k].inter ? args[GV_FME_ARG_NBR + 4 * k + 3] : 0;
    if (!n[k].avail) n[k].inter = 0, n[k].x = 0, n[k].y = 0;
  }

  /* predictor, clause 8.4.1.3 */
  a = n[0];
  b = n[1];
  c = n[2].avail ? n[2] : n[3];
  if (!b.avail && !c.avail && a.avail) b = a, c = a;
  {
    nbr_t list[3];
    list[0] = a;
    list[1] = b;
    list[2] = c;
    for (k = 0; k < 3; k++) {
      ok[k] = list[k].avail && list[k].inter;
      mvx[k] = ok[k] ? list[k].x : 0;
      mvy[k] = ok[k] ? list[k].y : 0;
      if (ok[k]) count++, which = k;
    }
  }
  if (count == 1) {
    mvp_x = mvx[which];
    mvp_y = mvy[which];
  } else {
    mvp_x = median3(mvx[0], mvx[1], mvx[2]);
    mvp_y = median3(mvy[0], mvy[1], mvy[2]);
  }

  /* P_Skip vector, clause 8.4.1.1 */
  if (!n[0].avail || !n[1].avail || (n[0].inter && n[0].x == 0 && n[0].y == 0) ||
      (n[1].inter && n[1].x == 0 && n[1].y == 0)) {
    skip_x = 0;
    skip_y = 0;
  } else {
    skip_x = mvp_x;
    skip_y = mvp_y;
  }

  for (k = 0; k < GV_FME_RES_COUNT; k++) res[k] = 0;
  res[GV_FME_RES_MVP_X] = mvp_x;
  res[GV_FME_RES_MVP_Y] = mvp_y;
  res[GV_FME_RES_SKIP_X] = skip_x;
  res[GV_FME_RES_SKIP_Y] = skip_y;

  pred_block(mb_x, mb_y, skip_x, skip_y, pred);
  res[GV_FME_RES_SKIP_COST] = satd_of(mb_x, mb_y, pred);
  for (j = 0; j < 16; j++)
    for (i = 0; i < 16; i++) call_pred[16 + j][i] = (unsigned char)pred[j][i];

#define COST_OF(x, y) (gv_fme_model_satd(mb_x, mb_y, (x), (y)) + lambda * (se_bits((x) - mvp_x) + se_bits((y) - mvp_y)))

  if (work == GV_FME_WORK_REFINE) {
    centre_x = args[GV_FME_ARG_IME_X];
    centre_y = args[GV_FME_ARG_IME_Y];
    best_x = centre_x;
    best_y = centre_y;
    best_cost = COST_OF(best_x, best_y);
    res[GV_FME_RES_CAND_COST + cand++] = best_cost;
    for (k = 0; k < 8; k++) {
      int x = centre_x + 2 * offsets[k][0];
      int y = centre_y + 2 * offsets[k][1];
      int cost = COST_OF(x, y);
      res[GV_FME_RES_CAND_COST + cand++] = cost;
      if (cost < best_cost) best_x = x, best_y = y, best_cost = cost;
    }
    centre_x = best_x;
    centre_y = best_y;
    for (k = 0; k < 8; k++) {
      int x = centre_x + offsets[k][0];
      int y = centre_y + offsets[k][1];
      int cost = COST_OF(x, y);
      res[GV_FME_RES_CAND_COST + cand++] = cost;
      if (cost < best_cost) best_x = x, best_y = y, best_cost = cost;
    }
  } else if (work == GV_FME_WORK_STILL) {
    best_x = 0;
    best_y = 0;
    res[GV_FME_RES_FORCED] = 1;
    res[GV_FME_RES_FORCED_KIND] = (skip_x == 0 && skip_y == 0) ? 0 : 1;
  } else {
    best_x = skip_x;
    best_y = skip_y;
    res[GV_FME_RES_FORCED] = 1;
    res[GV_FME_RES_FORCED_KIND] = 0;
  }

  res[GV_FME_RES_MV_X] = best_x;
  res[GV_FME_RES_MV_Y] = best_y;
  pred_block(mb_x, mb_y, best_x, best_y, pred);
  res[GV_FME_RES_SATD] = satd_of(mb_x, mb_y, pred);
  res[GV_FME_RES_COST] = COST_OF(best_x, best_y);
  for (j = 0; j < 16; j++)
    for (i = 0; i < 16; i++) call_pred[j][i] = (unsigned char)pred[j][i];
#undef COST_OF

  write_chroma(32, mb_x, mb_y, best_x, best_y);
  write_chroma(40, mb_x, mb_y, skip_x, skip_y);
}

int gv_fme_model_arg(int index, int value) {
  if (index >= 0 && index < GV_FME_ARG_COUNT) call_args[index] = value;
  return 0;
}

int gv_fme_model_run(void) {
  gv_fme_model_mb(call_args, call_res);
  return 0;
}

int gv_fme_model_res(int index) { return (index >= 0 && index < GV_FME_RES_COUNT) ? call_res[index] : 0; }

int gv_fme_model_pred(int word, int sample) { return call_pred[word < 0 || word > 47 ? 0 : word][sample & 15]; }

#ifdef __cplusplus
}
#endif
