#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/gv_enc_internal.h"
#include "../../model/gv_enc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* job words in the order of tb_top_host's model_params */
enum {
  P_SIZE,
  P_SRC_STRIDE,
  P_RECON_STRIDE,
  P_RECON_BASE0,
  P_RECON_BASE1,
  P_MMAP_BASE,
  P_ROI_BASE,
  P_RING_BASE,
  P_RING_SIZE,
  P_SLICE_CAP,
  P_IDR_PERIOD,
  P_MODE,
  P_QP_LIMITS,
  P_RC_TARGET,
  P_RC_BUCKET,
  P_RC_CTRL,
  P_PRE_GAIN,
  P_PRE_STILL_OFFSET,
  P_PRE_MOTION_OFFSET,
  P_PRE_FLOOR,
  P_WAKE_THRESHOLD,
  P_RING_RDPTR,
  P_RING_WRPTR,
  P_JOB_SRC_LUMA,
  P_JOB_SRC_CHROMA,
  P_JOB_CTRL,
  P_ABORT_AFTER,
  P_ABORT_AT_REPLAY,
  P_SRC_LUMA_FAILED,
  P_SRC_LUMA_FAILED_ROWS,
  P_SRC_CHROMA_FAILED,
  P_SRC_CHROMA_FAILED_ROWS,
  P_REF_LUMA_FAILED,
  P_REF_LUMA_FAILED_ROWS,
  P_REF_CHROMA_FAILED,
  P_REF_CHROMA_FAILED_ROWS,
  P_RING_ERROR,
  P_RING_ERROR_AFTER,
  P_RECON_WRITE_ERROR,
  P_MMAP_WRITE_ERROR,
  P_FAILED_BEAT,
  P_RC_IDR = P_FAILED_BEAT + 4,
  P_COUNT
};

/* result words read back by tb_top_model_field */
enum {
  R_STATUS,
  R_PIC_TYPE,
  R_REF_BUF,
  R_WAKE,
  R_BYTES,
  R_RING_START,
  R_RING_WRPTR,
  R_SLICES,
  R_FILLERS,
  R_COMMITTED_MBS,
  R_STATE,
  R_NOISE_FLOOR,
  R_BUCKET_LEVEL,
  R_RECON_WRITTEN,
  R_RECON_COMPLETE,
  R_RECON_BUF,
  R_CODED_WIDTH,
  R_CODED_HEIGHT,
  R_MMAP_PITCH,
  R_MMAP_ROWS,
  R_MB_COUNT,
  R_COMMIT_COUNT,
  R_PIC_QP,
  R_MMAP_PREV,
  R_MMAP_HISTORY,
  R_RC_TARGET,
  R_QP6_BEFORE,
  R_QP6_AFTER,
  R_QP6_PLAN,
  R_ROW_OFFSET
};

/* fields of tb_top_model_mb */
enum { M_KIND, M_BITS, M_MV_X, M_MV_Y, M_FLAGS, M_SLICE, M_QP, M_ROW_QP };

static gv_model_stream_t *streams[2];
static gv_model_out_t result;
static int have_result;

/* reads a displayed-size NV12 file into planes with rows stride bytes apart */
static int read_source(const char *path, int width, int height, int stride, uint8_t **luma,
                       uint8_t **chroma) {
  FILE *file = fopen(path, "rb");
  int ok = file != NULL;
  *luma = (uint8_t *)calloc((size_t)stride * height, 1);
  *chroma = (uint8_t *)calloc((size_t)stride * height / 2, 1);
  for (int row = 0; ok && row < height; row++)
    ok = fread(*luma + (size_t)row * stride, 1, width, file) == (size_t)width;
  for (int row = 0; ok && row < height / 2; row++)
    ok = fread(*chroma + (size_t)row * stride, 1, width, file) == (size_t)width;
  if (file) fclose(file);
  if (!ok) printf("tb_top: model input %s is not a %dx%d NV12 picture\n", path, width, height);
  return ok ? 0 : -1;
}

/* ROI masks as stored at ROI_BASE, up to 32 bytes for each of 128 MB rows */
enum { ROI_BYTES = 32 * 128 };
static uint8_t roi_masks[2][ROI_BYTES];

void tb_top_model_roi(int stream, int index, int value) {
  if (stream >= 0 && stream < 2 && index >= 0 && index < ROI_BYTES)
    roi_masks[stream][index] = (uint8_t)value;
}

/* PRE_HIST and PRE_COLD of each stream context, at their reset values until a case writes them */
static int hist_regs_set[2];
static uint32_t pre_hist[2];
static uint32_t pre_cold[2];

void tb_top_model_hist_regs(int stream, int hist, int cold) {
  if (stream < 0 || stream > 1) return;
  hist_regs_set[stream] = 1;
  pre_hist[stream] = (uint32_t)hist;
  pre_cold[stream] = (uint32_t)cold;
}

/* the motion map at MMAP_PREV as memory holds it when the next job of the stream starts, and the
   MB rows whose map read fails in that job; both are used by that job only */
enum { MMAP_BYTES = 160 * 128 };
static uint8_t mmap_images[2][MMAP_BYTES];
static int mmap_image_set[2];
static gv_model_rows_t mmap_failed[2];

void tb_top_model_mmap_image(int stream, int index, int value) {
  if (stream < 0 || stream > 1 || index < 0 || index >= MMAP_BYTES) return;
  mmap_images[stream][index] = (uint8_t)value;
  mmap_image_set[stream] = 1;
}

void tb_top_model_mmap_read_error(int stream, int first_row, int rows) {
  if (stream < 0 || stream > 1) return;
  mmap_failed[stream].first = first_row;
  mmap_failed[stream].count = rows;
}

/* rate figures of the last job, from the model's rate control and the stream state */
static struct {
  int target;
  int qp6_before;
  int qp6_after;
  int qp6_plan;
  int row_offset;
} rate;

static void rate_figures(const gv_model_stream_t *stream, const gv_model_state_t *before) {
  const gv_enc_rc_t *rc = &stream->rc;
  int rows = result.coded_height / 16;
  memset(&rate, 0, sizeof(rate));
  rate.target = (int)rc->target;
  rate.qp6_before = before->qp6;
  rate.qp6_after = stream->state.qp6;
  rate.qp6_plan = rc->q6;
  for (int row = 0; result.row_qp && row < rows && row < GV_ENC_ROWS_MAX; row++)
    rate.row_offset += result.row_qp[row] - rc->planned[row];
}

/* returns the completion status of the job, or -1 when the model could not run it */
int tb_top_model_encode(int stream, const int *params, const char *source) {
  gv_model_job_t job;
  gv_model_state_t before;
  uint8_t *luma;
  uint8_t *chroma;
  int width = params[P_SIZE] & 0xfff;
  int height = (params[P_SIZE] >> 16) & 0xfff;
  int status;

  have_result = 0;
  if (stream < 0 || stream > 1) return -1;
  if (read_source(source, width, height, params[P_SRC_STRIDE], &luma, &chroma) != 0) {
    free(luma);
    free(chroma);
    return -1;
  }
  memset(&job, 0, sizeof(job));
  job.size = (uint32_t)params[P_SIZE];
  job.src_stride = (uint32_t)params[P_SRC_STRIDE];
  job.recon_stride = (uint32_t)params[P_RECON_STRIDE];
  job.recon_base0 = (uint32_t)params[P_RECON_BASE0];
  job.recon_base1 = (uint32_t)params[P_RECON_BASE1];
  job.mmap_base = (uint32_t)params[P_MMAP_BASE];
  job.roi_base = (uint32_t)params[P_ROI_BASE];
  job.ring_base = (uint32_t)params[P_RING_BASE];
  job.ring_size = (uint32_t)params[P_RING_SIZE];
  job.slice_cap = (uint32_t)params[P_SLICE_CAP];
  job.idr_period = (uint32_t)params[P_IDR_PERIOD];
  job.mode = (uint32_t)params[P_MODE];
  job.qp_limits = (uint32_t)params[P_QP_LIMITS];
  job.rc_target = (uint32_t)params[P_RC_TARGET];
  job.rc_bucket = (uint32_t)params[P_RC_BUCKET];
  job.rc_ctrl = (uint32_t)params[P_RC_CTRL];
  job.pre_gain = (uint32_t)params[P_PRE_GAIN];
  job.pre_still_offset = (uint32_t)params[P_PRE_STILL_OFFSET];
  job.pre_motion_offset = (uint32_t)params[P_PRE_MOTION_OFFSET];
  job.pre_floor = (uint32_t)params[P_PRE_FLOOR];
  job.wake_threshold = (uint32_t)params[P_WAKE_THRESHOLD];
  job.ring_rdptr = (uint32_t)params[P_RING_RDPTR];
  job.ring_wrptr = (uint32_t)params[P_RING_WRPTR];
  job.job_src_luma = (uint32_t)params[P_JOB_SRC_LUMA];
  job.job_src_chroma = (uint32_t)params[P_JOB_SRC_CHROMA];
  job.job_ctrl = (uint32_t)params[P_JOB_CTRL];
  job.rc_idr = (uint32_t)params[P_RC_IDR];
  job.src_luma = luma;
  job.src_chroma = chroma;
  job.roi_mask = roi_masks[stream];
  job.abort_after = params[P_ABORT_AFTER];
  job.abort_at_replay = params[P_ABORT_AT_REPLAY];
  job.src_luma_failed.first = params[P_SRC_LUMA_FAILED];
  job.src_luma_failed.count = params[P_SRC_LUMA_FAILED_ROWS];
  job.src_chroma_failed.first = params[P_SRC_CHROMA_FAILED];
  job.src_chroma_failed.count = params[P_SRC_CHROMA_FAILED_ROWS];
  job.ref_luma_failed.first = params[P_REF_LUMA_FAILED];
  job.ref_luma_failed.count = params[P_REF_LUMA_FAILED_ROWS];
  job.ref_chroma_failed.first = params[P_REF_CHROMA_FAILED];
  job.ref_chroma_failed.count = params[P_REF_CHROMA_FAILED_ROWS];
  job.ring_error = params[P_RING_ERROR];
  job.ring_error_after = params[P_RING_ERROR_AFTER];
  job.recon_write_error = params[P_RECON_WRITE_ERROR];
  job.mmap_write_error = params[P_MMAP_WRITE_ERROR];
  for (int k = 0; k < 16; k++)
    job.failed_beat[k] = (uint8_t)((uint32_t)params[P_FAILED_BEAT + k / 4] >> (8 * (k % 4)));
  job.pre_hist = hist_regs_set[stream] ? pre_hist[stream] : GV_MODEL_PRE_HIST_RESET;
  job.pre_cold = hist_regs_set[stream] ? pre_cold[stream] : GV_MODEL_PRE_COLD_RESET;
  job.mmap_prev = mmap_image_set[stream] ? mmap_images[stream] : NULL;
  job.mmap_read_failed = mmap_failed[stream];
  mmap_image_set[stream] = 0;
  mmap_failed[stream].count = 0;

  if (!streams[stream]) streams[stream] = gv_model_stream_new();
  gv_model_stream_get_state(streams[stream], &before);
  status = gv_model_encode(streams[stream], &job, &result);
  have_result = 1;
  if (status >= 0) rate_figures(streams[stream], &before);
  free(luma);
  free(chroma);
  return status;
}

/* the model's submission check of a job, 0 or the rejection code */
int tb_top_model_check(const int *params) {
  gv_model_job_t job;
  memset(&job, 0, sizeof(job));
  job.size = (uint32_t)params[P_SIZE];
  job.src_stride = (uint32_t)params[P_SRC_STRIDE];
  job.recon_stride = (uint32_t)params[P_RECON_STRIDE];
  job.recon_base0 = (uint32_t)params[P_RECON_BASE0];
  job.recon_base1 = (uint32_t)params[P_RECON_BASE1];
  job.mmap_base = (uint32_t)params[P_MMAP_BASE];
  job.roi_base = (uint32_t)params[P_ROI_BASE];
  job.ring_base = (uint32_t)params[P_RING_BASE];
  job.ring_size = (uint32_t)params[P_RING_SIZE];
  job.slice_cap = (uint32_t)params[P_SLICE_CAP];
  job.mode = (uint32_t)params[P_MODE];
  job.qp_limits = (uint32_t)params[P_QP_LIMITS];
  job.rc_ctrl = (uint32_t)params[P_RC_CTRL];
  job.job_src_luma = (uint32_t)params[P_JOB_SRC_LUMA];
  job.job_src_chroma = (uint32_t)params[P_JOB_SRC_CHROMA];
  job.job_ctrl = (uint32_t)params[P_JOB_CTRL];
  job.rc_idr = (uint32_t)params[P_RC_IDR];
  return gv_model_check(&job);
}

int tb_top_model_field(int index) {
  if (!have_result) return -1;
  switch (index) {
    case R_STATUS: return result.status;
    case R_PIC_TYPE: return result.pic_type;
    case R_REF_BUF: return result.ref_buf;
    case R_WAKE: return result.wake;
    case R_BYTES: return (int)result.bytes;
    case R_RING_START: return (int)result.ring_start;
    case R_RING_WRPTR: return (int)result.ring_wrptr;
    case R_SLICES: return result.slices;
    case R_FILLERS: return result.fillers;
    case R_COMMITTED_MBS: return result.committed_mbs;
    case R_STATE: return (int)result.state;
    case R_NOISE_FLOOR: return (int)result.noise_floor;
    case R_BUCKET_LEVEL: return (int)result.bucket_level;
    case R_RECON_WRITTEN: return result.recon_written;
    case R_RECON_COMPLETE: return result.recon_complete;
    case R_RECON_BUF: return result.recon_buf;
    case R_CODED_WIDTH: return result.coded_width;
    case R_CODED_HEIGHT: return result.coded_height;
    case R_MMAP_PITCH: return result.mmap_pitch;
    case R_MMAP_ROWS: return result.mmap_rows;
    case R_MB_COUNT: return result.mb_count;
    case R_COMMIT_COUNT: return result.commit_count;
    case R_PIC_QP: return result.pic_qp;
    case R_MMAP_PREV: return (int)result.mmap_prev;
    case R_MMAP_HISTORY: return result.mmap_history;
    case R_RC_TARGET: return rate.target;
    case R_QP6_BEFORE: return rate.qp6_before;
    case R_QP6_AFTER: return rate.qp6_after;
    case R_QP6_PLAN: return rate.qp6_plan;
    case R_ROW_OFFSET: return rate.row_offset;
    default: return -1;
  }
}

int tb_top_model_nal(int index) {
  if (!have_result || !result.nal || index < 0 || (uint32_t)index >= result.bytes) return -1;
  return result.nal[index];
}

/* plane 0 luma, 1 interleaved CbCr, rows coded_width bytes apart */
int tb_top_model_recon(int plane, int index) {
  int size = result.coded_width * result.coded_height;
  const uint8_t *data = plane ? result.recon_chroma : result.recon_luma;
  if (!have_result || !result.recon_written || !data || index < 0) return -1;
  if (index >= (plane ? size / 2 : size)) return -1;
  return data[index];
}

/* a byte of the motion map, or -1 where the model writes none */
int tb_top_model_mmap(int index) {
  if (!have_result || !result.mmap || !result.mmap_written || index < 0 ||
      index >= result.mmap_pitch * result.mmap_rows)
    return -1;
  return result.mmap_written[index] ? result.mmap[index] : -1;
}

/* one field of the model's decisions on an MB, in raster order */
int tb_top_model_mb(int index, int field) {
  if (!have_result || !result.mbs || index < 0 || index >= result.mb_count) return -1;
  const gv_model_mb_t *mb = &result.mbs[index];
  switch (field) {
    case M_KIND: return mb->kind;
    case M_BITS: return mb->mb_bits;
    case M_MV_X: return mb->mv_x;
    case M_MV_Y: return mb->mv_y;
    case M_FLAGS: return mb->flags;
    case M_SLICE: return mb->slice;
    case M_QP: return mb->qp;
    case M_ROW_QP:
      if (!result.row_qp || result.coded_width < 16) return -1;
      return result.row_qp[index / (result.coded_width / 16)];
    default: return -1;
  }
}

/* writer decision number index: 0 for its MB address, 1 for its kind */
int tb_top_model_commit(int index, int field) {
  if (!have_result || !result.commits || index < 0 || index >= result.commit_count) return -1;
  return field ? result.commits[index].kind : result.commits[index].mb_addr;
}

/* a reference sample as memory holds it after a failed write of the reconstruction */
int tb_top_model_patch(int stream, int plane, int x, int y, int value) {
  if (stream < 0 || stream > 1 || !streams[stream]) return -1;
  return gv_model_stream_set_reference_sample(streams[stream], plane, x, y, value);
}

void tb_top_model_reset(int stream) {
  if (stream >= 0 && stream < 2 && streams[stream]) gv_model_stream_reset(streams[stream]);
}

#ifdef __cplusplus
}
#endif
