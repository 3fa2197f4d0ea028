#include "gv_dbf_model.h"

#include <stdlib.h>
#include <string.h>

/* H.264 Table 8-16, indexA and indexB from 0 to 51 */
static const unsigned char alpha_table[52] = {
    0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,   0,   0,   0,   0,   0,   4,   4,
    5,  6,  7,  8,  9,  10, 12, 13, 15, 17, 20,  22,  25,  28,  32,  36,  40,  45,
    50, 56, 63, 71, 80, 90, 101, 113, 127, 144, 162, 182, 203, 226, 255, 255};

static const unsigned char beta_table[52] = {
    0, 0, 0, 0, 0, 0, 0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  2,  2,
    2, 3, 3, 3, 3, 4, 4,  4,  6,  6,  7,  7,  8,  8,  9,  9,  10, 10,
    11, 11, 12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 17, 17, 18, 18};

/* H.264 Table 8-17, tC0 for bS 1, 2 and 3 */
static const unsigned char tc0_table[52][3] = {
    {0, 0, 0},  {0, 0, 0},  {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},
    {0, 0, 0},  {0, 0, 0},  {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},
    {0, 0, 0},  {0, 0, 0},  {0, 0, 0},   {0, 0, 1},   {0, 0, 1},   {0, 0, 1},   {0, 0, 1},
    {0, 1, 1},  {0, 1, 1},  {1, 1, 1},   {1, 1, 1},   {1, 1, 1},   {1, 1, 1},   {1, 1, 2},
    {1, 1, 2},  {1, 1, 2},  {1, 1, 2},   {1, 2, 3},   {1, 2, 3},   {2, 2, 3},   {2, 2, 4},
    {2, 3, 4},  {2, 3, 4},  {3, 3, 5},   {3, 4, 6},   {3, 4, 6},   {4, 5, 7},   {4, 5, 8},
    {4, 6, 9},  {5, 7, 10}, {6, 8, 11},  {6, 8, 13},  {7, 10, 14}, {8, 11, 16}, {9, 12, 18},
    {10, 13, 20}, {11, 15, 23}, {13, 17, 25}};

/* H.264 Table 8-15, QPC from qPI for qPI of 30 and above */
static const unsigned char chroma_qp_table[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                                                  36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

typedef struct {
  int intra;
  int pcm;
  int qp;
  int nz;
  int mv_x;
  int mv_y;
} mb_info;

static int mb_cols;
static int mb_rows;
static int luma_width;
static int chroma_width;
static unsigned char *planes[3];
static mb_info *mbs;
static long stats[GV_DBF_STAT_COUNT];

static int clip3(int low, int high, int value) {
  return value < low ? low : (value > high ? high : value);
}

static int clip1(int value) { return clip3(0, 255, value); }

static int iabs(int value) { return value < 0 ? -value : value; }

/* arithmetic shift of a possibly negative value, as in the standard */
static int shr(int value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (1 << bits) - 1) >> bits);
}

int gv_dbf_alpha(int index_a) { return alpha_table[clip3(0, 51, index_a)]; }

int gv_dbf_beta(int index_b) { return beta_table[clip3(0, 51, index_b)]; }

int gv_dbf_tc0(int index_a, int bs) {
  if (bs < 1 || bs > 3) return 0;
  return tc0_table[clip3(0, 51, index_a)][bs - 1];
}

int gv_dbf_chroma_qp(int qp) {
  int qpi = clip3(0, 51, qp);
  return qpi < 30 ? qpi : chroma_qp_table[qpi - 30];
}

int gv_dbf_model_open(int cols, int rows) {
  if (cols < 1 || rows < 1) return -1;
  for (int plane = 0; plane < 3; plane++) free(planes[plane]);
  free(mbs);
  mb_cols = cols;
  mb_rows = rows;
  luma_width = 16 * cols;
  chroma_width = 8 * cols;
  planes[GV_DBF_PLANE_Y] = (unsigned char *)calloc((size_t)luma_width * 16 * rows, 1);
  planes[GV_DBF_PLANE_CB] = (unsigned char *)calloc((size_t)chroma_width * 8 * rows, 1);
  planes[GV_DBF_PLANE_CR] = (unsigned char *)calloc((size_t)chroma_width * 8 * rows, 1);
  mbs = (mb_info *)calloc((size_t)cols * rows, sizeof(mb_info));
  return (planes[0] && planes[1] && planes[2] && mbs) ? 0 : -1;
}

static unsigned char *sample_at(int plane, int x, int y) {
  int width = plane == GV_DBF_PLANE_Y ? luma_width : chroma_width;
  int height = plane == GV_DBF_PLANE_Y ? 16 * mb_rows : 8 * mb_rows;
  if (plane < 0 || plane > 2 || !planes[plane] || x < 0 || y < 0 || x >= width || y >= height)
    return NULL;
  return planes[plane] + (size_t)y * width + x;
}

void gv_dbf_model_set_sample(int plane, int x, int y, int value) {
  unsigned char *sample = sample_at(plane, x, y);
  if (sample) *sample = (unsigned char)clip1(value);
}

int gv_dbf_model_get_sample(int plane, int x, int y) {
  unsigned char *sample = sample_at(plane, x, y);
  return sample ? *sample : -1;
}

void gv_dbf_model_set_mb(int mb_x, int mb_y, int intra, int pcm, int qp, int nz, int mv_x,
                         int mv_y) {
  if (!mbs || mb_x < 0 || mb_y < 0 || mb_x >= mb_cols || mb_y >= mb_rows) return;
  mb_info *mb = &mbs[mb_y * mb_cols + mb_x];
  mb->intra = intra != 0 || pcm != 0;
  mb->pcm = pcm != 0;
  mb->qp = clip3(0, 51, qp);
  mb->nz = nz & 0xffff;
  mb->mv_x = mv_x;
  mb->mv_y = mv_y;
}

/* clause 8.7.2.1 with one reference picture, one vector per MB and frame MBs only */
static int boundary_strength(int mb_x, int mb_y, int vertical, int bx, int by) {
  const mb_info *q = &mbs[mb_y * mb_cols + mb_x];
  int mb_edge = vertical ? bx == 0 : by == 0;
  const mb_info *p = q;
  int pbx = bx;
  int pby = by;

  if (vertical) {
    if (mb_edge) {
      p = &mbs[mb_y * mb_cols + mb_x - 1];
      pbx = 3;
    } else {
      pbx = bx - 1;
    }
  } else {
    if (mb_edge) {
      p = &mbs[(mb_y - 1) * mb_cols + mb_x];
      pby = 3;
    } else {
      pby = by - 1;
    }
  }

  if (mb_edge && (p->intra || q->intra)) return 4;
  if (p->intra || q->intra) return 3;
  if (((p->nz >> (4 * pby + pbx)) & 1) || ((q->nz >> (4 * by + bx)) & 1)) return 2;
  if (mb_edge && (iabs(p->mv_x - q->mv_x) >= 4 || iabs(p->mv_y - q->mv_y) >= 4)) return 1;
  return 0;
}

int gv_dbf_model_bs(int mb_x, int mb_y, int vertical, int bx, int by) {
  if (!mbs || mb_x < 0 || mb_y < 0 || mb_x >= mb_cols || mb_y >= mb_rows) return -1;
  if (bx < 0 || bx > 3 || by < 0 || by > 3) return -1;
  if (vertical && bx == 0 && mb_x == 0) return -1;
  if (!vertical && by == 0 && mb_y == 0) return -1;
  return boundary_strength(mb_x, mb_y, vertical, bx, by);
}

/* clauses 8.7.2.3 and 8.7.2.4 for a bit depth of 8 */
void gv_dbf_filter_line(int *p, int *q, int bs, int qp_av, int chroma) {
  int index_a = clip3(0, 51, qp_av);
  int index_b = clip3(0, 51, qp_av);
  int alpha = alpha_table[index_a];
  int beta = beta_table[index_b];
  int p0 = p[0], p1 = p[1], p2 = p[2], p3 = p[3];
  int q0 = q[0], q1 = q[1], q2 = q[2], q3 = q[3];

  if (bs <= 0) return;
  if (!(iabs(p0 - q0) < alpha && iabs(p1 - p0) < beta && iabs(q1 - q0) < beta)) {
    stats[GV_DBF_STAT_SKIPPED]++;
    return;
  }
  stats[bs]++;
  if (chroma) stats[GV_DBF_STAT_CHROMA]++;

  int ap = iabs(p2 - p0);
  int aq = iabs(q2 - q0);

  if (bs < 4) {
    int tc0 = tc0_table[index_a][bs - 1];
    int tc = chroma ? tc0 + 1 : tc0 + (ap < beta) + (aq < beta);
    int raw = shr(((q0 - p0) * 4) + (p1 - q1) + 4, 3);
    int delta = clip3(-tc, tc, raw);
    if (delta != raw) stats[GV_DBF_STAT_TC_CLIPPED]++;
    p[0] = clip1(p0 + delta);
    q[0] = clip1(q0 - delta);
    if (!chroma && ap < beta) {
      p[1] = p1 + clip3(-tc0, tc0, shr(p2 + ((p0 + q0 + 1) >> 1) - 2 * p1, 1));
      stats[GV_DBF_STAT_P1Q1]++;
    }
    if (!chroma && aq < beta) {
      q[1] = q1 + clip3(-tc0, tc0, shr(q2 + ((p0 + q0 + 1) >> 1) - 2 * q1, 1));
      stats[GV_DBF_STAT_P1Q1]++;
    }
    return;
  }

  int small_gap = iabs(p0 - q0) < ((alpha >> 2) + 2);
  if (!chroma && ap < beta && small_gap) {
    p[0] = (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3;
    p[1] = (p2 + p1 + p0 + q0 + 2) >> 2;
    p[2] = (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3;
    stats[GV_DBF_STAT_STRONG]++;
  } else {
    p[0] = (2 * p1 + p0 + q1 + 2) >> 2;
  }
  if (!chroma && aq < beta && small_gap) {
    q[0] = (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3;
    q[1] = (p0 + q0 + q1 + q2 + 2) >> 2;
    q[2] = (2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3;
    stats[GV_DBF_STAT_STRONG]++;
  } else {
    q[0] = (2 * q1 + q0 + p1 + 2) >> 2;
  }
}

/* one line of samples across an edge; q0 at base, p0 at base - step */
static void filter_at(unsigned char *base, int step, int bs, int qp_av, int chroma) {
  int p[4];
  int q[4];
  int taps = chroma ? 2 : 4;
  for (int i = 0; i < 4; i++) {
    p[i] = i < taps ? base[-(i + 1) * step] : 0;
    q[i] = i < taps ? base[i * step] : 0;
  }
  gv_dbf_filter_line(p, q, bs, qp_av, chroma);
  for (int i = 0; i < taps; i++) {
    base[-(i + 1) * step] = (unsigned char)p[i];
    base[i * step] = (unsigned char)q[i];
  }
}

/* the four edges of one direction of one component of MB (mb_x, mb_y) */
static void filter_direction(int mb_x, int mb_y, int vertical, int plane) {
  const mb_info *cur = &mbs[mb_y * mb_cols + mb_x];
  int chroma = plane != GV_DBF_PLANE_Y;
  int size = chroma ? 8 : 16;
  int width = chroma ? chroma_width : luma_width;
  int edges = chroma ? 2 : 4;
  int x0 = mb_x * size;
  int y0 = mb_y * size;

  for (int edge = 0; edge < edges; edge++) {
    if (edge == 0 && (vertical ? mb_x == 0 : mb_y == 0)) continue;

    const mb_info *nbr = cur;
    if (edge == 0) nbr = vertical ? cur - 1 : cur - mb_cols;
    int qp_p = chroma ? gv_dbf_chroma_qp(nbr->qp) : nbr->qp;
    int qp_q = chroma ? gv_dbf_chroma_qp(cur->qp) : cur->qp;
    int qp_av = (qp_p + qp_q + 1) >> 1;

    int offset = edge * 4;
    for (int line = 0; line < size; line++) {
      int luma_line = chroma ? 2 * line : line;
      int luma_edge = chroma ? 2 * offset : offset;
      int bs = vertical ? boundary_strength(mb_x, mb_y, 1, luma_edge >> 2, luma_line >> 2)
                        : boundary_strength(mb_x, mb_y, 0, luma_line >> 2, luma_edge >> 2);
      unsigned char *base;
      int step;
      if (vertical) {
        base = planes[plane] + (size_t)(y0 + line) * width + x0 + offset;
        step = 1;
      } else {
        base = planes[plane] + (size_t)(y0 + offset) * width + x0 + line;
        step = width;
      }
      filter_at(base, step, bs, qp_av, chroma);
    }
  }
}

void gv_dbf_model_run(void) {
  if (!mbs) return;
  for (int mb_y = 0; mb_y < mb_rows; mb_y++) {
    for (int mb_x = 0; mb_x < mb_cols; mb_x++) {
      for (int plane = 0; plane < 3; plane++) {
        filter_direction(mb_x, mb_y, 1, plane);
        filter_direction(mb_x, mb_y, 0, plane);
      }
    }
  }
}

int gv_dbf_model_stat(int which) {
  if (which < 0 || which >= GV_DBF_STAT_COUNT) return 0;
  return (int)stats[which];
}

void gv_dbf_model_stat_clear(void) { memset(stats, 0, sizeof(stats)); }
