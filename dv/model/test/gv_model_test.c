#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gv_cavlc_model.h"
#include "gv_ep_model.h"
#include "gv_tq_model.h"

static int failures;

static void expect(const char *name, const int *seen, const int *want, int n) {
  for (int i = 0; i < n; i++) {
    if (seen[i] != want[i]) {
      printf("FAIL %s[%d]: %d, expected %d\n", name, i, seen[i], want[i]);
      failures++;
      return;
    }
  }
}

static void test_transform(void) {
  int res[16] = {1};
  int coef[16];
  int want_coef[16] = {1, 2, 1, 1, 2, 4, 2, 2, 1, 2, 1, 1, 1, 2, 1, 1};
  gv_ref_fwd4x4(res, coef);
  expect("fwd4x4", coef, want_coef, 16);

  /* (100 x 13107 + 10922) >> 15 = 40 at DC, (100 x 8066 + 10922) >> 15 = 24 beside it */
  int w[16] = {100, -100};
  int level[16];
  int want_level[16] = {40, -24};
  gv_ref_quant4x4(w, 0, 1, 0, level);
  expect("quant4x4", level, want_level, 16);

  /* a DC level of 1 at qp 28 scales to 256 and gives 4 everywhere */
  int dc_level[16] = {1};
  int out[16];
  int want_out[16];
  for (int i = 0; i < 16; i++) want_out[i] = 4;
  gv_ref_dequant_idct4x4(dc_level, 28, 0, 0, out);
  expect("dequant_idct4x4", out, want_out, 16);

  int qpc_in[5] = {29, 30, 34, 39, 51};
  int qpc_want[5] = {29, 29, 32, 35, 39};
  int qpc[5];
  for (int i = 0; i < 5; i++) qpc[i] = gv_ref_chroma_qp(qpc_in[i]);
  expect("chroma_qp", qpc, qpc_want, 5);

  /* a flat DC of 64 per block: Hadamard 1024, halved 512, (512 x 13107 + 2 x 10922) >> 16 = 102 */
  int dc16[16];
  int dc_levels[16];
  int dc_rec[16];
  int want_dc[16] = {102};
  for (int i = 0; i < 16; i++) dc16[i] = 64;
  gv_ref_luma_dc(dc16, 0, dc_levels, dc_rec);
  expect("luma_dc", dc_levels, want_dc, 16);
}

static void test_ep(void) {
  unsigned char in[4] = {0, 0, 0, 0};
  unsigned char out[8];
  unsigned char want[6] = {0, 0, 3, 0, 0, 3};
  int n = gv_ref_ep(in, 4, out);
  if (n != 6 || memcmp(out, want, 6) != 0) {
    printf("FAIL ep: length %d\n", n);
    failures++;
  }
  unsigned char bad[4] = {0x11, 0, 0, 1};
  unsigned char good[5] = {0, 0, 3, 1, 0x80};
  unsigned char stray[4] = {0, 0, 3, 4};
  if (!gv_ref_ep_check(bad, 4) || gv_ref_ep_check(good, 5) || !gv_ref_ep_check(stray, 4)) {
    printf("FAIL ep_check\n");
    failures++;
  }
}

static void test_cavlc(void) {
  int syn[GV_SYN_SIZE] = {0};
  int lvl[GV_LVL_SIZE] = {0};
  int bits[GV_MAX_MB_BITS];
  int tc[GV_TC_SIZE];
  int info[GV_INFO_SIZE];

  if (gv_cavlc_table_check() != 0) failures++;

  /* one luma block with nC 0: 0 3 0 1 -1 -1 0 1 codes as 0000100 011 1 0010 111 10 1 1 01 */
  static const char want[] = "000010001110010111101101";
  static const int block[8] = {0, 3, 0, 1, -1, -1, 0, 1};
  syn[GV_SYN_KIND] = GV_MB_P_L0;
  syn[GV_SYN_CBP_LUMA] = 1;
  for (int k = 0; k < 8; k++) lvl[GV_BLK_LUMA0 * 16 + k] = block[k];
  int n = gv_cavlc_write(syn, lvl, bits, tc, info);
  /* mb_type, mvds, cbp code 2 and qp_delta take 7 bits; blocks 1 to 3 then see nC 5, 5 and 0 */
  int start = 1 + 1 + 1 + 3 + 1;
  int ok = n == start + (int)strlen(want) + 4 + 4 + 1;
  for (int i = 0; ok && want[i]; i++) ok = bits[start + i] == (want[i] == '1');
  if (!ok) {
    printf("FAIL cavlc example block (%d bits)\n", n);
    failures++;
  }

  /* random round trips */
  srand(1);
  for (int iter = 0; iter < 2000; iter++) {
    memset(syn, 0, sizeof(syn));
    syn[GV_SYN_KIND] = 1 + rand() % 4;
    syn[GV_SYN_SLICE_I] = syn[GV_SYN_KIND] == GV_MB_P_L0 ? 0 : rand() & 1;
    syn[GV_SYN_I16_MODE] = rand() & 3;
    syn[GV_SYN_CHROMA_MODE] = rand() & 3;
    syn[GV_SYN_MVD_X] = rand() % 4096 - 2048;
    syn[GV_SYN_MVD_Y] = rand() % 4096 - 2048;
    syn[GV_SYN_CBP_LUMA] = syn[GV_SYN_KIND] == GV_MB_I16 ? (rand() & 1) * 15 : rand() & 15;
    syn[GV_SYN_CBP_CHROMA] = rand() % 3;
    syn[GV_SYN_QP_DELTA] = rand() % 52 - 26;
    syn[GV_SYN_ABOVE_AVAIL] = rand() & 1;
    syn[GV_SYN_LEFT_AVAIL] = rand() & 1;
    for (int b = 0; b < 16; b++) {
      syn[GV_SYN_I4_PREV + b] = rand() & 1;
      syn[GV_SYN_I4_REM + b] = rand() & 7;
    }
    for (int i = 0; i < GV_NBR_SIZE; i++) {
      syn[GV_SYN_ABOVE_TC + i] = rand() % 17;
      syn[GV_SYN_LEFT_TC + i] = rand() % 17;
    }
    int density = rand() % 4;
    for (int i = 0; i < GV_LVL_SIZE; i++) {
      int v = 0;
      if (rand() % 4 < density) {
        int range = (rand() & 3) == 0 ? 2063 : ((rand() & 1) ? 1 : 20);
        v = 1 + rand() % range;
        if (rand() & 1) v = -v;
      }
      lvl[i] = syn[GV_SYN_KIND] == GV_MB_I_PCM ? rand() & 255 : v;
    }
    n = gv_cavlc_write(syn, lvl, bits, tc, info);
    if (n < 0 || gv_cavlc_compare(syn, lvl, bits, n, tc) != 0) {
      printf("FAIL cavlc round trip %d\n", iter);
      failures++;
      break;
    }
  }
}

int main(void) {
  test_transform();
  test_ep();
  test_cavlc();
  printf("%s\n", failures ? "FAIL" : "PASS");
  return failures != 0;
}
