#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gv_cavlc_model.h"
#include "gv_enc_internal.h"
#include "gv_enc_model.h"
#include "gv_ep_model.h"
#include "gv_fme_model.h"
#include "gv_ime_model.h"
#include "gv_intra_ref.h"
#include "gv_s3_ref.h"

enum {
  SRC_LUMA_BASE = 0x10000000,
  SRC_CHROMA_BASE = 0x14000000,
  RECON_BASE0 = 0x20000000,
  RECON_BASE1 = 0x24000000,
  MMAP_BASE = 0x30000000,
  MMAP_BASE_ALTERNATE = 0x30800000,
  ROI_BASE = 0x31000000,
  RING_BASE = 0x40000000,
  RING_SIZE = 1 << 24,
  MAX_ABORTS = 64
};

typedef struct {
  const char *input;
  const char *stream;
  const char *recon;
  const char *mmap;
  int width;
  int height;
  int frames;
  int qp;
  int idr_period;
  int idr_ratio;
  int cap;
  int still_gain;
  int motion_gain;
  int still_offset;
  int motion_offset;
  int percentile;
  int floor_max;
  uint32_t pre_hist;
  uint32_t pre_cold;
  int no_mmap;
  int mmap_alternate;
  int mmap_fail_pic[MAX_ABORTS];
  int mmap_fail_first[MAX_ABORTS];
  int mmap_fail_rows[MAX_ABORTS];
  int mmap_fails;
  int wake;
  int quiet;
  int abort_pic[MAX_ABORTS];
  int abort_mbs[MAX_ABORTS];
  int abort_replay[MAX_ABORTS];
  int aborts;
  int force_idr_pic[MAX_ABORTS];
  int force_idrs;
  int ring_pic[MAX_ABORTS];
  int ring_free[MAX_ABORTS];
  int ring_limits;
  int skip_pic[MAX_ABORTS];
  int skips;
  int roi_half;
  int replays;
  int rc_enable;
  int rc_target;
  int rc_bucket;
  int bucket_high;
  int scene_threshold;
  int qp_min;
  int qp_max;
  int row_step;
  int rate_step;
  int rate_trace;
  int porch;
  int figure_from;
  int figure_x;
  int figure_y;
  int figure_width;
  int figure_height;
  int figure_step;
  int figure_ellipse;
  int walk;
  int walk_pictures;
  int walk_sway;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: gv_enc_model_main --input FILE.nv12 --size WxH [--frames N] [--qp Q]\n"
          "         [--idr-period N] [--idr-ratio N] [--cap BYTES] [--stream OUT.264]\n"
          "         [--recon OUT.yuv] [--mmap OUT.bin]\n"
          "         [--pre STILL_GAIN,MOTION_GAIN,STILL_OFFSET,MOTION_OFFSET]\n"
          "         [--floor PERCENTILE,FLOOR_MAX] [--wake N] [--abort PIC:MBS]\n"
          "         [--hist LEVEL_GAIN,LEVEL_STEP,EXPLAIN,LEVEL_OFFSET] [--cold COLD_GAIN,COLD_OFFSET]\n"
          "         [--no-mmap] [--mmap-alternate] [--mmap-read-error PIC:FIRST_ROW,ROWS]\n"
          "         [--abort-at-replay PIC:MBS] [--idr PIC]\n"
          "         [--ring-free PIC:BYTES] [--skip-next PIC] [--roi-half] [--replays] [--quiet]\n"
          "         [--rc TARGET,BUCKET,BUCKET_HIGH,SCENE_THRESHOLD] [--qp-limits MIN,MAX,STEP]\n"
          "         [--rate-check STEP_PIC] [--rate-trace]\n"
          "         [--porch] [--figure FROM,X,Y,WIDTH,HEIGHT,STEP]\n"
          "         [--ellipse FROM,X,Y,WIDTH,HEIGHT,STEP]\n"
          "         [--walk FROM,X,Y,WIDTH,HEIGHT,STEP,WALK,SWAY]\n"
          "       gv_enc_model_main --selftest [TRIALS]\n");
  exit(2);
}

/* cross-checks of the whole model's search and refinement against the unit models */

static unsigned rand_state = 12345;

static unsigned next_rand(void) {
  rand_state ^= rand_state << 13;
  rand_state ^= rand_state >> 17;
  rand_state ^= rand_state << 5;
  return rand_state;
}

static int rand_range(int low, int high) {
  return low + (int)(next_rand() % (unsigned)(high - low + 1));
}

static void random_nbr(int *field, int range) {
  field[0] = (int)(next_rand() % 4 != 0);
  field[1] = (int)(next_rand() % 3 != 0);
  field[2] = rand_range(-range, range);
  field[3] = rand_range(-range, range);
}

static int check_ime(int trials) {
  int errors = 0;
  gv_enc_pic_t ref = {0};
  gv_enc_pic_t src = {0};
  int row[GV_IME_MAX_WIDTH];

  for (int trial = 0; trial < trials; trial++) {
    int width = 16 * rand_range(4, 16);
    int height = 16 * rand_range(2, 8);
    int style = rand_range(0, 2);
    int shift_x = rand_range(-20, 20);
    int shift_y = rand_range(-12, 12);
    gv_enc_pic_alloc(&ref, width, height);
    gv_enc_pic_alloc(&src, width, height);
    gv_ime_model_size(width, height);
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        int value = style == 0 ? (int)(next_rand() & 255)
                               : 128 + ((x * 5 + y * 3) % 90) - 45 + (int)(next_rand() % 7) - 3;
        ref.plane[0][y * width + x] = (uint8_t)(value < 0 ? 0 : (value > 255 ? 255 : value));
      }
    }
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        int value =
            style == 2 ? gv_enc_luma_at(&ref, x - shift_x, y - shift_y) + (int)(next_rand() % 5) - 2
                       : gv_enc_luma_at(&ref, x + 1, y) + (int)(next_rand() % 9) - 4;
        src.plane[0][y * width + x] = (uint8_t)(value < 0 ? 0 : (value > 255 ? 255 : value));
      }
    }
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < GV_IME_MAX_WIDTH; x++)
        row[x] = x < width ? ref.plane[0][y * width + x] : 0;
      gv_ime_model_row(GV_IME_PLANE_REF, y, row);
      for (int x = 0; x < GV_IME_MAX_WIDTH; x++)
        row[x] = x < width ? src.plane[0][y * width + x] : 0;
      gv_ime_model_row(GV_IME_PLANE_SRC, y, row);
    }

    for (int mb = 0; mb < 20; mb++) {
      int args[GV_IME_ARGS];
      int expected[GV_IME_RESULTS];
      int seen[GV_IME_RESULTS];
      int trace[2 * GV_IME_TRACE_MAX];
      static const int compared[] = {GV_IME_RES_ZERO_SAD, GV_IME_RES_MV_X,      GV_IME_RES_MV_Y,
                                     GV_IME_RES_COST,     GV_IME_RES_SAD,       GV_IME_RES_MVP_X,
                                     GV_IME_RES_MVP_Y,    GV_IME_RES_CANDIDATES,
                                     GV_IME_RES_QUAD_SAD};
      args[GV_IME_ARG_MB_X] = rand_range(0, width / 16 - 1);
      args[GV_IME_ARG_MB_Y] = rand_range(0, height / 16 - 1);
      args[GV_IME_ARG_MB_ADDR] = args[GV_IME_ARG_MB_Y] * (width / 16) + args[GV_IME_ARG_MB_X];
      args[GV_IME_ARG_SLICE_FIRST] = next_rand() % 4 == 0 ? args[GV_IME_ARG_MB_ADDR] : 0;
      args[GV_IME_ARG_QP] = rand_range(0, 51);
      args[GV_IME_ARG_MODE] = next_rand() % 5 == 0 ? GV_IME_ZERO_ONLY : GV_IME_SEARCH;
      args[GV_IME_ARG_STILL] = next_rand() % 6 == 0;
      args[GV_IME_ARG_LEFT_X] = 4 * rand_range(-61, 61);
      args[GV_IME_ARG_LEFT_Y] = 4 * rand_range(-37, 37);
      random_nbr(&args[GV_IME_ARG_B], 250);
      random_nbr(&args[GV_IME_ARG_C], 250);
      random_nbr(&args[GV_IME_ARG_D], 250);
      gv_ime_model_mb(args, expected, trace);
      gv_enc_ime(&ref, &src, args, seen);
      for (size_t k = 0; k < sizeof(compared) / sizeof(compared[0]); k++) {
        if (expected[compared[k]] != seen[compared[k]]) {
          if (errors < 10)
            fprintf(stderr, "ime trial %d mb %d result %d: unit model %d, whole model %d\n", trial,
                    mb, compared[k], expected[compared[k]], seen[compared[k]]);
          errors++;
        }
      }
    }
  }
  gv_enc_pic_free(&ref);
  gv_enc_pic_free(&src);
  return errors;
}

static int check_fme(int trials) {
  int errors = 0;
  gv_enc_pic_t ref = {0};
  gv_enc_pic_t src = {0};
  uint8_t pred[48][16];

  for (int trial = 0; trial < trials; trial++) {
    int width = 16 * rand_range(4, 16);
    int height = 16 * rand_range(2, 8);
    int kind = rand_range(0, 3);
    gv_fme_model_picture(width, height, kind, trial + 1, rand_range(-40, 40), rand_range(-24, 24));
    gv_enc_pic_alloc(&ref, width, height);
    gv_enc_pic_alloc(&src, width, height);
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        ref.plane[0][y * width + x] = (uint8_t)gv_fme_model_sample(GV_FME_PLANE_LUMA, x, y);
        src.plane[0][y * width + x] = (uint8_t)gv_fme_model_sample(GV_FME_PLANE_SRC, x, y);
      }
    }
    for (int y = 0; y < height / 2; y++) {
      for (int x = 0; x < width / 2; x++) {
        ref.plane[1][y * width / 2 + x] = (uint8_t)gv_fme_model_sample(GV_FME_PLANE_CB, x, y);
        ref.plane[2][y * width / 2 + x] = (uint8_t)gv_fme_model_sample(GV_FME_PLANE_CR, x, y);
      }
    }

    for (int mb = 0; mb < 8; mb++) {
      int args[GV_FME_ARG_COUNT];
      int expected[GV_FME_RES_COUNT];
      int seen[GV_FME_RES_COUNT];
      args[GV_FME_ARG_MB_X] = rand_range(0, width / 16 - 1);
      args[GV_FME_ARG_MB_Y] = rand_range(0, height / 16 - 1);
      args[GV_FME_ARG_QP] = rand_range(0, 51);
      args[GV_FME_ARG_WORK] = next_rand() % 5 == 0 ? rand_range(1, 2) : GV_FME_WORK_REFINE;
      args[GV_FME_ARG_IME_X] = 4 * rand_range(-61, 61);
      args[GV_FME_ARG_IME_Y] = 4 * rand_range(-37, 37);
      for (int n = 0; n < 4; n++) random_nbr(&args[GV_FME_ARG_NBR + 4 * n], 240);
      gv_fme_model_mb(args, expected);
      gv_enc_fme(&ref, &src, args, seen, pred);
      for (int k = 0; k < GV_FME_RES_COUNT; k++) {
        if (expected[k] != seen[k]) {
          if (errors < 10)
            fprintf(stderr, "fme trial %d mb %d result %d: unit model %d, whole model %d\n", trial,
                    mb, k, expected[k], seen[k]);
          errors++;
        }
      }
      for (int word = 0; word < 48; word++) {
        for (int sample = 0; sample < 16; sample++) {
          if (gv_fme_model_pred(word, sample) != pred[word][sample]) {
            if (errors < 10)
              fprintf(stderr, "fme trial %d mb %d word %d sample %d differs\n", trial, mb, word,
                      sample);
            errors++;
          }
        }
      }
    }
  }
  gv_enc_pic_free(&ref);
  gv_enc_pic_free(&src);
  return errors;
}

static int check_intra(int trials) {
  int errors = 0;
  gv_enc_pic_t src = {0};
  gv_enc_pic_t rec = {0};

  for (int trial = 0; trial < trials; trial++) {
    int width = 16 * rand_range(4, 16);
    int height = 16 * rand_range(2, 8);
    int mb_cols = width / 16;
    gv_intra_ref_picture(width, height, rand_range(0, 4), trial + 1);
    gv_enc_pic_alloc(&src, width, height);
    gv_enc_pic_alloc(&rec, width, height);
    for (int plane = 0; plane < 3; plane++) {
      int w = plane ? width / 2 : width;
      for (int y = 0; y < (plane ? height / 2 : height); y++) {
        for (int x = 0; x < w; x++) {
          src.plane[plane][y * w + x] = (uint8_t)gv_intra_ref_sample(GV_INTRA_SRC_Y + plane, x, y);
          rec.plane[plane][y * w + x] = (uint8_t)gv_intra_ref_sample(GV_INTRA_REC_Y + plane, x, y);
        }
      }
    }

    for (int mb = 0; mb < 16; mb++) {
      int mb_x = rand_range(0, mb_cols - 1);
      int mb_y = rand_range(0, height / 16 - 1);
      int mb_addr = mb_y * mb_cols + mb_x;
      int slice_first = next_rand() % 3 == 0 ? rand_range(0, mb_addr) : 0;
      int qp = rand_range(0, 51);
      int i16_mode = 0;
      int chroma_mode = 0;
      gv_intra_ref_mb(mb_addr, mb_x, mb_y, slice_first, mb_cols, qp, GV_INTRA_PIC_IDR, 0, 0, 0);
      int satd16 = gv_enc_intra_choice(
          &src, &rec, mb_x, mb_y, mb_x > 0 && mb_addr - 1 >= slice_first,
          mb_y > 0 && mb_addr - mb_cols >= slice_first,
          mb_x > 0 && mb_y > 0 && mb_addr - mb_cols - 1 >= slice_first, &i16_mode, &chroma_mode);
      int intra_cost = satd16 + 8 * gv_ime_model_lambda(qp);
      if (satd16 != gv_intra_ref_res(GV_INTRA_RES_SATD16) ||
          intra_cost != gv_intra_ref_res(GV_INTRA_RES_INTRA_COST) ||
          i16_mode != gv_intra_ref_res(GV_INTRA_RES_I16_MODE) ||
          chroma_mode != gv_intra_ref_res(GV_INTRA_RES_CHROMA_MODE)) {
        if (errors < 10)
          fprintf(stderr, "intra trial %d mb %d: modes %d %d satd %d, reference %d %d %d\n", trial,
                  mb_addr, i16_mode, chroma_mode, satd16, gv_intra_ref_res(GV_INTRA_RES_I16_MODE),
                  gv_intra_ref_res(GV_INTRA_RES_CHROMA_MODE),
                  gv_intra_ref_res(GV_INTRA_RES_SATD16));
        errors++;
      }
    }
  }
  gv_enc_pic_free(&src);
  gv_enc_pic_free(&rec);
  return errors;
}

static int check_residual(int trials) {
  static gv_enc_mb_t mb;
  int errors = 0;
  int src[384];
  int pred[384];
  int levels[GV_LVL_SIZE];
  int recon[384];
  int totals[27];
  int cbp[2];
  int nz[16];

  for (int trial = 0; trial < trials; trial++) {
    int intra16 = next_rand() & 1;
    int style = rand_range(0, 3);
    mb.qp = rand_range(0, 51);
    for (int k = 0; k < 384; k++) {
      int base = (int)(next_rand() & 255);
      src[k] = base;
      if (style == 0) pred[k] = (int)(next_rand() & 255);
      if (style == 1) {
        int near = base + rand_range(-6, 6);
        pred[k] = near < 0 ? 0 : (near > 255 ? 255 : near);
      }
      if (style == 2) pred[k] = ((k + k / 16) & 1) ? 0 : 255;
      if (style == 3) pred[k] = base;
      if (style == 2) src[k] = 255 - pred[k];
    }
    gv_s3_ref_mb(intra16 ? GV_S3_KIND_I16 : GV_S3_KIND_INTER, mb.qp, src, pred, levels, recon,
                 totals, cbp, nz);
    gv_enc_residual(&mb, intra16, src, pred);
    int differ = mb.cbp_luma != cbp[0] || mb.cbp_chroma != cbp[1];
    for (int k = 0; k < GV_LVL_SIZE; k++) differ |= mb.lvl[k] != levels[k];
    for (int k = 0; k < 256; k++) differ |= mb.luma[k >> 4][k & 15] != recon[k];
    for (int k = 0; k < 128; k++)
      differ |= mb.chroma[k >> 6][(k >> 3) & 7][k & 7] != recon[256 + k];
    for (int k = 0; k < 16 && !intra16; k++) differ |= ((mb.nz >> k) & 1) != nz[k];
    if (differ) {
      if (errors < 10)
        fprintf(stderr, "residual trial %d (%s, qp %d) differs from the S3 reference\n", trial,
                intra16 ? "I16x16" : "inter", mb.qp);
      errors++;
    }
  }
  return errors;
}

/* the Rate rules on values worked out by hand */
static int check_rate_rules(void) {
  gv_enc_params_t prm;
  gv_model_state_t start;
  gv_model_state_t after;
  gv_enc_rc_t rc;
  gv_enc_rc_table_t table;
  gv_enc_rc_result_t result;
  int errors = 0;

  memset(&table, 0, sizeof(table));
  memset(&prm, 0, sizeof(prm));
  memset(&start, 0, sizeof(start));
  prm.rc_enable = 1;
  prm.mb_cols = 11;
  prm.mb_rows = 9;
  prm.mb_count = 99;
  prm.qp = 20;
  prm.qp_max = 51;
  prm.row_step = 2;
  prm.rc_target = 1000;
  prm.rc_idr_ratio = 8;
  prm.rc_bucket = 2800;
  prm.bucket_high = 50;
  prm.scene_threshold = 2000;
  start.ref_valid = 1;
  start.pics_since_idr = 3;
  start.qp6 = 181;
  start.bucket_level = 1240;
  start.prev_sad_sum = 100000;

  /* Te 1000 - 31, units of 1 bit, QP 30 and a sixth: row 5 at 31; IDR target twice T */
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_IDR, 1);
  errors += rc.target != 2000 || rc.budget != 16000;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  errors += rc.effective_target != 969 || rc.target != 969 || rc.unit != 0 ||
            rc.budget != 7752 || rc.minimum != 969 || rc.pic_qp != 30 || rc.fraction != 1 ||
            rc.planned[4] != 30 || rc.planned[5] != 31 || rc.lag != 1 || rc.column != 4;

  /* flat table of 78 bits a MB; 2,400 bits at MB 4: Pc 405, Pt 486, Pu 6,864, Z1 5,716,314 and
     V1 23,124,816, halved, V / Z 4.05 gives +6, held to Step 2 above row 0; H[0] of the spare
     bank is 2400 * 31530 >> 15 */
  gv_enc_rc_mb(&rc, &prm, 4, 2400, 5, 0);
  errors += rc.shaped || rc.head[0] != 390 || rc.whole[0] != 858 || rc.offsets[1] != 6 ||
            rc.row_qp[1] != 32 || table.bank[1].head[0] != 2309;

  /* the budget spent by MB 15: +7, held to Step 2 above row 1 */
  gv_enc_rc_mb(&rc, &prm, 15, 7752, 16, 0);
  errors += rc.offsets[2] != 7 || rc.row_qp[2] != 34;

  /* 100 bits by MB 4: V / Z 0.73 gives -1, and 0 while 3 of the 5 MBs counted are still */
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  gv_enc_rc_mb(&rc, &prm, 4, 100, 5, 2);
  errors += rc.row_qp[1] != 29;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  gv_enc_rc_mb(&rc, &prm, 4, 100, 5, 3);
  errors += rc.row_qp[1] != 30;

  /* a table in use taken at 187 sixths: its H[0] of 1000 is 1259 at 181, and the picture's own
     2309 is written as their mean */
  table.valid = 1;
  table.rows = 9;
  table.cols = 11;
  table.q6 = 187;
  table.bank[0].head[0] = 1000;
  for (int r = 0; r < 9; r++) table.bank[0].row[r] = 858;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  gv_enc_rc_mb(&rc, &prm, 4, 2400, 5, 0);
  errors += !rc.shaped || rc.head[0] != 1000 || table.bank[1].head[0] != 1784;
  table.valid = 0;

  /* narrow pictures decide two rows ahead */
  prm.mb_cols = 4;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  errors += rc.lag != 2 || rc.column != 1;
  prm.mb_cols = 11;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P_SKIP, 1);
  errors += rc.planned[5] != 30 || rc.row_qp[5] != 30;

  /* a complete P picture of 1,200 bytes coded at 30 and 8 rows of 32: bucket 1,440 over 50%,
     mean 3441 div 18 = 191 sixths, size term 9 log2(1200 / 969) = +3 */
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  for (int r = 1; r < 9; r++) rc.row_qp[r] = 32;
  result.pic_type = GV_MODEL_PIC_P;
  result.complete = 1;
  result.bytes = 1200;
  result.analysed = 1;
  result.sad_sum = 110000;
  result.counted = 99;
  result.still = 10;
  after = start;
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += after.bucket_level != 1440 || !after.skip_next || after.scene_change ||
            after.qp6 != 194 || after.prev_still || !table.valid || table.in_use != 1 ||
            table.q6 != 181 || table.rows != 9 || table.cols != 11;

  /* 300 bytes: -15 sixths to 176, held at 181 by a mostly still picture, which drops the table */
  result.bytes = 300;
  after = start;
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += after.qp6 != 176 || after.skip_next;
  result.still = 50;
  after = start;
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += after.qp6 != 181 || !after.prev_still || table.valid;

  /* a SAD change of 200,000 over 99 MBs holds the loop and the table, and the picture after it
     moves them */
  table.valid = 1;
  result.sad_sum = 300000;
  result.still = 10;
  after = start;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += !after.scene_change || after.qp6 != 181 || table.in_use != 1;
  start.scene_change = 1;
  after = start;
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += !after.scene_change || after.qp6 != 166 || table.in_use != 0;
  start.scene_change = 0;

  /* early close, IDR pictures and the first picture of a stream */
  result.complete = 0;
  after = start;
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += after.qp6 != 181 || after.skip_next || after.scene_change || table.in_use != 0;
  result.complete = 1;
  result.pic_type = GV_MODEL_PIC_IDR;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_IDR, 1);
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += after.qp6 != 181 || after.skip_next || !table.valid;
  start.ref_valid = 0;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_IDR, 0);
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += rc.q6 != 120 || after.qp6 != 120 || table.valid;
  start.ref_valid = 1;

  /* rate control off */
  prm.rc_enable = 0;
  start.skip_next = 1;
  start.prev_still = 1;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P_SKIP, 1);
  after = start;
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += rc.pic_qp != 20 || after.qp6 != 120 || after.bucket_level != 1240 ||
            after.skip_next || after.prev_still;
  prm.rc_enable = 1;
  start.skip_next = 0;
  start.prev_still = 0;

  /* a bucket over half full lowers the target by a 32nd at most: 1000 - min(300, 31) */
  start.bucket_level = 2400;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  errors += rc.effective_target != 969 || rc.budget != 7752;
  start.bucket_level = 1240;

  /* two rows at 30 plan no row at 31 for qp6 181, and the loop takes the sixth back: mean
     (720 + 4) div 4 = 181 at the target */
  prm.mb_rows = 2;
  prm.mb_count = 22;
  table.valid = 0;
  gv_enc_rc_start(&rc, &table, &prm, &start, GV_MODEL_PIC_P, 1);
  result.pic_type = GV_MODEL_PIC_P;
  result.bytes = 969;
  result.counted = 22;
  result.still = 0;
  result.sad_sum = 100000;
  after = start;
  gv_enc_rc_finish(&rc, &prm, &start, &result, &after);
  errors += rc.planned[1] != 30 || after.qp6 != 181;
  return errors;
}

/* the history rules on a 64x64 picture whose only changed MB is (1, 1), with a floor of 0, so
   that the picture threshold is PRE_MOTION_OFFSET and the cold threshold COLD_OFFSET */

enum { HIST_SIZE = 64, HIST_PITCH = 16, HIST_MAP = HIST_PITCH * 4, HIST_MB = 5 };

typedef struct {
  gv_model_stream_t *stream;
  gv_model_job_t job;
  gv_model_out_t out;
  uint8_t ref_luma[HIST_SIZE * HIST_SIZE];
  uint8_t ref_chroma[HIST_SIZE * HIST_SIZE / 2];
  uint8_t src_luma[HIST_SIZE * HIST_SIZE];
  uint8_t old_map[HIST_MAP];
  int status;
} hist_case_t;

/* MB (1, 1) of the source is the reference plus offset, or with a shift the reference's ramp
   moved by shift pixels; every other MB equals the reference, which is flat without a shift, so
   that no vector explains an offset */
static void hist_start(hist_case_t *c, int shift, int offset, int hist, int prev_base) {
  gv_model_state_t state;
  memset(c->ref_chroma, 128, sizeof(c->ref_chroma));
  for (int y = 0; y < HIST_SIZE; y++) {
    for (int x = 0; x < HIST_SIZE; x++) {
      int inside = x >= 16 && x < 32 && y >= 16 && y < 32;
      int ref = shift ? 2 * x + y : 100;
      c->ref_luma[y * HIST_SIZE + x] = (uint8_t)ref;
      c->src_luma[y * HIST_SIZE + x] = (uint8_t)(inside ? ref + 2 * shift + offset : ref);
    }
  }
  if (!c->stream) c->stream = gv_model_stream_new();
  gv_model_stream_set_reference(c->stream, c->ref_luma, c->ref_chroma, HIST_SIZE, HIST_SIZE,
                                HIST_SIZE);
  memset(&state, 0, sizeof(state));
  state.ref_valid = 1;
  state.qp6 = 168;
  state.ref_width = HIST_SIZE;
  state.ref_height = HIST_SIZE;
  state.ref_recon_stride = HIST_SIZE;
  state.ref_recon_base0 = RECON_BASE0;
  state.ref_recon_base1 = RECON_BASE1;
  state.mmap_hist = hist;
  state.mmap_prev = (uint32_t)prev_base;
  gv_model_stream_set_state(c->stream, &state);

  memset(&c->job, 0, sizeof(c->job));
  c->job.size = HIST_SIZE | HIST_SIZE << 16;
  c->job.src_stride = HIST_SIZE;
  c->job.recon_stride = HIST_SIZE;
  c->job.recon_base0 = RECON_BASE0;
  c->job.recon_base1 = RECON_BASE1;
  c->job.mmap_base = MMAP_BASE;
  c->job.ring_base = RING_BASE;
  c->job.ring_size = RING_SIZE;
  c->job.mode = 1;
  c->job.qp_limits = 51 << 8;
  c->job.pre_gain = 0x2020;
  c->job.pre_still_offset = 256;
  c->job.pre_motion_offset = 512;
  c->job.pre_floor = 32 | 2048u << 16;
  c->job.pre_hist = GV_MODEL_PRE_HIST_RESET;
  c->job.pre_cold = GV_MODEL_PRE_COLD_RESET;
  c->job.rc_idr = GV_MODEL_RC_IDR_RESET;
  c->job.job_src_luma = SRC_LUMA_BASE;
  c->job.job_src_chroma = SRC_CHROMA_BASE;
  c->job.job_ctrl = 28 << 8;
  c->job.src_luma = c->src_luma;
  c->job.src_chroma = c->ref_chroma;
  c->job.abort_after = -1;
  c->job.mmap_prev = c->old_map;
  memset(c->old_map, 0, sizeof(c->old_map));
}

static int hist_run(hist_case_t *c) {
  c->status = gv_model_encode(c->stream, &c->job, &c->out);
  return c->status;
}

static int hist_expect(const char *what, int seen, int expected) {
  if (seen == expected) return 0;
  printf("selftest: history, %s is %d, expected %d\n", what, seen, expected);
  return 1;
}

static int count_flags(const gv_model_out_t *out, int flag) {
  int count = 0;
  for (int m = 0; m < out->mb_count; m++) count += (out->mbs[m].flags & flag) != 0;
  return count;
}

/* An IDR picture after a change of width, RECON_STRIDE or RECON_BASE1 is not analysed: no map
   byte, no counts, FLOOR_MAX as the floor, MMAP_HIST clear and no scene change under rate
   control, where a SAD sum of 0 against 5,000 would be one. The P picture after it has no
   history, and MB (1, 1) with SAD 5,120 lies between the cold threshold of a floor of 64, which
   the SADs of 0 would have given, and that of FLOOR_MAX, 2,048 x 3 + 2,048. A forced IDR picture
   of the same geometry is still analysed. */
static int check_geometry_change(hist_case_t *c) {
  gv_model_state_t state;
  int errors = 0;
  for (int change = 0; change < 3; change++) {
    hist_start(c, 0, 20, 1, MMAP_BASE + HIST_MAP);
    c->job.mode = 1 | 4;
    c->job.rc_target = 1000;
    c->job.rc_bucket = 8000;
    c->job.rc_ctrl = 80 | 100 << 16;
    gv_model_stream_get_state(c->stream, &state);
    if (change == 0) state.ref_width = HIST_SIZE - 2;
    if (change == 1) state.ref_recon_stride = HIST_SIZE + 16;
    if (change == 2) state.ref_recon_base1 = RECON_BASE1 + 0x100000;
    state.prev_sad_sum = 5000;
    state.pics_since_idr = 3;
    gv_model_stream_set_state(c->stream, &state);
    hist_run(c);
    gv_model_stream_get_state(c->stream, &state);
    errors += hist_expect("picture type after a geometry change", c->out.pic_type,
                          GV_MODEL_PIC_IDR);
    errors += hist_expect("history after a geometry change", c->out.mmap_history, 0);
    errors += hist_expect("analysed MBs after a geometry change",
                          count_flags(&c->out, GV_MODEL_MB_ANALYSED), 0);
    for (int k = 0; k < HIST_MAP; k++)
      errors += hist_expect("map byte after a geometry change", c->out.mmap_written[k], 0);
    errors += hist_expect("NOISE_FLOOR after a geometry change", (int)c->out.noise_floor, 2048);
    errors += hist_expect("SAD sum after a geometry change", (int)state.prev_sad_sum, 5000);
    errors += hist_expect("scene change after a geometry change", state.scene_change, 0);
    errors += hist_expect("STATE.MMAP_HIST after a geometry change",
                          (int)(c->out.state >> 4) & 1, 0);
    errors += hist_expect("MMAP_PREV after a geometry change",
                          (int)(c->out.mmap_prev - MMAP_BASE), 0);

    gv_model_stream_set_reference(c->stream, c->ref_luma, c->ref_chroma, HIST_SIZE, HIST_SIZE,
                                  HIST_SIZE);
    hist_run(c);
    errors += hist_expect("picture type after the resized IDR picture", c->out.pic_type,
                          GV_MODEL_PIC_P);
    errors += hist_expect("history after the resized IDR picture", c->out.mmap_history, 0);
    errors += hist_expect("MBs with history after the resized IDR picture",
                          count_flags(&c->out, GV_MODEL_MB_HISTORY), 0);
    errors += hist_expect("byte after the resized IDR picture",
                          c->out.mmap[HIST_PITCH + 1] & 0xf9, 20 << 3);
  }

  hist_start(c, 0, 10, 1, MMAP_BASE);
  c->job.job_ctrl |= 2;
  hist_run(c);
  errors += hist_expect("picture type of a forced IDR picture", c->out.pic_type, GV_MODEL_PIC_IDR);
  errors += hist_expect("history of a forced IDR picture", c->out.mmap_history, 1);
  errors += hist_expect("analysed MBs of a forced IDR picture",
                        count_flags(&c->out, GV_MODEL_MB_ANALYSED), 16);
  errors += hist_expect("NOISE_FLOOR after a forced IDR picture", (int)c->out.noise_floor, 64);
  errors += hist_expect("STATE.MMAP_HIST after a forced IDR picture",
                        (int)(c->out.state >> 4) & 1, 1);
  return errors;
}

static int check_history_rules(void) {
  hist_case_t c;
  gv_model_state_t state;
  int errors = 0;
  memset(&c, 0, sizeof(c));

  /* level 4: level threshold (1,152 x 0x18 >> 4) + 768 = 2,496, above 9 x 256 and below
     10 x 256; no vector explains the change, so the level rises by one step */
  hist_start(&c, 0, 10, 1, MMAP_BASE);
  c.old_map[HIST_PITCH + 1] = 4 << 3;
  hist_run(&c);
  errors += hist_expect("history of an in-place map", c.out.mmap_history, 1);
  errors += hist_expect("byte above the level threshold", c.out.mmap[HIST_PITCH + 1] & 0xf9,
                        1 | 5 << 3);
  errors += hist_expect("STATE.MMAP_HIST", (int)(c.out.state >> 4) & 1, 1);
  hist_start(&c, 0, 9, 1, MMAP_BASE);
  c.old_map[HIST_PITCH + 1] = 4 << 3;
  hist_run(&c);
  errors += hist_expect("byte below the level threshold", c.out.mmap[HIST_PITCH + 1] & 0xf9,
                        5 << 3);

  /* level 20 falls at once to the SAD level, also when a vector explains the change */
  hist_start(&c, 0, 10, 1, MMAP_BASE);
  c.old_map[HIST_PITCH + 1] = 20 << 3;
  hist_run(&c);
  errors += hist_expect("falling level", c.out.mmap[HIST_PITCH + 1] >> 3, 10);
  hist_start(&c, 2, 0, 1, MMAP_BASE);
  c.old_map[HIST_PITCH + 1] = 20 << 3;
  hist_run(&c);
  errors += hist_expect("falling explained level", c.out.mmap[HIST_PITCH + 1] >> 3, 4);

  /* a ramp moved by 2 pixels: SAD 1,024 at the zero vector and 0 at the best vector, explained,
     so level 1 stays */
  hist_start(&c, 2, 0, 1, MMAP_BASE);
  c.old_map[HIST_PITCH + 1] = 1 << 3;
  hist_run(&c);
  errors += hist_expect("explained level", c.out.mmap[HIST_PITCH + 1] >> 3, 1);

  /* without history the cold threshold 2,048 decides, a moving MB starts from level 0 and any
     other from its SAD level */
  hist_start(&c, 0, 9, 0, MMAP_BASE);
  c.old_map[HIST_PITCH + 1] = 20 << 3;
  hist_run(&c);
  errors += hist_expect("history without MMAP_HIST", c.out.mmap_history, 0);
  errors += hist_expect("cold moving byte", c.out.mmap[HIST_PITCH + 1] & 0xf9, 1);
  hist_start(&c, 0, 8, 0, MMAP_BASE);
  hist_run(&c);
  errors += hist_expect("cold byte at the threshold", c.out.mmap[HIST_PITCH + 1] & 0xf9, 8 << 3);

  /* validity: overlapping unequal maps, disjoint maps, another size, MMAP_EN clear */
  hist_start(&c, 0, 10, 1, MMAP_BASE + HIST_MAP - 16);
  hist_run(&c);
  errors += hist_expect("history of overlapping maps", c.out.mmap_history, 0);
  hist_start(&c, 0, 10, 1, MMAP_BASE + HIST_MAP);
  hist_run(&c);
  errors += hist_expect("history of disjoint maps", c.out.mmap_history, 1);
  errors += hist_expect("MMAP_PREV", (int)(c.out.mmap_prev - MMAP_BASE), 0);
  errors += check_geometry_change(&c);
  hist_start(&c, 0, 10, 1, MMAP_BASE);
  c.job.mode = 0;
  hist_run(&c);
  errors += hist_expect("history with MMAP_EN clear", c.out.mmap_history, 0);
  errors += hist_expect("map bytes with MMAP_EN clear", c.out.mmap_written[0], 0);
  errors += hist_expect("STATE.MMAP_HIST after MMAP_EN clear", (int)(c.out.state >> 4) & 1, 0);

  /* a map write error leaves no history, a skip-only picture and RING_NO_ROOM leave it alone */
  hist_start(&c, 0, 10, 1, MMAP_BASE);
  c.job.mmap_write_error = 1;
  hist_run(&c);
  errors += hist_expect("history before a map write error", c.out.mmap_history, 1);
  errors += hist_expect("STATE.MMAP_HIST after a map write error", (int)(c.out.state >> 4) & 1, 0);
  for (int hist = 0; hist < 2; hist++) {
    hist_start(&c, 0, 10, hist, MMAP_BASE + HIST_MAP);
    gv_model_stream_get_state(c.stream, &state);
    state.skip_next = 1;
    gv_model_stream_set_state(c.stream, &state);
    hist_run(&c);
    errors += hist_expect("history of a skip-only picture", c.out.mmap_history, 0);
    errors += hist_expect("STATE.MMAP_HIST after a skip-only picture",
                          (int)(c.out.state >> 4) & 1, hist);
    errors += hist_expect("MMAP_PREV after a skip-only picture",
                          (int)(c.out.mmap_prev - MMAP_BASE), HIST_MAP);
    errors += hist_expect("map bytes of a skip-only picture", c.out.mmap_written[0], 0);
  }

  /* the P picture after the skip-only picture reads the map at the MMAP_PREV it kept */
  c.job.mmap_base = MMAP_BASE + HIST_MAP;
  c.old_map[HIST_PITCH + 1] = 4 << 3;
  hist_run(&c);
  errors += hist_expect("history after a skip-only picture", c.out.mmap_history, 1);
  errors += hist_expect("byte after a skip-only picture", c.out.mmap[HIST_PITCH + 1] & 0xf9,
                        1 | 5 << 3);
  hist_start(&c, 0, 10, 1, MMAP_BASE + HIST_MAP);
  c.job.ring_rdptr = 0;
  c.job.ring_wrptr = RING_SIZE - 100;
  errors += hist_expect("status with no ring room", hist_run(&c), GV_MODEL_STATUS_RING_NO_ROOM);
  gv_model_stream_get_state(c.stream, &state);
  errors += hist_expect("MMAP_HIST after RING_NO_ROOM", state.mmap_hist, 1);
  errors += hist_expect("MMAP_PREV after RING_NO_ROOM", (int)(state.mmap_prev - MMAP_BASE),
                        HIST_MAP);
  gv_model_stream_reset(c.stream);
  gv_model_stream_get_state(c.stream, &state);
  errors += hist_expect("MMAP_HIST after RESET_STATE", state.mmap_hist, 0);

  /* a read error on map row 1 decides that row cold, without fillers and without a damaged
     reference */
  hist_start(&c, 0, 9, 1, MMAP_BASE);
  c.old_map[HIST_PITCH + 1] = 20 << 3;
  c.job.mmap_read_failed.first = 1;
  c.job.mmap_read_failed.count = 1;
  errors += hist_expect("status of a map read error", hist_run(&c), GV_MODEL_STATUS_READ_ERROR);
  errors += hist_expect("fillers of a map read error", c.out.fillers, 0);
  errors += hist_expect("REF_DAMAGED after a map read error", (int)(c.out.state >> 2) & 1, 0);
  errors += hist_expect("STATE.MMAP_HIST after a map read error", (int)(c.out.state >> 4) & 1, 1);
  errors += hist_expect("byte in a failed row", c.out.mmap[HIST_PITCH + 1] & 0xf9, 1);

  /* an abort after MB 5: every later MB carries its old level, ROI and P_Skip bits */
  hist_start(&c, 0, 10, 1, MMAP_BASE);
  for (int k = 0; k < HIST_MAP; k++) c.old_map[k] = (uint8_t)((k % 32) << 3 | 1);
  c.job.abort_after = HIST_MB;
  errors += hist_expect("status of an abort", hist_run(&c), GV_MODEL_STATUS_ABORTED);
  for (int m = HIST_MB; m < 16; m++) {
    int at = (m / 4) * HIST_PITCH + m % 4;
    errors += hist_expect("byte of an early close", c.out.mmap[at], ((at % 32) << 3) | 6);
    errors += hist_expect("early close byte written", c.out.mmap_written[at], 1);
  }

  gv_model_stream_free(c.stream);
  return errors;
}

/* early close, ring reserve, 128 MB rows and the ring start, each against a bit string or a
   value worked out from H.264 clauses 7.3.2.1, 7.3.3 and 7.3.4 */

typedef struct {
  uint8_t bytes[64];
  int bits;
} test_bits_t;

static void test_put(test_bits_t *b, unsigned value, int length) {
  for (int i = length - 1; i >= 0; i--) {
    if ((b->bits & 7) == 0) b->bytes[b->bits >> 3] = 0;
    if ((value >> i) & 1) b->bytes[b->bits >> 3] |= (uint8_t)(0x80u >> (b->bits & 7));
    b->bits++;
  }
}

static void test_ue(test_bits_t *b, unsigned value) {
  int length = 0;
  while (((value + 1) >> length) > 1) length++;
  test_put(b, 0, length);
  test_put(b, value + 1, length + 1);
}

static unsigned test_read(const uint8_t *rbsp, int *at, int length) {
  unsigned value = 0;
  for (int i = 0; i < length; i++, (*at)++)
    value = value << 1 | ((rbsp[*at >> 3] >> (7 - (*at & 7))) & 1);
  return value;
}

static unsigned test_read_ue(const uint8_t *rbsp, int *at) {
  int zeros = 0;
  while (!test_read(rbsp, at, 1)) zeros++;
  return (1u << zeros) - 1 + test_read(rbsp, at, zeros);
}

/* NAL unit of a P slice: the header, then optionally one coded MB of ones_bits 1 bits, then the
   closing mb_skip_run when run is not 0 */
static int p_slice_nal(int first_mb, int frame_num, int qp, int ones_bits, int run,
                       uint8_t *nal) {
  test_bits_t b;
  memset(&b, 0, sizeof(b));
  test_ue(&b, (unsigned)first_mb);
  test_ue(&b, 0);
  test_ue(&b, 0);
  test_put(&b, (unsigned)frame_num, 16);
  test_put(&b, 0, 3);
  test_ue(&b, qp >= 26 ? 2u * (unsigned)(qp - 26) - (qp > 26) : 2u * (unsigned)(26 - qp));
  if (ones_bits) {
    test_ue(&b, 0);
    for (int i = 0; i < ones_bits; i++) test_put(&b, 1, 1);
  }
  if (run) test_ue(&b, (unsigned)run);
  test_put(&b, 1, 1);
  while (b.bits & 7) test_put(&b, 0, 1);

  int length = 0;
  int zeros = 0;
  nal[length++] = 0;
  nal[length++] = 0;
  nal[length++] = 0;
  nal[length++] = 1;
  nal[length++] = 0x61;
  for (int k = 0; k < b.bits / 8; k++) {
    if (zeros == 2 && b.bytes[k] <= 3) {
      nal[length++] = 3;
      zeros = 0;
    }
    nal[length++] = b.bytes[k];
    zeros = b.bytes[k] ? 0 : zeros + 1;
  }
  return length;
}

static int value_expect(const char *what, int seen, int expected) {
  if (seen == expected) return 0;
  printf("selftest: %s is %d, expected %d\n", what, seen, expected);
  return 1;
}

static int bytes_expect(const char *what, const uint8_t *seen, int seen_length,
                        const uint8_t *expected, int length) {
  if (seen_length == length && !memcmp(seen, expected, (size_t)length)) return 0;
  printf("selftest: early close, %s: %d bytes, expected %d:", what, seen_length, length);
  for (int k = 0; k < length; k++) printf(" %02x", expected[k]);
  printf("\n");
  return 1;
}

static void writer_setup(gv_enc_writer_t *w, int idr, long long ring_free) {
  memset(w, 0, sizeof(*w));
  w->idr = idr;
  w->mb_cols = 4;
  w->mb_rows = 4;
  w->mb_count = 16;
  w->frame_num = idr ? 0 : 1;
  w->pic_qp = 28;
  w->ring_free = ring_free;
  gv_enc_writer_start(w);
}

/* the writer alone: an open slice of a coded MB of 100 bits at QP 30, with and without skipped
   MBs after it, and no open slice */
static int check_close_bytes(void) {
  static int ones[100];
  gv_enc_writer_t w;
  uint8_t expected[160];
  int length;
  int errors = 0;
  for (int k = 0; k < 100; k++) ones[k] = 1;

  writer_setup(&w, 0, RING_SIZE);
  gv_enc_writer_mb(&w, 0, 0, ones, 100, -1, 30);
  for (int m = 1; m < 5; m++) gv_enc_writer_mb(&w, m, 1, NULL, 0, -1, 30);
  errors += value_expect("close fillers after skipped MBs", gv_enc_writer_close(&w, 5), 11);
  errors += value_expect("close slices after skipped MBs", w.slices, 2);
  length = p_slice_nal(0, 1, 30, 100, 4, expected);
  length += p_slice_nal(5, 1, 28, 0, 11, expected + length);
  errors += bytes_expect("close after skipped MBs", w.out, w.out_size, expected, length);
  gv_enc_writer_release(&w);

  writer_setup(&w, 0, RING_SIZE);
  gv_enc_writer_mb(&w, 0, 0, ones, 100, -1, 30);
  errors += value_expect("close fillers after a coded MB", gv_enc_writer_close(&w, 1), 15);
  errors += value_expect("close slices after a coded MB", w.slices, 2);
  length = p_slice_nal(0, 1, 30, 100, 0, expected);
  length += p_slice_nal(1, 1, 28, 0, 15, expected + length);
  errors += bytes_expect("close after a coded MB", w.out, w.out_size, expected, length);
  gv_enc_writer_release(&w);

  writer_setup(&w, 0, RING_SIZE);
  errors += value_expect("close fillers without a slice", gv_enc_writer_close(&w, 0), 16);
  errors += value_expect("close slices without a slice", w.slices, 1);
  length = p_slice_nal(0, 1, 28, 0, 16, expected);
  errors += bytes_expect("close without a slice", w.out, w.out_size, expected, length);
  gv_enc_writer_release(&w);
  return errors;
}

/* MB 0 with 100 bits of ones fills 16 RBSP bytes without emulation prevention in both slice
   types, so the slice uses 21 bytes. The P slice then closes in 3 bytes (ue(15) and the stop
   bit), a reserve of 99 bytes, and the I slice reserves 96 + 4 x 15 bytes. */
static int check_ring_reserve(void) {
  static int ones[100];
  gv_enc_writer_t w;
  int errors = 0;
  for (int k = 0; k < 100; k++) ones[k] = 1;
  for (int idr = 0; idr < 2; idr++) {
    int fits = idr ? 21 + 156 : 21 + 99;
    int bits = idr ? 99 : 100;
    writer_setup(&w, idr, fits);
    errors += value_expect(idr ? "I slice MB with its reserve" : "P slice MB with its reserve",
                           gv_enc_writer_mb(&w, 0, 0, ones, bits, -1, 28), GV_MODEL_COMMIT_OK);
    gv_enc_writer_release(&w);
    writer_setup(&w, idr, fits - 1);
    errors += value_expect(idr ? "I slice MB a byte short" : "P slice MB a byte short",
                           gv_enc_writer_mb(&w, 0, 0, ones, bits, -1, 28), GV_MODEL_COMMIT_CLOSED);
    gv_enc_writer_release(&w);
  }
  return errors;
}

/* 64x64 pictures on a textured reference close to 128: MBs 0 to 4 equal the reference and are
   P_Skip, the others differ from it. Every MB after an early close in a P or skip-only picture
   must then hold the reference, because every edge of a P_Skip MB with a zero vector and no
   coefficients next to another has a boundary strength of 0. */
static void close_start(hist_case_t *c) {
  hist_start(c, 0, 0, 1, MMAP_BASE);
  for (int y = 0; y < HIST_SIZE; y++)
    for (int x = 0; x < HIST_SIZE; x++) {
      c->ref_luma[y * HIST_SIZE + x] = (uint8_t)(120 + ((x + 2 * y) & 7));
      int changed = (y / 16) * 4 + x / 16 >= HIST_MB;
      int reference = c->ref_luma[y * HIST_SIZE + x];
      c->src_luma[y * HIST_SIZE + x] = (uint8_t)(changed ? 255 - (x ^ y) : reference);
    }
  for (int k = 0; k < HIST_SIZE * HIST_SIZE / 2; k++) c->ref_chroma[k] = (uint8_t)(124 + (k % 5));
  gv_model_stream_set_reference(c->stream, c->ref_luma, c->ref_chroma, HIST_SIZE, HIST_SIZE,
                                HIST_SIZE);
  for (int k = 0; k < HIST_MAP; k++) c->old_map[k] = (uint8_t)((k % 32) << 3);
}

/* MBs from first_mb on must be fillers of the close with QP 28 and hold luma_expected and the
   reference chroma, or with flat set be I16x16 fillers that hold 128 where no committed MB is
   near */
static int close_expect(const char *what, const hist_case_t *c, int first_mb, int flat,
                        const uint8_t *luma_expected) {
  int errors = 0;
  for (int m = first_mb; m < 16; m++) {
    const gv_model_mb_t *mb = &c->out.mbs[m];
    int kind = flat ? GV_MB_I16 : GV_MB_P_SKIP;
    if (mb->kind != kind || mb->qp != 28 || mb->deblock_qp != 28 || mb->mv_x || mb->mv_y ||
        (mb->flags & (GV_MODEL_MB_FILLER | GV_MODEL_MB_COMMITTED)) != GV_MODEL_MB_FILLER) {
      printf("selftest: early close, %s: MB %d is kind %d QP %d/%d vector %d,%d flags %d\n", what,
             m, mb->kind, mb->qp, mb->deblock_qp, mb->mv_x, mb->mv_y, mb->flags);
      errors++;
    }
    if (flat && (m % 4 < 2 || m < 8) && m < 12) continue;
    int bad = 0;
    for (int y = 16 * (m / 4); y < 16 * (m / 4) + 16; y++)
      for (int x = 16 * (m % 4); x < 16 * (m % 4) + 16; x++) {
        int expected = flat ? 128 : luma_expected[y * HIST_SIZE + x];
        bad += c->out.recon_luma[y * HIST_SIZE + x] != expected;
      }
    for (int y = 8 * (m / 4); y < 8 * (m / 4) + 8; y++)
      for (int x = 16 * (m % 4); x < 16 * (m % 4) + 16; x++) {
        int expected = flat ? 128 : c->ref_chroma[y * HIST_SIZE + x];
        bad += c->out.recon_chroma[y * HIST_SIZE + x] != expected;
      }
    if (bad) {
      printf("selftest: early close, %s: %d samples of MB %d differ\n", what, bad, m);
      errors++;
    }
  }
  return errors;
}

static int check_close_recon(void) {
  hist_case_t c;
  gv_model_state_t state;
  uint8_t expected[80];
  uint8_t overlaid[HIST_SIZE * HIST_SIZE];
  int length;
  int errors = 0;
  memset(&c, 0, sizeof(c));

  /* abort after MB 5 of a P picture: two slices of skip runs and the reference, with the motion
     map bytes of the old level, the ROI bit and the P_Skip bit */
  close_start(&c);
  c.job.abort_after = HIST_MB;
  errors += value_expect("status of a P abort", hist_run(&c), GV_MODEL_STATUS_ABORTED);
  errors += value_expect("slices of a P abort", c.out.slices, 2);
  errors += value_expect("fillers of a P abort", c.out.fillers, 11);
  length = p_slice_nal(0, 1, 28, 0, HIST_MB, expected);
  length += p_slice_nal(HIST_MB, 1, 28, 0, 16 - HIST_MB, expected + length);
  errors += bytes_expect("bytes of a P abort", c.out.nal, (int)c.out.bytes, expected, length);
  errors += close_expect("P abort", &c, HIST_MB, 0, c.ref_luma);
  for (int m = HIST_MB; m < 16; m++) {
    int at = (m / 4) * HIST_PITCH + m % 4;
    errors += value_expect("map byte of a P abort", c.out.mmap[at], ((at % 32) << 3) | 6);
  }

  /* the same in a skip-only picture, which writes no map byte */
  close_start(&c);
  gv_model_stream_get_state(c.stream, &state);
  state.skip_next = 1;
  gv_model_stream_set_state(c.stream, &state);
  c.job.abort_after = HIST_MB;
  errors += value_expect("status of a skip-only abort", hist_run(&c), GV_MODEL_STATUS_ABORTED);
  errors += value_expect("type of a skip-only abort", c.out.pic_type, GV_MODEL_PIC_P_SKIP);
  errors += value_expect("slices of a skip-only abort", c.out.slices, 2);
  errors += bytes_expect("bytes of a skip-only abort", c.out.nal, (int)c.out.bytes, expected,
                         length);
  errors += close_expect("skip-only abort", &c, HIST_MB, 0, c.ref_luma);
  errors += value_expect("map byte of a skip-only abort", c.out.mmap_written[HIST_PITCH + 1], 0);

  /* a ring burst that fails twice after MB 5 codes nothing more, and the reconstruction still
     holds the MBs of the close */
  close_start(&c);
  c.job.ring_error = 1;
  c.job.ring_error_after = HIST_MB;
  errors += value_expect("status of a ring error", hist_run(&c), GV_MODEL_STATUS_RING_ERROR);
  errors += value_expect("bytes of a ring error", (int)c.out.bytes, 0);
  errors += value_expect("slices of a ring error", c.out.slices, 1);
  errors += value_expect("fillers of a ring error", c.out.fillers, 0);
  errors += value_expect("MBs of a ring error", c.out.committed_mbs, HIST_MB);
  errors += close_expect("ring error", &c, HIST_MB, 0, c.ref_luma);
  for (int m = HIST_MB; m < 16; m++) {
    int at = (m / 4) * HIST_PITCH + m % 4;
    errors += value_expect("map byte of a ring error", c.out.mmap[at], ((at % 32) << 3) | 6);
  }

  /* failed reference rows 40 and 41 make every MB row a filler row, and the MBs of the close
     take the failed beats there too, because their reads of those rows fail again */
  close_start(&c);
  c.job.ref_luma_failed.first = 40;
  c.job.ref_luma_failed.count = 2;
  for (int k = 0; k < 16; k++) c.job.failed_beat[k] = (uint8_t)(16 * k + 3);
  memcpy(overlaid, c.ref_luma, sizeof(overlaid));
  for (int x = 0; x < HIST_SIZE; x++) {
    overlaid[40 * HIST_SIZE + x] = c.job.failed_beat[x % 16];
    overlaid[41 * HIST_SIZE + x] = c.job.failed_beat[x % 16];
  }
  c.job.abort_after = HIST_MB;
  errors += value_expect("status of an abort after failed reads", hist_run(&c),
                         GV_MODEL_STATUS_ABORTED);
  errors += value_expect("fillers of an abort after failed reads", c.out.fillers, 16);
  errors += close_expect("abort after failed reads", &c, HIST_MB, 0, overlaid);

  /* an IDR picture closed after MB 5: 128 before deblocking, deblocked as intra MBs of QP 28, so
     the edge with committed MB 4 is filtered and MBs 10, 11 and 12 to 15, whose neighbours are
     all fillers, stay 128 */
  close_start(&c);
  c.job.job_ctrl |= 2;
  c.job.abort_after = HIST_MB;
  errors += value_expect("status of an IDR abort", hist_run(&c), GV_MODEL_STATUS_ABORTED);
  errors += value_expect("type of an IDR abort", c.out.pic_type, GV_MODEL_PIC_IDR);
  errors += close_expect("IDR abort", &c, HIST_MB, 1, NULL);
  int filtered = 0;
  for (int y = 16; y < 32; y++) filtered += c.out.recon_luma[y * HIST_SIZE + 16] != 128;
  errors += value_expect("IDR abort edge filtered", filtered > 0, 1);
  for (int m = HIST_MB; m < 16; m++) {
    int at = (m / 4) * HIST_PITCH + m % 4;
    errors += value_expect("map byte of an IDR abort", c.out.mmap[at], ((at % 32) << 3) | 2);
  }

  gv_model_stream_free(c.stream);
  return errors;
}

/* 64x2048 and 64x2034 pictures of 4 x 128 MBs: level 3.1 (the side limit of levels 2.2 and 3
   is 113 MBs), 127 as pic_height_in_map_units_minus1, a bottom crop of 7 for 2034 lines, every
   MB of row 127 coded, and a close inside row 127 */
static int check_tall_picture(void) {
  enum { TALL_WIDTH = 64, TALL_HEIGHT = 2048, TALL_MBS = 512 };
  static uint8_t luma[TALL_WIDTH * TALL_HEIGHT];
  static uint8_t chroma[TALL_WIDTH * TALL_HEIGHT / 2];
  uint8_t expected[32];
  int errors = 0;

  errors += value_expect("level of 4x128 MBs", gv_enc_level_idc(4, 128), 31);
  errors += value_expect("level of 4x113 MBs", gv_enc_level_idc(4, 113), 22);
  errors += value_expect("level of 4x114 MBs", gv_enc_level_idc(4, 114), 31);
  errors += value_expect("level of 160x120 MBs", gv_enc_level_idc(160, 120), 50);
  errors += value_expect("level of 40x30 MBs", gv_enc_level_idc(40, 30), 30);

  for (int y = 0; y < TALL_HEIGHT; y++)
    for (int x = 0; x < TALL_WIDTH; x++) luma[y * TALL_WIDTH + x] = (uint8_t)(x + y / 9);
  memset(chroma, 128, sizeof(chroma));
  for (int height = TALL_HEIGHT; height >= TALL_HEIGHT - 14; height -= 14) {
    gv_model_stream_t *stream = gv_model_stream_new();
    gv_model_job_t job;
    gv_model_out_t out;
    memset(&job, 0, sizeof(job));
    job.size = TALL_WIDTH | (uint32_t)height << 16;
    job.src_stride = TALL_WIDTH;
    job.recon_stride = TALL_WIDTH;
    job.recon_base0 = RECON_BASE0;
    job.recon_base1 = RECON_BASE1;
    job.mmap_base = MMAP_BASE;
    job.ring_base = RING_BASE;
    job.ring_size = RING_SIZE;
    job.mode = 1;
    job.qp_limits = 51 << 8;
    job.pre_hist = GV_MODEL_PRE_HIST_RESET;
    job.pre_cold = GV_MODEL_PRE_COLD_RESET;
    job.rc_idr = GV_MODEL_RC_IDR_RESET;
    job.job_src_luma = SRC_LUMA_BASE;
    job.job_src_chroma = SRC_CHROMA_BASE;
    job.job_ctrl = 28 << 8;
    job.src_luma = luma;
    job.src_chroma = chroma;
    job.abort_after = -1;

    for (int pic = 0; pic < 3; pic++) {
      if (pic == 2) job.abort_after = TALL_MBS - 3;
      int status = gv_model_encode(stream, &job, &out);
      job.ring_wrptr = job.ring_rdptr = out.ring_wrptr;
      errors += value_expect("status of a tall picture", status,
                             pic == 2 ? GV_MODEL_STATUS_ABORTED : GV_MODEL_STATUS_OK);
      errors += value_expect("type of a tall picture", out.pic_type,
                             pic ? GV_MODEL_PIC_P : GV_MODEL_PIC_IDR);
      errors += value_expect("MBs of a tall picture", out.committed_mbs,
                             pic == 2 ? TALL_MBS - 3 : TALL_MBS);
      errors += value_expect("QP of row 127", out.row_qp[127], 28);
      if (pic)
        errors += value_expect("map byte of MB (3, 127)", out.mmap_written[127 * 16 + 3], 1);
      int coded = 0;
      for (int m = 0; m < out.mb_count; m++)
        coded += (out.mbs[m].flags & GV_MODEL_MB_COMMITTED) != 0;
      errors += value_expect("committed MBs of a tall picture", coded, out.committed_mbs);
      if (pic == 0) {
        const uint8_t *sps = &out.nal[5];
        int at = 0;
        errors += value_expect("SPS profile", (int)test_read(sps, &at, 8), 66);
        at += 8;
        errors += value_expect("SPS level", (int)test_read(sps, &at, 8), 31);
        for (int k = 0; k < 4; k++) test_read_ue(sps, &at);
        at++;
        errors += value_expect("SPS width in MBs - 1", (int)test_read_ue(sps, &at), 3);
        errors += value_expect("SPS height in MBs - 1", (int)test_read_ue(sps, &at), 127);
        at += 2;
        int crop = (int)test_read(sps, &at, 1);
        errors += value_expect("SPS crop flag", crop, height != TALL_HEIGHT);
        if (crop) {
          for (int k = 0; k < 3; k++) test_read_ue(sps, &at);
          errors += value_expect("SPS bottom crop", (int)test_read_ue(sps, &at), 7);
        }
      }
      if (pic == 2) {
        int length = p_slice_nal(TALL_MBS - 3, 2, 28, 0, 3, expected);
        errors += bytes_expect("close in row 127", out.nal + out.bytes - length, length, expected,
                               length);
      }
    }
    gv_model_stream_free(stream);
  }
  return errors;
}

/* CPL_RING_START is the write offset without the wrap bit, and RING_WRPTR keeps the wrap bit and
   toggles it when the picture wraps */
static int check_ring_start(void) {
  hist_case_t c;
  int errors = 0;
  memset(&c, 0, sizeof(c));
  hist_start(&c, 0, 0, 0, MMAP_BASE);
  c.job.ring_rdptr = 0x80000000u | 0x120;
  c.job.ring_wrptr = 0x80000000u | 0x120;
  hist_run(&c);
  errors += value_expect("ring start with the wrap bit set", (int)c.out.ring_start, 0x120);
  errors += value_expect("RING_WRPTR with the wrap bit set", (int)(c.out.ring_wrptr - 0x80000000u),
                         0x120 + (int)c.out.bytes);

  hist_start(&c, 0, 0, 0, MMAP_BASE);
  c.job.ring_rdptr = 0x80000000u | (RING_SIZE - 4);
  c.job.ring_wrptr = 0x80000000u | (RING_SIZE - 4);
  hist_run(&c);
  errors += value_expect("ring start before a wrap", (int)c.out.ring_start, RING_SIZE - 4);
  errors += value_expect("RING_WRPTR after a wrap", (int)c.out.ring_wrptr, (int)c.out.bytes - 4);
  gv_model_stream_free(c.stream);
  return errors;
}

static int selftest(int trials) {
  int ime_errors = check_ime(trials);
  int fme_errors = check_fme(trials);
  int intra_errors = check_intra(trials);
  int residual_errors = check_residual(20 * trials);
  int rate_errors = check_rate_rules();
  int history_errors = check_history_rules();
  int close_errors = check_close_bytes() + check_ring_reserve() + check_close_recon();
  int tall_errors = check_tall_picture();
  int ring_errors = check_ring_start();
  printf("selftest: %d integer search trials, %d mismatches\n", trials, ime_errors);
  printf("selftest: %d sub-pel trials, %d mismatches\n", trials, fme_errors);
  printf("selftest: %d intra decision trials, %d mismatches\n", trials, intra_errors);
  printf("selftest: %d residual trials, %d mismatches\n", 20 * trials, residual_errors);
  printf("selftest: rate rules, %d mismatches\n", rate_errors);
  printf("selftest: history rules, %d mismatches\n", history_errors);
  printf("selftest: early close and ring reserve, %d mismatches\n", close_errors);
  printf("selftest: 128 MB rows, %d mismatches\n", tall_errors);
  printf("selftest: ring start, %d mismatches\n", ring_errors);
  return ime_errors || fme_errors || intra_errors || residual_errors || rate_errors ||
         history_errors || close_errors || tall_errors || ring_errors;
}

/* sequence encoding */

static int parse_pair(const char *text, char separator, int *first, int *second) {
  char *end;
  *first = (int)strtol(text, &end, 0);
  if (*end != separator) return -1;
  *second = (int)strtol(end + 1, &end, 0);
  return *end ? -1 : 0;
}

static void parse_options(int argc, char **argv, options_t *opt) {
  memset(opt, 0, sizeof(*opt));
  opt->qp = 26;
  opt->frames = -1;
  opt->still_gain = 32;
  opt->motion_gain = 32;
  opt->still_offset = 256;
  opt->motion_offset = 512;
  opt->percentile = 32;
  opt->floor_max = 2048;
  opt->pre_hist = GV_MODEL_PRE_HIST_RESET;
  opt->pre_cold = GV_MODEL_PRE_COLD_RESET;
  opt->idr_ratio = GV_MODEL_RC_IDR_RESET;
  opt->qp_max = 51;
  opt->rate_step = -2;
  for (int i = 1; i < argc; i++) {
    const char *name = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(name, "--quiet")) {
      opt->quiet = 1;
      continue;
    }
    if (!strcmp(name, "--replays")) {
      opt->replays = 1;
      continue;
    }
    if (!strcmp(name, "--roi-half")) {
      opt->roi_half = 1;
      continue;
    }
    if (!strcmp(name, "--rate-trace")) {
      opt->rate_trace = 1;
      continue;
    }
    if (!strcmp(name, "--porch")) {
      opt->porch = 1;
      continue;
    }
    if (!strcmp(name, "--no-mmap")) {
      opt->no_mmap = 1;
      continue;
    }
    if (!strcmp(name, "--mmap-alternate")) {
      opt->mmap_alternate = 1;
      continue;
    }
    if (!value) usage();
    i++;
    if (!strcmp(name, "--input")) {
      opt->input = value;
    } else if (!strcmp(name, "--size")) {
      if (parse_pair(value, 'x', &opt->width, &opt->height)) usage();
    } else if (!strcmp(name, "--frames")) {
      opt->frames = atoi(value);
    } else if (!strcmp(name, "--qp")) {
      opt->qp = atoi(value);
    } else if (!strcmp(name, "--idr-period")) {
      opt->idr_period = atoi(value);
    } else if (!strcmp(name, "--idr-ratio")) {
      opt->idr_ratio = atoi(value);
    } else if (!strcmp(name, "--cap")) {
      opt->cap = atoi(value);
    } else if (!strcmp(name, "--stream")) {
      opt->stream = value;
    } else if (!strcmp(name, "--recon")) {
      opt->recon = value;
    } else if (!strcmp(name, "--mmap")) {
      opt->mmap = value;
    } else if (!strcmp(name, "--pre")) {
      if (sscanf(value, "%d,%d,%d,%d", &opt->still_gain, &opt->motion_gain, &opt->still_offset,
                 &opt->motion_offset) != 4)
        usage();
    } else if (!strcmp(name, "--floor")) {
      if (parse_pair(value, ',', &opt->percentile, &opt->floor_max)) usage();
    } else if (!strcmp(name, "--hist")) {
      int gain, step, explain, offset;
      if (sscanf(value, "%d,%d,%d,%d", &gain, &step, &explain, &offset) != 4) usage();
      opt->pre_hist = (uint32_t)gain | (uint32_t)step << 8 | (uint32_t)explain << 12 |
                      (uint32_t)offset << 16;
    } else if (!strcmp(name, "--cold")) {
      int gain, offset;
      if (parse_pair(value, ',', &gain, &offset)) usage();
      opt->pre_cold = (uint32_t)gain | (uint32_t)offset << 16;
    } else if (!strcmp(name, "--mmap-read-error")) {
      int k = opt->mmap_fails;
      if (k == MAX_ABORTS || sscanf(value, "%d:%d,%d", &opt->mmap_fail_pic[k],
                                    &opt->mmap_fail_first[k], &opt->mmap_fail_rows[k]) != 3)
        usage();
      opt->mmap_fails++;
    } else if (!strcmp(name, "--wake")) {
      opt->wake = atoi(value);
    } else if (!strcmp(name, "--abort") || !strcmp(name, "--abort-at-replay")) {
      if (opt->aborts == MAX_ABORTS ||
          parse_pair(value, ':', &opt->abort_pic[opt->aborts], &opt->abort_mbs[opt->aborts]))
        usage();
      opt->abort_replay[opt->aborts++] = !strcmp(name, "--abort-at-replay");
    } else if (!strcmp(name, "--idr")) {
      if (opt->force_idrs == MAX_ABORTS) usage();
      opt->force_idr_pic[opt->force_idrs++] = atoi(value);
    } else if (!strcmp(name, "--rc")) {
      if (sscanf(value, "%d,%d,%d,%d", &opt->rc_target, &opt->rc_bucket, &opt->bucket_high,
                 &opt->scene_threshold) != 4)
        usage();
      opt->rc_enable = 1;
    } else if (!strcmp(name, "--qp-limits")) {
      if (sscanf(value, "%d,%d,%d", &opt->qp_min, &opt->qp_max, &opt->row_step) != 3) usage();
    } else if (!strcmp(name, "--figure") || !strcmp(name, "--ellipse")) {
      if (sscanf(value, "%d,%d,%d,%d,%d,%d", &opt->figure_from, &opt->figure_x, &opt->figure_y,
                 &opt->figure_width, &opt->figure_height, &opt->figure_step) != 6)
        usage();
      opt->porch = 1;
      opt->figure_ellipse = !strcmp(name, "--ellipse");
    } else if (!strcmp(name, "--walk")) {
      if (sscanf(value, "%d,%d,%d,%d,%d,%d,%d,%d", &opt->figure_from, &opt->figure_x,
                 &opt->figure_y, &opt->figure_width, &opt->figure_height, &opt->figure_step,
                 &opt->walk_pictures, &opt->walk_sway) != 8)
        usage();
      opt->porch = 1;
      opt->walk = 1;
    } else if (!strcmp(name, "--rate-check")) {
      opt->rate_step = atoi(value);
    } else if (!strcmp(name, "--skip-next")) {
      if (opt->skips == MAX_ABORTS) usage();
      opt->skip_pic[opt->skips++] = atoi(value);
    } else if (!strcmp(name, "--ring-free")) {
      if (opt->ring_limits == MAX_ABORTS || parse_pair(value, ':', &opt->ring_pic[opt->ring_limits],
                                                       &opt->ring_free[opt->ring_limits]))
        usage();
      opt->ring_limits++;
    } else {
      usage();
    }
  }
  if (!opt->input || opt->width <= 0 || opt->height <= 0) usage();
  if (opt->porch && opt->figure_width <= 0) opt->figure_from = 1 << 30;
  if (opt->rate_step != -2 && !opt->rc_enable) usage();
}

/* every NAL unit free of start code emulation, and every slice NAL unit within the cap */
static int check_nal_units(const gv_model_out_t *out, int cap, int pic) {
  int errors = 0;
  uint32_t at = 0;
  while (at + 5 <= out->bytes) {
    const uint8_t *nal = &out->nal[at];
    if (nal[0] || nal[1] || nal[2] || nal[3] != 1) {
      fprintf(stderr, "picture %d: no start code at byte %u\n", pic, at);
      return errors + 1;
    }
    uint32_t end = at + 4;
    while (end < out->bytes && !(end + 4 <= out->bytes && !out->nal[end] && !out->nal[end + 1] &&
                                 !out->nal[end + 2] && out->nal[end + 3] == 1))
      end++;
    int type = nal[4] & 31;
    if (gv_ref_ep_check(&nal[5], (int)(end - at - 5))) {
      fprintf(stderr, "picture %d: emulation prevention fault in the NAL unit at byte %u\n", pic,
              at);
      errors++;
    }
    if (cap && (type == 1 || type == 5) && end - at > (uint32_t)cap) {
      fprintf(stderr, "picture %d: slice NAL unit of %u bytes over the cap of %d\n", pic, end - at,
              cap);
      errors++;
    }
    at = end;
  }
  return errors;
}

static int within_band(long size, int target) { return 100 * labs(size - target) <= 15L * target; }

/* total size within 5% of the target, and every picture from the fifth after an illumination step
   to the end within 15% of it; skip-only pictures count like any other */
static int check_rate(const long *sizes, int count, int target, int step_pic) {
  long long total = 0;
  for (int k = 0; k < count; k++) total += sizes[k];
  long long goal = (long long)target * count;
  int failures = 0;

  printf("rate: %d pictures, %lld bytes, target %lld, %+.2f%%\n", count, total, goal,
         goal ? 100.0 * (double)(total - goal) / (double)goal : 0.0);
  if (100 * total > 105 * goal || 100 * total < 95 * goal) {
    printf("rate: total size outside 5%% of the target\n");
    failures++;
  }
  if (step_pic < 0) return failures;

  int first = step_pic;
  while (first < count && !within_band(sizes[first], target)) first++;
  int settled = count;
  while (settled > step_pic && within_band(sizes[settled - 1], target)) settled--;
  printf("rate: step at picture %d, first picture within 15%% %d, every picture within 15%% "
         "from %d on\n",
         step_pic, first, settled);

  /* the same band before the step, from the fifth picture on, tells the content's own spread */
  int spans[2][2] = {{5, step_pic}, {step_pic + 5, count}};
  for (int k = 0; k < 2; k++) {
    int outside = 0;
    double worst = 0.0;
    for (int n = spans[k][0]; n < spans[k][1]; n++) {
      double deviation = 100.0 * (double)(sizes[n] - target) / (double)target;
      if (deviation * deviation > worst * worst) worst = deviation;
      outside += !within_band(sizes[n], target);
    }
    printf("rate: pictures %d to %d, %d outside 15%%, worst %+.1f%%\n", spans[k][0],
           spans[k][1] - 1, outside, worst);
  }
  if (step_pic + 5 >= count || settled - step_pic > 5) {
    printf("rate: no recovery within five pictures after the step\n");
    failures++;
  }
  return failures;
}

/* left edge of the figure, which walks all the way with --figure, and with --walk stops after
   WALK pictures and then moves SWAY pixels to the right and back in turn, as walkin_cases.sh
   places it */
static int figure_left(const options_t *opt, int pic) {
  int n = pic - opt->figure_from;
  if (!opt->walk || n < opt->walk_pictures) return opt->figure_x + opt->figure_step * n;
  int stop = opt->figure_x + opt->figure_step * (opt->walk_pictures - 1);
  return stop + opt->walk_sway * ((n - opt->walk_pictures + 1) % 2);
}

/* luma samples of MB (x, y) inside the figure in picture pic, with the ellipse of porch_cases.sh
   in integer terms so that both agree exactly */
static int figure_covers(const options_t *opt, int pic, int x, int y) {
  if (pic < opt->figure_from) return 0;
  int left = figure_left(opt, pic);
  int width = opt->figure_width;
  int height = opt->figure_height;
  long long w2 = (long long)width * width;
  long long h2 = (long long)height * height;
  int samples = 0;
  for (int row = 16 * y; row < 16 * y + 16 && row < opt->height; row++) {
    int v = row - opt->figure_y;
    if (v < 0 || v >= height) continue;
    for (int col = 16 * x; col < 16 * x + 16 && col < opt->width; col++) {
      int u = col - left;
      if (u < 0 || u >= width) continue;
      long long du = 2 * u + 1 - width;
      long long dv = 2 * v + 1 - height;
      samples += !opt->figure_ellipse || du * du * h2 + dv * dv * w2 <= w2 * h2;
    }
  }
  return samples;
}

typedef struct {
  long still_mbs;
  long skipped;
  long false_moving;
  long figure_mbs;
  long flagged;
  long solid_mbs;
  long solid_flagged;
  int walk_pictures;
  int walk_misses;
  double walk_lowest;
} porch_t;

/* MBs that the figure covers in neither this picture nor the one before are still scene */
static void count_porch(const options_t *opt, const gv_model_out_t *out, int pic, int mb_cols,
                        porch_t *porch) {
  if (out->pic_type != GV_MODEL_PIC_P) return;
  long figure_before = porch->figure_mbs;
  long flagged_before = porch->flagged;
  for (int m = 0; m < out->mb_count; m++) {
    const gv_model_mb_t *mb = &out->mbs[m];
    int x = m % mb_cols;
    int y = m / mb_cols;
    int moving = (mb->flags & GV_MODEL_MB_MOVING) != 0;
    int covered = figure_covers(opt, pic, x, y);
    if (covered) {
      porch->figure_mbs++;
      porch->flagged += moving;
      porch->solid_mbs += covered >= 16;
      porch->solid_flagged += covered >= 16 && moving;
    } else if (!figure_covers(opt, pic - 1, x, y)) {
      porch->still_mbs++;
      porch->skipped += mb->kind == GV_MB_P_SKIP;
      porch->false_moving += moving;
    }
  }

  /* with --walk the figure moves in every picture it is in, so each must meet the target */
  long figure_mbs = porch->figure_mbs - figure_before;
  long flagged = porch->flagged - flagged_before;
  if (!opt->walk || figure_mbs == 0) return;
  double flagged_share = 100.0 * (double)flagged / (double)figure_mbs;
  int standing = pic - opt->figure_from >= opt->walk_pictures;
  printf("walk: picture %d %s, figure flagged %.1f%% (%ld of %ld)\n", pic,
         standing ? "standing" : "walking", flagged_share, flagged, figure_mbs);
  if (porch->walk_pictures++ == 0 || flagged_share < porch->walk_lowest)
    porch->walk_lowest = flagged_share;
  porch->walk_misses += 100 * flagged < 95 * figure_mbs;
}

static double share(long part, long whole) {
  return whole ? 100.0 * (double)part / (double)whole : 0.0;
}

/* the porch figures of the requirements: 97% P_Skip and at most 1% moving on the still scene, and
   95% of the figure's MBs moving */
static int check_porch(const options_t *opt, const porch_t *porch) {
  int failures = 0;
  printf("porch: P_Skip %.1f%% (%ld of %ld), false motion %.2f%% (%ld)",
         share(porch->skipped, porch->still_mbs), porch->skipped, porch->still_mbs,
         share(porch->false_moving, porch->still_mbs), porch->false_moving);
  if (porch->figure_mbs)
    printf(", figure flagged %.1f%% (%ld of %ld)", share(porch->flagged, porch->figure_mbs),
           porch->flagged, porch->figure_mbs);
  if (opt->figure_ellipse)
    printf(", with 16 samples or more %.1f%% (%ld of %ld)",
           share(porch->solid_flagged, porch->solid_mbs), porch->solid_flagged, porch->solid_mbs);
  printf("\n");
  if (porch->still_mbs == 0) {
    printf("porch: no still MB in a P picture\n");
    failures++;
  }
  if (100 * porch->skipped < 97 * porch->still_mbs) {
    printf("porch: fewer than 97%% of the still MBs are P_Skip\n");
    failures++;
  }
  if (100 * porch->false_moving > porch->still_mbs) {
    printf("porch: more than 1%% of the still MBs are moving\n");
    failures++;
  }
  if (100 * porch->flagged < 95 * porch->figure_mbs) {
    printf("porch: fewer than 95%% of the figure's MBs are moving\n");
    failures++;
  }
  if (porch->walk_pictures) {
    printf("walk: %d pictures, lowest figure share %.1f%%, %d below 95%%\n", porch->walk_pictures,
           porch->walk_lowest, porch->walk_misses);
    failures += porch->walk_misses != 0;
  }
  return failures;
}

/* cropped reconstruction as planar 4:2:0, the layout of a decoder's raw output */
static void write_recon(FILE *file, const gv_model_out_t *out, int width, int height) {
  int coded_width = out->coded_width;
  for (int y = 0; y < height; y++)
    fwrite(&out->recon_luma[(size_t)y * coded_width], 1, (size_t)width, file);
  for (int comp = 0; comp < 2; comp++) {
    for (int y = 0; y < height / 2; y++) {
      for (int x = 0; x < width / 2; x++)
        fputc(out->recon_chroma[(size_t)y * coded_width + 2 * x + comp], file);
    }
  }
}

int main(int argc, char **argv) {
  options_t opt;
  if (argc >= 2 && !strcmp(argv[1], "--selftest")) return selftest(argc >= 3 ? atoi(argv[2]) : 200);
  parse_options(argc, argv, &opt);

  FILE *input = fopen(opt.input, "rb");
  if (!input) {
    fprintf(stderr, "cannot open %s\n", opt.input);
    return 1;
  }
  FILE *stream = opt.stream ? fopen(opt.stream, "wb") : NULL;
  FILE *recon = opt.recon ? fopen(opt.recon, "wb") : NULL;
  FILE *mmap_file = opt.mmap ? fopen(opt.mmap, "wb") : NULL;
  if ((opt.stream && !stream) || (opt.recon && !recon) || (opt.mmap && !mmap_file)) {
    fprintf(stderr, "cannot open an output file\n");
    return 1;
  }

  int stride = (opt.width + 15) / 16 * 16;
  int mb_cols = (opt.width + 15) / 16;
  int mb_rows = (opt.height + 15) / 16;
  size_t frame_size = (size_t)opt.width * opt.height * 3 / 2;
  uint8_t *frame = (uint8_t *)malloc(frame_size);
  uint8_t *luma = (uint8_t *)calloc((size_t)stride * opt.height, 1);
  uint8_t *chroma = (uint8_t *)calloc((size_t)stride * opt.height / 2, 1);
  uint8_t roi[16 * 2 * 128];
  memset(roi, 0xff, sizeof(roi));
  if (opt.roi_half) {
    int row_bytes = 16 * ((mb_cols + 127) / 128);
    memset(roi, 0, sizeof(roi));
    for (int r = 0; r < mb_rows; r++)
      for (int x = 0; x < mb_cols / 2; x++) roi[r * row_bytes + x / 8] |= (uint8_t)(1 << (x % 8));
  }

  gv_model_stream_t *s = gv_model_stream_new();
  gv_model_job_t job;
  memset(&job, 0, sizeof(job));
  job.size = (uint32_t)opt.width | (uint32_t)opt.height << 16;
  job.src_stride = (uint32_t)stride;
  job.recon_stride = (uint32_t)(16 * mb_cols);
  job.recon_base0 = RECON_BASE0;
  job.recon_base1 = RECON_BASE1;
  job.mmap_base = MMAP_BASE;
  job.roi_base = ROI_BASE;
  job.ring_base = RING_BASE;
  job.ring_size = RING_SIZE;
  job.slice_cap = (uint32_t)opt.cap;
  job.idr_period = (uint32_t)opt.idr_period;
  job.mode = (opt.no_mmap ? 0u : 1u) | (opt.roi_half ? 2u : 0u) | (uint32_t)opt.rc_enable << 2;
  job.qp_limits =
      (uint32_t)opt.qp_min | (uint32_t)opt.qp_max << 8 | (uint32_t)opt.row_step << 16;
  job.rc_target = (uint32_t)opt.rc_target;
  job.rc_bucket = (uint32_t)opt.rc_bucket;
  job.rc_ctrl = (uint32_t)opt.bucket_high | (uint32_t)opt.scene_threshold << 16;
  job.pre_gain = (uint32_t)opt.still_gain | (uint32_t)opt.motion_gain << 8;
  job.pre_still_offset = (uint32_t)opt.still_offset;
  job.pre_motion_offset = (uint32_t)opt.motion_offset;
  job.pre_floor = (uint32_t)opt.percentile | (uint32_t)opt.floor_max << 16;
  job.wake_threshold = (uint32_t)opt.wake;
  job.pre_hist = opt.pre_hist;
  job.pre_cold = opt.pre_cold;
  job.rc_idr = (uint32_t)opt.idr_ratio;
  job.job_src_luma = SRC_LUMA_BASE;
  job.job_src_chroma = SRC_CHROMA_BASE;
  job.src_luma = luma;
  job.src_chroma = chroma;
  job.roi_mask = roi;

  int failures = 0;
  long total_mbs = 0;
  long total_skip = 0;
  long total_i4 = 0;
  long total_moving = 0;
  long *sizes = NULL;
  int pictures = 0;
  porch_t porch;
  memset(&porch, 0, sizeof(porch));
  for (int pic = 0; opt.frames < 0 || pic < opt.frames; pic++) {
    if (fread(frame, 1, frame_size, input) != frame_size) break;
    for (int y = 0; y < opt.height; y++)
      memcpy(&luma[(size_t)y * stride], &frame[(size_t)y * opt.width], (size_t)opt.width);
    for (int y = 0; y < opt.height / 2; y++)
      memcpy(&chroma[(size_t)y * stride],
             &frame[(size_t)opt.width * opt.height + (size_t)y * opt.width], (size_t)opt.width);

    job.job_ctrl = (uint32_t)opt.qp << 8;
    for (int k = 0; k < opt.force_idrs; k++)
      if (opt.force_idr_pic[k] == pic) job.job_ctrl |= 2;
    job.abort_after = -1;
    job.abort_at_replay = 0;
    job.mmap_base = opt.mmap_alternate && (pic & 1) ? MMAP_BASE_ALTERNATE : MMAP_BASE;
    job.mmap_read_failed.first = 0;
    job.mmap_read_failed.count = 0;
    for (int k = 0; k < opt.mmap_fails; k++) {
      if (opt.mmap_fail_pic[k] == pic) {
        job.mmap_read_failed.first = opt.mmap_fail_first[k];
        job.mmap_read_failed.count = opt.mmap_fail_rows[k];
      }
    }
    for (int k = 0; k < opt.aborts; k++) {
      if (opt.abort_pic[k] == pic) {
        job.abort_after = opt.abort_mbs[k];
        job.abort_at_replay = opt.abort_replay[k];
      }
    }

    /* the host has read everything before each job unless a free space is given */
    int ring_free = RING_SIZE;
    for (int k = 0; k < opt.ring_limits; k++)
      if (opt.ring_pic[k] == pic) ring_free = opt.ring_free[k];
    job.ring_rdptr = job.ring_wrptr;
    if (ring_free < RING_SIZE) {
      long long offset = (long long)(job.ring_wrptr & 0x7fffffffu) - (RING_SIZE - ring_free);
      uint32_t wrap = job.ring_wrptr >> 31;
      if (offset < 0) {
        offset += RING_SIZE;
        wrap ^= 1;
      }
      job.ring_rdptr = (wrap << 31) | (uint32_t)offset;
    }

    /* a skip-only picture, as if rate control had asked for one */
    for (int k = 0; k < opt.skips; k++) {
      if (opt.skip_pic[k] == pic) {
        gv_model_state_t state;
        gv_model_stream_get_state(s, &state);
        state.skip_next = 1;
        gv_model_stream_set_state(s, &state);
      }
    }

    gv_model_state_t before;
    gv_model_state_t after;
    gv_model_stream_get_state(s, &before);
    gv_model_out_t out;
    int status = gv_model_encode(s, &job, &out);
    gv_model_stream_get_state(s, &after);
    if (status < 0 || status >= GV_MODEL_REJ_QUEUE_FULL) {
      fprintf(stderr, "picture %d: encode returned %d\n", pic, status);
      failures++;
      break;
    }
    if (status == GV_MODEL_STATUS_RING_NO_ROOM) {
      if (!opt.quiet) printf("pic %d status %d, no picture coded\n", pic, status);
      continue;
    }
    job.ring_wrptr = out.ring_wrptr;
    failures += check_nal_units(&out, opt.cap, pic);
    sizes = (long *)realloc(sizes, (size_t)(pictures + 1) * sizeof(long));
    sizes[pictures++] = (long)out.bytes;

    int row_low = out.pic_qp;
    int row_high = out.pic_qp;
    for (int r = 0; r < mb_rows; r++) {
      if (out.row_qp[r] < row_low) row_low = out.row_qp[r];
      if (out.row_qp[r] > row_high) row_high = out.row_qp[r];
    }

    int skipped = 0;
    int pcm = 0;
    int intra = 0;
    int intra4 = 0;
    for (int m = 0; m < out.mb_count; m++) {
      skipped += out.mbs[m].kind == GV_MB_P_SKIP && (out.mbs[m].flags & GV_MODEL_MB_COMMITTED);
      pcm += out.mbs[m].kind == GV_MB_I_PCM;
      intra += out.mbs[m].kind == GV_MB_I16;
      intra4 += out.mbs[m].kind == GV_MB_I4;
    }
    int replays = out.commit_count - out.committed_mbs - (status == GV_MODEL_STATUS_RING_FULL);
    total_mbs += out.mb_count;
    total_skip += skipped;
    total_i4 += intra4;
    total_moving += out.moving_count;
    /* mean offset of the rows from their plan, in tenths of a QP */
    long offsets = 0;
    for (int r = 0; r < mb_rows; r++) offsets += out.row_qp[r] - s->rc.planned[r];
    long tenths = (20 * offsets + (offsets < 0 ? -mb_rows : mb_rows)) / (2 * mb_rows);
    if (!opt.quiet)
      printf(
          "pic %d type %d status %d bytes %u slices %d skip %d i16 %d i4 %d pcm %d replays %d "
          "moving %d "
          "floor %u wake %d mbs %d fillers %d qp %d rows %d-%d bucket %u hist %d "
          "target %lld qp6 %d next %d qi %d f %d offset %s%ld.%ld\n",
          pic, out.pic_type, status, out.bytes, out.slices, skipped, intra, intra4, pcm, replays,
          out.moving_count, out.noise_floor, out.wake, out.committed_mbs, out.fillers, out.pic_qp,
          row_low, row_high, out.bucket_level, out.mmap_history, s->rc.target, before.qp6,
          after.qp6, s->rc.pic_qp, s->rc.fraction, tenths < 0 ? "-" : "+", labs(tenths) / 10,
          labs(tenths) % 10);

    if (opt.rate_trace) {
      int analysed = 0;
      for (int m = 0; m < out.mb_count; m++)
        analysed += (out.mbs[m].flags & GV_MODEL_MB_ANALYSED) != 0;
      printf("rate %d type %d status %d bytes %u q6 %d target %lld table %d analysed %d rows", pic,
             out.pic_type, status, out.bytes, s->rc.q6, s->rc.target, s->rc.shaped, analysed);
      for (int r = 0; r < mb_rows; r++)
        printf(" %d%+d:%lld", out.row_qp[r], s->rc.offsets[r], s->rc.row_bits[r]);
      printf(" state %d %u %d %d %u %u loop %+d\n", after.qp6, after.bucket_level,
             after.scene_change, after.skip_next, after.prev_sad_sum, after.pics_since_idr,
             s->rc.loop_step);
    }

    if (opt.replays) {
      static const char *const kinds[] = {"ok", "cap replay", "pcm replay", "closed"};
      for (int k = 0; k < out.commit_count; k++)
        if (out.commits[k].kind != GV_MODEL_COMMIT_OK)
          printf("pic %d mb %d %s\n", pic, out.commits[k].mb_addr, kinds[out.commits[k].kind]);
    }
    if (opt.porch) count_porch(&opt, &out, pic, mb_cols, &porch);
    if (stream) fwrite(out.nal, 1, out.bytes, stream);
    if (recon && out.recon_written) write_recon(recon, &out, opt.width, opt.height);
    if (mmap_file) {
      for (int r = 0; r < mb_rows; r++)
        fwrite(&out.mmap[(size_t)r * out.mmap_pitch], 1, (size_t)mb_cols, mmap_file);
    }
  }
  printf("summary: %ld MBs, %ld P_Skip, %ld Intra4x4, %ld moving inside the ROI\n", total_mbs,
         total_skip, total_i4,
         total_moving);
  if (opt.rate_step != -2) failures += check_rate(sizes, pictures, opt.rc_target, opt.rate_step);
  if (opt.porch) failures += check_porch(&opt, &porch);

  gv_model_stream_free(s);
  free(sizes);
  free(frame);
  free(luma);
  free(chroma);
  fclose(input);
  if (stream) fclose(stream);
  if (recon) fclose(recon);
  if (mmap_file) fclose(mmap_file);
  return failures ? 1 : 0;
}
