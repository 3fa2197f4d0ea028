#include "gv_enc_model.h"

#include <stdlib.h>
#include <string.h>

#include "gv_cavlc_model.h"
#include "gv_dbf_model.h"
#include "gv_enc_internal.h"
#include "gv_fme_model.h"
#include "gv_ime_model.h"
#include "gv_tq_model.h"

enum {
  WIDTH_MIN = 64,
  WIDTH_MAX = 2560,
  HEIGHT_MIN = 32,
  HEIGHT_MAX = 2048,
  QP_MAX = 51,
  CAP_MIN = 800,
  RING_CAP_UNCAPPED = 65536,
  RING_MARGIN = 1024,
  START_CAP_UNCAPPED = 640,
  P_CLOSE_COST = 64,
  IDR_CLOSE_COST = 96,
  IDR_CLOSE_PER_MB = 4,
  BUCKET_HIGH_MAX = 100,
  IDR_RATIO_MIN = 4,
  MMAP_BYTES_MAX = (WIDTH_MAX / 16) * (HEIGHT_MAX / 16)
};

static int field(uint32_t value, int low, int width) {
  return (int)((value >> low) & ((width >= 32) ? 0xffffffffu : ((1u << width) - 1u)));
}

static int min_int(int a, int b) { return a < b ? a : b; }

static int mbs_of(int pixels) { return (pixels + 15) / 16; }

static int out_pitch(const gv_enc_params_t *prm) { return (prm->mb_cols + 15) / 16 * 16; }

static void decode_params(const gv_model_job_t *job, gv_enc_params_t *prm) {
  memset(prm, 0, sizeof(*prm));
  prm->width = field(job->size, 0, 12);
  prm->height = field(job->size, 16, 12);
  prm->mb_cols = mbs_of(prm->width);
  prm->mb_rows = mbs_of(prm->height);
  prm->mb_count = prm->mb_cols * prm->mb_rows;
  prm->src_stride = field(job->src_stride, 0, 16);
  prm->recon_stride = field(job->recon_stride, 0, 16);
  prm->cap = field(job->slice_cap, 0, 16);
  prm->idr_period = field(job->idr_period, 0, 16);
  prm->mmap_enable = field(job->mode, 0, 1);
  prm->roi_enable = field(job->mode, 1, 1);
  prm->still_gain = field(job->pre_gain, 0, 8);
  prm->motion_gain = field(job->pre_gain, 8, 8);
  prm->still_offset = field(job->pre_still_offset, 0, 16);
  prm->motion_offset = field(job->pre_motion_offset, 0, 16);
  prm->percentile = field(job->pre_floor, 0, 6);
  prm->floor_max = field(job->pre_floor, 16, 16);
  prm->wake_threshold = field(job->wake_threshold, 0, 15);
  prm->level_gain = field(job->pre_hist, 0, 8);
  prm->level_step = field(job->pre_hist, 8, 4);
  prm->explain = field(job->pre_hist, 12, 4);
  prm->level_offset = field(job->pre_hist, 16, 16);
  prm->cold_gain = field(job->pre_cold, 0, 8);
  prm->cold_offset = field(job->pre_cold, 16, 16);
  prm->force_idr = field(job->job_ctrl, 1, 1);
  prm->qp = field(job->job_ctrl, 8, 6);
  prm->ring_size = job->ring_size;
  prm->rc_enable = field(job->mode, 2, 1);
  prm->qp_min = field(job->qp_limits, 0, 6);
  prm->qp_max = field(job->qp_limits, 8, 6);
  prm->row_step = field(job->qp_limits, 16, 3);
  prm->rc_target = field(job->rc_target, 0, 24);
  prm->rc_idr_ratio = field(job->rc_idr, 0, 6);
  prm->rc_bucket = field(job->rc_bucket, 0, 28);
  prm->bucket_high = field(job->rc_ctrl, 0, 7);
  prm->scene_threshold = field(job->rc_ctrl, 16, 16);

  /* free space from the pointers, wrap bits included */
  long long read_offset = job->ring_rdptr & 0x7fffffffu;
  long long write_offset = job->ring_wrptr & 0x7fffffffu;
  long long unread = write_offset - read_offset;
  if ((job->ring_rdptr >> 31) != (job->ring_wrptr >> 31)) unread += prm->ring_size;
  prm->ring_free = prm->ring_size - unread;
}

/* submission checks */

typedef struct {
  uint64_t base;
  uint64_t size;
} range_t;

static int overlap(range_t a, range_t b) {
  if (a.size == 0 || b.size == 0) return 0;
  return a.base < b.base + b.size && b.base < a.base + a.size;
}

int gv_model_check(const gv_model_job_t *job) {
  gv_enc_params_t prm;
  decode_params(job, &prm);
  int coded_width = 16 * prm.mb_cols;
  int coded_height = 16 * prm.mb_rows;

  if ((prm.width & 1) || (prm.height & 1) || prm.width < WIDTH_MIN || prm.width > WIDTH_MAX ||
      prm.height < HEIGHT_MIN || prm.height > HEIGHT_MAX)
    return GV_MODEL_REJ_SIZE;

  if (prm.qp > QP_MAX || prm.qp_min > QP_MAX || prm.qp_max > QP_MAX || prm.qp_min > prm.qp_max)
    return GV_MODEL_REJ_QP;

  uint32_t aligned = job->job_src_luma | job->job_src_chroma | job->recon_base0 | job->recon_base1 |
                     job->ring_base | (uint32_t)prm.src_stride | (uint32_t)prm.recon_stride |
                     job->ring_size;
  if (prm.mmap_enable) aligned |= job->mmap_base;
  if (prm.roi_enable) aligned |= job->roi_base;
  if (aligned & 15) return GV_MODEL_REJ_ALIGN;

  if (prm.src_stride < prm.width || prm.recon_stride < coded_width) return GV_MODEL_REJ_STRIDE;

  range_t sources[2] = {{job->job_src_luma, (uint64_t)prm.src_stride * prm.height},
                        {job->job_src_chroma, (uint64_t)prm.src_stride * prm.height / 2}};
  uint64_t recon_size = (uint64_t)prm.recon_stride * coded_height * 3 / 2;
  range_t written[4] = {
      {job->recon_base0, recon_size},
      {job->recon_base1, recon_size},
      {job->mmap_base,
       prm.mmap_enable ? (uint64_t)((prm.mb_cols + 15) / 16 * 16) * prm.mb_rows : 0},
      {job->ring_base, job->ring_size}};
  for (int i = 0; i < 4; i++) {
    for (int j = i + 1; j < 4; j++)
      if (overlap(written[i], written[j])) return GV_MODEL_REJ_OVERLAP;
    for (int j = 0; j < 2; j++)
      if (overlap(written[i], sources[j])) return GV_MODEL_REJ_OVERLAP;
  }

  long long cap_for_ring = prm.cap ? prm.cap : RING_CAP_UNCAPPED;
  if ((long long)job->ring_size < 4LL * prm.mb_count + RING_MARGIN + cap_for_ring ||
      (prm.cap != 0 && prm.cap < CAP_MIN))
    return GV_MODEL_REJ_RING;

  if (field(job->rc_ctrl, 0, 7) > BUCKET_HIGH_MAX || prm.rc_idr_ratio < IDR_RATIO_MIN)
    return GV_MODEL_REJ_PARAM;
  return 0;
}

/* stream object */

gv_model_stream_t *gv_model_stream_new(void) {
  return (gv_model_stream_t *)calloc(1, sizeof(gv_model_stream_t));
}

void gv_model_stream_free(gv_model_stream_t *s) {
  if (!s) return;
  gv_enc_pic_free(&s->ref);
  gv_enc_pic_free(&s->src);
  gv_enc_pic_free(&s->rec);
  gv_enc_writer_release(&s->writer);
  free(s->nbr);
  free(s->mbs);
  free(s->dbf_nz);
  free(s->mmap);
  free(s->mmap_written);
  free(s->mmap_last);
  free(s->recon_luma);
  free(s->recon_chroma);
  free(s->commits);
  free(s);
}

void gv_model_stream_reset(gv_model_stream_t *s) { memset(&s->state, 0, sizeof(s->state)); }

void gv_model_stream_get_state(const gv_model_stream_t *s, gv_model_state_t *state) {
  *state = s->state;
}

void gv_model_stream_set_state(gv_model_stream_t *s, const gv_model_state_t *state) {
  s->state = *state;
}

int gv_model_stream_set_reference(gv_model_stream_t *s, const uint8_t *luma, const uint8_t *chroma,
                                  int32_t stride, int32_t coded_width, int32_t coded_height) {
  if (coded_width < WIDTH_MIN || coded_width > WIDTH_MAX || (coded_width & 15) ||
      coded_height < HEIGHT_MIN || coded_height > HEIGHT_MAX || (coded_height & 15) ||
      stride < coded_width)
    return -1;
  if (gv_enc_pic_alloc(&s->ref, coded_width, coded_height)) return -1;
  for (int y = 0; y < coded_height; y++)
    memcpy(&s->ref.plane[0][(size_t)y * coded_width], &luma[(size_t)y * stride],
           (size_t)coded_width);
  for (int y = 0; y < coded_height / 2; y++) {
    for (int x = 0; x < coded_width / 2; x++) {
      s->ref.plane[1][(size_t)y * coded_width / 2 + x] = chroma[(size_t)y * stride + 2 * x];
      s->ref.plane[2][(size_t)y * coded_width / 2 + x] = chroma[(size_t)y * stride + 2 * x + 1];
    }
  }
  return 0;
}

int gv_model_stream_set_reference_sample(gv_model_stream_t *s, int plane, int x, int y, int value) {
  int width = plane ? s->ref.width / 2 : s->ref.width;
  int height = plane ? s->ref.height / 2 : s->ref.height;
  if (plane < 0 || plane > 2 || !s->ref.plane[plane] || x < 0 || y < 0 || x >= width ||
      y >= height)
    return -1;
  s->ref.plane[plane][(size_t)y * width + x] = (uint8_t)value;
  return 0;
}

static int reserve_mbs(gv_model_stream_t *s, int mb_count) {
  if (mb_count <= s->mb_capacity) return 0;
  free(s->nbr);
  free(s->mbs);
  free(s->dbf_nz);
  s->nbr = (gv_enc_nbr_t *)calloc((size_t)mb_count, sizeof(gv_enc_nbr_t));
  s->mbs = (gv_model_mb_t *)calloc((size_t)mb_count, sizeof(gv_model_mb_t));
  s->dbf_nz = (int *)calloc((size_t)mb_count, sizeof(int));
  s->mb_capacity = mb_count;
  return s->nbr && s->mbs && s->dbf_nz ? 0 : -1;
}

static void note_commit(gv_model_stream_t *s, int mb_addr, int kind) {
  if (s->commit_count == s->commit_capacity) {
    s->commit_capacity = s->commit_capacity ? 2 * s->commit_capacity : 1024;
    s->commits = (gv_model_commit_t *)realloc(
        s->commits, (size_t)s->commit_capacity * sizeof(gv_model_commit_t));
  }
  s->commits[s->commit_count].mb_addr = mb_addr;
  s->commits[s->commit_count].kind = kind;
  s->commit_count++;
}

/* source extended to the coded size by repeating its last column and row */
static void load_source(gv_model_stream_t *s, const gv_model_job_t *job,
                        const gv_enc_params_t *prm) {
  gv_enc_pic_t *src = &s->src;
  int half_width = src->width / 2;
  for (int y = 0; y < src->height; y++) {
    const uint8_t *row = &job->src_luma[(size_t)min_int(y, prm->height - 1) * prm->src_stride];
    for (int x = 0; x < src->width; x++)
      src->plane[0][(size_t)y * src->width + x] = row[min_int(x, prm->width - 1)];
  }
  for (int y = 0; y < src->height / 2; y++) {
    const uint8_t *row =
        &job->src_chroma[(size_t)min_int(y, prm->height / 2 - 1) * prm->src_stride];
    for (int x = 0; x < half_width; x++) {
      int pair = min_int(x, prm->width / 2 - 1);
      src->plane[1][(size_t)y * half_width + x] = row[2 * pair];
      src->plane[2][(size_t)y * half_width + x] = row[2 * pair + 1];
    }
  }
}

static void deblock(gv_model_stream_t *s, const gv_enc_picture_t *pic) {
  const gv_enc_params_t *prm = &pic->prm;
  const gv_enc_pic_t *rec = &s->rec;
  int width = rec->width;
  int half_width = width / 2;

  gv_dbf_model_open(prm->mb_cols, prm->mb_rows);
  for (int y = 0; y < rec->height; y++)
    for (int x = 0; x < width; x++)
      gv_dbf_model_set_sample(GV_DBF_PLANE_Y, x, y, rec->plane[0][(size_t)y * width + x]);
  for (int comp = 0; comp < 2; comp++)
    for (int y = 0; y < rec->height / 2; y++)
      for (int x = 0; x < half_width; x++)
        gv_dbf_model_set_sample(GV_DBF_PLANE_CB + comp, x, y,
                                rec->plane[1 + comp][(size_t)y * half_width + x]);
  for (int m = 0; m < prm->mb_count; m++) {
    const gv_model_mb_t *info = &s->mbs[m];
    int intra = info->kind == GV_MB_I16 || info->kind == GV_MB_I4 || info->kind == GV_MB_I_PCM;
    gv_dbf_model_set_mb(m % prm->mb_cols, m / prm->mb_cols, intra, info->kind == GV_MB_I_PCM,
                        info->deblock_qp, s->dbf_nz[m], info->mv_x, info->mv_y);
  }
  gv_dbf_model_run();

  for (int y = 0; y < rec->height; y++)
    for (int x = 0; x < width; x++)
      s->recon_luma[(size_t)y * width + x] = (uint8_t)gv_dbf_model_get_sample(GV_DBF_PLANE_Y, x, y);
  for (int y = 0; y < rec->height / 2; y++) {
    for (int x = 0; x < half_width; x++) {
      s->recon_chroma[(size_t)y * width + 2 * x] =
          (uint8_t)gv_dbf_model_get_sample(GV_DBF_PLANE_CB, x, y);
      s->recon_chroma[(size_t)y * width + 2 * x + 1] =
          (uint8_t)gv_dbf_model_get_sample(GV_DBF_PLANE_CR, x, y);
    }
  }
}

/* noise floor from the histogram of the committed MBs */
static void update_floor(gv_model_state_t *st, const gv_enc_picture_t *pic) {
  const gv_enc_params_t *prm = &pic->prm;
  st->prev_sad_sum = pic->sad_sum;
  if (pic->counted == 0) return;
  long long running = 0;
  for (int bin = 0; bin < GV_ENC_HIST_BINS; bin++) {
    running += pic->hist[bin];
    if (running * 64 >= (long long)pic->counted * prm->percentile) {
      st->noise_floor = (uint32_t)min_int(64 * (bin + 1), prm->floor_max);
      return;
    }
  }
}

static uint32_t state_word(const gv_model_state_t *st) {
  return (uint32_t)(st->ref_valid & 1) | (uint32_t)(st->ref_buf & 1) << 1 |
         (uint32_t)(st->ref_damaged & 1) << 2 | (uint32_t)(st->skip_next & 1) << 3 |
         (uint32_t)(st->mmap_hist & 1) << 4 | (uint32_t)(st->prev_still & 1) << 5 |
         (uint32_t)(st->qp6 & 511) << 6 | (st->frame_num & 0xffffu) << 16;
}

static uint32_t advance_pointer(uint32_t pointer, uint32_t bytes, uint32_t ring_size) {
  uint32_t wrap = pointer >> 31;
  uint64_t offset = (uint64_t)(pointer & 0x7fffffffu) + bytes;
  while (ring_size != 0 && offset >= ring_size) {
    offset -= ring_size;
    wrap ^= 1;
  }
  return (wrap << 31) | (uint32_t)offset;
}

static int prepare_buffers(gv_model_stream_t *s, const gv_enc_params_t *prm) {
  int width = 16 * prm->mb_cols;
  int height = 16 * prm->mb_rows;
  size_t luma = (size_t)width * height;
  size_t mmap_size = (size_t)((prm->mb_cols + 15) / 16 * 16) * prm->mb_rows;

  if (reserve_mbs(s, prm->mb_count)) return -1;
  if (s->src.width != width || s->src.height != height) {
    if (gv_enc_pic_alloc(&s->src, width, height) || gv_enc_pic_alloc(&s->rec, width, height))
      return -1;
  }
  if (!s->mmap) {
    s->mmap = (uint8_t *)malloc(MMAP_BYTES_MAX);
    s->mmap_written = (uint8_t *)malloc(MMAP_BYTES_MAX);
    s->mmap_last = (uint8_t *)calloc(MMAP_BYTES_MAX, 1);
    if (!s->mmap || !s->mmap_written || !s->mmap_last) return -1;
  }
  if ((int)luma > s->recon_capacity) {
    free(s->recon_luma);
    free(s->recon_chroma);
    s->recon_luma = (uint8_t *)malloc(luma);
    s->recon_chroma = (uint8_t *)malloc(luma / 2);
    s->recon_capacity = (int)luma;
    if (!s->recon_luma || !s->recon_chroma) return -1;
  }
  memset(s->rec.plane[0], 0, luma);
  memset(s->rec.plane[1], 0, luma / 4);
  memset(s->rec.plane[2], 0, luma / 4);
  memset(s->recon_luma, 0, luma);
  memset(s->recon_chroma, 0, luma / 2);
  memset(s->mmap, 0, mmap_size);
  memset(s->mmap_written, 0, mmap_size);
  memset(s->mbs, 0, (size_t)prm->mb_count * sizeof(gv_model_mb_t));
  memset(s->nbr, 0, (size_t)prm->mb_count * sizeof(gv_enc_nbr_t));
  memset(s->dbf_nz, 0, (size_t)prm->mb_count * sizeof(int));
  s->commit_count = 0;
  return 0;
}

/* MBs after an early close, as the stream codes them: in a P or skip-only picture the
   co-located MBs of the reference as the encoder reads it after the close, failed rows included,
   and in an IDR picture I16x16 fillers that predict 128 */
static void mark_fillers(gv_model_stream_t *s, const gv_enc_picture_t *pic, int first_mb) {
  gv_enc_pic_t *rec = &s->rec;
  const gv_enc_pic_t *ref = &s->ref;
  int half_width = rec->width / 2;
  for (int m = first_mb; m < pic->prm.mb_count; m++) {
    int mb_x = m % pic->prm.mb_cols;
    int mb_y = m / pic->prm.mb_cols;
    gv_model_mb_t *info = &s->mbs[m];
    memset(info, 0, sizeof(*info));
    info->kind = pic->idr ? GV_MB_I16 : GV_MB_P_SKIP;
    info->i16_mode = pic->idr ? 2 : 0;
    info->qp = pic->prm.qp;
    info->deblock_qp = pic->prm.qp;
    info->slice = -1;
    info->flags = GV_MODEL_MB_FILLER;
    s->dbf_nz[m] = 0;
    for (int y = 0; y < 16; y++) {
      size_t at = (size_t)(16 * mb_y + y) * rec->width + 16 * mb_x;
      if (pic->idr)
        memset(&rec->plane[0][at], 128, 16);
      else
        memcpy(&rec->plane[0][at], &ref->plane[0][at], 16);
    }
    for (int comp = 0; comp < 2; comp++) {
      for (int y = 0; y < 8; y++) {
        size_t at = (size_t)(8 * mb_y + y) * half_width + 8 * mb_x;
        if (pic->idr)
          memset(&rec->plane[1 + comp][at], 128, 8);
        else
          memcpy(&rec->plane[1 + comp][at], &ref->plane[1 + comp][at], 8);
      }
    }
    gv_enc_map_uncounted(s, pic, mb_x, mb_y, !pic->idr);
  }
}

/* failed rows clipped to the rows that are read; returns 0 when none is read */
static int clip_rows(gv_model_rows_t rows, int limit, int *first, int *last) {
  *first = rows.first < 0 ? 0 : rows.first;
  *last = min_int(rows.first + rows.count - 1, limit - 1);
  return rows.count > 0 && *first <= *last;
}

static int rows_meet(int first, int last, int low, int high) { return first <= high && low <= last; }

/* MB rows whose MBs are all fillers after failed reads: rows that need a failed source row, and
   in a P picture rows whose reference window holds a failed row (luma at S1, chroma only at S2).
   In an IDR picture those window rows are coded as usual and left out of pre-analysis. */
typedef struct {
  int read_error;
  int ref_error;
  int s1[GV_ENC_ROWS_MAX];
  int s2[GV_ENC_ROWS_MAX];
  int not_analysed[GV_ENC_ROWS_MAX];
} fault_rows_t;

static void mark_fault_rows(const gv_model_job_t *job, const gv_enc_params_t *prm, int idr,
                            int reads_reference, fault_rows_t *fault) {
  int coded_height = 16 * prm->mb_rows;
  int first;
  int last;
  memset(fault, 0, sizeof(*fault));
  if (clip_rows(job->src_luma_failed, prm->height, &first, &last)) {
    fault->read_error = 1;
    for (int y = 0; y < prm->mb_rows; y++)
      fault->s1[y] |= rows_meet(first, last, 16 * y, 16 * y + 15);
  }
  if (clip_rows(job->src_chroma_failed, prm->height / 2, &first, &last)) {
    fault->read_error = 1;
    for (int y = 0; y < prm->mb_rows; y++) fault->s1[y] |= rows_meet(first, last, 8 * y, 8 * y + 7);
  }
  if (!reads_reference) return;
  int *luma_rows = idr ? fault->not_analysed : fault->s1;
  int *chroma_rows = idr ? fault->not_analysed : fault->s2;
  if (clip_rows(job->ref_luma_failed, coded_height, &first, &last)) {
    fault->ref_error = 1;
    for (int y = 0; y < prm->mb_rows; y++)
      luma_rows[y] |= rows_meet(first, last, 16 * y - 40, 16 * y + 55);
  }
  if (clip_rows(job->ref_chroma_failed, coded_height / 2, &first, &last)) {
    fault->ref_error = 1;
    for (int y = 0; y < prm->mb_rows; y++)
      chroma_rows[y] |= rows_meet(first, last, 8 * y - 20, 8 * y + 27);
  }
  fault->read_error |= fault->ref_error;
}

/* the reference as the window holds it: failed rows carry the bytes of the failed beats */
static void overlay_failed_reads(gv_model_stream_t *s, const gv_model_job_t *job) {
  gv_enc_pic_t *ref = &s->ref;
  int half_width = ref->width / 2;
  int first;
  int last;
  if (clip_rows(job->ref_luma_failed, ref->height, &first, &last))
    for (int y = first; y <= last; y++)
      for (int x = 0; x < ref->width; x++)
        ref->plane[0][(size_t)y * ref->width + x] = job->failed_beat[x % 16];
  if (clip_rows(job->ref_chroma_failed, ref->height / 2, &first, &last))
    for (int y = first; y <= last; y++)
      for (int x = 0; x < half_width; x++)
        for (int comp = 0; comp < 2; comp++)
          ref->plane[1 + comp][(size_t)y * half_width + x] = job->failed_beat[(2 * x + comp) % 16];
}

/* the history rules at picture setup; returns 1 when a read of the previous map fails */
static int setup_history(const gv_model_stream_t *s, const gv_model_job_t *job,
                         gv_enc_picture_t *pic) {
  const gv_model_state_t *st = &s->state;
  const gv_enc_params_t *prm = &pic->prm;
  uint64_t map_size = (uint64_t)((prm->mb_cols + 15) / 16 * 16) * prm->mb_rows;
  range_t map = {job->mmap_base, map_size};
  range_t prev_map = {st->mmap_prev, map_size};
  int first;
  int last;

  pic->mmap_pitch = (prm->mb_cols + 15) / 16 * 16;
  pic->cold_threshold =
      (int)(((long long)st->noise_floor * prm->cold_gain) >> 4) + prm->cold_offset;
  pic->history = pic->analysed && prm->mmap_enable && st->mmap_hist &&
                 st->ref_width == (uint32_t)prm->width && st->ref_height == (uint32_t)prm->height &&
                 (job->mmap_base == st->mmap_prev || !overlap(map, prev_map));
  pic->mmap_old = job->mmap_prev ? job->mmap_prev : s->mmap_last;
  memset(pic->mmap_row_failed, 0, sizeof(pic->mmap_row_failed));
  if (!pic->history || !clip_rows(job->mmap_read_failed, prm->mb_rows, &first, &last)) return 0;
  for (int y = first; y <= last; y++) pic->mmap_row_failed[y] = 1;
  return 1;
}

int gv_model_encode(gv_model_stream_t *s, const gv_model_job_t *job, gv_model_out_t *out) {
  gv_model_state_t *st = &s->state;
  gv_model_state_t start = s->state;
  gv_enc_writer_t *w = &s->writer;
  gv_enc_rc_t *rc = &s->rc;
  gv_enc_picture_t pic;
  const gv_enc_params_t *prm = &pic.prm;
  int status = GV_MODEL_STATUS_OK;
  int fillers = 0;
  int committed;

  memset(out, 0, sizeof(*out));
  out->pic_type = GV_MODEL_PIC_NONE;
  out->ref_buf = st->ref_buf;
  out->ring_start = job->ring_wrptr & 0x7fffffffu;
  out->ring_wrptr = job->ring_wrptr;
  out->state = state_word(st);
  out->noise_floor = st->noise_floor;
  out->bucket_level = st->bucket_level;
  out->mmap_prev = st->mmap_prev;
  out->pic_qp = -1;
  out->recon_buf = -1;

  int reject = gv_model_check(job);
  if (reject) {
    out->status = reject;
    return reject;
  }

  /* picture setup */
  memset(&pic, 0, sizeof(pic));
  decode_params(job, &pic.prm);
  int geometry_same = st->ref_valid && st->ref_width == (uint32_t)prm->width &&
                      st->ref_height == (uint32_t)prm->height &&
                      st->ref_recon_stride == (uint32_t)prm->recon_stride &&
                      st->ref_recon_base0 == job->recon_base0 &&
                      st->ref_recon_base1 == job->recon_base1;
  pic.idr = !st->ref_valid || prm->force_idr || st->ref_damaged ||
            (prm->idr_period != 0 && st->pics_since_idr + 1 >= (uint32_t)prm->idr_period) ||
            !geometry_same;
  pic.pic_type =
      pic.idr ? GV_MODEL_PIC_IDR : (st->skip_next ? GV_MODEL_PIC_P_SKIP : GV_MODEL_PIC_P);
  pic.zero_only = pic.idr && geometry_same;

  /* an IDR picture is analysed only when its window runs on a reference of the same geometry,
     because after a change its search is in bypass and every SAD would read 0 */
  pic.analysed = pic.pic_type == GV_MODEL_PIC_P || pic.zero_only;
  pic.still_threshold =
      (int)(((long long)st->noise_floor * prm->still_gain) >> 4) + prm->still_offset;
  pic.motion_threshold =
      (int)(((long long)st->noise_floor * prm->motion_gain) >> 4) + prm->motion_offset;
  pic.decided_x = -1;
  pic.decided_y = -1;
  pic.decided_moving = 0;
  pic.roi_mask = job->roi_mask;
  if (prm->roi_enable && !job->roi_mask) return -1;
  pic.roi_row_bytes = 16 * ((prm->mb_cols + 127) / 128);

  long long start_need =
      (pic.idr ? IDR_CLOSE_COST + IDR_CLOSE_PER_MB * (long long)prm->mb_count : P_CLOSE_COST) +
      (prm->cap ? prm->cap : START_CAP_UNCAPPED);
  if (prm->ring_free < start_need) {
    out->status = GV_MODEL_STATUS_RING_NO_ROOM;
    return out->status;
  }

  if (prepare_buffers(s, prm)) return -1;
  int mmap_read_error = setup_history(s, job, &pic);
  load_source(s, job, prm);
  if (pic.pic_type != GV_MODEL_PIC_IDR &&
      (s->ref.width != s->src.width || s->ref.height != s->src.height))
    return -1;
  gv_enc_rc_start(rc, &s->rc_table, prm, &start, pic.pic_type, pic.analysed);

  /* failed reads: the window is used by P pictures and by IDR pictures that search the zero
     vector */
  fault_rows_t fault;
  int reads_reference = !pic.idr || pic.zero_only;
  mark_fault_rows(job, prm, pic.idr, reads_reference, &fault);
  if (fault.ref_error) overlay_failed_reads(s, job);
  int read_fillers = 0;

  w->idr = pic.idr;
  w->mb_cols = prm->mb_cols;
  w->mb_rows = prm->mb_rows;
  w->mb_count = prm->mb_count;
  w->crop_right = 16 * prm->mb_cols - prm->width;
  w->crop_bottom = 16 * prm->mb_rows - prm->height;
  w->frame_num = pic.idr ? 0 : (int)((st->frame_num + 1) & 0xffffu);
  w->idr_pic_id = (int)st->idr_pic_id;
  /* slices opened by an early close take the job's QP, because the writer's picture setup never
     carries the QP of rate control */
  w->pic_qp = prm->qp;
  w->cap = prm->cap;
  w->ring_free = prm->ring_free;
  gv_enc_writer_start(w);
  if (pic.idr) gv_enc_writer_param_sets(w);

  /* MBs in raster order, with the writer's replays */
  gv_enc_mb_t *mb = &s->pass;
  int m = 0;
  int force_pcm = 0;
  int first_in_slice = 1;
  while (m < prm->mb_count) {
    int at_abort = job->abort_after >= 0 && m >= job->abort_after;
    if (at_abort && !(job->abort_at_replay && m == job->abort_after)) {
      status = GV_MODEL_STATUS_ABORTED;
      break;
    }
    if (job->ring_error && m >= job->ring_error_after) {
      status = GV_MODEL_STATUS_RING_ERROR;
      break;
    }
    mb->mb_addr = m;
    mb->mb_x = m % prm->mb_cols;
    mb->mb_y = m / prm->mb_cols;
    mb->qp = rc->row_qp[mb->mb_y];
    mb->first_in_slice = first_in_slice;
    mb->force_pcm = force_pcm;
    mb->filler_s1 = !force_pcm && fault.s1[mb->mb_y];
    mb->filler = !force_pcm && (fault.s1[mb->mb_y] || fault.s2[mb->mb_y]);
    mb->not_analysed = fault.not_analysed[mb->mb_y];
    gv_enc_picture_t before = pic;
    gv_enc_writer_mark_t writer_before;
    gv_enc_writer_save(w, &writer_before);
    gv_enc_run_mb(s, &pic, mb);

    int decision = gv_enc_writer_mb(w, m, mb->kind == GV_MB_P_SKIP, mb->bits, mb->nbits,
                                    mb->align_pos, mb->qp);

    /* an abort taken at the writer's decision on this MB: only a cap replay has closed the
       slice by then, any other outcome leaves the picture as it was before the MB */
    if (at_abort && decision != GV_MODEL_COMMIT_REPLAY_PCM) {
      if (decision == GV_MODEL_COMMIT_REPLAY_CAP) {
        note_commit(s, m, decision);
      } else {
        gv_enc_writer_load(w, &writer_before);
        pic = before;
      }
      status = GV_MODEL_STATUS_ABORTED;
      break;
    }

    note_commit(s, m, decision);
    if (decision == GV_MODEL_COMMIT_OK) {
      gv_enc_commit_mb(s, &pic, mb);
      read_fillers += mb->filler;
      gv_enc_rc_mb(rc, prm, m, w->mb_end_bits, pic.counted, pic.still_count);
      m++;
      force_pcm = 0;
      first_in_slice = 0;
      continue;
    }
    if (decision == GV_MODEL_COMMIT_CLOSED) {
      pic = before;
      status = GV_MODEL_STATUS_RING_FULL;
      break;
    }

    /* a replay flushes the pipeline, so S2 forgets its left neighbour */
    pic.fme_left_inter = 0;
    pic.fme_left_x = 0;
    pic.fme_left_y = 0;
    force_pcm = decision == GV_MODEL_COMMIT_REPLAY_PCM;
    if (decision == GV_MODEL_COMMIT_REPLAY_CAP) {
      first_in_slice = 1;
      pic.slice_first_mb = m;
      pic.slice_index++;
    }
  }
  committed = m;
  if (job->ring_error && committed == prm->mb_count) status = GV_MODEL_STATUS_RING_ERROR;
  int ring_error = status == GV_MODEL_STATUS_RING_ERROR;

  /* early close; a ring error codes nothing more, because nothing of the picture is published */
  if (m < prm->mb_count) {
    if (!ring_error) fillers = gv_enc_writer_close(w, m);
    mark_fillers(s, &pic, m);
  }
  fillers += read_fillers;

  /* deblocking and the new reference */
  int recon_buf = st->ref_valid ? !st->ref_buf : 0;
  deblock(s, &pic);
  if (s->ref.width != s->rec.width || s->ref.height != s->rec.height)
    gv_enc_pic_alloc(&s->ref, s->rec.width, s->rec.height);
  int width = s->rec.width;
  for (int y = 0; y < s->rec.height; y++)
    memcpy(&s->ref.plane[0][(size_t)y * width], &s->recon_luma[(size_t)y * width], (size_t)width);
  for (int y = 0; y < s->rec.height / 2; y++) {
    for (int x = 0; x < width / 2; x++) {
      s->ref.plane[1][(size_t)y * width / 2 + x] = s->recon_chroma[(size_t)y * width + 2 * x];
      s->ref.plane[2][(size_t)y * width / 2 + x] = s->recon_chroma[(size_t)y * width + 2 * x + 1];
    }
  }

  /* stream state */
  gv_enc_rc_result_t rate;
  rate.pic_type = pic.pic_type;
  rate.complete = committed == prm->mb_count;
  rate.bytes = w->out_size;
  rate.analysed = pic.analysed;
  rate.sad_sum = pic.sad_sum;
  rate.counted = pic.counted;
  rate.still = pic.still_count;

  /* a ring error in mid-picture ends the picture without a report of rate control, so the
     sequencer keeps the QP of the picture setup, which is the job's */
  if (ring_error && committed < prm->mb_count) {
    st->qp6 = 6 * prm->qp;
  } else {
    gv_enc_rc_finish(rc, prm, &start, &rate, st);
  }
  if (pic.analysed) update_floor(st, &pic);

  /* the first P picture on a new reference takes FLOOR_MAX, because no picture of this geometry
     has been compared with a reference yet */
  if (pic.idr && !pic.analysed) st->noise_floor = (uint32_t)prm->floor_max;

  /* status after the writer's own, and the damaged reference */
  int write_error = job->recon_write_error || (prm->mmap_enable && job->mmap_write_error);
  if (status == GV_MODEL_STATUS_OK && (fault.read_error || mmap_read_error))
    status = GV_MODEL_STATUS_READ_ERROR;
  if (status == GV_MODEL_STATUS_OK && write_error) status = GV_MODEL_STATUS_WRITE_ERROR;
  st->ref_valid = 1;
  st->ref_buf = recon_buf;
  st->ref_damaged = committed < prm->mb_count || ring_error || write_error ||
                    (fault.ref_error && !pic.idr);
  st->frame_num = (uint32_t)w->frame_num;
  if (pic.idr) st->idr_pic_id = (st->idr_pic_id + 1) & 0xffffu;
  st->pics_since_idr = pic.idr ? 0 : st->pics_since_idr + 1;
  st->ref_width = (uint32_t)prm->width;
  st->ref_height = (uint32_t)prm->height;
  st->ref_recon_stride = (uint32_t)prm->recon_stride;
  st->ref_recon_base0 = job->recon_base0;
  st->ref_recon_base1 = job->recon_base1;

  /* the map just written is the next picture's history; a skip-only picture keeps the history
     it found, because it changes neither the reference nor the map */
  if (pic.pic_type != GV_MODEL_PIC_P_SKIP) {
    st->mmap_hist = pic.analysed && prm->mmap_enable && !job->mmap_write_error;
    st->mmap_prev = job->mmap_base;
    if (st->mmap_hist) memcpy(s->mmap_last, s->mmap, (size_t)out_pitch(prm) * prm->mb_rows);
  }

  /* completion */
  out->status = status;
  out->pic_type = pic.pic_type;
  out->ref_buf = st->ref_buf;
  out->wake = pic.wake;
  out->bytes = ring_error ? 0 : (uint32_t)w->out_size;
  out->ring_wrptr = advance_pointer(job->ring_wrptr, out->bytes, job->ring_size);
  out->slices = w->slices;
  out->fillers = fillers;
  out->committed_mbs = committed;
  out->state = state_word(st);
  out->noise_floor = st->noise_floor;
  out->bucket_level = st->bucket_level;
  out->pic_qp = rc->pic_qp;
  out->row_qp = rc->row_qp;
  out->nal = ring_error ? NULL : w->out;
  out->recon_written = 1;
  out->recon_complete = committed == prm->mb_count;
  out->recon_buf = recon_buf;
  out->coded_width = s->rec.width;
  out->coded_height = s->rec.height;
  out->recon_luma = s->recon_luma;
  out->recon_chroma = s->recon_chroma;
  out->mmap_pitch = (prm->mb_cols + 15) / 16 * 16;
  out->mmap_rows = prm->mb_rows;
  out->mmap = s->mmap;
  out->mmap_written = s->mmap_written;
  out->moving_count = pic.moving_count;
  out->mb_count = prm->mb_count;
  out->mbs = s->mbs;
  out->commit_count = s->commit_count;
  out->commits = s->commits;
  out->mmap_prev = st->mmap_prev;
  out->mmap_history = pic.history;
  return status;
}
