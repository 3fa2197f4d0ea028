#include <string.h>

#include "gv_enc_internal.h"
#include "gv_enc_model.h"

static long long min_ll(long long a, long long b) { return a < b ? a : b; }

static long long max_ll(long long a, long long b) { return a > b ? a : b; }

static int clip_qp(const gv_enc_params_t *prm, long long qp) {
  if (qp < prm->qp_min) return prm->qp_min;
  if (qp > prm->qp_max) return prm->qp_max;
  return (int)qp;
}

/* picture step tables, in 32nds of the effective target */
static const int normal_raise[] = {33, 44, 64};
static const int normal_lower[] = {31, 24, 16};
static const int recompute_raise[] = {34, 38, 43, 48, 54, 60, 68, 76, 85, 96, 108, 121};
static const int recompute_lower[] = {30, 27, 24, 21, 19, 17, 15, 13, 12, 11, 10, 8};

/* row offsets, in eighths of the target's share of the rows so far */
static const int row_raise[] = {17, 18, 20, 24, 32, 48, 64};
static const int row_lower[] = {15, 12, 10};

#define COUNT_OF(table) ((int)(sizeof(table) / sizeof((table)[0])))

static int picture_step(long long size, long long target, int recompute) {
  const int *raise = recompute ? recompute_raise : normal_raise;
  const int *lower = recompute ? recompute_lower : normal_lower;
  int raise_count = recompute ? COUNT_OF(recompute_raise) : COUNT_OF(normal_raise);
  int lower_count = recompute ? COUNT_OF(recompute_lower) : COUNT_OF(normal_lower);
  int step = 0;
  for (int k = 0; k < raise_count; k++) step += 32 * size >= raise[k] * target;
  for (int k = 0; k < lower_count; k++) step -= 32 * size < lower[k] * target;
  return step;
}

void gv_enc_rc_start(gv_enc_rc_t *rc, const gv_enc_params_t *prm, const gv_model_state_t *start,
                     int pic_type) {
  memset(rc, 0, sizeof(*rc));
  rc->rows = prm->mb_rows;
  rc->fixed_rows = !prm->rc_enable || pic_type == GV_MODEL_PIC_P_SKIP;

  if (!prm->rc_enable) {
    rc->pic_qp = prm->qp;
  } else {
    long long level = start->bucket_level;
    rc->effective_target = prm->rc_target - min_ll(level >> 3, prm->rc_target >> 4);
    if (pic_type == GV_MODEL_PIC_P_SKIP)
      rc->pic_qp = clip_qp(prm, start->prev_qp);
    else if (!start->ref_valid)
      rc->pic_qp = clip_qp(prm, prm->qp);
    else if (start->pics_since_idr == 0)
      rc->pic_qp = clip_qp(prm, start->prev_qp);
    else
      rc->pic_qp = clip_qp(prm, (long long)start->prev_qp +
                                    picture_step(start->prev_bytes, rc->effective_target,
                                                 start->scene_change));
  }
  for (int r = 0; r < rc->rows; r++) rc->row_qp[r] = rc->pic_qp;
}

void gv_enc_rc_row_end(gv_enc_rc_t *rc, const gv_enc_params_t *prm, int row, long long bits) {
  rc->row_bits[row] = bits;
  if (rc->fixed_rows || row + 2 >= rc->rows) return;

  long long share = 8 * rc->effective_target * (row + 1);
  long long scaled = 16 * bits * rc->rows;
  int offset = 0;
  for (int k = 0; k < COUNT_OF(row_raise); k++) offset += scaled >= row_raise[k] * share;
  for (int k = 0; k < COUNT_OF(row_lower); k++) offset -= scaled < row_lower[k] * share;

  long long above = rc->row_qp[row + 1];
  long long qp = min_ll(max_ll(rc->pic_qp + offset, above - prm->row_step), above + prm->row_step);
  rc->row_qp[row + 2] = clip_qp(prm, qp);
}

void gv_enc_rc_finish(const gv_enc_rc_t *rc, const gv_enc_params_t *prm,
                      const gv_model_state_t *start, const gv_enc_rc_result_t *result,
                      gv_model_state_t *st) {
  if (!prm->rc_enable) {
    st->prev_qp = rc->pic_qp;
    st->prev_bytes = (uint32_t)result->bytes;
    st->bucket_level = start->bucket_level;
    st->scene_change = 0;
    st->skip_next = 0;
    return;
  }

  long long level = (long long)start->bucket_level + result->bytes - prm->rc_target;
  st->bucket_level = (uint32_t)min_ll(max_ll(level, 0), prm->rc_bucket);

  if (result->pic_type == GV_MODEL_PIC_P_SKIP || !result->complete) {
    st->prev_qp = result->pic_type == GV_MODEL_PIC_P_SKIP ? start->prev_qp : rc->pic_qp;
    st->prev_bytes = start->prev_bytes;
    st->scene_change = start->scene_change;
    st->skip_next = 0;
    return;
  }

  long long difference = (long long)result->sad_sum - (long long)start->prev_sad_sum;
  if (difference < 0) difference = -difference;
  int scene_sad = result->analysed && prm->scene_threshold != 0 &&
                  difference > (long long)prm->scene_threshold * result->counted;
  int after_idr = result->pic_type == GV_MODEL_PIC_P && start->pics_since_idr == 0;

  st->prev_qp = rc->pic_qp;
  st->prev_bytes = (uint32_t)result->bytes;
  st->scene_change = scene_sad || after_idr;
  st->skip_next = result->pic_type == GV_MODEL_PIC_P && prm->bucket_high != 0 &&
                  100LL * st->bucket_level > (long long)prm->bucket_high * prm->rc_bucket;
}
