#ifndef GV_CAVLC_MODEL_H
#define GV_CAVLC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* mb kinds, as mb_kind_e */
enum { GV_MB_P_SKIP = 0, GV_MB_P_L0 = 1, GV_MB_I16 = 2, GV_MB_I4 = 3, GV_MB_I_PCM = 4 };

/* flat MB description, one int per field of gv_mb_syntax_t */
enum {
  GV_SYN_KIND = 0,
  GV_SYN_SLICE_I = 1,
  GV_SYN_I16_MODE = 2,
  GV_SYN_CHROMA_MODE = 3,
  GV_SYN_MVD_X = 4,
  GV_SYN_MVD_Y = 5,
  GV_SYN_CBP_LUMA = 6,
  GV_SYN_CBP_CHROMA = 7,
  GV_SYN_QP_DELTA = 8,
  GV_SYN_ABOVE_AVAIL = 9,
  GV_SYN_LEFT_AVAIL = 10,
  GV_SYN_I4_PREV = 11,
  GV_SYN_I4_REM = 27,
  GV_SYN_ABOVE_TC = 43,
  GV_SYN_LEFT_TC = 51,
  GV_SYN_SIZE = 59
};

/* neighbour totals: luma 0..3, Cb 4..5, Cr 6..7, indexed by column (above) or row (left) */
enum { GV_NBR_LUMA = 0, GV_NBR_CB = 4, GV_NBR_CR = 6, GV_NBR_SIZE = 8 };

/* edge totals of the current MB, in the field order of gv_tc_edge_t */
enum {
  GV_TC_LUMA_BOTTOM = 0,
  GV_TC_LUMA_RIGHT = 4,
  GV_TC_CB_BOTTOM = 8,
  GV_TC_CB_RIGHT = 10,
  GV_TC_CR_BOTTOM = 12,
  GV_TC_CR_RIGHT = 14,
  GV_TC_SIZE = 16
};

/* level buffer: 27 blocks of 16 levels, or 384 PCM samples */
enum {
  GV_LVL_SIZE = 432,
  GV_BLK_LUMA_DC = 0,
  GV_BLK_LUMA0 = 1,
  GV_BLK_CB_DC = 17,
  GV_BLK_CR_DC = 18,
  GV_BLK_CB0 = 19,
  GV_BLK_CR0 = 23,
  GV_PCM_SAMPLES = 384
};

enum { GV_INFO_NBITS = 0, GV_INFO_ALIGN_POS = 1, GV_INFO_MB_BITS = 2, GV_INFO_SIZE = 4 };

enum { GV_MAX_MB_BITS = 16384 };

/* writes the MB layer, one bit per element of bits; returns the bit count or -1 */
int gv_cavlc_write(const int *syn, const int *lvl, int *bits, int *tc, int *info);

/* decodes an MB layer; ctx supplies slice type and neighbour context; returns bits used or -1 */
int gv_cavlc_parse(const int *bits, int nbits, const int *ctx, int *syn, int *lvl, int *tc);

/* decodes bits and compares them with syn, lvl and tc_seen; returns the mismatch count */
int gv_cavlc_compare(const int *syn, const int *lvl, const int *bits, int nbits,
                     const int *tc_seen);

/* table sanity (prefix-free, complete); returns the fault count */
int gv_cavlc_table_check(void);

void gv_cavlc_cov_reset(void);
void gv_cavlc_cov_report(void);

#ifdef __cplusplus
}
#endif

#endif
