#include <string.h>

#include "gv_enc_internal.h"
#include "gv_enc_model.h"

enum {
  DECISION_DISTANCE = 7,
  RANGE = 6,
  WEIGHT_SPAN = 90,
  ENTRY_MAX = 65535,
  ROW_BITS_MAX = (1 << 24) - 1,
  PAIR_LIMIT = 1 << 18,
  WIDE_LIMIT = 1 << 24,
  LOOP_STEPS = 18
};

/* 2^14 times 2 to the power of i / 18 */
static const int mantissa[18] = {16384, 17027, 17696, 18390, 19112, 19863,
                                 20643, 21453, 22295, 23170, 24080, 25025,
                                 26008, 27029, 28090, 29193, 30339, 31530};

/* row offset ladder, 256 times 2 to the power of +-(2i - 1) / 6 */
static const int offset_raise[RANGE + 1] = {287, 362, 456, 575, 724, 912, 1149};
static const int offset_lower[RANGE + 1] = {228, 181, 144, 114, 91, 72, 57};

/* picture loop ladder, 256 times 2 to the power of +-(2i - 1) / 18 */
static const int loop_raise[LOOP_STEPS] = {266, 287, 310, 335, 362, 391, 422, 456, 493,
                                           532, 575, 621, 670, 724, 782, 845, 912, 985};
static const int loop_lower[LOOP_STEPS] = {246, 228, 211, 196, 181, 168, 155, 144, 133,
                                           123, 114, 106, 98,  91,  84,  78,  72,  67};

static long long min_ll(long long a, long long b) { return a < b ? a : b; }

static long long max_ll(long long a, long long b) { return a > b ? a : b; }

static int clip_qp(const gv_enc_params_t *prm, long long qp) {
  if (qp < prm->qp_min) return prm->qp_min;
  if (qp > prm->qp_max) return prm->qp_max;
  return (int)qp;
}

static int bit_length(long long value) {
  int length = 0;
  while (value >> length) length++;
  return length;
}

/* v times 2 to the power of x / 18, in units of 2^unit */
static long long weighted(long long value, int exponent, int unit) {
  exponent = (int)min_ll(max_ll(exponent, -WEIGHT_SPAN), WEIGHT_SPAN);
  int octave = exponent >= 0 ? exponent / 18 : -((17 - exponent) / 18);
  return (value * mantissa[exponent - 18 * octave]) >> (14 + unit - octave);
}

static long long entry_of(long long bits, int exponent, int unit) {
  return min_ll(weighted(min_ll(bits, ROW_BITS_MAX), exponent, unit), ENTRY_MAX);
}

/* a new entry, averaged with the entry of the table in use at the picture's QP when the picture
   uses that table, so that one row of new content does not steer the next picture alone */
static uint16_t blended(const gv_enc_rc_t *rc, long long entry, int used) {
  if (rc->shaped) entry = (entry + weighted(used, rc->table_q6 - rc->q6, 0)) >> 1;
  return (uint16_t)min_ll(entry, ENTRY_MAX);
}

/* smallest right shift that brings every value below the limit */
static int fit_shift(const long long *values, int count, long long limit) {
  int shift = 0;
  for (int k = 0; k < count; k++)
    while ((values[k] >> shift) >= limit) shift++;
  return shift;
}

void gv_enc_rc_start(gv_enc_rc_t *rc, gv_enc_rc_table_t *table, const gv_enc_params_t *prm,
                     const gv_model_state_t *start, int pic_type, int analysed) {
  memset(rc, 0, sizeof(*rc));
  rc->table = table;
  rc->rows = prm->mb_rows;
  rc->cols = prm->mb_cols;
  rc->fixed_rows = !prm->rc_enable || pic_type == GV_MODEL_PIC_P_SKIP;
  rc->idr = pic_type == GV_MODEL_PIC_IDR;

  /* the first picture of a stream and a change of geometry */
  if (rc->idr && !analysed) table->valid = 0;

  if (!prm->rc_enable) {
    rc->pic_qp = prm->qp;
    rc->q6 = 6 * prm->qp;
    for (int r = 0; r < rc->rows; r++) rc->planned[r] = rc->row_qp[r] = prm->qp;
    return;
  }

  /* targets and units */
  long long target = prm->rc_target;
  rc->effective_target = target - min_ll(start->bucket_level >> 3, target >> 5);
  rc->target = rc->idr ? (target * prm->rc_idr_ratio) >> 2 : rc->effective_target;
  rc->unit = (int)max_ll(bit_length(8 * target) - 16, 0);
  rc->budget = (8 * rc->target) >> rc->unit;
  rc->minimum = rc->budget >> 3;

  /* plan */
  int q6 = start->ref_valid ? start->qp6 : 6 * clip_qp(prm, prm->qp);
  q6 = (int)min_ll(max_ll(q6, 6 * prm->qp_min), 6 * prm->qp_max);
  rc->q6 = q6;
  rc->pic_qp = q6 / 6;
  rc->fraction = q6 % 6;
  for (int r = 0; r < rc->rows; r++) {
    int m = r % 6;
    int up = (m + 1) * rc->fraction / 6 - m * rc->fraction / 6;
    rc->planned[r] = clip_qp(prm, rc->pic_qp + (rc->fixed_rows ? 0 : up));
    rc->row_qp[r] = rc->planned[r];
  }
  if (rc->fixed_rows) return;

  rc->lag = rc->cols >= DECISION_DISTANCE ? 1 : 2;
  rc->column = rc->lag * rc->cols - DECISION_DISTANCE;
  for (int r = 0; r < rc->lag && r < rc->rows; r++) rc->decided[r] = 1;

  /* floored table in use, or a flat one */
  rc->spare = 1 - table->in_use;
  rc->shaped = table->valid && table->rows == rc->rows && table->cols == rc->cols &&
               table->unit == rc->unit;
  if (rc->shaped) {
    const gv_enc_rc_bank_t *bank = &table->bank[table->in_use];
    long long sum = 0;
    for (int r = 0; r < rc->rows; r++) sum += bank->row[r];
    long long floor_unit = sum / (4LL * rc->rows * rc->cols);
    for (int r = 0; r < rc->rows; r++) {
      rc->head[r] = max_ll(bank->head[r], (rc->column + 1) * floor_unit);
      rc->whole[r] = max_ll(bank->row[r], rc->cols * floor_unit);
    }
    rc->table_q6 = table->q6;
  } else {
    long long share = rc->budget / ((long long)rc->rows * rc->cols);
    for (int r = 0; r < rc->rows; r++) {
      rc->head[r] = min_ll((rc->column + 1) * share, ENTRY_MAX);
      rc->whole[r] = min_ll(rc->cols * share, ENTRY_MAX);
    }
    rc->table_q6 = q6;
  }
}

/* offset of row n from the bits accounted up to the decision MB of row j0 */
static int row_offset(const gv_enc_rc_t *rc, int n, long long bits) {
  int j0 = n - rc->lag;
  int t6 = rc->table_q6;
  long long committed = 0;
  for (int j = 0; j < j0; j++) committed += weighted(rc->whole[j], t6 - 6 * rc->row_qp[j], 0);
  committed += weighted(rc->head[j0], t6 - 6 * rc->row_qp[j0], 0);
  long long tail = weighted(rc->whole[j0] - rc->head[j0], t6 - 6 * rc->row_qp[j0], 0);
  if (rc->lag == 2) tail += weighted(rc->whole[n - 1], t6 - 6 * rc->row_qp[n - 1], 0);
  long long undecided = 0;
  for (int j = n; j < rc->rows; j++) undecided += rc->whole[j];
  undecided = weighted(undecided, t6 - rc->q6, 0);

  long long accounted = bits >> rc->unit;
  long long remaining = rc->budget - accounted;
  if (remaining <= 0) return RANGE + 1;

  /* Z and V scaled down together, without a divider */
  long long pair[2] = {accounted + rc->minimum, committed + rc->minimum};
  int shift = fit_shift(pair, 2, PAIR_LIMIT);
  long long ratio_top = pair[0] >> shift;
  long long ratio_bottom = pair[1] >> shift;
  long long wide[3] = {remaining, tail, undecided};
  shift = fit_shift(wide, 3, WIDE_LIMIT);
  long long gap = (remaining >> shift) * ratio_bottom - (tail >> shift) * ratio_top;
  long long rest = (undecided >> shift) * ratio_top;
  if (gap <= 0) return RANGE + 1;
  long long product[2] = {gap, rest};
  shift = fit_shift(product, 2, WIDE_LIMIT);
  gap >>= shift;
  rest >>= shift;

  int offset = 0;
  for (int i = 0; i <= RANGE; i++) {
    offset += 256 * rest >= offset_raise[i] * gap;
    offset -= 256 * rest < offset_lower[i] * gap;
  }
  return offset;
}

void gv_enc_rc_mb(gv_enc_rc_t *rc, const gv_enc_params_t *prm, int mb_addr, long long bits,
                  int counted, int still) {
  int row = mb_addr / rc->cols;
  int col = mb_addr % rc->cols;
  if (col == rc->cols - 1) rc->row_bits[row] = bits;
  if (rc->fixed_rows) return;

  /* the picture's own rows, into the spare bank */
  gv_enc_rc_bank_t *spare = &rc->table->bank[rc->spare];
  int exponent = 6 * rc->row_qp[row] - rc->q6;
  const gv_enc_rc_bank_t *used = &rc->table->bank[rc->table->in_use];
  if (col == rc->column)
    spare->head[row] = blended(rc, entry_of(bits - rc->row_start, exponent, rc->unit),
                               used->head[row]);
  if (col == rc->cols - 1) {
    spare->row[row] =
        blended(rc, entry_of(bits - rc->row_start, exponent, rc->unit), used->row[row]);
    rc->row_start = bits;
  }

  int n = row + rc->lag;
  if (col != rc->column || n >= rc->rows) return;
  int offset = row_offset(rc, n, bits);

  /* still MBs cost the same at any QP, so a mostly still picture never lowers a row */
  if (2 * still > counted) offset = (int)max_ll(offset, 0);
  long long qp = rc->planned[n] + offset;
  qp = min_ll(max_ll(qp, rc->pic_qp - RANGE), rc->pic_qp + 1 + RANGE);
  qp = min_ll(max_ll(qp, rc->row_qp[n - 1] - prm->row_step), rc->row_qp[n - 1] + prm->row_step);
  rc->row_qp[n] = clip_qp(prm, qp);
  rc->decided[n] = 1;
  rc->offsets[n] = offset;
}

void gv_enc_rc_finish(gv_enc_rc_t *rc, const gv_enc_params_t *prm, const gv_model_state_t *start,
                      const gv_enc_rc_result_t *result, gv_model_state_t *st) {
  if (!prm->rc_enable) {
    st->qp6 = 6 * prm->qp;
    st->bucket_level = start->bucket_level;
    st->scene_change = 0;
    st->skip_next = 0;
    st->prev_still = 0;
    return;
  }

  long long level = (long long)start->bucket_level + result->bytes - prm->rc_target;
  st->bucket_level = (uint32_t)min_ll(max_ll(level, 0), prm->rc_bucket);
  st->qp6 = start->ref_valid ? start->qp6 : rc->q6;

  if (result->pic_type == GV_MODEL_PIC_P_SKIP || !result->complete) {
    st->prev_still = start->prev_still;
    st->scene_change = start->scene_change;
    st->skip_next = 0;
    return;
  }

  long long difference = (long long)result->sad_sum - (long long)start->prev_sad_sum;
  if (difference < 0) difference = -difference;
  int scene_sad = result->analysed && prm->scene_threshold != 0 &&
                  difference > (long long)prm->scene_threshold * result->counted;
  int mostly_still = result->analysed && 2LL * result->still > result->counted;

  /* the picture of a scene change leaves the loop and the table to the next one */
  int hold = result->pic_type == GV_MODEL_PIC_P && scene_sad && !start->scene_change &&
             start->pics_since_idr != 0;
  st->scene_change = scene_sad;
  st->skip_next = result->pic_type == GV_MODEL_PIC_P && prm->bucket_high != 0 &&
                  100LL * st->bucket_level > (long long)prm->bucket_high * prm->rc_bucket;
  if (hold) {
    st->prev_still = start->prev_still;
    return;
  }
  st->prev_still = mostly_still;
  if (result->pic_type != GV_MODEL_PIC_P) return;

  /* row table */
  gv_enc_rc_table_t *table = rc->table;
  if (mostly_still) {
    table->valid = 0;
  } else {
    table->in_use = rc->spare;
    table->valid = 1;
    table->rows = rc->rows;
    table->cols = rc->cols;
    table->q6 = rc->q6;
    table->unit = rc->unit;
  }

  /* picture loop from the mean coded QP, whose rounding term takes back the sixths of the
     fraction that a plan of few rows leaves out */
  long long sum = 0;
  for (int r = 0; r < rc->rows; r++) sum += rc->row_qp[r];
  long long dropped = ((rc->rows % 6) * rc->fraction) % 6;
  long long mean6 = (12 * sum + max_ll(rc->rows, 2 * dropped)) / (2LL * rc->rows);
  int step = 0;
  for (int i = 0; i < LOOP_STEPS; i++) {
    step += 256 * result->bytes >= loop_raise[i] * rc->effective_target;
    step -= 256 * result->bytes < loop_lower[i] * rc->effective_target;
  }
  long long next = min_ll(max_ll(mean6 + step, 6 * prm->qp_min), 6 * prm->qp_max);
  if (mostly_still) next = max_ll(next, rc->q6);
  st->qp6 = (int32_t)next;
  rc->loop_step = step;
}
