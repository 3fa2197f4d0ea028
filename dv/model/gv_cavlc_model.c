#include "gv_cavlc_model.h"

#include <stdio.h>
#include <string.h>

/* coeff_token, H.264 Table 9-5, indexed [TotalCoeff][TrailingOnes] */
static const char *const coeff_token_nc0[17][4] = {
    {"1", 0, 0, 0},
    {"000101", "01", 0, 0},
    {"00000111", "000100", "001", 0},
    {"000000111", "00000110", "0000101", "00011"},
    {"0000000111", "000000110", "00000101", "000011"},
    {"00000000111", "0000000110", "000000101", "0000100"},
    {"0000000001111", "00000000110", "0000000101", "00000100"},
    {"0000000001011", "0000000001110", "00000000101", "000000100"},
    {"0000000001000", "0000000001010", "0000000001101", "0000000100"},
    {"00000000001111", "00000000001110", "0000000001001", "00000000100"},
    {"00000000001011", "00000000001010", "00000000001101", "0000000001100"},
    {"000000000001111", "000000000001110", "00000000001001", "00000000001100"},
    {"000000000001011", "000000000001010", "000000000001101", "00000000001000"},
    {"0000000000001111", "000000000000001", "000000000001001", "000000000001100"},
    {"0000000000001011", "0000000000001110", "0000000000001101", "000000000001000"},
    {"0000000000000111", "0000000000001010", "0000000000001001", "0000000000001100"},
    {"0000000000000100", "0000000000000110", "0000000000000101", "0000000000001000"},
};

static const char *const coeff_token_nc2[17][4] = {
    {"11", 0, 0, 0},
    {"001011", "10", 0, 0},
    {"000111", "00111", "011", 0},
    {"0000111", "001010", "001001", "0101"},
    {"00000111", "000110", "000101", "0100"},
    {"00000100", "0000110", "0000101", "00110"},
    {"000000111", "00000110", "00000101", "001000"},
    {"00000001111", "000000110", "000000101", "000100"},
    {"00000001011", "00000001110", "00000001101", "0000100"},
    {"000000001111", "00000001010", "00000001001", "000000100"},
    {"000000001011", "000000001110", "000000001101", "00000001100"},
    {"000000001000", "000000001010", "000000001001", "00000001000"},
    {"0000000001111", "0000000001110", "0000000001101", "000000001100"},
    {"0000000001011", "0000000001010", "0000000001001", "0000000001100"},
    {"0000000000111", "00000000001011", "0000000000110", "0000000001000"},
    {"00000000001001", "00000000001000", "00000000001010", "0000000000001"},
    {"00000000000111", "00000000000110", "00000000000101", "00000000000100"},
};

static const char *const coeff_token_nc4[17][4] = {
    {"1111", 0, 0, 0},
    {"001111", "1110", 0, 0},
    {"001011", "01111", "1101", 0},
    {"001000", "01100", "01110", "1100"},
    {"0001111", "01010", "01011", "1011"},
    {"0001011", "01000", "01001", "1010"},
    {"0001001", "001110", "001101", "1001"},
    {"0001000", "001010", "001001", "1000"},
    {"00001111", "0001110", "0001101", "01101"},
    {"00001011", "00001110", "0001010", "001100"},
    {"000001111", "00001010", "00001101", "0001100"},
    {"000001011", "000001110", "00001001", "00001100"},
    {"000001000", "000001010", "000001101", "00001000"},
    {"0000001101", "000000111", "000001001", "000001100"},
    {"0000001001", "0000001100", "0000001011", "0000001010"},
    {"0000000101", "0000001000", "0000000111", "0000000110"},
    {"0000000001", "0000000100", "0000000011", "0000000010"},
};

static const char *const coeff_token_chroma_dc[5][4] = {
    {"01", 0, 0, 0},
    {"000111", "1", 0, 0},
    {"000100", "000110", "001", 0},
    {"000011", "0000011", "0000010", "000101"},
    {"000010", "00000011", "00000010", "0000000"},
};

/* total_zeros for 4x4 blocks, Tables 9-7 and 9-8, indexed [TotalCoeff][total_zeros] */
static const char *const total_zeros_4x4[16][16] = {
    {0},
    {"1", "011", "010", "0011", "0010", "00011", "00010", "000011", "000010", "0000011", "0000010",
     "00000011", "00000010", "000000011", "000000010", "000000001"},
    {"111", "110", "101", "100", "011", "0101", "0100", "0011", "0010", "00011", "00010", "000011",
     "000010", "000001", "000000"},
    {"0101", "111", "110", "101", "0100", "0011", "100", "011", "0010", "00011", "00010", "000001",
     "00001", "000000"},
    {"00011", "111", "0101", "0100", "110", "101", "100", "0011", "011", "0010", "00010", "00001",
     "00000"},
    {"0101", "0100", "0011", "111", "110", "101", "100", "011", "0010", "00001", "0001", "00000"},
    {"000001", "00001", "111", "110", "101", "100", "011", "010", "0001", "001", "000000"},
    {"000001", "00001", "101", "100", "011", "11", "010", "0001", "001", "000000"},
    {"000001", "0001", "00001", "011", "11", "10", "010", "001", "000000"},
    {"000001", "000000", "0001", "11", "10", "001", "01", "00001"},
    {"00001", "00000", "001", "11", "10", "01", "0001"},
    {"0000", "0001", "001", "010", "1", "011"},
    {"0000", "0001", "01", "1", "001"},
    {"000", "001", "1", "01"},
    {"00", "01", "1"},
    {"0", "1"},
};

/* total_zeros for chroma DC 2x2, Table 9-9 (a) */
static const char *const total_zeros_chroma_dc[4][4] = {
    {0},
    {"1", "01", "001", "000"},
    {"1", "01", "00"},
    {"1", "0"},
};

/* run_before, Table 9-10, indexed [min(zerosLeft, 7)][run_before] */
static const char *const run_before_table[8][15] = {
    {0},
    {"1", "0"},
    {"1", "01", "00"},
    {"11", "10", "01", "00"},
    {"11", "10", "01", "001", "000"},
    {"11", "10", "011", "010", "001", "000"},
    {"11", "000", "001", "011", "010", "101", "100"},
    {"111", "110", "101", "100", "011", "010", "001", "0001", "00001", "000001", "0000001",
     "00000001", "000000001", "0000000001", "00000000001"},
};

/* coded_block_pattern me(v), Table 9-4 for ChromaArrayType 1, indexed by codeNum */
static const int cbp_intra_map[48] = {
    47, 31, 15, 0,  23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46, 16, 3,  5,  10, 12, 19, 21, 26,
    28, 35, 37, 42, 44, 1,  2,  4,  8, 17, 18, 20, 24, 6,  9,  22, 25, 32, 33, 34, 36, 40, 38, 41};
static const int cbp_inter_map[48] = {
    0,  16, 1,  2,  4,  8,  32, 3,  5,  10, 12, 15, 47, 7,  11, 13, 14, 6,  9,  31, 35, 37, 42, 44,
    33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41};

/* luma4x4BlkIdx to position, clause 6.4.3 */
static int blk_x(int idx) { return (idx & 1) | ((idx >> 1) & 2); }
static int blk_y(int idx) { return ((idx >> 1) & 1) | ((idx >> 2) & 2); }

/* coverage */
static struct {
  long kinds[5];
  long slice_i[2];
  long nc_class[5];
  long total_coeff[17];
  long trailing_ones[4];
  long prefix14;
  long prefix15;
  long suffix_len[7];
  long total_zeros[16][16];
  long total_zeros_dc[4][4];
  long run_before[8][15];
  long cbp_code[48];
  long i16_type[24];
  long mvd_ends;
  long qp_delta_ends;
  long level_max;
  long full_mbs;
  long blocks;
} cov;

/* bit writer */
typedef struct {
  int *bits;
  int count;
  int overflow;
} writer_t;

static void put_bits(writer_t *w, unsigned value, int length) {
  for (int i = length - 1; i >= 0; i--) {
    if (w->count >= GV_MAX_MB_BITS) {
      w->overflow = 1;
      return;
    }
    w->bits[w->count++] = (value >> i) & 1;
  }
}

static void put_code(writer_t *w, const char *code) {
  for (const char *c = code; *c; c++) put_bits(w, *c == '1', 1);
}

static void put_ue(writer_t *w, unsigned value) {
  unsigned code = value + 1;
  int length = 0;
  while ((code >> length) > 1) length++;
  put_bits(w, 0, length);
  put_bits(w, code, length + 1);
}

static void put_se(writer_t *w, int value) {
  put_ue(w, value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value));
}

static int nc_class(int nc) {
  if (nc < 0) return 4;
  if (nc < 2) return 0;
  if (nc < 4) return 1;
  if (nc < 8) return 2;
  return 3;
}

static void put_coeff_token(writer_t *w, int nc, int total, int ones) {
  switch (nc_class(nc)) {
    case 0:
      put_code(w, coeff_token_nc0[total][ones]);
      break;
    case 1:
      put_code(w, coeff_token_nc2[total][ones]);
      break;
    case 2:
      put_code(w, coeff_token_nc4[total][ones]);
      break;
    case 3:
      if (total == 0)
        put_bits(w, 3, 6);
      else
        put_bits(w, (unsigned)(((total - 1) << 2) | ones), 6);
      break;
    default:
      put_code(w, coeff_token_chroma_dc[total][ones]);
      break;
  }
}

/* residual_block_cavlc, clause 7.3.5.3.2 and 9.2; returns TotalCoeff */
static int write_block(writer_t *w, const int *coef, int max_coeff, int nc) {
  int level[16];
  int run[16];
  int total = 0;
  int last = -1;

  /* levels and runs, highest frequency first */
  for (int k = max_coeff - 1; k >= 0; k--) {
    if (coef[k] != 0) {
      if (last < 0) last = k;
      level[total] = coef[k];
      run[total] = 0;
      int z = k - 1;
      while (z >= 0 && coef[z] == 0) {
        run[total]++;
        z--;
      }
      total++;
    }
  }

  int ones = 0;
  while (ones < total && ones < 3 && (level[ones] == 1 || level[ones] == -1)) ones++;

  cov.blocks++;
  cov.nc_class[nc_class(nc)]++;
  cov.total_coeff[total]++;
  cov.trailing_ones[ones]++;

  put_coeff_token(w, nc, total, ones);
  if (total == 0) return 0;

  for (int i = 0; i < ones; i++) put_bits(w, level[i] < 0, 1);

  int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
  for (int i = ones; i < total; i++) {
    int code = level[i] > 0 ? 2 * level[i] - 2 : -2 * level[i] - 1;
    int magnitude = level[i] > 0 ? level[i] : -level[i];
    if (i == ones && ones < 3) code -= 2;
    int prefix;
    int suffix;
    int suffix_size;
    if (suffix_length == 0 && code < 14) {
      prefix = code;
      suffix = 0;
      suffix_size = 0;
    } else if (suffix_length == 0 && code < 30) {
      prefix = 14;
      suffix = code - 14;
      suffix_size = 4;
    } else if (suffix_length > 0 && code < (15 << suffix_length)) {
      prefix = code >> suffix_length;
      suffix = code & ((1 << suffix_length) - 1);
      suffix_size = suffix_length;
    } else {
      prefix = 15;
      suffix = code - (suffix_length == 0 ? 30 : (15 << suffix_length));
      suffix_size = 12;
      if (suffix >= 4096) {
        fprintf(stderr, "gv_cavlc_model: level %d needs level_prefix above 15\n", level[i]);
        w->overflow = 1;
        return total;
      }
    }
    if (prefix == 14) cov.prefix14++;
    if (prefix == 15) cov.prefix15++;
    if (magnitude >= 2063) cov.level_max++;
    put_bits(w, 0, prefix);
    put_bits(w, 1, 1);
    put_bits(w, (unsigned)suffix, suffix_size);
    if (suffix_length == 0) suffix_length = 1;
    if (magnitude > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
    cov.suffix_len[suffix_length]++;
  }

  if (total < max_coeff) {
    int zeros = last + 1 - total;
    if (max_coeff == 4) {
      put_code(w, total_zeros_chroma_dc[total][zeros]);
      cov.total_zeros_dc[total][zeros]++;
    } else {
      put_code(w, total_zeros_4x4[total][zeros]);
      cov.total_zeros[total][zeros]++;
    }
    int zeros_left = zeros;
    for (int i = 0; i < total - 1 && zeros_left > 0; i++) {
      int table = zeros_left > 6 ? 7 : zeros_left;
      put_code(w, run_before_table[table][run[i]]);
      cov.run_before[table][run[i]]++;
      zeros_left -= run[i];
    }
  }
  return total;
}

static int avail_nc(int have_a, int na, int have_b, int nb) {
  if (have_a && have_b) return (na + nb + 1) >> 1;
  if (have_a) return na;
  if (have_b) return nb;
  return 0;
}

/* nC of a luma block at (x, y) from the counts coded so far, clause 9.2.1 */
static int luma_nc(const int *syn, int counts[4][4], int x, int y) {
  int have_a = x > 0 || syn[GV_SYN_LEFT_AVAIL];
  int have_b = y > 0 || syn[GV_SYN_ABOVE_AVAIL];
  int na = x > 0 ? counts[y][x - 1] : syn[GV_SYN_LEFT_TC + GV_NBR_LUMA + y];
  int nb = y > 0 ? counts[y - 1][x] : syn[GV_SYN_ABOVE_TC + GV_NBR_LUMA + x];
  return avail_nc(have_a, na, have_b, nb);
}

static int chroma_nc(const int *syn, int counts[2][2], int comp, int x, int y) {
  int base = comp ? GV_NBR_CR : GV_NBR_CB;
  int have_a = x > 0 || syn[GV_SYN_LEFT_AVAIL];
  int have_b = y > 0 || syn[GV_SYN_ABOVE_AVAIL];
  int na = x > 0 ? counts[y][x - 1] : syn[GV_SYN_LEFT_TC + base + y];
  int nb = y > 0 ? counts[y - 1][x] : syn[GV_SYN_ABOVE_TC + base + x];
  return avail_nc(have_a, na, have_b, nb);
}

static int has_qp_delta(const int *syn) {
  int kind = syn[GV_SYN_KIND];
  if (kind == GV_MB_I16) return 1;
  if (kind == GV_MB_I4 || kind == GV_MB_P_L0)
    return syn[GV_SYN_CBP_LUMA] != 0 || syn[GV_SYN_CBP_CHROMA] != 0;
  return 0;
}

static int mb_type_value(const int *syn) {
  int offset = syn[GV_SYN_SLICE_I] ? 0 : 5;
  switch (syn[GV_SYN_KIND]) {
    case GV_MB_P_L0:
      return 0;
    case GV_MB_I4:
      return offset;
    case GV_MB_I16:
      return offset + 1 + syn[GV_SYN_I16_MODE] + 4 * syn[GV_SYN_CBP_CHROMA] +
             (syn[GV_SYN_CBP_LUMA] == 15 ? 12 : 0);
    default:
      return offset + 25;
  }
}

static void fill_tc(int *tc, int luma[4][4], int cb[2][2], int cr[2][2]) {
  for (int i = 0; i < 4; i++) {
    tc[GV_TC_LUMA_BOTTOM + i] = luma[3][i];
    tc[GV_TC_LUMA_RIGHT + i] = luma[i][3];
  }
  for (int i = 0; i < 2; i++) {
    tc[GV_TC_CB_BOTTOM + i] = cb[1][i];
    tc[GV_TC_CB_RIGHT + i] = cb[i][1];
    tc[GV_TC_CR_BOTTOM + i] = cr[1][i];
    tc[GV_TC_CR_RIGHT + i] = cr[i][1];
  }
}

/* residual of an MB that is neither skipped nor PCM, clause 7.3.5.3 */
static void write_residual(writer_t *w, const int *syn, const int *lvl, int luma[4][4],
                           int chroma[2][2][2]) {
  int kind = syn[GV_SYN_KIND];
  int cbp_luma = syn[GV_SYN_CBP_LUMA];
  int cbp_chroma = syn[GV_SYN_CBP_CHROMA];
  int i16 = kind == GV_MB_I16;

  if (i16) write_block(w, &lvl[GV_BLK_LUMA_DC * 16], 16, luma_nc(syn, luma, 0, 0));

  for (int idx = 0; idx < 16; idx++) {
    int x = blk_x(idx);
    int y = blk_y(idx);
    const int *block = &lvl[(GV_BLK_LUMA0 + idx) * 16];
    if (!((cbp_luma >> (idx >> 2)) & 1)) continue;
    int nc = luma_nc(syn, luma, x, y);
    luma[y][x] = i16 ? write_block(w, block + 1, 15, nc) : write_block(w, block, 16, nc);
  }

  if (cbp_chroma != 0) {
    write_block(w, &lvl[GV_BLK_CB_DC * 16], 4, -1);
    write_block(w, &lvl[GV_BLK_CR_DC * 16], 4, -1);
  }
  if (cbp_chroma == 2) {
    for (int comp = 0; comp < 2; comp++) {
      for (int idx = 0; idx < 4; idx++) {
        int x = idx & 1;
        int y = idx >> 1;
        const int *block = &lvl[((comp ? GV_BLK_CR0 : GV_BLK_CB0) + idx) * 16];
        int nc = chroma_nc(syn, chroma[comp], comp, x, y);
        chroma[comp][y][x] = write_block(w, block + 1, 15, nc);
      }
    }
  }
}

int gv_cavlc_write(const int *syn, const int *lvl, int *bits, int *tc, int *info) {
  writer_t w = {bits, 0, 0};
  int luma[4][4];
  int chroma[2][2][2];
  int kind = syn[GV_SYN_KIND];

  memset(luma, 0, sizeof(luma));
  memset(chroma, 0, sizeof(chroma));
  info[GV_INFO_ALIGN_POS] = -1;
  if (kind >= 0 && kind < 5) cov.kinds[kind]++;
  cov.slice_i[syn[GV_SYN_SLICE_I] != 0]++;

  if (kind == GV_MB_P_SKIP) {
    fill_tc(tc, luma, chroma[0], chroma[1]);
    info[GV_INFO_NBITS] = 0;
    info[GV_INFO_MB_BITS] = 0;
    return 0;
  }

  put_ue(&w, (unsigned)mb_type_value(syn));

  if (kind == GV_MB_I_PCM) {
    info[GV_INFO_ALIGN_POS] = w.count;
    for (int i = 0; i < GV_PCM_SAMPLES; i++) put_bits(&w, (unsigned)lvl[i] & 0xffu, 8);
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) luma[y][x] = 16;
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < 2; y++)
        for (int x = 0; x < 2; x++) chroma[c][y][x] = 16;
  } else {
    if (kind == GV_MB_I4) {
      for (int b = 0; b < 16; b++) {
        put_bits(&w, syn[GV_SYN_I4_PREV + b] & 1, 1);
        if (!(syn[GV_SYN_I4_PREV + b] & 1)) put_bits(&w, syn[GV_SYN_I4_REM + b] & 7, 3);
      }
    }
    if (kind == GV_MB_I4 || kind == GV_MB_I16) put_ue(&w, syn[GV_SYN_CHROMA_MODE]);
    if (kind == GV_MB_P_L0) {
      put_se(&w, syn[GV_SYN_MVD_X]);
      put_se(&w, syn[GV_SYN_MVD_Y]);
      if (syn[GV_SYN_MVD_X] <= -2048 || syn[GV_SYN_MVD_X] >= 2047) cov.mvd_ends++;
      if (syn[GV_SYN_MVD_Y] <= -2048 || syn[GV_SYN_MVD_Y] >= 2047) cov.mvd_ends++;
    }
    if (kind != GV_MB_I16) {
      int cbp = syn[GV_SYN_CBP_LUMA] | (syn[GV_SYN_CBP_CHROMA] << 4);
      const int *map = kind == GV_MB_P_L0 ? cbp_inter_map : cbp_intra_map;
      int code = 0;
      while (code < 48 && map[code] != cbp) code++;
      put_ue(&w, (unsigned)code);
      if (code < 48) cov.cbp_code[code]++;
    } else {
      int type = mb_type_value(syn) - (syn[GV_SYN_SLICE_I] ? 0 : 5) - 1;
      if (type >= 0 && type < 24) cov.i16_type[type]++;
    }
    if (has_qp_delta(syn)) {
      put_se(&w, syn[GV_SYN_QP_DELTA]);
      if (syn[GV_SYN_QP_DELTA] == -26 || syn[GV_SYN_QP_DELTA] == 25) cov.qp_delta_ends++;
    }
    write_residual(&w, syn, lvl, luma, chroma);
    int full = 1;
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) full &= luma[y][x] >= 15;
    if (full && syn[GV_SYN_CBP_CHROMA] == 2) cov.full_mbs++;
  }

  fill_tc(tc, luma, chroma[0], chroma[1]);
  info[GV_INFO_NBITS] = w.count;
  info[GV_INFO_MB_BITS] = w.count;
  return w.overflow ? -1 : w.count;
}

/* bit reader */
typedef struct {
  const int *bits;
  int count;
  int pos;
  int error;
} reader_t;

static unsigned get_bits(reader_t *r, int length) {
  unsigned value = 0;
  for (int i = 0; i < length; i++) {
    if (r->pos >= r->count) {
      r->error = 1;
      return 0;
    }
    value = (value << 1) | (unsigned)(r->bits[r->pos++] & 1);
  }
  return value;
}

static unsigned get_ue(reader_t *r) {
  int zeros = 0;
  while (!r->error && get_bits(r, 1) == 0) {
    if (++zeros > 31) {
      r->error = 1;
      return 0;
    }
  }
  if (r->error) return 0;
  return (1u << zeros) - 1u + get_bits(r, zeros);
}

static int get_se(reader_t *r) {
  unsigned k = get_ue(r);
  return (k & 1) ? (int)((k + 1) / 2) : -(int)(k / 2);
}

static int match_code(reader_t *r, const char *code) {
  int n = (int)strlen(code);
  if (r->pos + n > r->count) return 0;
  for (int i = 0; i < n; i++)
    if (r->bits[r->pos + i] != (code[i] == '1')) return 0;
  r->pos += n;
  return 1;
}

static void get_coeff_token(reader_t *r, int nc, int *total, int *ones) {
  int cls = nc_class(nc);
  if (cls == 3) {
    unsigned v = get_bits(r, 6);
    if (v == 3) {
      *total = 0;
      *ones = 0;
    } else {
      *total = (int)(v >> 2) + 1;
      *ones = (int)(v & 3);
      if (*ones > *total) r->error = 1;
    }
    return;
  }
  int max_total = cls == 4 ? 4 : 16;
  for (int t = 0; t <= max_total; t++) {
    for (int o = 0; o < 4 && o <= t; o++) {
      const char *code = cls == 0   ? coeff_token_nc0[t][o]
                         : cls == 1 ? coeff_token_nc2[t][o]
                         : cls == 2 ? coeff_token_nc4[t][o]
                                    : coeff_token_chroma_dc[t][o];
      if (code && match_code(r, code)) {
        *total = t;
        *ones = o;
        return;
      }
    }
  }
  r->error = 1;
  *total = 0;
  *ones = 0;
}

static int get_table(reader_t *r, const char *const *table, int entries) {
  for (int i = 0; i < entries; i++)
    if (table[i] && match_code(r, table[i])) return i;
  r->error = 1;
  return 0;
}

/* residual_block_cavlc parsing, clause 9.2; coef gets max_coeff levels */
static int read_block(reader_t *r, int *coef, int max_coeff, int nc) {
  int total;
  int ones;
  int level[16];
  int run[16];

  for (int k = 0; k < max_coeff; k++) coef[k] = 0;
  get_coeff_token(r, nc, &total, &ones);
  if (r->error || total == 0) return 0;
  if (total > max_coeff) {
    r->error = 1;
    return 0;
  }

  int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
  for (int i = 0; i < total; i++) {
    if (i < ones) {
      level[i] = get_bits(r, 1) ? -1 : 1;
      continue;
    }
    int prefix = 0;
    while (!r->error && get_bits(r, 1) == 0) prefix++;
    if (prefix > 15) {
      /* Baseline forbids level_prefix above 15 */
      r->error = 1;
      return 0;
    }
    int suffix_size = suffix_length;
    if (prefix == 14 && suffix_length == 0) suffix_size = 4;
    if (prefix >= 15) suffix_size = prefix - 3;
    int code = (prefix < 15 ? prefix : 15) << suffix_length;
    if (suffix_size > 0) code += (int)get_bits(r, suffix_size);
    if (prefix >= 15 && suffix_length == 0) code += 15;
    if (i == ones && ones < 3) code += 2;
    level[i] = (code & 1) ? (-code - 1) >> 1 : (code + 2) >> 1;
    if (suffix_length == 0) suffix_length = 1;
    int magnitude = level[i] < 0 ? -level[i] : level[i];
    if (magnitude > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
  }

  int zeros_left = 0;
  if (total < max_coeff) {
    if (max_coeff == 4)
      zeros_left = get_table(r, total_zeros_chroma_dc[total], 4);
    else
      zeros_left = get_table(r, total_zeros_4x4[total], 16);
  }
  for (int i = 0; i < total - 1; i++) {
    if (zeros_left > 0) {
      run[i] = get_table(r, run_before_table[zeros_left > 6 ? 7 : zeros_left], 15);
      if (run[i] > zeros_left) r->error = 1;
    } else {
      run[i] = 0;
    }
    zeros_left -= run[i];
  }
  run[total - 1] = zeros_left;
  if (r->error) return 0;

  int position = -1;
  for (int i = total - 1; i >= 0; i--) {
    position += run[i] + 1;
    if (position >= max_coeff) {
      r->error = 1;
      return 0;
    }
    coef[position] = level[i];
  }
  return total;
}

int gv_cavlc_parse(const int *bits, int nbits, const int *ctx, int *syn, int *lvl, int *tc) {
  reader_t r = {bits, nbits, 0, 0};
  int luma[4][4];
  int chroma[2][2][2];
  int slice_i = ctx[GV_SYN_SLICE_I] != 0;

  memset(luma, 0, sizeof(luma));
  memset(chroma, 0, sizeof(chroma));
  memset(lvl, 0, sizeof(int) * GV_LVL_SIZE);
  for (int i = 0; i < GV_SYN_SIZE; i++) syn[i] = 0;
  syn[GV_SYN_SLICE_I] = slice_i;
  syn[GV_SYN_ABOVE_AVAIL] = ctx[GV_SYN_ABOVE_AVAIL];
  syn[GV_SYN_LEFT_AVAIL] = ctx[GV_SYN_LEFT_AVAIL];
  for (int i = 0; i < GV_NBR_SIZE; i++) {
    syn[GV_SYN_ABOVE_TC + i] = ctx[GV_SYN_ABOVE_TC + i];
    syn[GV_SYN_LEFT_TC + i] = ctx[GV_SYN_LEFT_TC + i];
  }

  if (nbits == 0) {
    syn[GV_SYN_KIND] = GV_MB_P_SKIP;
    fill_tc(tc, luma, chroma[0], chroma[1]);
    return 0;
  }

  /* mb_type, Tables 7-11 and 7-13 */
  int mb_type = (int)get_ue(&r);
  if (!slice_i) {
    if (mb_type == 0) {
      syn[GV_SYN_KIND] = GV_MB_P_L0;
      mb_type = -1;
    } else if (mb_type >= 5) {
      mb_type -= 5;
    } else {
      return -1;
    }
  }
  if (mb_type == 0) {
    syn[GV_SYN_KIND] = GV_MB_I4;
  } else if (mb_type >= 1 && mb_type <= 24) {
    syn[GV_SYN_KIND] = GV_MB_I16;
    syn[GV_SYN_I16_MODE] = (mb_type - 1) & 3;
    syn[GV_SYN_CBP_CHROMA] = ((mb_type - 1) >> 2) % 3;
    syn[GV_SYN_CBP_LUMA] = mb_type >= 13 ? 15 : 0;
  } else if (mb_type == 25) {
    syn[GV_SYN_KIND] = GV_MB_I_PCM;
  } else if (mb_type != -1) {
    return -1;
  }
  int kind = syn[GV_SYN_KIND];

  if (kind == GV_MB_I_PCM) {
    for (int i = 0; i < GV_PCM_SAMPLES; i++) lvl[i] = (int)get_bits(&r, 8);
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) luma[y][x] = 16;
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < 2; y++)
        for (int x = 0; x < 2; x++) chroma[c][y][x] = 16;
    fill_tc(tc, luma, chroma[0], chroma[1]);
    return r.error ? -1 : r.pos;
  }

  if (kind == GV_MB_I4) {
    for (int b = 0; b < 16; b++) {
      syn[GV_SYN_I4_PREV + b] = (int)get_bits(&r, 1);
      if (!syn[GV_SYN_I4_PREV + b]) syn[GV_SYN_I4_REM + b] = (int)get_bits(&r, 3);
    }
  }
  if (kind == GV_MB_I4 || kind == GV_MB_I16) {
    syn[GV_SYN_CHROMA_MODE] = (int)get_ue(&r);
    if (syn[GV_SYN_CHROMA_MODE] > 3) return -1;
  }
  if (kind == GV_MB_P_L0) {
    syn[GV_SYN_MVD_X] = get_se(&r);
    syn[GV_SYN_MVD_Y] = get_se(&r);
  }
  if (kind != GV_MB_I16) {
    unsigned code = get_ue(&r);
    if (code > 47) return -1;
    int cbp = kind == GV_MB_P_L0 ? cbp_inter_map[code] : cbp_intra_map[code];
    syn[GV_SYN_CBP_LUMA] = cbp & 15;
    syn[GV_SYN_CBP_CHROMA] = cbp >> 4;
  }
  if (has_qp_delta(syn)) {
    syn[GV_SYN_QP_DELTA] = get_se(&r);
    if (syn[GV_SYN_QP_DELTA] < -26 || syn[GV_SYN_QP_DELTA] > 25) return -1;
  }

  int coef[16];
  int i16 = kind == GV_MB_I16;
  if (i16) read_block(&r, &lvl[GV_BLK_LUMA_DC * 16], 16, luma_nc(syn, luma, 0, 0));
  for (int idx = 0; idx < 16; idx++) {
    int x = blk_x(idx);
    int y = blk_y(idx);
    int *block = &lvl[(GV_BLK_LUMA0 + idx) * 16];
    if (!((syn[GV_SYN_CBP_LUMA] >> (idx >> 2)) & 1)) continue;
    int nc = luma_nc(syn, luma, x, y);
    if (i16) {
      luma[y][x] = read_block(&r, coef, 15, nc);
      for (int k = 0; k < 15; k++) block[k + 1] = coef[k];
    } else {
      luma[y][x] = read_block(&r, block, 16, nc);
    }
  }
  if (syn[GV_SYN_CBP_CHROMA] != 0) {
    read_block(&r, coef, 4, -1);
    for (int k = 0; k < 4; k++) lvl[GV_BLK_CB_DC * 16 + k] = coef[k];
    read_block(&r, coef, 4, -1);
    for (int k = 0; k < 4; k++) lvl[GV_BLK_CR_DC * 16 + k] = coef[k];
  }
  if (syn[GV_SYN_CBP_CHROMA] == 2) {
    for (int comp = 0; comp < 2; comp++) {
      for (int idx = 0; idx < 4; idx++) {
        int x = idx & 1;
        int y = idx >> 1;
        int *block = &lvl[((comp ? GV_BLK_CR0 : GV_BLK_CB0) + idx) * 16];
        chroma[comp][y][x] = read_block(&r, coef, 15, chroma_nc(syn, chroma[comp], comp, x, y));
        for (int k = 0; k < 15; k++) block[k + 1] = coef[k];
      }
    }
  }

  fill_tc(tc, luma, chroma[0], chroma[1]);
  return r.error ? -1 : r.pos;
}

/* the levels that the MB layer carries; everything else reads back as zero */
static void coded_levels(const int *syn, const int *lvl, int *out) {
  int kind = syn[GV_SYN_KIND];
  memset(out, 0, sizeof(int) * GV_LVL_SIZE);
  if (kind == GV_MB_I_PCM) {
    for (int i = 0; i < GV_PCM_SAMPLES; i++) out[i] = lvl[i] & 0xff;
    return;
  }
  if (kind == GV_MB_P_SKIP) return;
  int i16 = kind == GV_MB_I16;
  if (i16)
    for (int k = 0; k < 16; k++) out[GV_BLK_LUMA_DC * 16 + k] = lvl[GV_BLK_LUMA_DC * 16 + k];
  for (int idx = 0; idx < 16; idx++) {
    if (!((syn[GV_SYN_CBP_LUMA] >> (idx >> 2)) & 1)) continue;
    for (int k = i16 ? 1 : 0; k < 16; k++)
      out[(GV_BLK_LUMA0 + idx) * 16 + k] = lvl[(GV_BLK_LUMA0 + idx) * 16 + k];
  }
  if (syn[GV_SYN_CBP_CHROMA] != 0)
    for (int k = 0; k < 4; k++) {
      out[GV_BLK_CB_DC * 16 + k] = lvl[GV_BLK_CB_DC * 16 + k];
      out[GV_BLK_CR_DC * 16 + k] = lvl[GV_BLK_CR_DC * 16 + k];
    }
  if (syn[GV_SYN_CBP_CHROMA] == 2)
    for (int b = GV_BLK_CB0; b < GV_BLK_CR0 + 4; b++)
      for (int k = 1; k < 16; k++) out[b * 16 + k] = lvl[b * 16 + k];
}

static int compare_field(const char *name, int expected, int seen) {
  if (expected == seen) return 0;
  printf("gv_cavlc_compare: %s expected %d seen %d\n", name, expected, seen);
  return 1;
}

int gv_cavlc_compare(const int *syn, const int *lvl, const int *bits, int nbits,
                     const int *tc_seen) {
  int got[GV_SYN_SIZE];
  int got_lvl[GV_LVL_SIZE];
  int want_lvl[GV_LVL_SIZE];
  int got_tc[GV_TC_SIZE];
  int errors = 0;
  int kind = syn[GV_SYN_KIND];

  int used = gv_cavlc_parse(bits, nbits, syn, got, got_lvl, got_tc);
  if (used < 0) {
    printf("gv_cavlc_compare: the bits do not parse (%d bits)\n", nbits);
    fflush(stdout);
    return 1;
  }
  errors += compare_field("bits used", nbits, used);
  errors += compare_field("kind", kind, got[GV_SYN_KIND]);
  if (errors) {
    fflush(stdout);
    return errors;
  }

  if (kind == GV_MB_I16)
    errors += compare_field("i16_mode", syn[GV_SYN_I16_MODE], got[GV_SYN_I16_MODE]);
  if (kind == GV_MB_I16 || kind == GV_MB_I4)
    errors += compare_field("chroma_mode", syn[GV_SYN_CHROMA_MODE], got[GV_SYN_CHROMA_MODE]);
  if (kind == GV_MB_P_L0) {
    errors += compare_field("mvd_x", syn[GV_SYN_MVD_X], got[GV_SYN_MVD_X]);
    errors += compare_field("mvd_y", syn[GV_SYN_MVD_Y], got[GV_SYN_MVD_Y]);
  }
  if (kind == GV_MB_I4) {
    for (int b = 0; b < 16; b++) {
      errors += compare_field("i4_prev_flag", syn[GV_SYN_I4_PREV + b] & 1, got[GV_SYN_I4_PREV + b]);
      if (!(syn[GV_SYN_I4_PREV + b] & 1))
        errors += compare_field("i4_rem_mode", syn[GV_SYN_I4_REM + b] & 7, got[GV_SYN_I4_REM + b]);
    }
  }
  if (kind != GV_MB_P_SKIP && kind != GV_MB_I_PCM) {
    errors += compare_field("cbp_luma", syn[GV_SYN_CBP_LUMA], got[GV_SYN_CBP_LUMA]);
    errors += compare_field("cbp_chroma", syn[GV_SYN_CBP_CHROMA], got[GV_SYN_CBP_CHROMA]);
  }
  if (has_qp_delta(syn))
    errors += compare_field("qp_delta", syn[GV_SYN_QP_DELTA], got[GV_SYN_QP_DELTA]);

  coded_levels(syn, lvl, want_lvl);
  for (int i = 0; i < GV_LVL_SIZE; i++) {
    if (want_lvl[i] != got_lvl[i]) {
      printf("gv_cavlc_compare: level at block %d index %d expected %d seen %d\n", i / 16, i % 16,
             want_lvl[i], got_lvl[i]);
      errors++;
    }
  }
  for (int i = 0; i < GV_TC_SIZE; i++) {
    if (got_tc[i] != tc_seen[i]) {
      printf("gv_cavlc_compare: tc[%d] decoded %d seen %d\n", i, got_tc[i], tc_seen[i]);
      errors++;
    }
  }
  fflush(stdout);
  return errors;
}

/* a table must be prefix-free and, for the VLCs, fill the code space exactly */
static int check_code_set(const char *name, const char *const *codes, int count, int complete) {
  int faults = 0;
  double kraft = 0.0;
  for (int i = 0; i < count; i++) {
    if (!codes[i]) continue;
    size_t n = strlen(codes[i]);
    kraft += 1.0 / (double)(1ul << n);
    for (int j = 0; j < count; j++) {
      if (i == j || !codes[j]) continue;
      if (strncmp(codes[i], codes[j], n) == 0 && strlen(codes[j]) >= n) {
        printf("gv_cavlc_table_check: %s code %s is a prefix of %s\n", name, codes[i], codes[j]);
        faults++;
      }
    }
  }
  if (complete && (kraft < 1.0 - 1e-12 || kraft > 1.0 + 1e-12)) {
    printf("gv_cavlc_table_check: %s code space sum %.9f\n", name, kraft);
    faults++;
  }
  return faults;
}

int gv_cavlc_table_check(void) {
  int faults = 0;
  const char *codes[68];
  int count;

  const char *const(*tokens[3])[4] = {coeff_token_nc0, coeff_token_nc2, coeff_token_nc4};
  for (int t = 0; t < 3; t++) {
    count = 0;
    for (int tc = 0; tc <= 16; tc++)
      for (int o = 0; o < 4; o++) codes[count++] = tokens[t][tc][o];
    faults += check_code_set("coeff_token", codes, count, 0);
  }
  count = 0;
  for (int tc = 0; tc <= 4; tc++)
    for (int o = 0; o < 4; o++) codes[count++] = coeff_token_chroma_dc[tc][o];
  faults += check_code_set("coeff_token chroma DC", codes, count, 0);
  /* TotalCoeff 1 leaves the all-zero 9-bit code unused */
  for (int tc = 1; tc < 16; tc++)
    faults += check_code_set("total_zeros", total_zeros_4x4[tc], 16, tc > 1);
  for (int tc = 1; tc < 4; tc++)
    faults += check_code_set("total_zeros chroma DC", total_zeros_chroma_dc[tc], 4, 1);
  for (int z = 1; z < 8; z++)
    faults += check_code_set("run_before", run_before_table[z], 15, z < 7);

  int seen_intra[48] = {0};
  int seen_inter[48] = {0};
  for (int i = 0; i < 48; i++) {
    seen_intra[cbp_intra_map[i]]++;
    seen_inter[cbp_inter_map[i]]++;
  }
  for (int i = 0; i < 48; i++) {
    if (seen_intra[i] != 1 || seen_inter[i] != 1) {
      printf("gv_cavlc_table_check: coded_block_pattern %d mapped %d and %d times\n", i,
             seen_intra[i], seen_inter[i]);
      faults++;
    }
  }
  return faults;
}

void gv_cavlc_cov_reset(void) { memset(&cov, 0, sizeof(cov)); }

static int count_hit(const long *bins, int n) {
  int hit = 0;
  for (int i = 0; i < n; i++) hit += bins[i] != 0;
  return hit;
}

void gv_cavlc_cov_report(void) {
  static const char *const kind_names[5] = {"P_Skip", "P_L0_16x16", "I16x16", "I4x4", "I_PCM"};
  printf("coverage: MBs");
  for (int k = 0; k < 5; k++) printf(" %s %ld", kind_names[k], cov.kinds[k]);
  printf(", in I slices %ld, in P slices %ld\n", cov.slice_i[1], cov.slice_i[0]);
  printf("coverage: blocks %ld, nC 0-1 %ld, 2-3 %ld, 4-7 %ld, 8+ %ld, -1 %ld\n", cov.blocks,
         cov.nc_class[0], cov.nc_class[1], cov.nc_class[2], cov.nc_class[3], cov.nc_class[4]);
  printf("coverage: TotalCoeff values %d of 17, TrailingOnes 0 %ld, 1 %ld, 2 %ld, 3 %ld\n",
         count_hit(cov.total_coeff, 17), cov.trailing_ones[0], cov.trailing_ones[1],
         cov.trailing_ones[2], cov.trailing_ones[3]);
  printf("coverage: level_prefix 14 %ld, 15 %ld, levels at 2063 %ld, suffixLength", cov.prefix14,
         cov.prefix15, cov.level_max);
  for (int s = 1; s <= 6; s++) printf(" %d:%ld", s, cov.suffix_len[s]);
  printf("\n");
  int tz = 0;
  int tz_all = 0;
  for (int t = 1; t < 16; t++) {
    tz += count_hit(cov.total_zeros[t], 17 - t);
    tz_all += 17 - t;
  }
  int tz_dc = 0;
  for (int t = 1; t < 4; t++) tz_dc += count_hit(cov.total_zeros_dc[t], 5 - t);
  int rb = 0;
  int rb_all = 0;
  for (int z = 1; z < 8; z++) {
    int n = z < 7 ? z + 1 : 15;
    rb += count_hit(cov.run_before[z], n);
    rb_all += n;
  }
  printf("coverage: total_zeros %d of %d, chroma DC total_zeros %d of 9, run_before %d of %d\n", tz,
         tz_all, tz_dc, rb, rb_all);
  printf(
      "coverage: coded_block_pattern codes %d of 48, I16x16 types %d of 24, mvd at range ends "
      "%ld, qp_delta at -26 or 25 %ld, full MBs %ld\n",
      count_hit(cov.cbp_code, 48), count_hit(cov.i16_type, 24), cov.mvd_ends, cov.qp_delta_ends,
      cov.full_mbs);
  fflush(stdout);
}
