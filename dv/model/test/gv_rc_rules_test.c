#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../gv_enc_internal.h"
#include "../gv_rc_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  PRINT_LIMIT = 12,
  ROWS_MAX = 128,
  COLS_MAX = 160,
  MBS_MAX = ROWS_MAX * COLS_MAX,
  TARGET_RANDOM_CASES = 1500,
  PICTURES = 1200,
  LOOP_STEPS = 18
};

/* picture loop ladder as the specification tabulates it */
static const int64_t size_raise[LOOP_STEPS] = {266, 287, 310, 335, 362, 391, 422, 456, 493,
                                               532, 575, 621, 670, 724, 782, 845, 912, 985};
static const int64_t size_lower[LOOP_STEPS] = {246, 228, 211, 196, 181, 168, 155, 144, 133,
                                               123, 114, 106, 98,  91,  84,  78,  72,  67};

static uint64_t rng_state;
static int failures;
static int printed;
static long checks;

/* how far the stimulus reached */
static long capped_pulls;
static long raised_rounding;
static long loop_pictures;
static long pulled_loops;
static long still_pulls;
static long holds;

static uint64_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int64_t random_below(int64_t n) {
  return n <= 0 ? 0 : (int64_t)(next_random() % (uint64_t)n);
}

static int64_t random_range(int64_t low, int64_t high) {
  return low + random_below(high - low + 1);
}

/* a value of 0 to bits bits, each length equally likely */
static int64_t random_width(int bits) {
  int length = (int)random_below(bits + 1);
  if (length == 0) return 0;
  return ((int64_t)1 << (length - 1)) | random_below((int64_t)1 << (length - 1));
}

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

static void fail(const char *rule, const char *format, ...) {
  va_list args;
  failures++;
  if (printed < PRINT_LIMIT) {
    printf("rc rules: %s: ", rule);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
  } else if (printed == PRINT_LIMIT) {
    printf("rc rules: further disagreements are counted, not printed\n");
  }
  printed++;
}

/* the rules of the specification, written apart from both models */

static int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

/* the pull is capped at a 32nd of the target at every level, whatever the bucket size and
   prev_still */
static int capped_pull(int64_t target, int64_t bucket, int64_t level) {
  return level > (bucket >> 1) && (level >> 3) > (target >> 5);
}

static int64_t effective_target(int64_t target, int64_t level) {
  return target - min64(level >> 3, target >> 5);
}

static int64_t idr_target(int64_t target, int64_t ratio) { return (target * ratio) >> 2; }

static int unit_of(int64_t target) {
  return (int)max64(bit_length((uint64_t)(8 * target)) - 16, 0);
}

static int64_t clip_qp(int64_t qp, int64_t qp_min, int64_t qp_max) {
  return qp < qp_min ? qp_min : qp > qp_max ? qp_max : qp;
}

static int64_t fractional_qp(int ref_valid, int64_t qp6, int64_t pic_qp, int64_t qp_min,
                             int64_t qp_max) {
  int64_t q6 = ref_valid ? qp6 : 6 * clip_qp(pic_qp, qp_min, qp_max);
  return min64(max64(q6, 6 * qp_min), 6 * qp_max);
}

static int64_t planned_up(int64_t fraction, int64_t row) {
  int64_t m = row % 6;
  return ((m + 1) * fraction) / 6 - (m * fraction) / 6;
}

static int64_t left_out(int64_t rows, int64_t fraction) { return ((rows % 6) * fraction) % 6; }

static int64_t rounding(int64_t rows, int64_t fraction) {
  return max64(rows, 2 * left_out(rows, fraction));
}

static int64_t coded_mean(int64_t qp_sum, int64_t rows, int64_t fraction) {
  return (12 * qp_sum + rounding(rows, fraction)) / (2 * rows);
}

static int64_t size_step(int64_t bytes, int64_t target) {
  int64_t step = 0;
  for (int i = 0; i < LOOP_STEPS; i++) {
    step += 256 * bytes >= size_raise[i] * target;
    step -= 256 * bytes < size_lower[i] * target;
  }
  return step;
}

static int64_t bucket_after(int64_t level, int64_t bytes, int64_t target, int64_t bucket) {
  return min64(max64(level + bytes - target, 0), bucket);
}

/* one picture of the stream */
typedef struct {
  int rc_enable;
  int pic_type;
  int analysed;
  int cols;
  int rows;
  int committed;
  int qp;
  int qp_min;
  int qp_max;
  int row_step;
  int bucket_high;
  int64_t scene_threshold;
  int64_t target;
  int64_t ratio;
  int64_t bucket;

  /* state at setup */
  int ref_valid;
  int64_t pics_since_idr;
  int64_t qp6;
  int64_t prev_sad_sum;
  int64_t level;
  int scene_change;
  int prev_still;

  /* accounted bits of each committed MB, and the bits of the pic_end event */
  int64_t bytes;
  int64_t mb_bits[MBS_MAX];
  int64_t end_bits;
  unsigned char still[MBS_MAX];
  int64_t zero_sad[MBS_MAX];
} picture_t;

typedef struct {
  int64_t qp6;
  int64_t level;
  int64_t scene_change;
  int64_t prev_still;
  int64_t skip_next;
} report_t;

static picture_t picture;
static gv_enc_rc_table_t model_table;
static gv_enc_rc_t model_rc;

static const char *type_name(int pic_type) {
  return pic_type == GV_RC_PIC_IDR ? "IDR" : pic_type == GV_RC_PIC_P ? "P" : "skip-only";
}

/* the returned state of the specification, for row QPs summing to qp_sum */
static report_t expected_report(const picture_t *p, int64_t qp_sum) {
  report_t report;
  int complete = p->committed == p->cols * p->rows;
  int64_t q6 = fractional_qp(p->ref_valid, p->qp6, p->qp, p->qp_min, p->qp_max);
  int64_t counted = p->analysed ? p->committed : 0;
  int64_t still = 0;
  int64_t sad_sum = 0;

  if (!p->rc_enable) {
    report.qp6 = 6 * p->qp;
    report.level = p->level;
    report.scene_change = 0;
    report.prev_still = 0;
    report.skip_next = 0;
    return report;
  }
  for (int m = 0; m < p->committed && p->analysed; m++) {
    still += p->still[m];
    sad_sum += p->zero_sad[m];
  }
  int64_t difference =
      sad_sum > p->prev_sad_sum ? sad_sum - p->prev_sad_sum : p->prev_sad_sum - sad_sum;
  int scene_change =
      p->analysed && p->scene_threshold != 0 && difference > p->scene_threshold * counted;
  int hold = p->pic_type == GV_RC_PIC_P && scene_change && !p->scene_change &&
             p->pics_since_idr != 0;

  report.level = bucket_after(p->level, p->bytes, p->target, p->bucket);
  report.qp6 = p->qp6;
  report.scene_change = p->scene_change;
  report.prev_still = p->prev_still;
  report.skip_next = 0;
  if (complete && p->pic_type != GV_RC_PIC_P_SKIP) {
    int mostly_still = p->analysed && 2 * still > counted;
    report.scene_change = scene_change;
    if (p->pic_type == GV_RC_PIC_P)
      report.skip_next = p->bucket_high != 0 && 100 * report.level > p->bucket_high * p->bucket;
    if (!hold) report.prev_still = mostly_still;
    if (p->pic_type == GV_RC_PIC_P && !hold) {
      int64_t target = effective_target(p->target, p->level);
      int64_t next = coded_mean(qp_sum, p->rows, q6 % 6) + size_step(p->bytes, target);
      next = min64(max64(next, 6 * p->qp_min), 6 * p->qp_max);
      if (mostly_still) next = max64(next, q6);
      report.qp6 = next;
    }
  }
  if (!p->ref_valid) report.qp6 = q6;
  return report;
}

/* both models on one picture */

static void model_params(const picture_t *p, gv_enc_params_t *prm, gv_model_state_t *start) {
  memset(prm, 0, sizeof(*prm));
  memset(start, 0, sizeof(*start));
  prm->rc_enable = p->rc_enable;
  prm->mb_cols = p->cols;
  prm->mb_rows = p->rows;
  prm->mb_count = p->cols * p->rows;
  prm->qp = p->qp;
  prm->qp_min = p->qp_min;
  prm->qp_max = p->qp_max;
  prm->row_step = p->row_step;
  prm->rc_target = p->target;
  prm->rc_idr_ratio = (int)p->ratio;
  prm->rc_bucket = p->bucket;
  prm->bucket_high = p->bucket_high;
  prm->scene_threshold = (int)p->scene_threshold;
  start->ref_valid = p->ref_valid;
  start->pics_since_idr = (uint32_t)p->pics_since_idr;
  start->qp6 = (int32_t)p->qp6;
  start->prev_sad_sum = (uint32_t)p->prev_sad_sum;
  start->bucket_level = (uint32_t)p->level;
  start->scene_change = p->scene_change;
  start->prev_still = p->prev_still;
}

static void reference_setup(const picture_t *p) {
  gv_rc_ref_config(p->rc_enable, (int)p->target, (int)p->bucket, p->bucket_high, (int)p->ratio,
                   (int)p->scene_threshold, p->qp_min, p->qp_max, p->row_step);
  gv_rc_ref_state(p->ref_valid, (int)p->pics_since_idr, (int)p->qp6, (int)p->prev_sad_sum,
                  (int)(uint32_t)p->level, p->scene_change, p->prev_still);
  gv_rc_ref_start(p->pic_type, p->qp, 0, p->cols, p->rows, p->analysed);
}

static void describe(const picture_t *p, char *text, size_t size) {
  snprintf(text, size,
           "%s, T %lld, I %lld, B %lld, level %lld, prev_still %d, %dx%d MBs, qp6 %lld, "
           "QP %d to %d",
           type_name(p->pic_type), (long long)p->target, (long long)p->ratio,
           (long long)p->bucket, (long long)p->level, p->prev_still, p->cols, p->rows,
           (long long)p->qp6, p->qp_min, p->qp_max);
}

/* targets of one setup: Te and Tp, the unit and the budget */
static void check_targets(const picture_t *p) {
  gv_enc_params_t prm;
  gv_model_state_t start;
  int64_t te = effective_target(p->target, p->level);
  int64_t tp = p->pic_type == GV_RC_PIC_IDR ? idr_target(p->target, p->ratio) : te;
  int unit = unit_of(p->target);
  int64_t budget = (8 * tp) >> unit;
  char text[200];

  model_params(p, &prm, &start);
  gv_enc_rc_start(&model_rc, &model_table, &prm, &start, p->pic_type, p->analysed);
  reference_setup(p);
  int64_t reference_tp = (uint32_t)gv_rc_ref_info(GV_RC_INFO_TARGET);
  checks++;
  capped_pulls += capped_pull(p->target, p->bucket, p->level);

  if (p->pic_type != GV_RC_PIC_IDR && model_rc.effective_target != te) {
    describe(p, text, sizeof(text));
    fail("Te", "%s: specification %lld, encoder model %lld", text, (long long)te,
         model_rc.effective_target);
  }
  if (model_rc.target != tp || reference_tp != tp) {
    describe(p, text, sizeof(text));
    fail("Tp", "%s: specification %lld, encoder model %lld, unit reference %lld", text,
         (long long)tp, model_rc.target, (long long)reference_tp);
  }
  if (model_rc.unit != unit || model_rc.budget != budget || model_rc.minimum != budget >> 3) {
    describe(p, text, sizeof(text));
    fail("e and Bu", "%s: specification e %d, Bu %lld, encoder model e %d, Bu %lld, K0 %lld", text,
         unit, (long long)budget, model_rc.unit, model_rc.budget, model_rc.minimum);
  }
}

static void default_picture(picture_t *p) {
  memset(p, 0, sizeof(*p));
  p->rc_enable = 1;
  p->pic_type = GV_RC_PIC_P;
  p->analysed = 1;
  p->cols = 4;
  p->rows = 2;
  p->qp = 30;
  p->qp_max = 51;
  p->row_step = 2;
  p->ratio = 6;
  p->ref_valid = 1;
  p->pics_since_idr = 1;
  p->qp6 = 180;
}

/* Dc and Te on small values exhaustively, and on random targets and buckets at the levels
   around each edge of the rule */
static void sweep_targets(void) {
  picture_t *p = &picture;
  default_picture(p);
  for (int64_t target = 0; target < 40; target++)
    for (int64_t bucket = 0; bucket < 20; bucket++)
      for (int64_t level = 0; level <= bucket + 3; level++)
        for (int still = 0; still < 2; still++) {
          p->target = target;
          p->bucket = bucket;
          p->level = level;
          p->prev_still = still;
          check_targets(p);
        }

  for (int n = 0; n < TARGET_RANDOM_CASES; n++) {
    p->target = random_width(24);
    p->bucket = n % 4 == 0 ? random_below(64) : random_width(28);
    p->ratio = n % 3 == 0 ? random_range(4, 63) : 6;
    p->pic_type = n % 5 == 0 ? GV_RC_PIC_IDR : n % 5 == 1 ? GV_RC_PIC_P_SKIP : GV_RC_PIC_P;
    int64_t half = p->bucket >> 1;
    int64_t quarter = 8 * (p->target >> 2);
    int64_t small = 8 * (p->target >> 5);
    int64_t levels[] = {0,           half - 1,    half,         half + 1,
                        p->bucket,   p->bucket + 1, (p->bucket + 1) >> 1, quarter - 1,
                        quarter + 8, small - 1,   small + 8,    0xffffffffll,
                        random_width(28), random_width(32)};
    for (size_t k = 0; k < sizeof(levels) / sizeof(levels[0]); k++) {
      if (levels[k] < 0 || levels[k] > 0xffffffffll) continue;
      for (int still = 0; still < 2; still++) {
        p->level = levels[k];
        p->prev_still = still;
        check_targets(p);
      }
    }
  }
}

/* the rounding term of every row count and fraction, in the unit reference, and qm6 of the
   encoder model over every sum of row QPs that the row range allows */
static void sweep_loop(void) {
  picture_t *p = &picture;
  gv_enc_params_t prm;
  gv_model_state_t start;
  gv_model_state_t after;
  gv_enc_rc_result_t result;
  char text[200];

  default_picture(p);
  p->target = 5000;
  p->bucket = 40000;
  for (int rows = 1; rows <= ROWS_MAX; rows++)
    for (int fraction = 0; fraction < 6; fraction++) {
      int64_t qi = random_range(7, 44);
      p->rows = rows;
      p->qp6 = 6 * qi + fraction;
      p->level = random_below(2 * p->bucket);
      p->prev_still = (int)random_below(2);
      reference_setup(p);
      checks++;
      raised_rounding += 2 * left_out(rows, fraction) > rows;
      if (gv_rc_ref_info(GV_RC_INFO_ROUND) != rounding(rows, fraction))
        fail("rounding term", "R %d, f %d: specification %lld, unit reference %d", rows, fraction,
             (long long)rounding(rows, fraction), gv_rc_ref_info(GV_RC_INFO_ROUND));

      /* the plan alone must give back q6 */
      int64_t plan_sum = 0;
      for (int r = 0; r < rows; r++) plan_sum += qi + planned_up(fraction, r);
      if (coded_mean(plan_sum, rows, fraction) != p->qp6)
        fail("qm6 of the plan", "R %d, f %d, Qi %lld: qm6 %lld, not q6 %lld", rows, fraction,
             (long long)qi, (long long)coded_mean(plan_sum, rows, fraction), (long long)p->qp6);

      /* a size on Te leaves d6 at 0, so qp6 is qm6 */
      model_params(p, &prm, &start);
      gv_enc_rc_start(&model_rc, &model_table, &prm, &start, GV_RC_PIC_P, 1);
      memset(&result, 0, sizeof(result));
      result.pic_type = GV_MODEL_PIC_P;
      result.complete = 1;
      result.analysed = 1;
      result.counted = rows * p->cols;
      result.bytes = effective_target(p->target, p->level);
      p->bytes = result.bytes;
      p->committed = rows * p->cols;
      for (int64_t sum = (qi - 6) * rows; sum <= (qi + 7) * rows; sum++) {
        for (int r = 0; r < rows; r++)
          model_rc.row_qp[r] = (int32_t)(sum / rows + (r < sum % rows));
        after = start;
        gv_enc_rc_finish(&model_rc, &prm, &start, &result, &after);
        report_t expected = expected_report(p, sum);
        checks++;
        if (after.qp6 != expected.qp6) {
          describe(p, text, sizeof(text));
          fail("qm6", "%s, Kq %lld, Pb %lld: specification qp6 %lld, encoder model %d", text,
               (long long)sum, (long long)p->bytes, (long long)expected.qp6, after.qp6);
        }
      }
    }
}

/* random pictures through the events of both models */

static void draw_bits(picture_t *p, int64_t total) {
  int mbs = p->committed;
  int shape = (int)random_below(5);
  int spike = (int)random_below(mbs > 0 ? mbs : 1);
  static int64_t weight[MBS_MAX];
  int64_t weights = 0;
  int64_t given = 0;

  for (int m = 0; m < mbs; m++) {
    int row = m / p->cols;
    switch (shape) {
      case 0: weight[m] = random_range(1, 1000); break;
      case 1: weight[m] = random_range(1, 100) * (p->rows - row) * (p->rows - row); break;
      case 2: weight[m] = random_range(1, 100) * (row + 1) * (row + 1); break;
      case 3: weight[m] = m == mbs - 1; break;
      default: weight[m] = m == spike ? 1000 * mbs : random_range(0, 10); break;
    }
    weights += weight[m];
  }
  for (int m = 0; m < mbs; m++) {
    p->mb_bits[m] = weights ? total * weight[m] / weights : 0;
    given += p->mb_bits[m];
  }
  p->end_bits = total - given;
}

/* a size next to a step of the size ladder, or anywhere up to four targets */
static int64_t draw_bytes(const picture_t *p) {
  int64_t te = effective_target(p->target, p->level);
  int i = (int)random_below(LOOP_STEPS);
  switch (random_below(4)) {
    case 0: return max64((size_raise[i] * te + 255) / 256 - random_below(2), 0);
    case 1: return max64((size_lower[i] * te + 255) / 256 - random_below(2), 0);
    case 2: return te;
    default: return random_below(4 * te + 2);
  }
}

static void check_report(const char *who, const char *text, const picture_t *p, int64_t qp_sum,
                         const report_t *expected, const report_t *got) {
  if (memcmp(expected, got, sizeof(*got)) == 0) return;
  fail("report",
       "%s, %d of %d MBs, Pb %lld, Kq %lld: qp6, level, scene_change, prev_still and skip_next "
       "%lld %lld %lld %lld %lld by the specification, %lld %lld %lld %lld %lld by the %s",
       text, p->committed, p->cols * p->rows, (long long)p->bytes, (long long)qp_sum,
       (long long)expected->qp6, (long long)expected->level, (long long)expected->scene_change,
       (long long)expected->prev_still, (long long)expected->skip_next, (long long)got->qp6,
       (long long)got->level, (long long)got->scene_change, (long long)got->prev_still,
       (long long)got->skip_next, who);
}

static void run_picture(picture_t *p) {
  gv_enc_params_t prm;
  gv_model_state_t start;
  gv_model_state_t after;
  gv_enc_rc_result_t result;
  int mbs = p->cols * p->rows;
  int64_t bits = 0;
  int64_t sad_sum = 0;
  int counted = 0;
  int still = 0;
  char text[200];

  model_params(p, &prm, &start);
  gv_enc_rc_start(&model_rc, &model_table, &prm, &start, p->pic_type, p->analysed);
  reference_setup(p);
  for (int m = 0; m < p->committed; m++) {
    int column = m % p->cols;
    bits += p->mb_bits[m];
    counted += p->analysed;
    still += p->analysed && p->still[m];
    sad_sum += p->analysed ? p->zero_sad[m] : 0;
    gv_enc_rc_mb(&model_rc, &prm, m, bits, counted, still);
    gv_rc_ref_commit(GV_RC_COMMIT_OK, 0, 0, 0, (int)p->zero_sad[m], p->still[m], m);
    gv_rc_ref_acct((int)p->mb_bits[m], 1, m, column == p->cols - 1, 0);
  }
  gv_rc_ref_acct((int)p->end_bits, 0, 0, 0, 1);

  memset(&result, 0, sizeof(result));
  result.pic_type = p->pic_type;
  result.complete = p->committed == mbs;
  result.bytes = p->bytes;
  result.analysed = p->analysed;
  result.sad_sum = (uint32_t)sad_sum;
  result.counted = counted;
  result.still = still;
  after = start;
  gv_enc_rc_finish(&model_rc, &prm, &start, &result, &after);

  int64_t model_sum = 0;
  int64_t reference_sum = 0;
  int rows_differ = 0;
  for (int r = 0; r < p->rows; r++) {
    model_sum += model_rc.row_qp[r];
    reference_sum += gv_rc_ref_row_qp(r);
    rows_differ |= model_rc.row_qp[r] != gv_rc_ref_row_qp(r);
  }
  report_t model_expected = expected_report(p, model_sum);
  report_t reference_expected = expected_report(p, reference_sum);
  report_t model = {after.qp6, after.bucket_level, after.scene_change, after.prev_still,
                    after.skip_next};
  report_t reference = {gv_rc_ref_result(GV_RC_RES_QP6), gv_rc_ref_result(GV_RC_RES_BUCKET_LEVEL),
                        gv_rc_ref_result(GV_RC_RES_SCENE_CHANGE),
                        gv_rc_ref_result(GV_RC_RES_PREV_STILL),
                        gv_rc_ref_result(GV_RC_RES_SKIP_NEXT)};
  reference.level = (uint32_t)reference.level;
  checks++;
  holds += p->rc_enable && gv_rc_ref_info(GV_RC_INFO_HOLD);
  if (p->rc_enable && p->pic_type == GV_RC_PIC_P && result.complete &&
      !gv_rc_ref_info(GV_RC_INFO_HOLD)) {
    int cap_acts = capped_pull(p->target, p->bucket, p->level);
    loop_pictures++;
    pulled_loops += cap_acts && !p->prev_still;
    still_pulls += cap_acts && p->prev_still;
  }

  describe(p, text, sizeof(text));
  int64_t te = effective_target(p->target, p->level);
  int64_t reference_te = (uint32_t)gv_rc_ref_info(GV_RC_INFO_TARGET);
  if (p->rc_enable && p->pic_type == GV_RC_PIC_P &&
      (model_rc.effective_target != te || reference_te != te))
    fail("Te", "%s: specification %lld, encoder model %lld, unit reference %lld", text,
         (long long)te, model_rc.effective_target, (long long)reference_te);
  check_report("encoder model", text, p, model_sum, &model_expected, &model);
  check_report("unit reference", text, p, reference_sum, &reference_expected, &reference);
  if (rows_differ)
    fail("row QPs", "%s, %d of %d MBs: Kq %lld in the encoder model, %lld in the unit reference",
         text, p->committed, mbs, (long long)model_sum, (long long)reference_sum);
}

/* one stream: every picture starts from the state that the specification returned for the one
   before, so that early closes, holds, skip-only pictures, IDR pictures and rate control off hand
   their prev_still and level on. As the sequencer sets pictures up, a picture without a reference
   is IDR, and the geometry changes only at an IDR picture that is not analysed. */
static void sweep_pictures(void) {
  picture_t *p = &picture;

  default_picture(p);
  p->ref_valid = 0;
  p->pic_type = GV_RC_PIC_IDR;
  p->analysed = 0;
  p->target = 2000;
  p->bucket = 16000;
  p->bucket_high = 80;
  for (int n = 0; n < PICTURES; n++) {
    if (n % 25 == 0) {
      p->target = random_below(8) == 0 ? random_below(64) : random_range(200, 60000);
      p->bucket = random_below(6) == 0 ? random_below(3)
                                       : p->target * random_range(2, 12) + random_below(2);
      p->ratio = random_range(4, 63);
      p->bucket_high = random_below(4) == 0 ? 0 : (int)random_range(40, 100);
    }
    if (random_below(10) == 0) {
      p->qp_min = (int)random_range(0, 40);
      p->qp_max = (int)random_range(p->qp_min, 51);
      p->row_step = (int)random_range(0, 7);
    }
    p->qp = (int)random_range(0, 51);
    if (random_below(12) == 0) {
      p->level = random_below(2) ? (p->bucket >> 1) + random_range(-1, 1)
                                 : random_below(p->bucket + 2);
      p->level = max64(p->level, 0);
      p->prev_still = (int)random_below(2);
    }
    p->scene_threshold = random_below(3) == 0 ? 0 : random_range(1, 400);

    /* new geometry */
    int idr = !p->ref_valid || random_below(8) == 0;
    p->analysed = 1;
    if (idr && (!p->ref_valid || random_below(3) == 0)) {
      p->analysed = 0;
      int wide = random_below(40) == 0;
      p->cols = (int)(wide ? random_range(4, COLS_MAX) : random_range(4, 24));
      p->rows = (int)(wide ? random_range(2, ROWS_MAX) : random_range(2, 24));
    }
    p->pic_type = idr ? GV_RC_PIC_IDR : random_below(6) == 0 ? GV_RC_PIC_P_SKIP : GV_RC_PIC_P;
    p->rc_enable = random_below(15) != 0;

    int mbs = p->cols * p->rows;
    p->committed = random_below(7) == 0 ? (int)random_below(mbs) : mbs;
    int still_share = (int)random_below(5) * 25;
    int64_t sad_sum = 0;
    for (int m = 0; m < mbs; m++) {
      p->still[m] = random_below(100) < still_share;
      p->zero_sad[m] = random_below(800);
      sad_sum += m < p->committed ? p->zero_sad[m] : 0;
    }

    /* the SAD sum of the last analysed picture, next to the scene threshold or anywhere */
    int64_t edge = p->scene_threshold * p->committed;
    if (random_below(2))
      p->prev_sad_sum = sad_sum + (random_below(2) ? edge : -edge) + random_range(-1, 1);
    else
      p->prev_sad_sum = random_below(2 * sad_sum + 2);
    p->prev_sad_sum = max64(p->prev_sad_sum, 0);
    p->bytes = draw_bytes(p);
    draw_bits(p, 8 * p->bytes + random_below(8));

    run_picture(p);
    int64_t kq = 0;
    for (int r = 0; r < p->rows; r++) kq += gv_rc_ref_row_qp(r);
    report_t next = expected_report(p, kq);
    p->qp6 = next.qp6;
    p->level = next.level;
    p->scene_change = (int)next.scene_change;
    p->prev_still = (int)next.prev_still;
    p->ref_valid = 1;
    p->pics_since_idr = p->pic_type == GV_RC_PIC_IDR ? 0 : p->pics_since_idr + 1;
  }
}

int gv_rc_rules_test(int seed) {
  rng_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)(uint32_t)seed * 0x2545f4914f6cdd1dull;
  failures = 0;
  printed = 0;
  checks = 0;
  capped_pulls = 0;
  raised_rounding = 0;
  loop_pictures = 0;
  pulled_loops = 0;
  still_pulls = 0;
  holds = 0;
  memset(&model_table, 0, sizeof(model_table));
  gv_rc_ref_reset();

  sweep_targets();
  sweep_loop();
  sweep_pictures();

  gv_rc_ref_reset();
  if (!capped_pulls || !raised_rounding || !pulled_loops || !still_pulls || !holds)
    fail("cover", "capped pulls above half the bucket %ld, raised rounding terms %ld, picture "
         "loops under a capped pull above half %ld and with prev_still set %ld, holds %ld, every "
         "one must be reached",
         capped_pulls, raised_rounding, pulled_loops, still_pulls, holds);
  printf("rc rules: %ld checks, %ld capped pulls above half the bucket, %ld raised rounding "
         "terms, %ld picture loops, %ld of them under a capped pull above half and %ld with "
         "prev_still set, %ld holds, %d disagreements\n",
         checks, capped_pulls, raised_rounding, loop_pictures, pulled_loops, still_pulls, holds,
         failures);
  return failures;
}

#ifdef __cplusplus
}
#endif
