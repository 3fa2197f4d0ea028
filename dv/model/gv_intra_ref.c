#include "gv_intra_ref.h"

#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

static int pic_width = 64;
static int pic_height = 64;
static unsigned char planes[6][GV_INTRA_MAX_HEIGHT][GV_INTRA_MAX_WIDTH];
static int results[GV_INTRA_RES_COUNT];

/* lambda of the integer search, round(sqrt(0.85 * 2^((qp - 12) / 3))), at least 1 */
static const int lambda_table[52] = {
    1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  2,
    2,  2,  2,  3,  3,  3,  4,  4,  5,  5,  6,  7,  7,  8,  9,  10, 12, 13,
    15, 17, 19, 21, 23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83};

static const int hadamard[4][4] = {
    {1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};

static unsigned rand_state = 1;

static unsigned next_rand(void) {
  rand_state ^= rand_state << 13;
  rand_state ^= rand_state >> 17;
  rand_state ^= rand_state << 5;
  return rand_state;
}

static int clamp_int(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

static int clip_pel(int value) { return clamp_int(value, 0, 255); }

/* arithmetic shift right, rounding towards minus infinity as H.264 defines >> */
static int shift_down(int value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (1 << bits) - 1) >> bits);
}

static int noise(int amplitude) {
  return (int)(next_rand() % (unsigned)(2 * amplitude + 1)) - amplitude;
}

int gv_intra_ref_lambda(int qp) { return lambda_table[clamp_int(qp, 0, 51)]; }

int gv_intra_ref_sample(int plane, int x, int y) {
  int shift = (plane == GV_INTRA_SRC_Y || plane == GV_INTRA_REC_Y) ? 0 : 1;
  x = clamp_int(x, 0, (pic_width >> shift) - 1);
  y = clamp_int(y, 0, (pic_height >> shift) - 1);
  return planes[clamp_int(plane, 0, 5)][y][x];
}

/* content of one source plane at (x, y), per MB of luma for the patterned kinds */
static int content(int kind, int plane, int x, int y, int scale) {
  int mb_x = (x * scale) / 16;
  int mb_y = (y * scale) / 16;
  int pattern = (mb_x * 7 + mb_y * 3 + plane) % 4;
  /* patterns of 2x2 MBs, so that a left or above neighbour often continues them */
  int region = ((mb_x / 2) + (mb_y / 2) * 3 + plane) % 4;
  switch (kind) {
    case GV_INTRA_PIC_SMOOTH:
      return clip_pel(40 + plane * 30 + (x * scale * 3) / 4 + (y * scale) / 2 + noise(3));
    case GV_INTRA_PIC_STRIPES:
      if (region == 0) return clip_pel((((x / 2) & 1) ? 200 : 40) + noise(2));
      if (region == 1) return clip_pel((((y / 2) & 1) ? 220 : 30) + noise(2));
      if (pattern == 0) return ((x / 2) & 1) ? 200 : 40;
      if (pattern == 1) return ((y / 2) & 1) ? 220 : 30;
      if (pattern == 2) return clip_pel(128 + (x % 16) * 8 - (y % 16) * 5);
      return clip_pel(100 + noise(20));
    case GV_INTRA_PIC_FLAT:
      return ((next_rand() % 64) == 0) ? 90 + noise(2) : 90;
    case GV_INTRA_PIC_DIAGONAL:
      /* two flat areas split by a diagonal edge of random slope in each MB */
      if (plane == 0) {
        int lx = x % 16;
        int ly = y % 16;
        int slope = 1 + (mb_x * 5 + mb_y * 11) % 3;
        int flip = ((mb_x + mb_y) & 1) ? lx : 15 - lx;
        return (flip * slope > ly * 2 + (mb_x % 4)) ? 200 + noise(1) : 50 + noise(1);
      }
      return clip_pel(100 + plane * 20 + noise(2));
    case GV_INTRA_PIC_TEXTURE:
      /* fine stripes of two pixels that turn between vertical and horizontal in
         each 8x8 quarter of an MB */
      if (((x * scale / 8) + (y * scale / 8)) & 1)
        return clip_pel((((x / 2) & 1) ? 180 : 60) + noise(2));
      return clip_pel((((y / 2) & 1) ? 190 : 70) + noise(2));
    case GV_INTRA_PIC_LEVEL:
      /* 7 above mid-grey: an MB without neighbours has cost4 equal to cost16
         at lambda 15, 8 * 7 + 64 * 15 against 128 * 7 + 8 * 15 */
      return 135;
    case GV_INTRA_PIC_EXTREME:
      if (pattern == 0) return (next_rand() & 1) ? 255 : 0;
      if (pattern == 1) return clip_pel((x % 16) * 40 - (y % 16) * 30 + 100);
      if (pattern == 2) return clip_pel(255 - (x % 16) * 35 + (y % 16) * 45);
      return ((x + y) & 1) ? 255 : 0;
    default:
      return (int)(next_rand() & 0xff);
  }
}

void gv_intra_ref_picture(int width, int height, int kind, int seed) {
  pic_width = clamp_int(width, 16, GV_INTRA_MAX_WIDTH);
  pic_height = clamp_int(height, 16, GV_INTRA_MAX_HEIGHT);
  rand_state = (unsigned)seed * 2654435761u + 1u;
  if (rand_state == 0) rand_state = 1;
  for (int plane = 0; plane < 3; plane++) {
    int scale = plane == 0 ? 1 : 2;
    for (int y = 0; y < pic_height / scale; y++) {
      for (int x = 0; x < pic_width / scale; x++) {
        int value = content(kind, plane, x, y, scale);
        planes[plane][y][x] = (unsigned char)value;
        /* the reconstruction is a noisy copy, or unrelated for random content */
        if (kind == GV_INTRA_PIC_RANDOM)
          planes[plane + 3][y][x] = (unsigned char)(next_rand() & 0xff);
        else if (kind == GV_INTRA_PIC_FLAT || kind == GV_INTRA_PIC_LEVEL)
          planes[plane + 3][y][x] = (unsigned char)value;
        else
          planes[plane + 3][y][x] = (unsigned char)clip_pel(value + noise(4));
      }
    }
  }
}

/* SATD of a w x h area: the 4x4 Hadamard transform of each residual block,
   the absolute coefficients summed over all blocks, halved */
static int satd_of(int w, int h, const int src[16][16], const int pred[16][16]) {
  int total = 0;
  for (int by = 0; by < h; by += 4) {
    for (int bx = 0; bx < w; bx += 4) {
      int diff[4][4];
      int rows[4][4];
      for (int j = 0; j < 4; j++)
        for (int i = 0; i < 4; i++) diff[j][i] = src[by + j][bx + i] - pred[by + j][bx + i];
      for (int j = 0; j < 4; j++)
        for (int u = 0; u < 4; u++) {
          rows[j][u] = 0;
          for (int i = 0; i < 4; i++) rows[j][u] += hadamard[u][i] * diff[j][i];
        }
      for (int v = 0; v < 4; v++)
        for (int u = 0; u < 4; u++) {
          int coef = 0;
          for (int j = 0; j < 4; j++) coef += hadamard[v][j] * rows[j][u];
          total += abs(coef);
        }
    }
  }
  return total;
}

/* neighbours of one component: top[-1] is the above-left sample */
typedef struct {
  int size;
  int top_store[17];
  int *top;
  int left[16];
  int avail_a;
  int avail_b;
  int avail_d;
} edge_t;

/* Intra16x16 prediction, H.264 clause 8.3.3 */
static int predict_luma(int mode, const edge_t *e, int pred[16][16]) {
  int sum_top = 0;
  int sum_left = 0;
  for (int k = 0; k < 16; k++) {
    sum_top += e->top[k];
    sum_left += e->left[k];
  }
  if (mode == 0 && !e->avail_b) return 0;
  if (mode == 1 && !e->avail_a) return 0;
  if (mode == 3 && !(e->avail_a && e->avail_b && e->avail_d)) return 0;
  for (int y = 0; y < 16; y++) {
    for (int x = 0; x < 16; x++) {
      int value;
      if (mode == 0) {
        value = e->top[x];
      } else if (mode == 1) {
        value = e->left[y];
      } else if (mode == 2) {
        if (e->avail_a && e->avail_b)
          value = (sum_top + sum_left + 16) >> 5;
        else if (e->avail_a)
          value = (sum_left + 8) >> 4;
        else if (e->avail_b)
          value = (sum_top + 8) >> 4;
        else
          value = 128;
      } else {
        int h = 0;
        int v = 0;
        for (int k = 0; k < 8; k++) {
          h += (k + 1) * (e->top[8 + k] - e->top[6 - k]);
          v += (k + 1) * (e->left[8 + k] - (6 - k < 0 ? e->top[-1] : e->left[6 - k]));
        }
        int a = 16 * (e->left[15] + e->top[15]);
        int b = shift_down(5 * h + 32, 6);
        int c = shift_down(5 * v + 32, 6);
        value = clip_pel(shift_down(a + b * (x - 7) + c * (y - 7) + 16, 5));
      }
      pred[y][x] = value;
    }
  }
  return 1;
}

/* chroma prediction of one 8x8 component, H.264 clause 8.3.4, 4:2:0 */
static int predict_chroma(int mode, const edge_t *e, int pred[16][16]) {
  if (mode == 1 && !e->avail_a) return 0;
  if (mode == 2 && !e->avail_b) return 0;
  if (mode == 3 && !(e->avail_a && e->avail_b && e->avail_d)) return 0;
  for (int y = 0; y < 8; y++) {
    for (int x = 0; x < 8; x++) {
      int value;
      if (mode == 0) {
        int x0 = x & 4;
        int y0 = y & 4;
        int st = 0;
        int sl = 0;
        for (int k = 0; k < 4; k++) {
          st += e->top[x0 + k];
          sl += e->left[y0 + k];
        }
        int both = (st + sl + 4) >> 3;
        int top_only = (st + 2) >> 2;
        int left_only = (sl + 2) >> 2;
        if ((x0 == 0 && y0 == 0) || (x0 > 0 && y0 > 0)) {
          if (e->avail_a && e->avail_b)
            value = both;
          else if (e->avail_a)
            value = left_only;
          else if (e->avail_b)
            value = top_only;
          else
            value = 128;
        } else if (x0 > 0) {
          if (e->avail_b)
            value = top_only;
          else if (e->avail_a)
            value = left_only;
          else
            value = 128;
        } else {
          if (e->avail_a)
            value = left_only;
          else if (e->avail_b)
            value = top_only;
          else
            value = 128;
        }
      } else if (mode == 1) {
        value = e->left[y];
      } else if (mode == 2) {
        value = e->top[x];
      } else {
        int h = 0;
        int v = 0;
        for (int k = 0; k < 4; k++) {
          h += (k + 1) * (e->top[4 + k] - e->top[2 - k]);
          v += (k + 1) * (e->left[4 + k] - (2 - k < 0 ? e->top[-1] : e->left[2 - k]));
        }
        int a = 16 * (e->left[7] + e->top[7]);
        int b = shift_down(34 * h + 32, 6);
        int c = shift_down(34 * v + 32, 6);
        value = clip_pel(shift_down(a + b * (x - 3) + c * (y - 3) + 16, 5));
      }
      pred[y][x] = value;
    }
  }
  return 1;
}

/* estimated neighbours: the reconstruction above, the source to the left */
static void edges_of(int plane, int mb_x, int mb_y, int avail_a, int avail_b, int avail_d,
                     edge_t *e) {
  int size = plane == 0 ? 16 : 8;
  int x0 = mb_x * size;
  int y0 = mb_y * size;
  e->size = size;
  e->top = &e->top_store[1];
  e->avail_a = avail_a;
  e->avail_b = avail_b;
  e->avail_d = avail_d;
  e->top[-1] = avail_d ? planes[plane + 3][y0 - 1][x0 - 1] : 0;
  for (int k = 0; k < 16; k++) {
    e->top[k] = (avail_b && k < size) ? planes[plane + 3][y0 - 1][x0 + k] : 0;
    e->left[k] = (avail_a && k < size) ? planes[plane][y0 + k][x0 - 1] : 0;
  }
}

void gv_intra_ref_mb(int mb_addr, int mb_x, int mb_y, int slice_first_mb, int mb_cols, int qp,
                     int pic_type, int force_pcm, int still, int filler) {
  int src[16][16];
  int pred[16][16];
  int avail_a = mb_x > 0 && mb_addr - 1 >= slice_first_mb;
  int avail_b = mb_y > 0 && mb_addr - mb_cols >= slice_first_mb;
  int avail_d = mb_x > 0 && mb_y > 0 && mb_addr - mb_cols - 1 >= slice_first_mb;
  int avail_c = mb_y > 0 && mb_x + 1 < mb_cols && mb_addr - mb_cols + 1 >= slice_first_mb;
  int costed = !force_pcm && (pic_type == GV_INTRA_PIC_IDR ||
                              (pic_type == GV_INTRA_PIC_P && !still && !filler));
  edge_t edge;

  for (int k = 0; k < GV_INTRA_RES_COUNT; k++) results[k] = 0;
  results[GV_INTRA_RES_COSTED] = costed;
  results[GV_INTRA_RES_AVAIL_A] = avail_a;
  results[GV_INTRA_RES_AVAIL_B] = avail_b;
  results[GV_INTRA_RES_AVAIL_D] = avail_d;
  results[GV_INTRA_RES_AVAIL_C] = avail_c;
  results[GV_INTRA_RES_I16_MODE] = 2;
  results[GV_INTRA_RES_CHROMA_MODE] = 0;
  for (int k = 0; k < 4; k++) {
    results[GV_INTRA_RES_LUMA_SATD + k] = -1;
    results[GV_INTRA_RES_CHROMA_SATD + k] = -1;
  }
  if (!costed) return;

  /* luma */
  edges_of(0, mb_x, mb_y, avail_a, avail_b, avail_d, &edge);
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++) src[y][x] = planes[GV_INTRA_SRC_Y][16 * mb_y + y][16 * mb_x + x];
  int best = -1;
  for (int mode = 0; mode < 4; mode++) {
    if (!predict_luma(mode, &edge, pred)) continue;
    int satd = satd_of(16, 16, src, pred) >> 1;
    results[GV_INTRA_RES_LUMA_SATD + mode] = satd;
    if (best < 0 || satd < best) {
      best = satd;
      results[GV_INTRA_RES_I16_MODE] = mode;
    }
  }
  results[GV_INTRA_RES_SATD16] = best;
  results[GV_INTRA_RES_INTRA_COST] = best + 8 * gv_intra_ref_lambda(qp);

  /* chroma, both components in one sum */
  int sums[4] = {0, 0, 0, 0};
  int usable[4] = {1, 1, 1, 1};
  for (int comp = 0; comp < 2; comp++) {
    edges_of(1 + comp, mb_x, mb_y, avail_a, avail_b, avail_d, &edge);
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++)
        src[y][x] = planes[GV_INTRA_SRC_CB + comp][8 * mb_y + y][8 * mb_x + x];
    for (int mode = 0; mode < 4; mode++) {
      if (!predict_chroma(mode, &edge, pred)) {
        usable[mode] = 0;
        continue;
      }
      sums[mode] += satd_of(8, 8, src, pred);
    }
  }
  best = -1;
  for (int mode = 0; mode < 4; mode++) {
    if (!usable[mode]) continue;
    int satd = sums[mode] >> 1;
    results[GV_INTRA_RES_CHROMA_SATD + mode] = satd;
    if (best < 0 || satd < best) {
      best = satd;
      results[GV_INTRA_RES_CHROMA_MODE] = mode;
    }
  }
}

int gv_intra_ref_res(int index) {
  return (index >= 0 && index < GV_INTRA_RES_COUNT) ? results[index] : 0;
}

int gv_intra_ref_decide(int force_pcm, int pic_type, int filler, int moving, int res_inter,
                        int res_forced, int res_forced_kind, int res_cost, int costed, int cost16,
                        int cost4) {
  int intra_cost = cost4 < cost16 ? cost4 : cost16;
  if (force_pcm) return GV_INTRA_MB_I_PCM;
  if (pic_type == GV_INTRA_PIC_IDR && filler) return GV_INTRA_MB_I16;
  if (pic_type != GV_INTRA_PIC_IDR && res_forced) return res_forced_kind;
  if (pic_type != GV_INTRA_PIC_IDR && res_inter && (!costed || !moving || res_cost <= intra_cost))
    return GV_INTRA_MB_P_L0;
  if (costed && cost4 < cost16) return GV_INTRA_MB_I4;
  return GV_INTRA_MB_I16;
}

#ifdef __cplusplus
}
#endif
