#include <stdlib.h>
#include <string.h>

#include "gv_enc_internal.h"
#include "gv_fme_model.h"
#include "gv_ime_model.h"

typedef struct {
  int avail;
  int inter;
  int mv_x;
  int mv_y;
} neighbour_t;

static int clamp_int(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

static int abs_int(int value) { return value < 0 ? -value : value; }

static int clip_pixel(int value) { return clamp_int(value, 0, 255); }

static int median3(int a, int b, int c) {
  int low = a < b ? a : b;
  int high = a < b ? b : a;
  return c < low ? low : (c > high ? high : c);
}

int gv_enc_asr(int value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (1 << bits) - 1) >> bits);
}

int gv_enc_pic_alloc(gv_enc_pic_t *pic, int width, int height) {
  size_t luma = (size_t)width * height;
  gv_enc_pic_free(pic);
  pic->width = width;
  pic->height = height;
  pic->plane[0] = (uint8_t *)calloc(luma, 1);
  pic->plane[1] = (uint8_t *)calloc(luma / 4, 1);
  pic->plane[2] = (uint8_t *)calloc(luma / 4, 1);
  return pic->plane[0] && pic->plane[1] && pic->plane[2] ? 0 : -1;
}

void gv_enc_pic_free(gv_enc_pic_t *pic) {
  for (int p = 0; p < 3; p++) {
    free(pic->plane[p]);
    pic->plane[p] = NULL;
  }
  pic->width = 0;
  pic->height = 0;
}

void gv_enc_pic_copy(gv_enc_pic_t *to, const gv_enc_pic_t *from) {
  size_t luma = (size_t)from->width * from->height;
  if (to->width != from->width || to->height != from->height)
    gv_enc_pic_alloc(to, from->width, from->height);
  memcpy(to->plane[0], from->plane[0], luma);
  memcpy(to->plane[1], from->plane[1], luma / 4);
  memcpy(to->plane[2], from->plane[2], luma / 4);
}

int gv_enc_luma_at(const gv_enc_pic_t *pic, int x, int y) {
  x = clamp_int(x, 0, pic->width - 1);
  y = clamp_int(y, 0, pic->height - 1);
  return pic->plane[0][(size_t)y * pic->width + x];
}

int gv_enc_chroma_at(const gv_enc_pic_t *pic, int comp, int x, int y) {
  int width = pic->width / 2;
  x = clamp_int(x, 0, width - 1);
  y = clamp_int(y, 0, pic->height / 2 - 1);
  return pic->plane[1 + comp][(size_t)y * width + x];
}

int gv_enc_hadamard_sum(const int *diff16) {
  int t[16];
  int total = 0;
  for (int k = 0; k < 4; k++) {
    const int *d = &diff16[4 * k];
    int s0 = d[0] + d[1];
    int s1 = d[0] - d[1];
    int s2 = d[2] + d[3];
    int s3 = d[2] - d[3];
    t[4 * k + 0] = s0 + s2;
    t[4 * k + 1] = s1 + s3;
    t[4 * k + 2] = s0 - s2;
    t[4 * k + 3] = s1 - s3;
  }
  for (int i = 0; i < 4; i++) {
    int s0 = t[i] + t[4 + i];
    int s1 = t[i] - t[4 + i];
    int s2 = t[8 + i] + t[12 + i];
    int s3 = t[8 + i] - t[12 + i];
    total += abs_int(s0 + s2) + abs_int(s1 + s3) + abs_int(s0 - s2) + abs_int(s1 - s3);
  }
  return total;
}

/* integer search */

int gv_enc_sad(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, int mb_x, int mb_y, int x, int y) {
  int sad = 0;
  for (int row = 0; row < 16; row++) {
    const uint8_t *s = &src->plane[0][(size_t)(16 * mb_y + row) * src->width + 16 * mb_x];
    for (int column = 0; column < 16; column++)
      sad += abs_int(s[column] - gv_enc_luma_at(ref, 16 * mb_x + x + column, 16 * mb_y + y + row));
  }
  return sad;
}

/* largest of the four 8x8 quadrant SADs of the zero vector */
int gv_enc_quadrant_sad(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, int mb_x, int mb_y) {
  int largest = 0;
  for (int quadrant = 0; quadrant < 4; quadrant++) {
    int left = 16 * mb_x + 8 * (quadrant & 1);
    int top = 16 * mb_y + 8 * (quadrant >> 1);
    int sad = 0;
    for (int row = 0; row < 8; row++) {
      const uint8_t *s = &src->plane[0][(size_t)(top + row) * src->width + left];
      for (int column = 0; column < 8; column++)
        sad += abs_int(s[column] - gv_enc_luma_at(ref, left + column, top + row));
    }
    if (sad > largest) largest = sad;
  }
  return largest;
}

static void load_neighbour(neighbour_t *n, const int *field) {
  n->avail = field[0] != 0;
  n->inter = field[1] != 0;
  n->mv_x = field[2];
  n->mv_y = field[3];
}

/* median prediction of clause 8.4.1.3 with the substitutions of both units */
static void predict(neighbour_t a, neighbour_t b, neighbour_t c, neighbour_t d, int *mvp_x,
                    int *mvp_y) {
  neighbour_t list[3];
  int ok[3];
  int ok_count = 0;
  int which = 0;
  int vx[3];
  int vy[3];

  if (!c.avail) c = d;
  if (!b.avail && !c.avail && a.avail) {
    b = a;
    c = a;
  }
  list[0] = a;
  list[1] = b;
  list[2] = c;
  for (int k = 0; k < 3; k++) {
    ok[k] = list[k].avail && list[k].inter;
    vx[k] = ok[k] ? list[k].mv_x : 0;
    vy[k] = ok[k] ? list[k].mv_y : 0;
    if (ok[k]) {
      ok_count++;
      which = k;
    }
  }
  if (ok_count == 1) {
    *mvp_x = vx[which];
    *mvp_y = vy[which];
  } else {
    *mvp_x = median3(vx[0], vx[1], vx[2]);
    *mvp_y = median3(vy[0], vy[1], vy[2]);
  }
}

static int inside_range(int x, int y) {
  return x >= -GV_IME_RANGE_X && x <= GV_IME_RANGE_X && y >= -GV_IME_RANGE_Y && y <= GV_IME_RANGE_Y;
}

void gv_enc_ime(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, const int *args, int *res) {
  static const int step_x[4] = {0, -1, 1, 0};
  static const int step_y[4] = {-1, 0, 0, 1};
  int mode = args[GV_IME_ARG_MODE];
  int mb_x = args[GV_IME_ARG_MB_X];
  int mb_y = args[GV_IME_ARG_MB_Y];
  int lambda = gv_ime_model_lambda(args[GV_IME_ARG_QP]);
  neighbour_t a;
  neighbour_t b;
  neighbour_t c;
  neighbour_t d;
  int mvp_x;
  int mvp_y;
  int count = 0;
  int iterations = 0;

  for (int k = 0; k < GV_IME_RESULTS; k++) res[k] = 0;
  if (mode != GV_IME_SEARCH && mode != GV_IME_ZERO_ONLY) return;

  a.avail = mb_x != 0 && args[GV_IME_ARG_MB_ADDR] != args[GV_IME_ARG_SLICE_FIRST];
  a.inter = 1;
  a.mv_x = args[GV_IME_ARG_LEFT_X];
  a.mv_y = args[GV_IME_ARG_LEFT_Y];
  load_neighbour(&b, &args[GV_IME_ARG_B]);
  load_neighbour(&c, &args[GV_IME_ARG_C]);
  load_neighbour(&d, &args[GV_IME_ARG_D]);
  predict(a, b, c, d, &mvp_x, &mvp_y);

#define IME_COST(x, y, sad) \
  ((sad) + lambda * (gv_ime_model_se_bits(4 * (x)-mvp_x) + gv_ime_model_se_bits(4 * (y)-mvp_y)))

  int zero_sad = gv_enc_sad(ref, src, mb_x, mb_y, 0, 0);
  int best_x = 0;
  int best_y = 0;
  int best_sad = zero_sad;
  int best_cost = IME_COST(0, 0, zero_sad);
  count = 1;

  if (mode == GV_IME_SEARCH && !args[GV_IME_ARG_STILL]) {
    int start_x = clamp_int(gv_enc_asr(mvp_x + 2, 2), -GV_IME_RANGE_X, GV_IME_RANGE_X);
    int start_y = clamp_int(gv_enc_asr(mvp_y + 2, 2), -GV_IME_RANGE_Y, GV_IME_RANGE_Y);
    int prev_valid = 0;
    int prev_x = 0;
    int prev_y = 0;

    if (start_x != 0 || start_y != 0) {
      int sad = gv_enc_sad(ref, src, mb_x, mb_y, start_x, start_y);
      int cost = IME_COST(start_x, start_y, sad);
      count++;
      if (cost < best_cost) {
        best_x = start_x;
        best_y = start_y;
        best_sad = sad;
        best_cost = cost;
      }
    }

    for (iterations = 1; iterations <= GV_IME_ITER_MAX; iterations++) {
      int centre_x = best_x;
      int centre_y = best_y;
      for (int step = 0; step < 4; step++) {
        int x = centre_x + step_x[step];
        int y = centre_y + step_y[step];
        if (!inside_range(x, y)) continue;
        if (prev_valid && x == prev_x && y == prev_y) continue;
        int sad = gv_enc_sad(ref, src, mb_x, mb_y, x, y);
        int cost = IME_COST(x, y, sad);
        count++;
        if (cost < best_cost) {
          best_x = x;
          best_y = y;
          best_sad = sad;
          best_cost = cost;
        }
      }
      if (best_x == centre_x && best_y == centre_y) break;
      prev_valid = 1;
      prev_x = centre_x;
      prev_y = centre_y;
    }
    if (iterations > GV_IME_ITER_MAX) iterations = GV_IME_ITER_MAX;
  }
#undef IME_COST

  res[GV_IME_RES_ZERO_SAD] = zero_sad;
  res[GV_IME_RES_QUAD_SAD] = gv_enc_quadrant_sad(ref, src, mb_x, mb_y);
  res[GV_IME_RES_MV_X] = 4 * best_x;
  res[GV_IME_RES_MV_Y] = 4 * best_y;
  res[GV_IME_RES_COST] = best_cost;
  res[GV_IME_RES_SAD] = best_sad;
  res[GV_IME_RES_MVP_X] = mvp_x;
  res[GV_IME_RES_MVP_Y] = mvp_y;
  res[GV_IME_RES_CANDIDATES] = count;
  res[GV_IME_RES_ITERATIONS] = iterations;
}

/* luma interpolation, clause 8.4.2.2.1 */

static int tap6(int e, int f, int g, int h, int i, int j) {
  return e - 5 * f + 20 * g + 20 * h - 5 * i + j;
}

static int half_h1(const gv_enc_pic_t *ref, int x, int y) {
  return tap6(gv_enc_luma_at(ref, x - 2, y), gv_enc_luma_at(ref, x - 1, y),
              gv_enc_luma_at(ref, x, y), gv_enc_luma_at(ref, x + 1, y),
              gv_enc_luma_at(ref, x + 2, y), gv_enc_luma_at(ref, x + 3, y));
}

static int half_v1(const gv_enc_pic_t *ref, int x, int y) {
  return tap6(gv_enc_luma_at(ref, x, y - 2), gv_enc_luma_at(ref, x, y - 1),
              gv_enc_luma_at(ref, x, y), gv_enc_luma_at(ref, x, y + 1),
              gv_enc_luma_at(ref, x, y + 2), gv_enc_luma_at(ref, x, y + 3));
}

static int half_b(const gv_enc_pic_t *ref, int x, int y) {
  return clip_pixel((half_h1(ref, x, y) + 16) >> 5);
}

static int half_h(const gv_enc_pic_t *ref, int x, int y) {
  return clip_pixel((half_v1(ref, x, y) + 16) >> 5);
}

static int half_j(const gv_enc_pic_t *ref, int x, int y) {
  int j1 = tap6(half_h1(ref, x, y - 2), half_h1(ref, x, y - 1), half_h1(ref, x, y),
                half_h1(ref, x, y + 1), half_h1(ref, x, y + 2), half_h1(ref, x, y + 3));
  return clip_pixel((j1 + 512) >> 10);
}

static int avg(int p, int q) { return (p + q + 1) >> 1; }

int gv_enc_luma_mc(const gv_enc_pic_t *ref, int x, int y, int mv_x, int mv_y) {
  int xf = mv_x & 3;
  int yf = mv_y & 3;
  x += gv_enc_asr(mv_x, 2);
  y += gv_enc_asr(mv_y, 2);
  int g = gv_enc_luma_at(ref, x, y);
  switch (yf * 4 + xf) {
    case 0:
      return g;
    case 1:
      return avg(g, half_b(ref, x, y));
    case 2:
      return half_b(ref, x, y);
    case 3:
      return avg(gv_enc_luma_at(ref, x + 1, y), half_b(ref, x, y));
    case 4:
      return avg(g, half_h(ref, x, y));
    case 5:
      return avg(half_b(ref, x, y), half_h(ref, x, y));
    case 6:
      return avg(half_b(ref, x, y), half_j(ref, x, y));
    case 7:
      return avg(half_b(ref, x, y), half_h(ref, x + 1, y));
    case 8:
      return half_h(ref, x, y);
    case 9:
      return avg(half_h(ref, x, y), half_j(ref, x, y));
    case 10:
      return half_j(ref, x, y);
    case 11:
      return avg(half_j(ref, x, y), half_h(ref, x + 1, y));
    case 12:
      return avg(gv_enc_luma_at(ref, x, y + 1), half_h(ref, x, y));
    case 13:
      return avg(half_h(ref, x, y), half_b(ref, x, y + 1));
    case 14:
      return avg(half_j(ref, x, y), half_b(ref, x, y + 1));
    default:
      return avg(half_h(ref, x + 1, y), half_b(ref, x, y + 1));
  }
}

/* clause 8.4.2.2.2, the luma vector used as an eighth-pel chroma vector */
int gv_enc_chroma_mc(const gv_enc_pic_t *ref, int comp, int x, int y, int mv_x, int mv_y) {
  int xf = mv_x & 7;
  int yf = mv_y & 7;
  int cx = x + gv_enc_asr(mv_x, 3);
  int cy = y + gv_enc_asr(mv_y, 3);
  int a = gv_enc_chroma_at(ref, comp, cx, cy);
  int b = gv_enc_chroma_at(ref, comp, cx + 1, cy);
  int c = gv_enc_chroma_at(ref, comp, cx, cy + 1);
  int d = gv_enc_chroma_at(ref, comp, cx + 1, cy + 1);
  return ((8 - xf) * (8 - yf) * a + xf * (8 - yf) * b + (8 - xf) * yf * c + xf * yf * d + 32) >> 6;
}

static void luma_block(const gv_enc_pic_t *ref, int mb_x, int mb_y, int mv_x, int mv_y,
                       uint8_t pred[16][16]) {
  for (int j = 0; j < 16; j++)
    for (int i = 0; i < 16; i++)
      pred[j][i] = (uint8_t)gv_enc_luma_mc(ref, 16 * mb_x + i, 16 * mb_y + j, mv_x, mv_y);
}

static int satd_mb(const gv_enc_pic_t *src, int mb_x, int mb_y, uint8_t pred[16][16]) {
  int total = 0;
  int diff[16];
  for (int by = 0; by < 4; by++) {
    for (int bx = 0; bx < 4; bx++) {
      for (int k = 0; k < 4; k++) {
        const uint8_t *s =
            &src->plane[0][(size_t)(16 * mb_y + 4 * by + k) * src->width + 16 * mb_x];
        for (int i = 0; i < 4; i++) diff[4 * k + i] = s[4 * bx + i] - pred[4 * by + k][4 * bx + i];
      }
      total += gv_enc_hadamard_sum(diff);
    }
  }
  return total >> 1;
}

static void chroma_words(const gv_enc_pic_t *ref, int mb_x, int mb_y, int mv_x, int mv_y,
                         uint8_t words[8][16]) {
  for (int j = 0; j < 8; j++) {
    for (int i = 0; i < 8; i++) {
      words[j][i] = (uint8_t)gv_enc_chroma_mc(ref, 0, 8 * mb_x + i, 8 * mb_y + j, mv_x, mv_y);
      words[j][8 + i] = (uint8_t)gv_enc_chroma_mc(ref, 1, 8 * mb_x + i, 8 * mb_y + j, mv_x, mv_y);
    }
  }
}

void gv_enc_fme(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, const int *args, int *res,
                uint8_t pred[48][16]) {
  static const int offsets[8][2] = {{-1, -1}, {0, -1}, {1, -1}, {-1, 0},
                                    {1, 0},   {-1, 1}, {0, 1},  {1, 1}};
  int mb_x = args[GV_FME_ARG_MB_X];
  int mb_y = args[GV_FME_ARG_MB_Y];
  int lambda = gv_ime_model_lambda(args[GV_FME_ARG_QP]);
  int work = args[GV_FME_ARG_WORK];
  neighbour_t n[4];
  uint8_t block[16][16];
  int mvp_x;
  int mvp_y;
  int skip_x;
  int skip_y;
  int best_x;
  int best_y;
  int cand = 0;

  for (int k = 0; k < GV_FME_RES_COUNT; k++) res[k] = 0;
  for (int k = 0; k < 4; k++) {
    load_neighbour(&n[k], &args[GV_FME_ARG_NBR + 4 * k]);
    if (!n[k].avail) n[k].inter = 0;
    if (!n[k].inter) {
      n[k].mv_x = 0;
      n[k].mv_y = 0;
    }
  }

  /* predictor and P_Skip vector, clauses 8.4.1.3 and 8.4.1.1 */
  predict(n[0], n[1], n[2], n[3], &mvp_x, &mvp_y);
  if (!n[0].avail || !n[1].avail || (n[0].inter && n[0].mv_x == 0 && n[0].mv_y == 0) ||
      (n[1].inter && n[1].mv_x == 0 && n[1].mv_y == 0)) {
    skip_x = 0;
    skip_y = 0;
  } else {
    skip_x = mvp_x;
    skip_y = mvp_y;
  }
  res[GV_FME_RES_MVP_X] = mvp_x;
  res[GV_FME_RES_MVP_Y] = mvp_y;
  res[GV_FME_RES_SKIP_X] = skip_x;
  res[GV_FME_RES_SKIP_Y] = skip_y;

  luma_block(ref, mb_x, mb_y, skip_x, skip_y, block);
  res[GV_FME_RES_SKIP_COST] = satd_mb(src, mb_x, mb_y, block);
  memcpy(pred[16], block, sizeof(block));

#define FME_COST(x, y)                           \
  (luma_block(ref, mb_x, mb_y, (x), (y), block), \
   satd_mb(src, mb_x, mb_y, block) +             \
       lambda * (gv_ime_model_se_bits((x)-mvp_x) + gv_ime_model_se_bits((y)-mvp_y)))

  if (work == GV_FME_WORK_REFINE) {
    int centre_x = args[GV_FME_ARG_IME_X];
    int centre_y = args[GV_FME_ARG_IME_Y];
    int best_cost;
    best_x = centre_x;
    best_y = centre_y;
    best_cost = FME_COST(best_x, best_y);
    res[GV_FME_RES_CAND_COST + cand++] = best_cost;
    for (int step = 1; step >= 0; step--) {
      int scale = step + 1;
      for (int k = 0; k < 8; k++) {
        int x = centre_x + scale * offsets[k][0];
        int y = centre_y + scale * offsets[k][1];
        int cost = FME_COST(x, y);
        res[GV_FME_RES_CAND_COST + cand++] = cost;
        if (cost < best_cost) {
          best_x = x;
          best_y = y;
          best_cost = cost;
        }
      }
      centre_x = best_x;
      centre_y = best_y;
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
  res[GV_FME_RES_COST] = FME_COST(best_x, best_y);
  res[GV_FME_RES_SATD] = satd_mb(src, mb_x, mb_y, block);
  memcpy(pred[0], block, sizeof(block));
#undef FME_COST

  chroma_words(ref, mb_x, mb_y, best_x, best_y, &pred[32]);
  chroma_words(ref, mb_x, mb_y, skip_x, skip_y, &pred[40]);
}
