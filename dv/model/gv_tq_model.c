#include "gv_tq_model.h"

const int gv_zigzag4x4[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};

/* quantization multipliers by qp % 6 and position class */
static const int quant_mf[6][3] = {{13107, 5243, 8066}, {11916, 4660, 7490}, {10082, 4194, 6554},
                                   {9362, 3647, 5825},  {8192, 3355, 5243},  {7282, 2893, 4559}};

/* normAdjust4x4 of clause 8.5.9 by qp % 6 and position class */
static const int norm_adjust[6][3] = {{10, 16, 13}, {11, 18, 14}, {13, 20, 16},
                                      {14, 23, 18}, {16, 25, 20}, {18, 29, 23}};

/* qPI to QPc, Table 8-15 */
static const int chroma_qp_table[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                                        36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

/* class 0 both even, 1 both odd, 2 otherwise */
static int position_class(int row, int col) {
  int row_odd = row & 1;
  int col_odd = col & 1;
  if (!row_odd && !col_odd) return 0;
  if (row_odd && col_odd) return 1;
  return 2;
}

static int clamp_level(int level) {
  if (level > GV_LEVEL_CLAMP) return GV_LEVEL_CLAMP;
  if (level < -GV_LEVEL_CLAMP) return -GV_LEVEL_CLAMP;
  return level;
}

static int quantize(int value, int mf, int qbits, long long offset) {
  long long magnitude = value < 0 ? -(long long)value : (long long)value;
  int level = (int)((magnitude * mf + offset) >> qbits);
  return clamp_level(value < 0 ? -level : level);
}

static int level_scale(int qp, int cls) { return 16 * norm_adjust[qp % 6][cls]; }

void gv_ref_fwd4x4(const int *res16, int *coef16) {
  int tmp[16];

  /* rows */
  for (int r = 0; r < 4; r++) {
    const int *x = &res16[r * 4];
    int s03 = x[0] + x[3];
    int d03 = x[0] - x[3];
    int s12 = x[1] + x[2];
    int d12 = x[1] - x[2];
    tmp[r * 4 + 0] = s03 + s12;
    tmp[r * 4 + 1] = 2 * d03 + d12;
    tmp[r * 4 + 2] = s03 - s12;
    tmp[r * 4 + 3] = d03 - 2 * d12;
  }

  /* columns */
  for (int c = 0; c < 4; c++) {
    int s03 = tmp[c] + tmp[12 + c];
    int d03 = tmp[c] - tmp[12 + c];
    int s12 = tmp[4 + c] + tmp[8 + c];
    int d12 = tmp[4 + c] - tmp[8 + c];
    coef16[c] = s03 + s12;
    coef16[4 + c] = 2 * d03 + d12;
    coef16[8 + c] = s03 - s12;
    coef16[12 + c] = d03 - 2 * d12;
  }
}

void gv_ref_quant4x4(const int *coef16, int qp, int intra, int ac_only, int *level16) {
  int qbits = 15 + qp / 6;
  long long offset = (1ll << qbits) / (intra ? 3 : 6);
  for (int k = 0; k < 16; k++) {
    int pos = gv_zigzag4x4[k];
    int cls = position_class(pos >> 2, pos & 3);
    level16[k] =
        (ac_only && k == 0) ? 0 : quantize(coef16[pos], quant_mf[qp % 6][cls], qbits, offset);
  }
}

/* 4x4 Hadamard on rows and columns, raster in and out */
static void hadamard4x4(const int *in, int *out) {
  int tmp[16];
  for (int r = 0; r < 4; r++) {
    const int *x = &in[r * 4];
    tmp[r * 4 + 0] = x[0] + x[1] + x[2] + x[3];
    tmp[r * 4 + 1] = x[0] + x[1] - x[2] - x[3];
    tmp[r * 4 + 2] = x[0] - x[1] - x[2] + x[3];
    tmp[r * 4 + 3] = x[0] - x[1] + x[2] - x[3];
  }
  for (int c = 0; c < 4; c++) {
    int a = tmp[c];
    int b = tmp[4 + c];
    int d = tmp[8 + c];
    int e = tmp[12 + c];
    out[c] = a + b + d + e;
    out[4 + c] = a + b - d - e;
    out[8 + c] = a - b - d + e;
    out[12 + c] = a - b + d - e;
  }
}

void gv_ref_luma_dc(const int *dc16, int qp, int *level16, int *dcrec16) {
  int h[16];
  int c[16];
  int f[16];
  int qbits = 15 + qp / 6;
  long long offset = 2 * ((1ll << qbits) / 3);

  /* forward and quantize */
  hadamard4x4(dc16, h);
  for (int k = 0; k < 16; k++) {
    int pos = gv_zigzag4x4[k];
    int v = h[pos];
    int y = v < 0 ? -((-v) >> 1) : v >> 1;
    level16[k] = quantize(y, quant_mf[qp % 6][0], qbits + 1, offset);
    c[pos] = level16[k];
  }

  /* clause 8.5.10 */
  hadamard4x4(c, f);
  int scale = level_scale(qp, 0);
  for (int i = 0; i < 16; i++) {
    if (qp >= 36)
      dcrec16[i] = f[i] * scale * (1 << (qp / 6 - 6));
    else
      dcrec16[i] = (f[i] * scale + (1 << (5 - qp / 6))) >> (6 - qp / 6);
  }
}

void gv_ref_chroma_dc(const int *dc4, int qpc, int intra, int *level4, int *dcrec4) {
  int qbits = 15 + qpc / 6;
  long long offset = 2 * ((1ll << qbits) / (intra ? 3 : 6));
  int h[4];

  /* forward and quantize */
  h[0] = dc4[0] + dc4[1] + dc4[2] + dc4[3];
  h[1] = dc4[0] - dc4[1] + dc4[2] - dc4[3];
  h[2] = dc4[0] + dc4[1] - dc4[2] - dc4[3];
  h[3] = dc4[0] - dc4[1] - dc4[2] + dc4[3];
  for (int k = 0; k < 4; k++) level4[k] = quantize(h[k], quant_mf[qpc % 6][0], qbits + 1, offset);

  /* clause 8.5.11 */
  int f[4];
  f[0] = level4[0] + level4[1] + level4[2] + level4[3];
  f[1] = level4[0] - level4[1] + level4[2] - level4[3];
  f[2] = level4[0] + level4[1] - level4[2] - level4[3];
  f[3] = level4[0] - level4[1] - level4[2] + level4[3];
  int scale = level_scale(qpc, 0);
  for (int k = 0; k < 4; k++) dcrec4[k] = (f[k] * scale * (1 << (qpc / 6))) >> 5;
}

void gv_ref_dequant_idct4x4(const int *level16, int qp, int use_dc, int dc, int *res16) {
  int d[16];
  int e[16];

  /* clause 8.5.12.1 */
  for (int k = 0; k < 16; k++) {
    int pos = gv_zigzag4x4[k];
    int scale = level_scale(qp, position_class(pos >> 2, pos & 3));
    if (qp >= 24)
      d[pos] = level16[k] * scale * (1 << (qp / 6 - 4));
    else
      d[pos] = (level16[k] * scale + (1 << (3 - qp / 6))) >> (4 - qp / 6);
  }
  if (use_dc) d[0] = dc;

  /* clause 8.5.12.2, rows then columns */
  for (int i = 0; i < 4; i++) {
    const int *x = &d[i * 4];
    int a = x[0] + x[2];
    int b = x[0] - x[2];
    int c = (x[1] >> 1) - x[3];
    int g = x[1] + (x[3] >> 1);
    e[i * 4 + 0] = a + g;
    e[i * 4 + 1] = b + c;
    e[i * 4 + 2] = b - c;
    e[i * 4 + 3] = a - g;
  }
  for (int j = 0; j < 4; j++) {
    int a = e[j] + e[8 + j];
    int b = e[j] - e[8 + j];
    int c = (e[4 + j] >> 1) - e[12 + j];
    int g = e[4 + j] + (e[12 + j] >> 1);
    res16[j] = (a + g + 32) >> 6;
    res16[4 + j] = (b + c + 32) >> 6;
    res16[8 + j] = (b - c + 32) >> 6;
    res16[12 + j] = (a - g + 32) >> 6;
  }
}

int gv_ref_chroma_qp(int qp) {
  if (qp < 30) return qp;
  if (qp > 51) qp = 51;
  return chroma_qp_table[qp - 30];
}

void gv_ref_recon4x4(const int *pred16, const int *res16, int *recon16) {
  for (int k = 0; k < 16; k++) {
    int v = pred16[k] + res16[k];
    recon16[k] = v < 0 ? 0 : (v > 255 ? 255 : v);
  }
}
