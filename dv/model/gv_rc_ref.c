#include "gv_rc_ref.h"

#include <stdint.h>
#include <string.h>
#include <stdio.h>
#include <stdlib.h>

typedef __int128 wide;

enum {
  MAX_ROWS = 128,
  MAX_MBS = 256 * 128,
  STREAMS = 2,
  RANGE = 6,
  WEIGHT_CLAMP = 90,
  ENTRY_MAX = 65535
};

/* weight mantissas 2^14 * 2^(i / 18) */
static const int64_t mantissa[18] = {16384, 17027, 17696, 18390, 19112, 19863,
                                     20643, 21453, 22295, 23170, 24080, 25025,
                                     26008, 27029, 28090, 29193, 30339, 31530};

/* row offset ladder, 256 * 2^(+-(2i - 1) / 6) */
static const int64_t offset_up[RANGE + 1] = {287, 362, 456, 575, 724, 912, 1149};
static const int64_t offset_down[RANGE + 1] = {228, 181, 144, 114, 91, 72, 57};

/* picture loop ladder, 256 * 2^(+-(2i - 1) / 18) */
static const int64_t size_up[18] = {266, 287, 310, 335, 362, 391, 422, 456, 493,
                                    532, 575, 621, 670, 724, 782, 845, 912, 985};
static const int64_t size_down[18] = {246, 228, 211, 196, 181, 168, 155, 144, 133,
                                      123, 114, 106, 98,  91,  84,  78,  72,  67};

struct config {
  int rc_enable;
  int64_t target;
  int64_t bucket_size;
  int64_t bucket_high;
  int64_t idr_ratio;
  int64_t scene_threshold;
  int64_t qp_min;
  int64_t qp_max;
  int64_t row_step;
};

struct state {
  int ref_valid;
  int64_t pics_since_idr;
  int64_t qp6;
  int64_t prev_sad_sum;
  int64_t bucket_level;
  int scene_change;
  int prev_still;
};

struct bank {
  int64_t head[MAX_ROWS];
  int64_t total[MAX_ROWS];
};

struct table {
  struct bank bank[2];
  int in_use;
  int valid;
  int64_t rows;
  int64_t cols;
  int64_t q6;
  int64_t unit;
};

struct picture {
  int pic_type;
  int64_t pic_qp;
  int stream;
  int64_t cols;
  int64_t rows;
  int analysed;
  int rate;
  int decides;
  int64_t p_target;
  int64_t target;
  int64_t unit;
  int64_t budget;
  int64_t minimum;
  int64_t q6;
  int64_t qi;
  int64_t fraction;
  int64_t lead;
  int64_t column;

  /* entries the decisions read */
  int shaped;
  int64_t table_q6;
  int64_t head[MAX_ROWS];
  int64_t total[MAX_ROWS];
  int64_t floored;

  int64_t plan[MAX_ROWS];
  int64_t row_qp[MAX_ROWS];
  int cause[MAX_ROWS];
  int64_t offset[MAX_ROWS];
  int clamps[MAX_ROWS];

  /* decisions whose event came, with the bits up to it */
  int waiting[MAX_ROWS];
  int64_t decision_bits[MAX_ROWS];

  int64_t bits;
  int64_t row_start;
  int64_t last_mb;
  int64_t sad_sum;
  int64_t sad_count;
  int64_t still_count;
  int ended;
  int64_t info[GV_RC_INFO_COUNT];
  int64_t result[GV_RC_RES_COUNT];
};

static struct config cfg;
static struct state st;
static struct table tables[STREAMS];
static struct picture pic = {.ended = 1};

/* commits of the picture by MB address; the probe leaves them alone */
static unsigned char mb_committed[MAX_MBS];
static unsigned char mb_counted[MAX_MBS];
static unsigned char mb_still[MAX_MBS];

/* RC_TRACE in the environment prints the operands of every decision */
static int probing;

static int tracing(void) {
  static int state = -1;
  if (state < 0) state = getenv("RC_TRACE") != NULL;
  return state && !probing;
}

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }
static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

static int64_t clip(int64_t qp) {
  if (qp < cfg.qp_min) return cfg.qp_min;
  if (qp > cfg.qp_max) return cfg.qp_max;
  return qp;
}

static int bit_length(uint64_t x) {
  int length = 0;
  while (x) {
    length++;
    x >>= 1;
  }
  return length;
}

/* floor division by a positive divisor */
static int64_t floor_div(int64_t x, int64_t y) { return x >= 0 ? x / y : -((-x + y - 1) / y); }

/* v weighted by 2^(x / 18), then shifted right by extra bits */
static int64_t weigh(int64_t v, int64_t x, int64_t extra) {
  int64_t clamped = min64(max64(x, -WEIGHT_CLAMP), WEIGHT_CLAMP);
  int64_t octave = floor_div(clamped, 18);
  wide product = (wide)v * mantissa[clamped - 18 * octave];
  return (int64_t)(product >> (14 + extra - octave));
}

static int64_t wt(int64_t v, int64_t x) { return weigh(v, x, 0); }

/* smallest shift that brings every value below 2^bits */
static int fit_shift(const wide *values, int count, int bits) {
  int shift = 0;
  for (;;) {
    int fits = 1;
    for (int i = 0; i < count; i++)
      if ((values[i] >> shift) >= ((wide)1 << bits)) fits = 0;
    if (fits) return shift;
    shift++;
  }
}

void gv_rc_ref_reset(void) {
  for (int s = 0; s < STREAMS; s++) tables[s].valid = 0;
  memset(&pic, 0, sizeof(pic));
  pic.ended = 1;
}

void gv_rc_ref_config(int rc_enable, int target, int bucket_size, int bucket_high, int idr_ratio,
                      int scene_threshold, int qp_min, int qp_max, int row_step) {
  cfg.rc_enable = rc_enable != 0;
  cfg.target = (uint32_t)target;
  cfg.bucket_size = (uint32_t)bucket_size;
  cfg.bucket_high = (uint32_t)bucket_high;
  cfg.idr_ratio = (uint32_t)idr_ratio;
  cfg.scene_threshold = (uint32_t)scene_threshold;
  cfg.qp_min = (uint32_t)qp_min;
  cfg.qp_max = (uint32_t)qp_max;
  cfg.row_step = (uint32_t)row_step;
}

void gv_rc_ref_state(int ref_valid, int pics_since_idr, int qp6, int prev_sad_sum,
                     int bucket_level, int scene_change, int prev_still) {
  st.ref_valid = ref_valid != 0;
  st.pics_since_idr = (uint32_t)pics_since_idr;
  st.qp6 = (uint32_t)qp6;
  st.prev_sad_sum = (uint32_t)prev_sad_sum;
  st.bucket_level = (uint32_t)bucket_level;
  st.scene_change = scene_change != 0;
  st.prev_still = prev_still != 0;
}

/* the entries the decisions of the picture read: the floored table in use,
   or the flat table */
static void read_table(void) {
  struct table *t = &tables[pic.stream];
  struct bank *b = &t->bank[t->in_use];
  int64_t sum = 0;
  int64_t floor_unit;
  int64_t share;

  pic.shaped = t->valid && t->rows == pic.rows && t->cols == pic.cols && t->unit == pic.unit;
  if (pic.shaped) {
    for (int j = 0; j < pic.rows; j++) sum += b->total[j];
    floor_unit = sum / (4 * pic.cols * pic.rows);
    for (int j = 0; j < pic.rows; j++) {
      pic.total[j] = max64(b->total[j], pic.cols * floor_unit);
      pic.head[j] = max64(b->head[j], (pic.column + 1) * floor_unit);
      pic.floored += pic.total[j] != b->total[j] || pic.head[j] != b->head[j];
    }
    pic.table_q6 = t->q6;
  } else {
    share = pic.budget / (pic.cols * pic.rows);
    for (int j = 0; j < pic.rows; j++) {
      pic.total[j] = min64(pic.cols * share, ENTRY_MAX);
      pic.head[j] = min64((pic.column + 1) * share, ENTRY_MAX);
    }
    pic.table_q6 = pic.q6;
  }
}

void gv_rc_ref_start(int pic_type, int pic_qp, int stream, int mb_cols, int mb_rows,
                     int analysed) {
  int64_t m;

  memset(&pic, 0, sizeof(pic));
  memset(mb_committed, 0, sizeof(mb_committed));
  memset(mb_counted, 0, sizeof(mb_counted));
  memset(mb_still, 0, sizeof(mb_still));
  pic.pic_type = pic_type;
  pic.pic_qp = (uint32_t)pic_qp;
  pic.stream = stream & 1;
  pic.cols = mb_cols;
  pic.rows = mb_rows < MAX_ROWS ? mb_rows : MAX_ROWS;
  pic.analysed = analysed != 0;
  pic.rate = cfg.rc_enable;
  pic.decides = pic.rate && pic_type != GV_RC_PIC_P_SKIP;
  pic.last_mb = -1;
  for (int i = 0; i < GV_RC_RES_COUNT; i++) pic.result[i] = -1;

  /* an IDR picture that is not analysed starts the stream's table over */
  if (pic_type == GV_RC_PIC_IDR && !pic.analysed) tables[pic.stream].valid = 0;

  /* targets */
  pic.p_target = cfg.target - min64(st.bucket_level >> 3, cfg.target >> 5);
  pic.target = pic_type == GV_RC_PIC_IDR ? (cfg.target * cfg.idr_ratio) >> 2 : pic.p_target;
  pic.unit = max64(bit_length((uint64_t)(8 * cfg.target)) - 16, 0);
  pic.budget = (8 * pic.target) >> pic.unit;
  pic.minimum = pic.budget >> 3;

  /* plan */
  pic.q6 = st.ref_valid ? st.qp6 : 6 * clip(pic.pic_qp);
  pic.q6 = min64(max64(pic.q6, 6 * cfg.qp_min), 6 * cfg.qp_max);
  pic.qi = pic.q6 / 6;
  pic.fraction = pic.q6 % 6;
  /* c, the sixths of the fraction that the plan of R rows leaves out */
  int64_t left_out = (pic.rows % 6) * pic.fraction % 6;
  pic.info[GV_RC_INFO_ROUND] = max64(pic.rows, 2 * left_out);
  pic.lead = pic.cols >= 7 ? 1 : 2;
  pic.column = pic.lead * pic.cols - 7;
  for (int r = 0; r < pic.rows; r++) {
    m = r % 6;
    if (!pic.rate)
      pic.plan[r] = pic.pic_qp;
    else if (pic_type == GV_RC_PIC_P_SKIP)
      pic.plan[r] = clip(pic.qi);
    else
      pic.plan[r] = clip(pic.qi + ((m + 1) * pic.fraction) / 6 - (m * pic.fraction) / 6);
  }

  /* rows without a decision MB */
  for (int r = 0; r < pic.rows; r++) {
    if (pic.decides && r >= pic.lead) continue;
    pic.row_qp[r] = pic.plan[r];
    pic.cause[r] = GV_RC_ROW_PLAN;
  }

  if (pic.decides) read_table();
  if (tracing() && pic.decides) {
    fprintf(stderr, "TRACE setup shaped %d q6t %ld q6 %ld e %ld W %ld R %ld c %ld:", pic.shaped,
            (long)pic.table_q6, (long)pic.q6, (long)pic.unit, (long)pic.cols, (long)pic.rows,
            (long)pic.column);
    for (int j = 0; j < pic.rows; j++)
      fprintf(stderr, " %ld/%ld", (long)pic.head[j], (long)pic.total[j]);
    fprintf(stderr, "\n");
  }

  pic.info[GV_RC_INFO_Q6] = pic.q6;
  pic.info[GV_RC_INFO_QI] = pic.qi;
  pic.info[GV_RC_INFO_FRACTION] = pic.fraction;
  pic.info[GV_RC_INFO_TARGET] = pic.target;
  pic.info[GV_RC_INFO_LEAD] = pic.lead;
  pic.info[GV_RC_INFO_COLUMN] = pic.column;
  pic.info[GV_RC_INFO_TABLE] = pic.shaped;
  pic.info[GV_RC_INFO_FLOORED] = pic.floored;
}

/* the offset o of row n from the bits committed up to its decision MB */
static int64_t row_offset(int64_t n, int64_t bits) {
  int64_t j0 = n - pic.lead;
  int64_t committed = 0;
  int64_t tail;
  int64_t rest = 0;
  int64_t undecided;
  int64_t spent = bits >> pic.unit;
  int64_t left = pic.budget - spent;
  wide values[3];
  int64_t a, b, r, t, v;
  wide z1, v1;
  int64_t z, vv;
  int64_t offset = 0;
  int shift;

  for (int64_t j = 0; j < j0; j++) committed += wt(pic.total[j], pic.table_q6 - 6 * pic.row_qp[j]);
  committed += wt(pic.head[j0], pic.table_q6 - 6 * pic.row_qp[j0]);
  tail = wt(pic.total[j0] - pic.head[j0], pic.table_q6 - 6 * pic.row_qp[j0]);
  if (pic.lead == 2) tail += wt(pic.total[n - 1], pic.table_q6 - 6 * pic.row_qp[n - 1]);
  for (int64_t j = n; j < pic.rows; j++) rest += pic.total[j];
  undecided = wt(rest, pic.table_q6 - pic.q6);

  if (left <= 0) return RANGE + 1;

  values[0] = spent + pic.minimum;
  values[1] = committed + pic.minimum;
  shift = fit_shift(values, 2, 18);
  a = (int64_t)(values[0] >> shift);
  b = (int64_t)(values[1] >> shift);

  values[0] = left;
  values[1] = tail;
  values[2] = undecided;
  shift = fit_shift(values, 3, 24);
  r = left >> shift;
  t = tail >> shift;
  v = undecided >> shift;

  z1 = (wide)r * b - (wide)t * a;
  v1 = (wide)v * a;
  if (z1 <= 0) return RANGE + 1;

  values[0] = z1;
  values[1] = v1;
  shift = fit_shift(values, 2, 24);
  z = (int64_t)(z1 >> shift);
  vv = (int64_t)(v1 >> shift);
  for (int i = 0; i <= RANGE; i++) {
    if (256 * vv >= offset_up[i] * z) offset++;
    if (256 * vv < offset_down[i] * z) offset--;
  }
  if (tracing())
    fprintf(stderr,
            "TRACE row %ld A %ld Au %ld Bu %ld K0 %ld Pc %ld Pt %ld Pu %ld Sn %ld q6t %ld q6 %ld "
            "a %ld b %ld r %ld t %ld v %ld Z %ld V %ld o %ld\n",
            (long)n, (long)bits, (long)spent, (long)pic.budget, (long)pic.minimum, (long)committed,
            (long)tail, (long)undecided, (long)rest, (long)pic.table_q6, (long)pic.q6, (long)a,
            (long)b, (long)r, (long)t, (long)v, (long)z, (long)vv, (long)offset);
  return offset;
}

/* MBs and still MBs of the scene statistics up to an address */
static void still_counts(int64_t last, int64_t *counted, int64_t *still) {
  *counted = 0;
  *still = 0;
  for (int64_t addr = 0; addr <= last; addr++) {
    *counted += mb_counted[addr];
    *still += mb_still[addr];
  }
}

static void decide(int64_t n) {
  int64_t bits = pic.decision_bits[n];
  int64_t raw = row_offset(n, bits);
  int64_t offset = raw;
  int64_t above = pic.row_qp[n - 1];
  int64_t counted;
  int64_t still;
  int64_t wanted;
  int64_t u;
  int clamps = 0;

  /* a picture mostly still so far never lowers a row */
  still_counts((n - pic.lead) * pic.cols + pic.column, &counted, &still);
  if (2 * still > counted && offset < 0) {
    offset = 0;
    clamps |= GV_RC_CLAMP_STILL;
  }
  wanted = pic.plan[n] + offset;
  u = min64(max64(wanted, pic.qi - RANGE), pic.qi + 1 + RANGE);

  if (u != wanted) clamps |= GV_RC_CLAMP_RANGE;
  wanted = u;
  u = min64(max64(u, above - cfg.row_step), above + cfg.row_step);
  if (u != wanted) clamps |= GV_RC_CLAMP_STEP;
  if (clip(u) != u) clamps |= GV_RC_CLAMP_LIMIT;
  if ((bits >> pic.unit) >= pic.budget) clamps |= GV_RC_CLAMP_NO_ROOM;
  pic.row_qp[n] = clip(u);
  pic.offset[n] = raw;
  pic.clamps[n] = clamps;
  pic.cause[n] = GV_RC_ROW_DECIDED;
}

/* row entry of the spare bank, in units, at the row's QP brought to q6; a
   picture on the table in use takes the mean with the entry in use */
static int64_t entry(int64_t bits, int64_t row, int64_t used) {
  int64_t v = min64(bits, (1 << 24) - 1);
  int64_t own = min64(weigh(v, 6 * pic.row_qp[row] - pic.q6, pic.unit), ENTRY_MAX);
  if (!pic.shaped) return own;
  return min64((own + wt(used, pic.table_q6 - pic.q6)) >> 1, ENTRY_MAX);
}

static void write_entries(int64_t addr) {
  struct table *t = &tables[pic.stream];
  struct bank *spare = &t->bank[!t->in_use];
  struct bank *used = &t->bank[t->in_use];
  int64_t row = addr / pic.cols;
  int64_t column = addr % pic.cols;

  if (column == pic.column)
    spare->head[row] = entry(pic.bits - pic.row_start, row, used->head[row]);
  if (column == pic.cols - 1) {
    spare->total[row] = entry(pic.bits - pic.row_start, row, used->total[row]);
    pic.row_start = pic.bits;
  }
}

/* decisions whose event and commit have both come, in row order */
static int decide_waiting(void) {
  int decided = 0;
  for (int64_t n = pic.lead; n < pic.rows; n++) {
    if (!pic.waiting[n] || pic.cause[n - 1] == GV_RC_ROW_OPEN) continue;
    if (!mb_committed[(n - pic.lead) * pic.cols + pic.column]) continue;
    pic.waiting[n] = 0;
    decide(n);
    decided++;
  }
  return decided;
}

/* mean of q(r) - p(r) in tenths, rounded half away from zero */
static int64_t mean_offset(void) {
  int64_t sum = 0;
  int64_t magnitude;
  for (int r = 0; r < pic.rows; r++) sum += pic.row_qp[r] - pic.plan[r];
  magnitude = (20 * (sum < 0 ? -sum : sum) + pic.rows) / (2 * pic.rows);
  return sum < 0 ? -magnitude : magnitude;
}

static int64_t size_step(int64_t bytes) {
  int64_t step = 0;
  for (int i = 0; i < 18; i++) {
    if (256 * bytes >= size_up[i] * pic.p_target) step++;
    if (256 * bytes < size_down[i] * pic.p_target) step--;
  }
  return step;
}

static void picture_end(void) {
  struct table *t = &tables[pic.stream];
  int64_t bytes = pic.bits >> 3;
  int64_t level = min64(max64(st.bucket_level + bytes - cfg.target, 0), cfg.bucket_size);
  int complete = pic.last_mb == pic.cols * pic.rows - 1;
  int p_picture = pic.pic_type == GV_RC_PIC_P;
  int64_t difference = pic.sad_sum > st.prev_sad_sum ? pic.sad_sum - st.prev_sad_sum
                                                     : st.prev_sad_sum - pic.sad_sum;
  int scene_change = pic.analysed && cfg.scene_threshold != 0 &&
                     difference > cfg.scene_threshold * pic.sad_count;
  int hold = p_picture && scene_change && !st.scene_change && st.pics_since_idr != 0;
  int mostly_still = pic.analysed && 2 * pic.still_count > pic.sad_count;
  int64_t *res = pic.result;
  int64_t sum = 0;
  int64_t mean;
  int64_t step;
  int64_t next;

  /* rows not decided take their plan */
  for (int r = 0; r < pic.rows; r++) {
    if (pic.cause[r] != GV_RC_ROW_OPEN) continue;
    pic.row_qp[r] = pic.plan[r];
    pic.cause[r] = GV_RC_ROW_END;
  }

  pic.info[GV_RC_INFO_COMPLETE] = complete;
  pic.info[GV_RC_INFO_MEAN10] = mean_offset();
  pic.ended = 1;

  if (!pic.rate) {
    res[GV_RC_RES_QP6] = 6 * pic.pic_qp;
    res[GV_RC_RES_BUCKET_LEVEL] = st.bucket_level;
    res[GV_RC_RES_SCENE_CHANGE] = 0;
    res[GV_RC_RES_SKIP_NEXT] = 0;
    res[GV_RC_RES_PREV_STILL] = 0;
    return;
  }

  pic.info[GV_RC_INFO_HOLD] = hold;
  pic.info[GV_RC_INFO_STILL] = mostly_still;
  res[GV_RC_RES_BUCKET_LEVEL] = level;
  res[GV_RC_RES_QP6] = st.qp6;
  res[GV_RC_RES_PREV_STILL] = st.prev_still;
  res[GV_RC_RES_SCENE_CHANGE] = st.scene_change;
  res[GV_RC_RES_SKIP_NEXT] = 0;

  if (complete && pic.pic_type != GV_RC_PIC_P_SKIP) {
    res[GV_RC_RES_SCENE_CHANGE] = hold ? 1 : scene_change;
    if (p_picture)
      res[GV_RC_RES_SKIP_NEXT] = cfg.bucket_high != 0 && 100 * level > cfg.bucket_high * cfg.bucket_size;
    if (!hold) res[GV_RC_RES_PREV_STILL] = mostly_still;
  }

  /* picture loop and row table, from a complete P picture that is not held */
  if (complete && p_picture && !hold) {
    for (int r = 0; r < pic.rows; r++) sum += pic.row_qp[r];
    mean = (12 * sum + pic.info[GV_RC_INFO_ROUND]) / (2 * pic.rows);
    step = size_step(bytes);
    next = min64(max64(mean + step, 6 * cfg.qp_min), 6 * cfg.qp_max);
    if (mostly_still && next < pic.q6) {
      next = pic.q6;
      pic.info[GV_RC_INFO_STILL_HELD] = 1;
    }
    res[GV_RC_RES_QP6] = next;
    pic.info[GV_RC_INFO_SIZE_STEP] = step;

    if (mostly_still) {
      pic.info[GV_RC_INFO_DROPPED] = t->valid;
      t->valid = 0;
    } else {
      t->in_use = !t->in_use;
      t->valid = 1;
      t->rows = pic.rows;
      t->cols = pic.cols;
      t->q6 = pic.q6;
      t->unit = pic.unit;
      pic.info[GV_RC_INFO_ACCEPTED] = 1;
    }
  }
  if (!st.ref_valid) res[GV_RC_RES_QP6] = pic.q6;
}

int gv_rc_ref_acct(int bits, int mb_valid, int mb_addr, int row_end, int pic_end) {
  int64_t addr = (uint32_t)mb_addr;
  int decided = 0;
  int64_t n;

  (void)row_end;
  if (pic.ended) return 0;
  pic.bits = (pic.bits + (uint32_t)bits) & 0xffffffffll;

  if (mb_valid && addr < pic.cols * pic.rows) {
    pic.last_mb = addr;
    if (pic.decides) {
      write_entries(addr);

      /* the decision MB of row n lies k rows up, in column c */
      n = addr / pic.cols + pic.lead;
      if (addr % pic.cols == pic.column && n < pic.rows && pic.cause[n] == GV_RC_ROW_OPEN &&
          !pic.waiting[n]) {
        pic.waiting[n] = 1;
        pic.decision_bits[n] = pic.bits;
        decided = decide_waiting();
      }
    }
  }
  if (pic_end) picture_end();
  return decided;
}

/* the row that an MB's event would decide, or -1 */
static int decision_row(int mb_valid, int mb_addr) {
  int64_t addr = (uint32_t)mb_addr;
  int64_t n;
  if (pic.ended || !mb_valid || !pic.decides || addr >= pic.cols * pic.rows) return -1;
  n = addr / pic.cols + pic.lead;
  if (addr % pic.cols != pic.column || n >= pic.rows || pic.cause[n] != GV_RC_ROW_OPEN) return -1;
  return (int)n;
}

int gv_rc_ref_probe(int bits, int mb_valid, int mb_addr, int row_end, int pic_end) {
  static struct picture saved_pic;
  static struct table saved_tables[STREAMS];
  int decided;
  int answer = GV_RC_PROBE_NONE;

  if (pic.ended) return answer;
  probing = 1;
  saved_pic = pic;
  memcpy(saved_tables, tables, sizeof(tables));
  decided = decision_row(mb_valid, mb_addr);
  gv_rc_ref_acct(bits, mb_valid, mb_addr, row_end, pic_end);
  if (decided >= 0 && pic.cause[decided - 1] != GV_RC_ROW_OPEN)
    answer = (int)row_offset(decided, pic.bits);
  else if (pic_end && pic.info[GV_RC_INFO_COMPLETE] && pic.rate &&
           pic.pic_type == GV_RC_PIC_P && !pic.info[GV_RC_INFO_HOLD])
    answer = (int)pic.info[GV_RC_INFO_SIZE_STEP];
  pic = saved_pic;
  memcpy(tables, saved_tables, sizeof(tables));
  probing = 0;
  return answer;
}

int gv_rc_ref_commit(int kind, int filler, int unanalysed, int stream, int zero_sad, int still,
                     int mb_addr) {
  int64_t addr = (uint32_t)mb_addr;
  int counted;

  if (pic.ended || kind != GV_RC_COMMIT_OK || stream != pic.stream) return 0;
  counted = pic.analysed && !filler && !unanalysed;
  if (counted) {
    pic.sad_sum = (pic.sad_sum + (uint32_t)zero_sad) & 0xffffffffll;
    pic.sad_count++;
    pic.still_count += still != 0;
  }
  if (addr >= pic.cols * pic.rows) return 0;
  mb_committed[addr] = 1;
  mb_counted[addr] = (unsigned char)counted;
  mb_still[addr] = (unsigned char)(counted && still);
  return pic.decides ? decide_waiting() : 0;
}

static int row_known(int row) { return row >= 0 && row < pic.rows; }

int gv_rc_ref_row_qp(int row) {
  if (!row_known(row) || pic.cause[row] == GV_RC_ROW_OPEN) return -1;
  return (int)pic.row_qp[row];
}

int gv_rc_ref_row_cause(int row) { return row_known(row) ? pic.cause[row] : GV_RC_ROW_OPEN; }

int gv_rc_ref_row_plan(int row) { return row_known(row) ? (int)pic.plan[row] : -1; }

int gv_rc_ref_row_offset(int row) { return row_known(row) ? (int)pic.offset[row] : 0; }

int gv_rc_ref_row_clamps(int row) { return row_known(row) ? pic.clamps[row] : 0; }

int gv_rc_ref_decision_addr(int row) {
  if (!row_known(row) || !pic.decides || row < pic.lead) return -1;
  return (int)((row - pic.lead) * pic.cols + pic.column);
}

int gv_rc_ref_info(int field) {
  if (field < 0 || field >= GV_RC_INFO_COUNT) return -1;
  return (int)pic.info[field];
}

int gv_rc_ref_result(int field) {
  if (field < 0 || field >= GV_RC_RES_COUNT || !pic.ended) return -1;
  return (int)pic.result[field];
}
