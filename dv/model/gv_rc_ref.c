#include "gv_rc_ref.h"

#include <stdint.h>
#include <string.h>

enum { MAX_ROWS = 128, STREAMS = 2, ENTRY_MAX = 4095, TOTAL_MIN = 32, MEAN_MAX = 16, SPAN = 24 };

/* picture step in 64ths, row offsets in 32nds */
static const int step_raise[] = {73, 96, 136, 192};
static const int step_lower[] = {57, 44, 32, 22};
static const int row_raise[] = {34, 36, 54, 81, 122, 182, 273, 410, 615};
static const int row_lower[] = {30, 28, 19, 12, 8};

/* row weights 16 * 2^(j / 6) */
static const uint64_t weight[] = {16, 18, 20, 23, 25, 29};

struct config {
  int rc_enable;
  uint64_t target;
  uint64_t bucket_size;
  uint64_t bucket_high;
  uint64_t scene_threshold;
  int64_t qp_min;
  int64_t qp_max;
  int64_t row_step;
};

struct state {
  int ref_valid;
  uint32_t pics_since_idr;
  int64_t prev_qp;
  uint64_t prev_bytes;
  uint64_t prev_sad_sum;
  uint64_t bucket_level;
  int scene_change;
  int prev_still;
};

struct table {
  int valid;
  int rows;
  uint64_t total;
  uint64_t entry[MAX_ROWS];
};

static struct config cfg;
static struct state st;
static struct table tables[STREAMS];

static struct {
  int pic_type;
  int pic_qp;
  int stream;
  int rows;
  int64_t qp;
  uint64_t target;
  int analysed;
  int shaped;
  int writes_table;
  int shift;
  uint64_t share[MAX_ROWS];
  uint64_t share_total;
  int row_qp[MAX_ROWS];
  int rows_final;
  int rows_ended;
  uint64_t bits;
  uint64_t row_start_bits;
  uint64_t weighted;
  uint32_t sad_sum;
  uint64_t sad_count;
  uint64_t still_count;
  int64_t step;
  int ended;
  int64_t result[GV_RC_RES_COUNT];
} pic;

static int64_t clip(int64_t qp) {
  if (qp < cfg.qp_min) return cfg.qp_min;
  if (qp > cfg.qp_max) return cfg.qp_max;
  return qp;
}

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }
static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

static int bit_length(uint64_t x) {
  int length = 0;
  while (x) {
    length++;
    x >>= 1;
  }
  return length;
}

void gv_rc_ref_reset(void) {
  for (int s = 0; s < STREAMS; s++) tables[s].valid = 0;
}

void gv_rc_ref_config(int rc_enable, int target, int bucket_size, int bucket_high,
                      int scene_threshold, int qp_min, int qp_max, int row_step) {
  cfg.rc_enable = rc_enable != 0;
  cfg.target = (uint32_t)target;
  cfg.bucket_size = (uint32_t)bucket_size;
  cfg.bucket_high = (uint32_t)bucket_high;
  cfg.scene_threshold = (uint32_t)scene_threshold;
  cfg.qp_min = qp_min;
  cfg.qp_max = qp_max;
  cfg.row_step = row_step;
}

void gv_rc_ref_state(int ref_valid, int pics_since_idr, int prev_qp, int prev_bytes,
                     int prev_sad_sum, int bucket_level, int scene_change, int prev_still) {
  st.ref_valid = ref_valid != 0;
  st.pics_since_idr = (uint32_t)pics_since_idr;
  st.prev_qp = prev_qp;
  st.prev_bytes = (uint32_t)prev_bytes;
  st.prev_sad_sum = (uint32_t)prev_sad_sum;
  st.bucket_level = (uint32_t)bucket_level;
  st.scene_change = scene_change != 0;
  st.prev_still = prev_still != 0;
}

/* signed count: entries of raise that hold minus entries of lower that hold */
static int64_t table_count(uint64_t value, uint64_t base, const int *raise, int raise_len,
                           const int *lower, int lower_len) {
  int64_t count = 0;
  for (int i = 0; i < raise_len; i++)
    if (value >= (uint64_t)raise[i] * base) count++;
  for (int i = 0; i < lower_len; i++)
    if (value < (uint64_t)lower[i] * base) count--;
  return count;
}

static int64_t picture_qp(void) {
  int64_t step;

  if (!cfg.rc_enable) return pic.pic_qp;
  if (pic.pic_type == GV_RC_PIC_P_SKIP) return clip(st.prev_qp);
  if (!st.ref_valid) return clip(pic.pic_qp);
  if (st.pics_since_idr == 0) return clip(st.prev_qp);
  step = table_count(64 * st.prev_bytes, pic.target, step_raise, 4, step_lower, 4);
  pic.step = step;
  if (st.prev_still && step < 0) step = 0;
  return clip(st.prev_qp + step);
}

int gv_rc_ref_start(int pic_type, int pic_qp, int stream, int mb_rows) {
  uint64_t drain;
  struct table *t;

  memset(&pic, 0, sizeof(pic));
  pic.pic_type = pic_type;
  pic.pic_qp = pic_qp;
  pic.stream = stream & 1;
  pic.rows = mb_rows < MAX_ROWS ? mb_rows : MAX_ROWS;
  t = &tables[pic.stream];

  drain = st.bucket_level >> 3;
  if (drain > (cfg.target >> 5)) drain = cfg.target >> 5;
  pic.target = cfg.target - drain;
  pic.qp = picture_qp();
  pic.analysed = pic_type == GV_RC_PIC_P || (pic_type == GV_RC_PIC_IDR && st.ref_valid);

  /* row shares from the table as it is now, or even over the rows */
  pic.writes_table = cfg.rc_enable && pic_type != GV_RC_PIC_P_SKIP;
  pic.shaped = pic.writes_table && st.ref_valid && t->valid && t->rows == mb_rows &&
               t->total >= TOTAL_MIN;
  for (int row = 0; row < pic.rows; row++)
    pic.share[row] = pic.shaped ? t->entry[row] : (uint64_t)(row + 1);
  pic.share_total = pic.shaped ? t->total : (uint64_t)mb_rows;
  pic.shift = bit_length(cfg.target) - 6;
  if (pic.shift < 0) pic.shift = 0;

  for (int row = 0; row < 2 && row < pic.rows; row++) pic.row_qp[row] = (int)pic.qp;
  pic.rows_final = pic.rows < 2 ? pic.rows : 2;
  for (int i = 0; i < GV_RC_RES_COUNT; i++) pic.result[i] = -1;
  return (int)pic.qp;
}

static int hold_rows(void) { return !cfg.rc_enable || pic.pic_type == GV_RC_PIC_P_SKIP; }

/* QP of row + 2 at the end of row */
static void decide_row(int row) {
  int64_t offset;
  int64_t above;
  int64_t limited;
  uint64_t committed = 32 * pic.bits * pic.share_total;
  uint64_t budget = 8 * pic.target * pic.share[row];

  if (row + 2 >= pic.rows) return;
  above = pic.row_qp[row + 1];
  if (hold_rows()) {
    pic.row_qp[row + 2] = (int)pic.qp;
  } else {
    offset = table_count(committed, budget, row_raise, 9, row_lower, 5);
    limited = min64(max64(pic.qp + offset, above - cfg.row_step), above + cfg.row_step);
    pic.row_qp[row + 2] = (int)clip(limited);
  }
  pic.rows_final = row + 3;
}

/* entry of the row in the stream's table */
static void write_entry(int row) {
  struct table *t = &tables[pic.stream];
  uint64_t row_bits = pic.bits - pic.row_start_bits;
  int64_t k = pic.row_qp[row] - pic.qp;
  int64_t octave;
  uint64_t product;
  uint64_t entry;

  if (!pic.writes_table) return;
  if (row == 0) t->valid = 0;
  k = min64(max64(k, -SPAN), SPAN);
  octave = (k + 6 * SPAN) / 6 - SPAN;
  product = row_bits * weight[k - 6 * octave];
  product = octave >= 0 ? (product << octave) >> 4 : product >> (4 - octave);
  pic.weighted = (pic.weighted + product) & 0xffffffffffull;
  entry = pic.weighted >> pic.shift;
  if (entry > ENTRY_MAX) entry = ENTRY_MAX;

  /* a shaped picture moves the entry a quarter of the way to its own */
  if (pic.shaped) entry = (entry + 3 * pic.share[row] + 2) >> 2;
  t->entry[row] = entry;
}

static void picture_end(void) {
  uint64_t bytes = pic.bits >> 3;
  int64_t level = (int64_t)st.bucket_level + (int64_t)bytes - (int64_t)cfg.target;
  int complete = pic.rows_ended == pic.rows;
  int p_picture = pic.pic_type == GV_RC_PIC_P;
  int scene_change;
  int hold;
  int64_t offsets = 0;
  int64_t mean = 0;
  int mostly_still;
  uint64_t sad_diff;
  int64_t *res = pic.result;
  struct table *t = &tables[pic.stream];

  level = min64(max64(level, 0), (int64_t)cfg.bucket_size);
  sad_diff = pic.sad_sum > st.prev_sad_sum ? pic.sad_sum - st.prev_sad_sum
                                           : st.prev_sad_sum - pic.sad_sum;
  scene_change = pic.analysed && cfg.scene_threshold != 0 &&
                 sad_diff > cfg.scene_threshold * pic.sad_count;
  hold = p_picture && scene_change && !st.scene_change && st.pics_since_idr != 0;
  mostly_still = pic.analysed && 2 * pic.still_count > pic.sad_count;

  if (pic.writes_table && complete) {
    t->valid = 1;
    t->rows = pic.rows;
    t->total = t->entry[pic.rows - 1];
  }

  res[GV_RC_RES_PIC_QP] = pic.qp;
  res[GV_RC_RES_TARGET] = (int64_t)pic.target;
  res[GV_RC_RES_BUCKET_LEVEL] = level;
  res[GV_RC_RES_SKIP_NEXT] = 0;
  res[GV_RC_RES_STEP] = pic.step;
  res[GV_RC_RES_MEAN] = 0;
  res[GV_RC_RES_PREV_STILL] = st.prev_still;
  if (!cfg.rc_enable) {
    res[GV_RC_RES_PREV_STILL] = 0;
    res[GV_RC_RES_PREV_QP] = pic.qp;
    res[GV_RC_RES_PREV_BYTES] = (int64_t)(uint32_t)bytes;
    res[GV_RC_RES_BUCKET_LEVEL] = (int64_t)st.bucket_level;
    res[GV_RC_RES_SCENE_CHANGE] = 0;
  } else if (pic.pic_type == GV_RC_PIC_P_SKIP || !complete) {
    res[GV_RC_RES_PREV_QP] = st.prev_qp;
    res[GV_RC_RES_PREV_BYTES] = (int64_t)st.prev_bytes;
    res[GV_RC_RES_SCENE_CHANGE] = st.scene_change;
  } else {
    if (hold) {
      res[GV_RC_RES_PREV_QP] = st.prev_qp;
      res[GV_RC_RES_PREV_BYTES] = (int64_t)st.prev_bytes;
    } else {
      /* reference QP: the mean row offset rounded half away from zero, never lowered by a
         mostly still picture */
      for (int row = 0; row < pic.rows; row++) offsets += pic.row_qp[row] - pic.qp;
      for (int64_t j = 1; j <= MEAN_MAX; j++) {
        if (2 * offsets >= (2 * j - 1) * pic.rows) mean = j;
        if (-2 * offsets >= (2 * j - 1) * pic.rows) mean = -j;
      }
      res[GV_RC_RES_MEAN] = mean;
      if (mostly_still && mean < 0) mean = 0;
      res[GV_RC_RES_PREV_QP] = p_picture ? clip(pic.qp + mean) : pic.qp;
      res[GV_RC_RES_PREV_BYTES] = (int64_t)(uint32_t)bytes;
      res[GV_RC_RES_PREV_STILL] = mostly_still;
    }
    res[GV_RC_RES_SCENE_CHANGE] = scene_change;
    res[GV_RC_RES_SKIP_NEXT] = p_picture && cfg.bucket_high != 0 &&
                               100 * (uint64_t)level > cfg.bucket_high * cfg.bucket_size;
  }
  pic.ended = 1;
}

void gv_rc_ref_acct(int bits, int row_end_flag, int pic_end) {
  if (pic.ended) return;
  pic.bits = (pic.bits + (uint32_t)bits) & 0xffffffffu;
  if (row_end_flag && pic.rows_ended < pic.rows) {
    decide_row(pic.rows_ended);
    write_entry(pic.rows_ended);
    pic.row_start_bits = pic.bits;
    pic.rows_ended++;
  }
  if (pic_end) picture_end();
}

void gv_rc_ref_commit(int kind, int filler, int stream, int zero_sad, int still) {
  if (pic.ended || !pic.analysed) return;
  if (kind != GV_RC_COMMIT_OK || filler || stream != pic.stream) return;
  pic.sad_sum += (uint32_t)zero_sad;
  pic.sad_count++;
  pic.still_count += still != 0;
}

int gv_rc_ref_row_qp(int row) {
  if (row < 0 || row >= pic.rows_final) return -1;
  return pic.row_qp[row];
}

int gv_rc_ref_rows_final(void) { return pic.rows_final; }

int gv_rc_ref_shaped(void) { return pic.shaped; }

int gv_rc_ref_share(int row) {
  if (row < 0 || row >= pic.rows) return -1;
  return (int)pic.share[row];
}

int gv_rc_ref_share_total(void) { return (int)pic.share_total; }

int gv_rc_ref_result(int field) {
  if (field < 0 || field >= GV_RC_RES_COUNT || !pic.ended) return -1;
  return (int)pic.result[field];
}
