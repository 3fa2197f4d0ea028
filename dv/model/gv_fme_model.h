#ifndef GV_FME_MODEL_H
#define GV_FME_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

enum { GV_FME_MAX_WIDTH = 256, GV_FME_MAX_HEIGHT = 128 };

enum { GV_FME_PIC_RANDOM = 0, GV_FME_PIC_SMOOTH = 1, GV_FME_PIC_SHIFT = 2, GV_FME_PIC_FLAT = 3 };

enum { GV_FME_PLANE_LUMA = 0, GV_FME_PLANE_CB = 1, GV_FME_PLANE_CR = 2, GV_FME_PLANE_SRC = 3 };

enum { GV_FME_WORK_REFINE = 0, GV_FME_WORK_STILL = 1, GV_FME_WORK_SKIP_ONLY = 2 };

/* layout of the argument array of gv_fme_model_mb */
enum {
  GV_FME_ARG_MB_X = 0,
  GV_FME_ARG_MB_Y,
  GV_FME_ARG_QP,
  GV_FME_ARG_WORK,
  GV_FME_ARG_IME_X,
  GV_FME_ARG_IME_Y,
  GV_FME_ARG_NBR, /* A, B, C, D, each as avail, inter, mv_x, mv_y */
  GV_FME_ARG_COUNT = GV_FME_ARG_NBR + 16
};

/* layout of the result array */
enum {
  GV_FME_RES_MVP_X = 0,
  GV_FME_RES_MVP_Y,
  GV_FME_RES_SKIP_X,
  GV_FME_RES_SKIP_Y,
  GV_FME_RES_SKIP_COST,
  GV_FME_RES_MV_X,
  GV_FME_RES_MV_Y,
  GV_FME_RES_SATD,
  GV_FME_RES_COST,
  GV_FME_RES_FORCED,
  GV_FME_RES_FORCED_KIND,
  GV_FME_RES_CAND_COST, /* 17 candidate costs in evaluation order */
  GV_FME_RES_COUNT = GV_FME_RES_CAND_COST + 17
};

void gv_fme_model_picture(int width, int height, int kind, int seed, int shift_x, int shift_y);
int gv_fme_model_sample(int plane, int x, int y);
int gv_fme_model_luma_pred(int x, int y, int mv_x, int mv_y);
int gv_fme_model_chroma_pred(int plane, int x, int y, int mv_x, int mv_y);
int gv_fme_model_satd(int mb_x, int mb_y, int mv_x, int mv_y);
void gv_fme_model_mb(const int *args, int *res);
int gv_fme_model_arg(int index, int value);
int gv_fme_model_run(void);
int gv_fme_model_res(int index);
int gv_fme_model_pred(int word, int sample);

#ifdef __cplusplus
}
#endif

#endif
