#include <string.h>

#include "gv_enc_internal.h"
#include "gv_enc_model.h"

enum { SHARE_MAX = 4095, SHARE_TOTAL_MIN = 32, SHARE_SCALE_BITS = 9, MEAN_MAX = 16, WEIGHT_SPAN = 24 };

static long long min_ll(long long a, long long b) { return a < b ? a : b; }

static long long max_ll(long long a, long long b) { return a > b ? a : b; }

static int clip_qp(const gv_enc_params_t *prm, long long qp) {
  if (qp < prm->qp_min) return prm->qp_min;
  if (qp > prm->qp_max) return prm->qp_max;
  return (int)qp;
}

/* picture step, in 64ths of the effective target */
static const int picture_raise[] = {73, 96, 136, 192};
static const int picture_lower[] = {57, 44, 32, 22};

/* row offsets, in 32nds of the row budget: 1 inside 7/8 to 9/8, then one more per factor of 1.5 */
static const int row_raise[] = {34, 36, 54, 81, 122, 182, 273, 410, 615};
static const int row_lower[] = {30, 28, 19, 12, 8};

/* 16 times 2 to the power of j / 6, for j 0 to 5 */
static const int row_weight[6] = {16, 18, 20, 23, 25, 29};

#define COUNT_OF(table) ((int)(sizeof(table) / sizeof((table)[0])))

static int picture_step(long long size, long long target) {
  int step = 0;
  for (int k = 0; k < COUNT_OF(picture_raise); k++) step += 64 * size >= picture_raise[k] * target;
  for (int k = 0; k < COUNT_OF(picture_lower); k++) step -= 64 * size < picture_lower[k] * target;
  return step;
}

static int bit_length(long long value) {
  int length = 0;
  while (value >> length) length++;
  return length;
}

/* row bits brought back to the picture QP, 2 to the power of offset / 6 */
static long long row_weighted(long long bits, int offset) {
  offset = (int)min_ll(max_ll(offset, -WEIGHT_SPAN), WEIGHT_SPAN);
  int octave = offset >= 0 ? offset / 6 : -((5 - offset) / 6);
  long long product = bits * row_weight[offset - 6 * octave];
  return octave >= 0 ? (product << octave) >> 4 : product >> (4 - octave);
}

void gv_enc_rc_start(gv_enc_rc_t *rc, gv_enc_rc_table_t *table, const gv_enc_params_t *prm,
                     const gv_model_state_t *start, int pic_type) {
  memset(rc, 0, sizeof(*rc));
  rc->table = table;
  rc->rows = prm->mb_rows;
  rc->fixed_rows = !prm->rc_enable || pic_type == GV_MODEL_PIC_P_SKIP;

  if (!prm->rc_enable) {
    rc->pic_qp = prm->qp;
  } else {
    long long level = start->bucket_level;
    rc->effective_target = prm->rc_target - min_ll(level >> 3, prm->rc_target >> 5);
    if (pic_type == GV_MODEL_PIC_P_SKIP) {
      rc->pic_qp = clip_qp(prm, start->prev_qp);
    } else if (!start->ref_valid) {
      rc->pic_qp = clip_qp(prm, prm->qp);
    } else if (start->pics_since_idr == 0) {
      rc->pic_qp = clip_qp(prm, start->prev_qp);
    } else {
      /* a mostly still reference says nothing about what a lower QP buys */
      int step = picture_step(start->prev_bytes, rc->effective_target);
      if (start->prev_still) step = (int)max_ll(step, 0);
      rc->pic_qp = clip_qp(prm, (long long)start->prev_qp + step);
    }
  }
  for (int r = 0; r < rc->rows; r++) rc->row_qp[r] = rc->pic_qp;

  /* row budget from the shape of the stream's last complete picture, or even */
  rc->shift = (int)max_ll(bit_length(prm->rc_target) + 3 - SHARE_SCALE_BITS, 0);
  rc->shaped = !rc->fixed_rows && start->ref_valid && table->valid && table->rows == rc->rows &&
               table->total >= SHARE_TOTAL_MIN;
  for (int r = 0; r < rc->rows; r++) rc->share_rows[r] = rc->shaped ? table->cumulative[r] : r + 1;
  rc->share_total = rc->shaped ? table->total : rc->rows;
}

void gv_enc_rc_row_end(gv_enc_rc_t *rc, const gv_enc_params_t *prm, int row, long long bits) {
  long long row_bits = bits - (row > 0 ? rc->row_bits[row - 1] : 0);
  rc->row_bits[row] = bits;
  if (rc->fixed_rows) return;

  /* shape entry at the picture QP, a quarter of it new when the picture had a shape */
  rc->normalized += row_weighted(row_bits, rc->row_qp[row] - rc->pic_qp);
  long long entry = min_ll(rc->normalized >> rc->shift, SHARE_MAX);
  if (rc->shaped) entry = (entry + 3LL * rc->share_rows[row] + 2) >> 2;
  rc->table->valid = 0;
  rc->table->cumulative[row] = (int)entry;
  if (row + 2 >= rc->rows) return;

  long long committed = 32 * bits * rc->share_total;
  long long budget = 8 * rc->effective_target * rc->share_rows[row];
  int offset = 0;
  for (int k = 0; k < COUNT_OF(row_raise); k++) offset += committed >= row_raise[k] * budget;
  for (int k = 0; k < COUNT_OF(row_lower); k++) offset -= committed < row_lower[k] * budget;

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
    st->prev_still = 0;
    return;
  }

  long long level = (long long)start->bucket_level + result->bytes - prm->rc_target;
  st->bucket_level = (uint32_t)min_ll(max_ll(level, 0), prm->rc_bucket);

  if (result->pic_type == GV_MODEL_PIC_P_SKIP || !result->complete) {
    st->prev_qp = start->prev_qp;
    st->prev_bytes = start->prev_bytes;
    st->prev_still = start->prev_still;
    st->scene_change = start->scene_change;
    st->skip_next = 0;
    return;
  }

  rc->table->valid = 1;
  rc->table->rows = rc->rows;
  rc->table->total = rc->table->cumulative[rc->rows - 1];

  long long difference = (long long)result->sad_sum - (long long)start->prev_sad_sum;
  if (difference < 0) difference = -difference;
  int scene_sad = result->analysed && prm->scene_threshold != 0 &&
                  difference > (long long)prm->scene_threshold * result->counted;
  int mostly_still = result->analysed && 2LL * result->still > result->counted;

  /* the picture of a scene change leaves the model as it was, and the next one sets it */
  int hold = result->pic_type == GV_MODEL_PIC_P && scene_sad && !start->scene_change &&
             start->pics_since_idr != 0;
  if (hold) {
    st->prev_qp = start->prev_qp;
    st->prev_bytes = start->prev_bytes;
    st->prev_still = start->prev_still;
  } else {
    long long offsets = 0;
    for (int r = 0; r < rc->rows; r++) offsets += rc->row_qp[r] - rc->pic_qp;
    long long magnitude = offsets < 0 ? -offsets : offsets;
    int mean = 0;
    for (int k = 1; k <= MEAN_MAX; k++) mean += 2 * magnitude >= (2LL * k - 1) * rc->rows;
    if (offsets < 0) mean = mostly_still ? 0 : -mean;
    st->prev_qp = result->pic_type == GV_MODEL_PIC_P ? clip_qp(prm, rc->pic_qp + mean) : rc->pic_qp;
    st->prev_bytes = (uint32_t)result->bytes;
    st->prev_still = mostly_still;
  }
  st->scene_change = scene_sad;
  st->skip_next = result->pic_type == GV_MODEL_PIC_P && prm->bucket_high != 0 &&
                  100LL * st->bucket_level > (long long)prm->bucket_high * prm->rc_bucket;
}
