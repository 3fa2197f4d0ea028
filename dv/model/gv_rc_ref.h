#ifndef GV_RC_REF_H
#define GV_RC_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* gv_pkg::pic_type_e and gv_pkg::commit_kind_e */
enum { GV_RC_PIC_IDR = 0, GV_RC_PIC_P = 1, GV_RC_PIC_P_SKIP = 2 };
enum { GV_RC_COMMIT_OK = 0 };

/* fields of gv_rc_ref_result */
enum {
  GV_RC_RES_PREV_QP = 0,
  GV_RC_RES_PREV_BYTES,
  GV_RC_RES_BUCKET_LEVEL,
  GV_RC_RES_SCENE_CHANGE,
  GV_RC_RES_SKIP_NEXT,
  GV_RC_RES_PIC_QP,
  GV_RC_RES_TARGET,
  GV_RC_RES_PREV_STILL,
  GV_RC_RES_STEP,
  GV_RC_RES_MEAN,
  GV_RC_RES_COUNT
};

/* reset of the unit, which clears the valid flags of both row tables */
void gv_rc_ref_reset(void);

/* stream configuration and state of the next picture, 32-bit fields as
   their bit patterns */
void gv_rc_ref_config(int rc_enable, int target, int bucket_size, int bucket_high,
                      int scene_threshold, int qp_min, int qp_max, int row_step);
void gv_rc_ref_state(int ref_valid, int pics_since_idr, int prev_qp, int prev_bytes,
                     int prev_sad_sum, int bucket_level, int scene_change, int prev_still);

/* picture setup, returns the picture QP */
int gv_rc_ref_start(int pic_type, int pic_qp, int stream, int mb_rows);

/* events of the picture in arrival order, a commit of the cycle of the
   picture end before that event */
void gv_rc_ref_acct(int bits, int row_end, int pic_end);
void gv_rc_ref_commit(int kind, int filler, int stream, int zero_sad, int still);

/* QP of a row, -1 while it is not final */
int gv_rc_ref_row_qp(int row);

/* number of rows whose QP is final */
int gv_rc_ref_rows_final(void);

/* the picture's row shares N(r) and N, and whether they come from the table */
int gv_rc_ref_share(int row);
int gv_rc_ref_share_total(void);
int gv_rc_ref_shaped(void);

/* returned state after the picture end, -1 before it; GV_RC_RES_STEP is the picture step before
   a still reference holds it, GV_RC_RES_MEAN the rounded mean row offset before the same */
int gv_rc_ref_result(int field);

#ifdef __cplusplus
}
#endif

#endif
