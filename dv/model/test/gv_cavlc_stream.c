#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gv_cavlc_model.h"
#include "gv_ep_model.h"

enum { MB_COLS = 8, MB_ROWS = 6, RBSP_BYTES = 1 << 20, LEVEL_MAX = 2063 };

static unsigned char rbsp[RBSP_BYTES];
static unsigned char nal[RBSP_BYTES * 2];
static int bit_count;

static void put_bits(unsigned value, int length) {
  for (int i = length - 1; i >= 0; i--) {
    if ((value >> i) & 1) rbsp[bit_count >> 3] |= (unsigned char)(0x80 >> (bit_count & 7));
    bit_count++;
  }
}

static void put_ue(unsigned value) {
  unsigned code = value + 1;
  int length = 0;
  while ((code >> length) > 1) length++;
  put_bits(0, length);
  put_bits(code, length + 1);
}

static void put_se(int value) {
  put_ue(value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value));
}

static void begin_nal(void) {
  memset(rbsp, 0, sizeof(rbsp));
  bit_count = 0;
}

static int end_nal(FILE *file, int header) {
  static const unsigned char start_code[4] = {0, 0, 0, 1};
  unsigned char header_byte = (unsigned char)header;

  /* rbsp_trailing_bits */
  put_bits(1, 1);
  while (bit_count & 7) put_bits(0, 1);

  int length = gv_ref_ep(rbsp, bit_count >> 3, nal);
  if (gv_ref_ep_check(nal, length)) return 1;
  fwrite(start_code, 1, 4, file);
  fwrite(&header_byte, 1, 1, file);
  fwrite(nal, 1, (size_t)length, file);
  return 0;
}

static int random_range(int low, int high) { return low + rand() % (high - low + 1); }

static int random_level(int style) {
  int magnitude;
  if (style == 0)
    magnitude = rand() % 4 ? 1 : random_range(2, 3);
  else if (style == 1)
    magnitude = random_range(1, 200);
  else
    magnitude = rand() % 3 ? LEVEL_MAX : random_range(1, LEVEL_MAX);
  return rand() & 1 ? -magnitude : magnitude;
}

/* neighbour totals come from the MBs already coded, as a decoder derives them */
static void set_context(int *syn, int tc[MB_ROWS][MB_COLS][GV_TC_SIZE], int x, int y) {
  syn[GV_SYN_ABOVE_AVAIL] = y > 0;
  syn[GV_SYN_LEFT_AVAIL] = x > 0;
  for (int i = 0; i < 4; i++) {
    syn[GV_SYN_ABOVE_TC + GV_NBR_LUMA + i] = y > 0 ? tc[y - 1][x][GV_TC_LUMA_BOTTOM + i] : 0;
    syn[GV_SYN_LEFT_TC + GV_NBR_LUMA + i] = x > 0 ? tc[y][x - 1][GV_TC_LUMA_RIGHT + i] : 0;
  }
  for (int i = 0; i < 2; i++) {
    syn[GV_SYN_ABOVE_TC + GV_NBR_CB + i] = y > 0 ? tc[y - 1][x][GV_TC_CB_BOTTOM + i] : 0;
    syn[GV_SYN_ABOVE_TC + GV_NBR_CR + i] = y > 0 ? tc[y - 1][x][GV_TC_CR_BOTTOM + i] : 0;
    syn[GV_SYN_LEFT_TC + GV_NBR_CB + i] = x > 0 ? tc[y][x - 1][GV_TC_CB_RIGHT + i] : 0;
    syn[GV_SYN_LEFT_TC + GV_NBR_CR + i] = x > 0 ? tc[y][x - 1][GV_TC_CR_RIGHT + i] : 0;
  }
}

/* prediction modes are DC everywhere, so every MB is decodable whatever its neighbours */
static int random_mb(int *syn, int *lvl, int idr) {
  int pick = rand() % 100;
  int kind;
  if (idr)
    kind = pick < 40 ? GV_MB_I16 : pick < 90 ? GV_MB_I4 : GV_MB_I_PCM;
  else
    kind = pick < 20   ? GV_MB_P_SKIP
           : pick < 60 ? GV_MB_P_L0
           : pick < 75 ? GV_MB_I16
           : pick < 95 ? GV_MB_I4
                       : GV_MB_I_PCM;
  syn[GV_SYN_KIND] = kind;
  syn[GV_SYN_SLICE_I] = idr;
  syn[GV_SYN_I16_MODE] = 2;
  syn[GV_SYN_CHROMA_MODE] = 0;
  syn[GV_SYN_MVD_X] = rand() % 4 ? random_range(-16, 16) : random_range(-2048, 2047);
  syn[GV_SYN_MVD_Y] = rand() % 4 ? random_range(-16, 16) : random_range(-2048, 2047);
  syn[GV_SYN_CBP_LUMA] = kind == GV_MB_I16 ? (rand() & 1) * 15 : random_range(0, 15);
  syn[GV_SYN_CBP_CHROMA] = random_range(0, 2);
  syn[GV_SYN_QP_DELTA] = random_range(-26, 25);
  for (int b = 0; b < 16; b++) syn[GV_SYN_I4_PREV + b] = 1;

  int style = rand() % 3;
  int density = rand() % 4;
  for (int i = 0; i < GV_LVL_SIZE; i++) lvl[i] = rand() % 4 < density ? random_level(style) : 0;
  if (kind == GV_MB_I_PCM)
    for (int i = 0; i < GV_PCM_SAMPLES; i++) lvl[i] = rand() & 255;
  return kind;
}

int main(int argc, char **argv) {
  if (argc < 2) {
    fprintf(stderr, "usage: %s OUTPUT.264 [SEED [PICTURES]]\n", argv[0]);
    return 2;
  }
  srand(argc > 2 ? (unsigned)atoi(argv[2]) : 1u);
  int pictures = argc > 3 ? atoi(argv[3]) : 20;
  FILE *file = fopen(argv[1], "wb");
  if (!file) return 2;

  /* SPS: Baseline, constraint_set0 and 1, level 4.0, POC type 2 */
  begin_nal();
  put_bits(66, 8);
  put_bits(0xc0, 8);
  put_bits(40, 8);
  put_ue(0);
  put_ue(0);
  put_ue(2);
  put_ue(1);
  put_bits(0, 1);
  put_ue(MB_COLS - 1);
  put_ue(MB_ROWS - 1);
  put_bits(1, 1);
  put_bits(1, 1);
  put_bits(0, 2);
  int faults = end_nal(file, 0x67);

  /* PPS: CAVLC, one reference, deblocking control present */
  begin_nal();
  put_ue(0);
  put_ue(0);
  put_bits(0, 2);
  put_ue(0);
  put_ue(0);
  put_ue(0);
  put_bits(0, 3);
  put_se(0);
  put_se(0);
  put_se(0);
  put_bits(4, 3);
  faults += end_nal(file, 0x68);

  static int tc[MB_ROWS][MB_COLS][GV_TC_SIZE];
  static int bits[GV_MAX_MB_BITS];
  long counts[5] = {0};
  for (int picture = 0; picture < pictures; picture++) {
    int idr = picture == 0;

    /* slice header, deblocking off */
    begin_nal();
    put_ue(0);
    put_ue(idr ? 7 : 5);
    put_ue(0);
    put_bits((unsigned)picture & 15, 4);
    if (idr) put_ue(0);
    if (!idr) put_bits(0, 2);
    put_bits(0, idr ? 2 : 1);
    put_se(0);
    put_ue(1);

    int skip_run = 0;
    for (int y = 0; y < MB_ROWS; y++) {
      for (int x = 0; x < MB_COLS; x++) {
        int syn[GV_SYN_SIZE] = {0};
        int lvl[GV_LVL_SIZE];
        int info[GV_INFO_SIZE];
        int kind = random_mb(syn, lvl, idr);
        set_context(syn, tc, x, y);
        int count = gv_cavlc_write(syn, lvl, bits, tc[y][x], info);
        if (count < 0) return 1;
        counts[kind]++;
        if (kind == GV_MB_P_SKIP) {
          skip_run++;
          continue;
        }
        if (!idr) put_ue((unsigned)skip_run);
        skip_run = 0;
        for (int i = 0; i < count; i++) {
          if (i == info[GV_INFO_ALIGN_POS])
            while (bit_count & 7) put_bits(0, 1);
          put_bits((unsigned)bits[i], 1);
        }
      }
    }
    if (skip_run) put_ue((unsigned)skip_run);
    faults += end_nal(file, idr ? 0x65 : 0x41);
  }
  fclose(file);

  printf("%d pictures: P_Skip %ld, P_L0_16x16 %ld, I16x16 %ld, I4x4 %ld, I_PCM %ld\n", pictures,
         counts[0], counts[1], counts[2], counts[3], counts[4]);
  return faults != 0;
}
