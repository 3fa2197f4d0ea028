#include "gv_ep_model.h"

int gv_ref_ep(const unsigned char *in, int n, unsigned char *out) {
  int length = 0;
  int zeros = 0;

  for (int i = 0; i < n; i++) {
    if (zeros >= 2 && in[i] <= 3) {
      out[length++] = 3;
      zeros = 0;
    }
    out[length++] = in[i];
    zeros = in[i] == 0 ? zeros + 1 : 0;
  }

  /* an RBSP that ends in a zero byte (cabac_zero_word) gets a final 0x03, clause 7.4.1 */
  if (n > 0 && in[n - 1] == 0) out[length++] = 3;
  return length;
}

int gv_ref_ep_check(const unsigned char *nal, int n) {
  int zeros = 0;

  for (int i = 0; i < n; i++) {
    if (zeros >= 2) {
      if (nal[i] <= 2) return 1;
      if (nal[i] == 3) {
        if (i + 1 < n && nal[i + 1] > 3) return 1;
        zeros = 0;
        continue;
      }
    }
    zeros = nal[i] == 0 ? zeros + 1 : 0;
  }
  return 0;
}
