#include "gv_ime_model.h"

/* lambda per QP, round(sqrt(0.85 * 2^((qp - 12) / 3))) and at least 1 */
static const int lambda_table[52] = {1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,  1,
                                     1,  1,  1,  1,  2,  2,  2,  2,  3,  3,  3,  4,  4,
                                     5,  5,  6,  7,  7,  8,  9,  10, 12, 13, 15, 17, 19,
                                     21, 23, 26, 30, 33, 37, 42, 47, 53, 59, 66, 74, 83};

static int pic_width = 16;
static int pic_height = 16;
static unsigned char ref_plane[GV_IME_MAX_HEIGHT][GV_IME_MAX_WIDTH];
static unsigned char src_plane[GV_IME_MAX_HEIGHT][GV_IME_MAX_WIDTH];

typedef struct {
  int avail;
  int inter;
  int mv_x;
  int mv_y;
} neighbour_t;

typedef struct {
  int mb_x;
  int mb_y;
  int mvp_x;
  int mvp_y;
  int lambda;
  int count;
  int reads;
  int ties;
  int *trace;
} search_t;

static int clamp_int(int value, int low, int high) {
  if (value < low) return low;
  if (value > high) return high;
  return value;
}

static int abs_int(int value) { return value < 0 ? -value : value; }

static int median3(int a, int b, int c) {
  int low = a < b ? a : b;
  int high = a < b ? b : a;
  if (c < low) return low;
  if (c > high) return high;
  return c;
}

void gv_ime_model_size(int width, int height) {
  pic_width = clamp_int(width, 1, GV_IME_MAX_WIDTH);
  pic_height = clamp_int(height, 1, GV_IME_MAX_HEIGHT);
}

void gv_ime_model_row(int plane, int row, const int *pixels) {
  int column;
  if (row < 0 || row >= GV_IME_MAX_HEIGHT) return;
  for (column = 0; column < GV_IME_MAX_WIDTH; column++) {
    unsigned char value = (unsigned char)(pixels[column] & 0xff);
    if (plane == GV_IME_PLANE_SRC) {
      src_plane[row][column] = value;
    } else {
      ref_plane[row][column] = value;
    }
  }
}

int gv_ime_model_lambda(int qp) { return lambda_table[clamp_int(qp, 0, 51)]; }

/* length of the se(v) code, H.264 clause 9.1.1 */
int gv_ime_model_se_bits(int value) {
  unsigned code_num = value > 0 ? (unsigned)(2 * value - 1) : (unsigned)(-2 * value);
  unsigned plus_one = code_num + 1;
  int leading = 0;
  while (plus_one > 1) {
    plus_one >>= 1;
    leading++;
  }
  return 2 * leading + 1;
}

/* the reference outside the picture repeats its nearest edge sample */
int gv_ime_model_ref_pixel(int x, int y) {
  return ref_plane[clamp_int(y, 0, pic_height - 1)][clamp_int(x, 0, pic_width - 1)];
}

int gv_ime_model_sad(int mb_x, int mb_y, int x, int y) {
  int sad = 0;
  int row;
  int column;
  for (row = 0; row < 16; row++) {
    for (column = 0; column < 16; column++) {
      int source = src_plane[16 * mb_y + row][16 * mb_x + column];
      int reference = gv_ime_model_ref_pixel(16 * mb_x + x + column, 16 * mb_y + y + row);
      sad += abs_int(source - reference);
    }
  }
  return sad;
}

/* largest of the four 8x8 quadrant SADs of the zero vector */
int gv_ime_model_quad_sad(int mb_x, int mb_y) {
  int largest = 0;
  int quadrant;
  int row;
  int column;
  for (quadrant = 0; quadrant < 4; quadrant++) {
    int left = 16 * mb_x + 8 * (quadrant & 1);
    int top = 16 * mb_y + 8 * (quadrant >> 1);
    int sad = 0;
    for (row = 0; row < 8; row++)
      for (column = 0; column < 8; column++)
        sad += abs_int(src_plane[top + row][left + column] -
                       gv_ime_model_ref_pixel(left + column, top + row));
    if (sad > largest) largest = sad;
  }
  return largest;
}

static int inside_range(int x, int y) {
  return x >= -GV_IME_RANGE_X && x <= GV_IME_RANGE_X && y >= -GV_IME_RANGE_Y &&
         y <= GV_IME_RANGE_Y;
}

static int cost_of(const search_t *search, int x, int y, int sad) {
  int bits = gv_ime_model_se_bits(4 * x - search->mvp_x) + gv_ime_model_se_bits(4 * y - search->mvp_y);
  return sad + search->lambda * bits;
}

static void note_read(search_t *search, int x, int y) {
  if (search->reads < GV_IME_TRACE_MAX) {
    search->trace[2 * search->reads] = x;
    search->trace[2 * search->reads + 1] = y;
  }
  search->reads++;
}

/* one counted candidate: its read, its SAD and its cost */
static int evaluate(search_t *search, int x, int y, int *sad) {
  *sad = gv_ime_model_sad(search->mb_x, search->mb_y, x, y);
  search->count++;
  return cost_of(search, x, y, *sad);
}

/* median prediction, H.264 clause 8.4.1.3, with the substitutions of the unit */
static void predict(const int *args, int *mvp_x, int *mvp_y) {
  neighbour_t a;
  neighbour_t b;
  neighbour_t c;
  neighbour_t d;
  neighbour_t *list[3];
  int ok[3];
  int vx[3];
  int vy[3];
  int ok_count = 0;
  int index;

  *mvp_x = 0;
  *mvp_y = 0;
  a.avail = args[GV_IME_ARG_MB_X] != 0 && args[GV_IME_ARG_MB_ADDR] != args[GV_IME_ARG_SLICE_FIRST];
  a.inter = 1;
  a.mv_x = args[GV_IME_ARG_LEFT_X];
  a.mv_y = args[GV_IME_ARG_LEFT_Y];
  b.avail = args[GV_IME_ARG_B] != 0;
  b.inter = args[GV_IME_ARG_B + 1] != 0;
  b.mv_x = args[GV_IME_ARG_B + 2];
  b.mv_y = args[GV_IME_ARG_B + 3];
  c.avail = args[GV_IME_ARG_C] != 0;
  c.inter = args[GV_IME_ARG_C + 1] != 0;
  c.mv_x = args[GV_IME_ARG_C + 2];
  c.mv_y = args[GV_IME_ARG_C + 3];
  d.avail = args[GV_IME_ARG_D] != 0;
  d.inter = args[GV_IME_ARG_D + 1] != 0;
  d.mv_x = args[GV_IME_ARG_D + 2];
  d.mv_y = args[GV_IME_ARG_D + 3];

  if (!c.avail) c = d;
  if (!b.avail && !c.avail && a.avail) {
    b = a;
    c = a;
  }

  list[0] = &a;
  list[1] = &b;
  list[2] = &c;
  for (index = 0; index < 3; index++) {
    ok[index] = list[index]->avail && list[index]->inter;
    vx[index] = ok[index] ? list[index]->mv_x : 0;
    vy[index] = ok[index] ? list[index]->mv_y : 0;
    ok_count += ok[index];
  }

  if (ok_count == 1) {
    for (index = 0; index < 3; index++) {
      if (ok[index]) {
        *mvp_x = vx[index];
        *mvp_y = vy[index];
      }
    }
  } else {
    *mvp_x = median3(vx[0], vx[1], vx[2]);
    *mvp_y = median3(vy[0], vy[1], vy[2]);
  }
}

/* arithmetic shift written out, so the rounding does not depend on the compiler */
static int round_full_pel(int quarter) {
  int biased = quarter + 2;
  if (biased >= 0) return biased / 4;
  return -((-biased + 3) / 4);
}

void gv_ime_model_mb(const int *args, int *results, int *trace) {
  search_t search;
  int mode = args[GV_IME_ARG_MODE];
  int best_x = 0;
  int best_y = 0;
  int best_cost;
  int best_sad;
  int zero_sad;
  int start_x;
  int start_y;
  int prev_valid = 0;
  int prev_x = 0;
  int prev_y = 0;
  int iterations = 0;
  int hit_bound = 0;
  int skipped_range = 0;
  int index;
  static const int step_x[4] = {0, -1, 1, 0};
  static const int step_y[4] = {-1, 0, 0, 1};

  for (index = 0; index < GV_IME_RESULTS; index++) results[index] = 0;
  for (index = 0; index < 2 * GV_IME_TRACE_MAX; index++) trace[index] = 0;

  if (mode != GV_IME_SEARCH && mode != GV_IME_ZERO_ONLY) return;

  search.mb_x = args[GV_IME_ARG_MB_X];
  search.mb_y = args[GV_IME_ARG_MB_Y];
  search.lambda = gv_ime_model_lambda(args[GV_IME_ARG_QP]);
  search.count = 0;
  search.reads = 0;
  search.ties = 0;
  search.trace = trace;
  predict(args, &search.mvp_x, &search.mvp_y);

  start_x = clamp_int(round_full_pel(search.mvp_x), -GV_IME_RANGE_X, GV_IME_RANGE_X);
  start_y = clamp_int(round_full_pel(search.mvp_y), -GV_IME_RANGE_Y, GV_IME_RANGE_Y);

  /* zero vector */
  note_read(&search, 0, 0);
  best_cost = evaluate(&search, 0, 0, &zero_sad);
  best_sad = zero_sad;
  results[GV_IME_RES_ZERO_COST] = best_cost;
  results[GV_IME_RES_QUAD_SAD] = gv_ime_model_quad_sad(search.mb_x, search.mb_y);

  /* the start candidate is read before the answer in search mode */
  if (mode == GV_IME_SEARCH && (start_x != 0 || start_y != 0)) note_read(&search, start_x, start_y);

  if (mode == GV_IME_SEARCH && !args[GV_IME_ARG_STILL]) {
    if (start_x != 0 || start_y != 0) {
      int sad;
      int cost = evaluate(&search, start_x, start_y, &sad);
      if (cost < best_cost) {
        best_x = start_x;
        best_y = start_y;
        best_cost = cost;
        best_sad = sad;
      } else if (cost == best_cost) {
        search.ties++;
      }
    }

    for (iterations = 1; iterations <= GV_IME_ITER_MAX; iterations++) {
      int centre_x = best_x;
      int centre_y = best_y;
      int step;
      for (step = 0; step < 4; step++) {
        int x = centre_x + step_x[step];
        int y = centre_y + step_y[step];
        if (!inside_range(x, y)) {
          skipped_range++;
          continue;
        }
        if (prev_valid && x == prev_x && y == prev_y) continue;
        note_read(&search, x, y);
        {
          int sad;
          int cost = evaluate(&search, x, y, &sad);
          if (cost < best_cost) {
            best_x = x;
            best_y = y;
            best_cost = cost;
            best_sad = sad;
          } else if (cost == best_cost) {
            search.ties++;
          }
        }
      }
      if (best_x == centre_x && best_y == centre_y) break;
      prev_valid = 1;
      prev_x = centre_x;
      prev_y = centre_y;
    }
    if (iterations > GV_IME_ITER_MAX) {
      iterations = GV_IME_ITER_MAX;
      hit_bound = 1;
    }
  }

  results[GV_IME_RES_ZERO_SAD] = zero_sad;
  results[GV_IME_RES_MV_X] = 4 * best_x;
  results[GV_IME_RES_MV_Y] = 4 * best_y;
  results[GV_IME_RES_COST] = best_cost;
  results[GV_IME_RES_SAD] = best_sad;
  results[GV_IME_RES_MVP_X] = search.mvp_x;
  results[GV_IME_RES_MVP_Y] = search.mvp_y;
  results[GV_IME_RES_CANDIDATES] = search.count;
  results[GV_IME_RES_ITERATIONS] = iterations;
  results[GV_IME_RES_READS] = search.reads;
  results[GV_IME_RES_START_X] = start_x;
  results[GV_IME_RES_START_Y] = start_y;
  results[GV_IME_RES_TIES] = search.ties;
  results[GV_IME_RES_HIT_BOUND] = hit_bound;
  results[GV_IME_RES_SKIPPED_RANGE] = skipped_range;
}
