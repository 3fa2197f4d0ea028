#ifndef GV_INTRA_REF_H
#define GV_INTRA_REF_H

#ifdef __cplusplus
extern "C" {
#endif

enum { GV_INTRA_MAX_WIDTH = 256, GV_INTRA_MAX_HEIGHT = 128 };

/* picture content */
enum {
  GV_INTRA_PIC_RANDOM = 0,
  GV_INTRA_PIC_SMOOTH = 1,
  GV_INTRA_PIC_STRIPES = 2,
  GV_INTRA_PIC_FLAT = 3,
  GV_INTRA_PIC_EXTREME = 4,
  GV_INTRA_PIC_DIAGONAL = 5,
  GV_INTRA_PIC_TEXTURE = 6,
  GV_INTRA_PIC_LEVEL = 7
};

/* planes of gv_intra_ref_sample: source, then reconstruction */
enum {
  GV_INTRA_SRC_Y = 0,
  GV_INTRA_SRC_CB,
  GV_INTRA_SRC_CR,
  GV_INTRA_REC_Y,
  GV_INTRA_REC_CB,
  GV_INTRA_REC_CR
};

/* gv_pkg::pic_type_e and gv_pkg::mb_kind_e */
enum { GV_INTRA_PIC_IDR = 0, GV_INTRA_PIC_P = 1, GV_INTRA_PIC_P_SKIP = 2, GV_INTRA_PIC_NONE = 3 };
enum {
  GV_INTRA_MB_P_SKIP = 0,
  GV_INTRA_MB_P_L0 = 1,
  GV_INTRA_MB_I16 = 2,
  GV_INTRA_MB_I4 = 3,
  GV_INTRA_MB_I_PCM = 4
};

/* results of gv_intra_ref_mb */
enum {
  GV_INTRA_RES_COSTED = 0,
  GV_INTRA_RES_AVAIL_A,
  GV_INTRA_RES_AVAIL_B,
  GV_INTRA_RES_AVAIL_D,
  GV_INTRA_RES_SATD16,
  GV_INTRA_RES_INTRA_COST,
  GV_INTRA_RES_I16_MODE,
  GV_INTRA_RES_CHROMA_MODE,
  GV_INTRA_RES_LUMA_SATD,                        /* four modes, -1 when unavailable */
  GV_INTRA_RES_CHROMA_SATD = GV_INTRA_RES_LUMA_SATD + 4, /* four modes */
  GV_INTRA_RES_AVAIL_C = GV_INTRA_RES_CHROMA_SATD + 4,
  GV_INTRA_RES_COUNT
};

/* fills the source and the reconstruction with content of one kind */
void gv_intra_ref_picture(int width, int height, int kind, int seed);

/* one sample of a plane, coordinates clamped to the picture */
int gv_intra_ref_sample(int plane, int x, int y);

/* availability, mode SATDs, chosen modes and intra cost of one MB, read back
   with gv_intra_ref_res */
void gv_intra_ref_mb(int mb_addr, int mb_x, int mb_y, int slice_first_mb, int mb_cols, int qp,
                     int pic_type, int force_pcm, int still, int filler);
int gv_intra_ref_res(int index);

/* MB type of the S2 decision; moving is the record's flag, cost16 is
   GV_INTRA_RES_INTRA_COST and cost4 the Intra4x4 estimate */
int gv_intra_ref_decide(int force_pcm, int pic_type, int filler, int moving, int res_inter,
                        int res_forced, int res_forced_kind, int res_cost, int costed, int cost16,
                        int cost4);

int gv_intra_ref_lambda(int qp);

#ifdef __cplusplus
}
#endif

#endif
