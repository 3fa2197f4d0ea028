#include <stdio.h>

#include "gv_dbf_model.h"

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

static void test_tables(void) {
  int seen[7] = {gv_dbf_alpha(15), gv_dbf_alpha(16), gv_dbf_alpha(50), gv_dbf_beta(51),
                 gv_dbf_tc0(51, 3), gv_dbf_tc0(33, 1), gv_dbf_chroma_qp(34)};
  int want[7] = {0, 4, 255, 18, 25, 2, 32};
  expect("tables", seen, want, 7);
}

/* qp 40: alpha 80, beta 13; a step of 20 is below alpha / 4 + 2, so both sides take the
   strong filter */
static void test_strong_luma(void) {
  int p[4] = {60, 60, 60, 60};
  int q[4] = {80, 80, 80, 80};
  gv_dbf_filter_line(p, q, 4, 40, 0);
  int seen[6] = {p[2], p[1], p[0], q[0], q[1], q[2]};
  int want[6] = {63, 65, 68, 73, 75, 78};
  expect("strong_luma", seen, want, 6);
}

/* qp 30: alpha 25, beta 8, tC0 1 at bS 2; ap 3 adds one to tC and aq 10 does not,
   so delta 4 is clipped to 2 and only p1 moves */
static void test_normal_luma(void) {
  int p[4] = {50, 52, 53, 0};
  int q[4] = {60, 61, 70, 0};
  gv_dbf_filter_line(p, q, 2, 30, 0);
  int seen[6] = {p[2], p[1], p[0], q[0], q[1], q[2]};
  int want[6] = {53, 53, 52, 58, 61, 70};
  expect("normal_luma", seen, want, 6);
}

static void test_chroma_bs4(void) {
  int p[4] = {50, 52, 0, 0};
  int q[4] = {60, 61, 0, 0};
  gv_dbf_filter_line(p, q, 4, 30, 1);
  int seen[4] = {p[1], p[0], q[0], q[1]};
  int want[4] = {52, 54, 59, 61};
  expect("chroma_bs4", seen, want, 4);
}

static void test_over_alpha(void) {
  int p[4] = {50, 50, 50, 50};
  int q[4] = {75, 75, 75, 75};
  gv_dbf_filter_line(p, q, 4, 30, 0);
  int seen[2] = {p[0], q[0]};
  int want[2] = {50, 75};
  expect("over_alpha", seen, want, 2);
}

/* an intra MB left of a flat inter MB: the MB edge takes bS 4 and the strong filter */
static void test_picture(void) {
  gv_dbf_model_open(2, 1);
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 32; x++) gv_dbf_model_set_sample(0, x, y, x < 16 ? 60 : 80);
  gv_dbf_model_set_mb(0, 0, 1, 0, 40, 0, 0, 0);
  gv_dbf_model_set_mb(1, 0, 0, 0, 40, 0, 8, -8);
  int bs[3] = {gv_dbf_model_bs(1, 0, 1, 0, 0), gv_dbf_model_bs(0, 0, 1, 1, 0),
               gv_dbf_model_bs(1, 0, 1, 1, 2)};
  int want_bs[3] = {4, 3, 0};
  expect("picture_bs", bs, want_bs, 3);
  gv_dbf_model_run();
  int seen[6];
  int want[6] = {63, 65, 68, 73, 75, 78};
  for (int row = 0; row < 16; row += 15) {
    for (int i = 0; i < 6; i++) seen[i] = gv_dbf_model_get_sample(0, 13 + i, row);
    expect("picture", seen, want, 6);
  }
}

int main(void) {
  test_tables();
  test_strong_luma();
  test_normal_luma();
  test_chroma_bs4();
  test_over_alpha();
  test_picture();
  printf("%s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
