#ifndef GV_IME_MODEL_H
#define GV_IME_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

enum {
  GV_IME_MAX_WIDTH = 256,
  GV_IME_MAX_HEIGHT = 128,
  GV_IME_RANGE_X = 61,
  GV_IME_RANGE_Y = 37,
  GV_IME_ITER_MAX = 20,
  GV_IME_TRACE_MAX = 80
};

enum { GV_IME_PLANE_REF = 0, GV_IME_PLANE_SRC = 1 };

enum { GV_IME_SEARCH = 0, GV_IME_ZERO_ONLY = 1, GV_IME_BYPASS = 2 };

/* layout of the argument array of gv_ime_model_mb */
enum {
  GV_IME_ARG_MB_X = 0,
  GV_IME_ARG_MB_Y,
  GV_IME_ARG_MB_ADDR,
  GV_IME_ARG_SLICE_FIRST,
  GV_IME_ARG_QP,
  GV_IME_ARG_MODE,
  GV_IME_ARG_STILL,
  GV_IME_ARG_LEFT_X,
  GV_IME_ARG_LEFT_Y,
  GV_IME_ARG_B, /* avail, inter, mv_x, mv_y */
  GV_IME_ARG_C = GV_IME_ARG_B + 4,
  GV_IME_ARG_D = GV_IME_ARG_C + 4,
  GV_IME_ARGS = GV_IME_ARG_D + 4
};

/* layout of the result array of gv_ime_model_mb */
enum {
  GV_IME_RES_ZERO_SAD = 0,
  GV_IME_RES_MV_X,
  GV_IME_RES_MV_Y,
  GV_IME_RES_COST,
  GV_IME_RES_SAD,
  GV_IME_RES_MVP_X,
  GV_IME_RES_MVP_Y,
  GV_IME_RES_CANDIDATES,
  GV_IME_RES_ITERATIONS,
  GV_IME_RES_READS,
  GV_IME_RES_START_X,
  GV_IME_RES_START_Y,
  GV_IME_RES_TIES,
  GV_IME_RES_HIT_BOUND,
  GV_IME_RES_SKIPPED_RANGE,
  GV_IME_RES_ZERO_COST,
  GV_IME_RES_QUAD_SAD,
  GV_IME_RESULTS
};

void gv_ime_model_size(int width, int height);
void gv_ime_model_row(int plane, int row, const int *pixels);
int gv_ime_model_lambda(int qp);
int gv_ime_model_se_bits(int value);
int gv_ime_model_ref_pixel(int x, int y);
int gv_ime_model_sad(int mb_x, int mb_y, int x, int y);
int gv_ime_model_quad_sad(int mb_x, int mb_y);
void gv_ime_model_mb(const int *args, int *results, int *trace);

#ifdef __cplusplus
}
#endif

#endif
