#include "gv_rc_ref.h"

#include <stdint.h>
#include <string.h>

enum { MAX_ROWS = 256, TABLE_LEN = 12 };

static const int normal_raise[] = {33, 44, 64};
static const int normal_lower[] = {31, 24, 16};
static const int recompute_raise[TABLE_LEN] = {34, 38, 43, 48, 54, 60, 68, 76, 85, 96, 108, 121};
static const int recompute_lower[TABLE_LEN] = {30, 27, 24, 21, 19, 17, 15, 13, 12, 11, 10, 8};
static const int row_raise[] = {17, 18, 20, 24, 32, 48, 64};
static const int row_lower[] = {15, 12, 10};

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
};

static struct config cfg;
static struct state st;

static struct {
  int pic_type;
  int pic_qp;
  int stream;
  int rows;
  int64_t qp;
  uint64_t target;
  int analysed;
  int row_qp[MAX_ROWS];
  int rows_final;
  int rows_ended;
  uint64_t bits;
  uint32_t sad_sum;
  uint64_t sad_count;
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
                     int prev_sad_sum, int bucket_level, int scene_change) {
  st.ref_valid = ref_valid != 0;
  st.pics_since_idr = (uint32_t)pics_since_idr;
  st.prev_qp = prev_qp;
  st.prev_bytes = (uint32_t)prev_bytes;
  st.prev_sad_sum = (uint32_t)prev_sad_sum;
  st.bucket_level = (uint32_t)bucket_level;
  st.scene_change = scene_change != 0;
}

/* signed step: entries of raise that hold minus entries of lower that hold */
static int64_t table_step(uint64_t scaled, uint64_t base, const int *raise, int raise_len,
                          const int *lower, int lower_len) {
  int64_t step = 0;
  for (int i = 0; i < raise_len; i++)
    if (scaled >= (uint64_t)raise[i] * base) step++;
  for (int i = 0; i < lower_len; i++)
    if (scaled < (uint64_t)lower[i] * base) step--;
  return step;
}

static int64_t picture_qp(void) {
  int64_t step;
  uint64_t scaled = 32 * st.prev_bytes;

  if (!cfg.rc_enable) return pic.pic_qp;
  if (pic.pic_type == GV_RC_PIC_P_SKIP) return clip(st.prev_qp);
  if (!st.ref_valid) return clip(pic.pic_qp);
  if (st.pics_since_idr == 0) return clip(st.prev_qp);
  if (st.scene_change)
    step = table_step(scaled, pic.target, recompute_raise, TABLE_LEN, recompute_lower, TABLE_LEN);
  else
    step = table_step(scaled, pic.target, normal_raise, 3, normal_lower, 3);
  return clip(st.prev_qp + step);
}

int gv_rc_ref_start(int pic_type, int pic_qp, int stream, int mb_rows) {
  uint64_t drain;

  memset(&pic, 0, sizeof(pic));
  pic.pic_type = pic_type;
  pic.pic_qp = pic_qp;
  pic.stream = stream;
  pic.rows = mb_rows < MAX_ROWS ? mb_rows : MAX_ROWS;

  drain = st.bucket_level >> 3;
  if (drain > (cfg.target >> 4)) drain = cfg.target >> 4;
  pic.target = cfg.target - drain;
  pic.qp = picture_qp();
  pic.analysed = pic_type == GV_RC_PIC_P || (pic_type == GV_RC_PIC_IDR && st.ref_valid);

  for (int row = 0; row < 2 && row < pic.rows; row++) pic.row_qp[row] = (int)pic.qp;
  pic.rows_final = pic.rows < 2 ? pic.rows : 2;
  for (int i = 0; i < GV_RC_RES_COUNT; i++) pic.result[i] = -1;
  return (int)pic.qp;
}

static int hold_rows(void) { return !cfg.rc_enable || pic.pic_type == GV_RC_PIC_P_SKIP; }

static void row_end(int row) {
  int64_t offset;
  int64_t above;
  int64_t limited;
  uint64_t committed = 2 * pic.bits * (uint64_t)pic.rows;
  uint64_t share = pic.target * (uint64_t)(row + 1);

  if (row + 2 >= pic.rows) return;
  above = pic.row_qp[row + 1];
  if (hold_rows()) {
    pic.row_qp[row + 2] = (int)pic.qp;
  } else {
    offset = table_step(committed, share, row_raise, 7, row_lower, 3);
    limited = min64(max64(pic.qp + offset, above - cfg.row_step), above + cfg.row_step);
    pic.row_qp[row + 2] = (int)clip(limited);
  }
  pic.rows_final = row + 3;
}

static void picture_end(void) {
  uint64_t bytes = pic.bits >> 3;
  int64_t level = (int64_t)st.bucket_level + (int64_t)bytes - (int64_t)cfg.target;
  int complete = pic.rows_ended == pic.rows;
  int skip_only = pic.pic_type == GV_RC_PIC_P_SKIP;
  int scene_sad;
  int after_idr;
  uint64_t sad_diff;
  int64_t *res = pic.result;

  level = min64(max64(level, 0), (int64_t)cfg.bucket_size);
  sad_diff = pic.sad_sum > st.prev_sad_sum ? pic.sad_sum - st.prev_sad_sum
                                           : st.prev_sad_sum - pic.sad_sum;
  scene_sad = pic.analysed && cfg.scene_threshold != 0 &&
              sad_diff > cfg.scene_threshold * pic.sad_count;
  after_idr = pic.pic_type == GV_RC_PIC_P && st.pics_since_idr == 0;

  res[GV_RC_RES_PIC_QP] = pic.qp;
  res[GV_RC_RES_TARGET] = (int64_t)pic.target;
  if (!cfg.rc_enable) {
    res[GV_RC_RES_PREV_QP] = pic.qp;
    res[GV_RC_RES_PREV_BYTES] = (int64_t)(uint32_t)bytes;
    res[GV_RC_RES_BUCKET_LEVEL] = (int64_t)st.bucket_level;
    res[GV_RC_RES_SCENE_CHANGE] = 0;
    res[GV_RC_RES_SKIP_NEXT] = 0;
  } else if (skip_only) {
    res[GV_RC_RES_PREV_QP] = st.prev_qp;
    res[GV_RC_RES_PREV_BYTES] = (int64_t)st.prev_bytes;
    res[GV_RC_RES_BUCKET_LEVEL] = level;
    res[GV_RC_RES_SCENE_CHANGE] = st.scene_change;
    res[GV_RC_RES_SKIP_NEXT] = 0;
  } else if (!complete) {
    res[GV_RC_RES_PREV_QP] = pic.qp;
    res[GV_RC_RES_PREV_BYTES] = (int64_t)st.prev_bytes;
    res[GV_RC_RES_BUCKET_LEVEL] = level;
    res[GV_RC_RES_SCENE_CHANGE] = st.scene_change;
    res[GV_RC_RES_SKIP_NEXT] = 0;
  } else {
    res[GV_RC_RES_PREV_QP] = pic.qp;
    res[GV_RC_RES_PREV_BYTES] = (int64_t)(uint32_t)bytes;
    res[GV_RC_RES_BUCKET_LEVEL] = level;
    res[GV_RC_RES_SCENE_CHANGE] = scene_sad || after_idr;
    res[GV_RC_RES_SKIP_NEXT] = pic.pic_type == GV_RC_PIC_P && cfg.bucket_high != 0 &&
                               100 * (uint64_t)level > cfg.bucket_high * cfg.bucket_size;
  }
  pic.ended = 1;
}

void gv_rc_ref_acct(int bits, int row_end_flag, int pic_end) {
  if (pic.ended) return;
  pic.bits = (pic.bits + (uint32_t)bits) & 0xffffffffu;
  if (row_end_flag) {
    row_end(pic.rows_ended);
    pic.rows_ended++;
  }
  if (pic_end) picture_end();
}

void gv_rc_ref_commit(int kind, int filler, int stream, int zero_sad) {
  if (pic.ended || !pic.analysed) return;
  if (kind != GV_RC_COMMIT_OK || filler || stream != pic.stream) return;
  pic.sad_sum += (uint32_t)zero_sad;
  pic.sad_count++;
}

int gv_rc_ref_row_qp(int row) {
  if (row < 0 || row >= pic.rows_final) return -1;
  return pic.row_qp[row];
}

int gv_rc_ref_rows_final(void) { return pic.rows_final; }

int gv_rc_ref_result(int field) {
  if (field < 0 || field >= GV_RC_RES_COUNT || !pic.ended) return -1;
  return (int)pic.result[field];
}
