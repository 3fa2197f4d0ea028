#include "gv_enc_internal.h"

static int clip_pixel(int value) { return value < 0 ? 0 : (value > 255 ? 255 : value); }

static int sum_of(const int *samples, int first, int count) {
  int total = 0;
  for (int k = first; k < first + count; k++) total += samples[k];
  return total;
}

/* p[k, -1] and p[-1, k] for k = -1 to size - 1 */
static int above_at(const gv_enc_edge_t *edge, int k) {
  return k < 0 ? edge->corner : edge->above[k];
}

static int left_at(const gv_enc_edge_t *edge, int k) {
  return k < 0 ? edge->corner : edge->left[k];
}

int gv_enc_i16_mode_ok(const gv_enc_edge_t *edge, int mode) {
  switch (mode) {
    case GV_I16_VERTICAL:
      return edge->have_above;
    case GV_I16_HORIZONTAL:
      return edge->have_left;
    case GV_I16_DC:
      return 1;
    default:
      return edge->have_above && edge->have_left && edge->have_corner;
  }
}

/* clause 8.3.3 */
void gv_enc_i16_pred(const gv_enc_edge_t *edge, int mode, int *pred256) {
  if (mode == GV_I16_VERTICAL || mode == GV_I16_HORIZONTAL) {
    for (int y = 0; y < 16; y++)
      for (int x = 0; x < 16; x++)
        pred256[16 * y + x] = mode == GV_I16_VERTICAL ? edge->above[x] : edge->left[y];
    return;
  }

  if (mode == GV_I16_DC) {
    int dc = 128;
    if (edge->have_above && edge->have_left)
      dc = (sum_of(edge->above, 0, 16) + sum_of(edge->left, 0, 16) + 16) >> 5;
    else if (edge->have_left)
      dc = (sum_of(edge->left, 0, 16) + 8) >> 4;
    else if (edge->have_above)
      dc = (sum_of(edge->above, 0, 16) + 8) >> 4;
    for (int k = 0; k < 256; k++) pred256[k] = dc;
    return;
  }

  int h = 0;
  int v = 0;
  for (int k = 0; k < 8; k++) {
    h += (k + 1) * (above_at(edge, 8 + k) - above_at(edge, 6 - k));
    v += (k + 1) * (left_at(edge, 8 + k) - left_at(edge, 6 - k));
  }
  int a = 16 * (edge->left[15] + edge->above[15]);
  int b = gv_enc_asr(5 * h + 32, 6);
  int c = gv_enc_asr(5 * v + 32, 6);
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++)
      pred256[16 * y + x] = clip_pixel(gv_enc_asr(a + b * (x - 7) + c * (y - 7) + 16, 5));
}

int gv_enc_chroma_mode_ok(const gv_enc_edge_t *edge, int mode) {
  switch (mode) {
    case GV_CHROMA_DC:
      return 1;
    case GV_CHROMA_HORIZONTAL:
      return edge->have_left;
    case GV_CHROMA_VERTICAL:
      return edge->have_above;
    default:
      return edge->have_above && edge->have_left && edge->have_corner;
  }
}

/* DC of one 4x4 chroma block, clause 8.3.4.1 to 8.3.4.3 */
static int chroma_dc(const gv_enc_edge_t *edge, int bx, int by) {
  int top = sum_of(edge->above, 4 * bx, 4);
  int left = sum_of(edge->left, 4 * by, 4);
  int have_top = edge->have_above;
  int have_left = edge->have_left;

  if (bx == by) {
    if (have_top && have_left) return (top + left + 4) >> 3;
    if (have_left) return (left + 2) >> 2;
    if (have_top) return (top + 2) >> 2;
  } else if (bx == 1) {
    if (have_top) return (top + 2) >> 2;
    if (have_left) return (left + 2) >> 2;
  } else {
    if (have_left) return (left + 2) >> 2;
    if (have_top) return (top + 2) >> 2;
  }
  return 128;
}

/* clause 8.3.4 for 4:2:0, one component */
void gv_enc_chroma_pred(const gv_enc_edge_t *edge, int mode, int *pred64) {
  if (mode == GV_CHROMA_DC) {
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) pred64[8 * y + x] = chroma_dc(edge, x >> 2, y >> 2);
    return;
  }

  if (mode == GV_CHROMA_HORIZONTAL || mode == GV_CHROMA_VERTICAL) {
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++)
        pred64[8 * y + x] = mode == GV_CHROMA_VERTICAL ? edge->above[x] : edge->left[y];
    return;
  }

  int h = 0;
  int v = 0;
  for (int k = 0; k < 4; k++) {
    h += (k + 1) * (above_at(edge, 4 + k) - above_at(edge, 2 - k));
    v += (k + 1) * (left_at(edge, 4 + k) - left_at(edge, 2 - k));
  }
  int a = 16 * (edge->left[7] + edge->above[7]);
  int b = gv_enc_asr(34 * h + 32, 6);
  int c = gv_enc_asr(34 * v + 32, 6);
  for (int y = 0; y < 8; y++)
    for (int x = 0; x < 8; x++)
      pred64[8 * y + x] = clip_pixel(gv_enc_asr(a + b * (x - 3) + c * (y - 3) + 16, 5));
}
