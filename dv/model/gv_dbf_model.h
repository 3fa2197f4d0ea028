#ifndef GV_DBF_MODEL_H
#define GV_DBF_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

enum { GV_DBF_PLANE_Y = 0, GV_DBF_PLANE_CB = 1, GV_DBF_PLANE_CR = 2 };

enum {
  GV_DBF_STAT_LINES_BS1 = 1,
  GV_DBF_STAT_LINES_BS2 = 2,
  GV_DBF_STAT_LINES_BS3 = 3,
  GV_DBF_STAT_LINES_BS4 = 4,
  GV_DBF_STAT_SKIPPED = 5,
  GV_DBF_STAT_STRONG = 6,
  GV_DBF_STAT_TC_CLIPPED = 7,
  GV_DBF_STAT_P1Q1 = 8,
  GV_DBF_STAT_CHROMA = 9,
  GV_DBF_STAT_COUNT = 10
};

/* picture of mb_cols x mb_rows MBs, samples and records cleared */
int gv_dbf_model_open(int mb_cols, int mb_rows);

void gv_dbf_model_set_sample(int plane, int x, int y, int value);
int gv_dbf_model_get_sample(int plane, int x, int y);

/* qp is the QPY used for deblocking, nz bit 4 by + bx per luma 4x4 block */
void gv_dbf_model_set_mb(int mb_x, int mb_y, int intra, int pcm, int qp, int nz, int mv_x,
                         int mv_y);

/* deblocks the whole picture in place */
void gv_dbf_model_run(void);

/* bS of the luma edge segment whose q0 block is (bx, by) of the MB;
   vertical 1 for a vertical edge, the edge lies on the left or top of the block */
int gv_dbf_model_bs(int mb_x, int mb_y, int vertical, int bx, int by);

/* accumulated over every run since the last clear */
int gv_dbf_model_stat(int which);
void gv_dbf_model_stat_clear(void);

/* tables of H.264 clause 8.7.2, exposed for the self-test */
int gv_dbf_alpha(int index_a);
int gv_dbf_beta(int index_b);
int gv_dbf_tc0(int index_a, int bs);
int gv_dbf_chroma_qp(int qp);

/* one line across an edge: p[0..3] = p0..p3, q[0..3] = q0..q3, modified in place */
void gv_dbf_filter_line(int *p, int *q, int bs, int qp_av, int chroma);

#ifdef __cplusplus
}
#endif

#endif
