#ifndef GV_EP_MODEL_H
#define GV_EP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* inserts emulation prevention bytes; out holds up to n + n / 2 + 1 bytes; returns its length */
int gv_ref_ep(const unsigned char *in, int n, unsigned char *out);

/* returns nonzero when a NAL payload holds a start code prefix or a misplaced 0x03 */
int gv_ref_ep_check(const unsigned char *nal, int n);

#ifdef __cplusplus
}
#endif

#endif
