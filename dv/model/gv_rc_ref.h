#ifndef GV_RC_REF_H
#define GV_RC_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* gv_pkg::pic_type_e and gv_pkg::commit_kind_e */
enum { GV_RC_PIC_IDR = 0, GV_RC_PIC_P = 1, GV_RC_PIC_P_SKIP = 2 };
enum { GV_RC_COMMIT_OK = 0 };

/* fields of the returned state */
enum {
  GV_RC_RES_QP6 = 0,
  GV_RC_RES_BUCKET_LEVEL,
  GV_RC_RES_SCENE_CHANGE,
  GV_RC_RES_SKIP_NEXT,
  GV_RC_RES_PREV_STILL,
  GV_RC_RES_COUNT
};

/* facts of the picture, for coverage and reports */
enum {
  GV_RC_INFO_Q6 = 0,     /* fractional picture QP after the clip */
  GV_RC_INFO_QI,         /* integer part */
  GV_RC_INFO_FRACTION,   /* sixths above it */
  GV_RC_INFO_TARGET,     /* Te or Ti in bytes */
  GV_RC_INFO_LEAD,       /* k, rows between the decision row and the decided row */
  GV_RC_INFO_COLUMN,     /* c, the decision column */
  GV_RC_INFO_TABLE,      /* 1 when the stream's table is used, 0 for the flat table */
  GV_RC_INFO_FLOORED,    /* table entries raised by a floor */
  GV_RC_INFO_HOLD,       /* hold, at picture end */
  GV_RC_INFO_STILL,      /* mostly still, at picture end */
  GV_RC_INFO_COMPLETE,   /* every row ended before pic_end */
  GV_RC_INFO_ACCEPTED,   /* the spare bank became the table in use */
  GV_RC_INFO_DROPPED,    /* the table in use became unusable */
  GV_RC_INFO_MEAN10,     /* mean of q(r) - p(r) in tenths, rounded half away from zero */
  GV_RC_INFO_SIZE_STEP,  /* d6 of the picture loop */
  GV_RC_INFO_STILL_HELD, /* a mostly still picture kept qp6 from falling */
  GV_RC_INFO_ROUND,      /* rounding term of qm6, max(R, 2c) */
  GV_RC_INFO_COUNT
};

/* how a row QP became final */
enum { GV_RC_ROW_OPEN = 0, GV_RC_ROW_PLAN, GV_RC_ROW_DECIDED, GV_RC_ROW_END };

/* clamps that acted on a decided row, bits of gv_rc_ref_row_clamps */
enum { GV_RC_PROBE_NONE = -1000 };

enum {
  GV_RC_CLAMP_RANGE = 1,
  GV_RC_CLAMP_STEP = 2,
  GV_RC_CLAMP_LIMIT = 4,
  GV_RC_CLAMP_NO_ROOM = 8,
  GV_RC_CLAMP_STILL = 16
};

void gv_rc_ref_reset(void);

/* stream configuration and state of the next picture, 32-bit fields as their
   bit patterns */
void gv_rc_ref_config(int rc_enable, int target, int bucket_size, int bucket_high, int idr_ratio,
                      int scene_threshold, int qp_min, int qp_max, int row_step);
void gv_rc_ref_state(int ref_valid, int pics_since_idr, int qp6, int prev_sad_sum,
                     int bucket_level, int scene_change, int prev_still);

/* setup handshake */
void gv_rc_ref_start(int pic_type, int pic_qp, int stream, int mb_cols, int mb_rows,
                     int analysed);

/* events of the picture in arrival order, the commits of a cycle before its
   accounting event; each returns the number of rows it decided, since a
   decision waits for both the event and the commit of its MB */
int gv_rc_ref_acct(int bits, int mb_valid, int mb_addr, int row_end, int pic_end);

/* what the event would give, the picture left as it was: the offset o of the
   row it would decide, else the size step of the picture loop at a pic_end,
   else GV_RC_PROBE_NONE */
int gv_rc_ref_probe(int bits, int mb_valid, int mb_addr, int row_end, int pic_end);
int gv_rc_ref_commit(int kind, int filler, int unanalysed, int stream, int zero_sad, int still,
                     int mb_addr);

/* row QP once final, -1 before; the way it became final; the offset o and
   the clamps of a decided row */
int gv_rc_ref_row_qp(int row);
int gv_rc_ref_row_cause(int row);
int gv_rc_ref_row_plan(int row);
int gv_rc_ref_row_offset(int row);
int gv_rc_ref_row_clamps(int row);

/* MB address whose event decides the row, -1 for a row without one */
int gv_rc_ref_decision_addr(int row);

int gv_rc_ref_info(int field);

/* returned state, -1 before the pic_end event */
int gv_rc_ref_result(int field);

#ifdef __cplusplus
}
#endif

#endif
