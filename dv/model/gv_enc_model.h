#ifndef GV_ENC_MODEL_H
#define GV_ENC_MODEL_H

/* Testbench use: keep one stream object per stream context and call gv_model_encode once per
   job that left the queue, in job order, with the context registers and job window captured at
   submission and the memory images the job reads. Register fields are passed as the raw 32-bit
   register values; clear the whole job structure first, so that fields added later stay 0, and
   set PRE_HIST, PRE_COLD and RC_IDR, whose reset values are not 0 (GV_MODEL_*_RESET). The
   arrays behind the pointers of gv_model_out_t belong to the stream object and stay valid until
   its next encode or free. After an early close the reconstruction holds the MBs as the stream
   codes them, so it differs from what a decoder shows only where a failed read fed it. All entry
   points are plain C, so a DPI-C import or a small C wrapper can call them. */

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum {
  GV_MODEL_STATUS_OK = 0,
  GV_MODEL_STATUS_ABORTED_QUEUED = 1,
  GV_MODEL_STATUS_ABORTED = 2,
  GV_MODEL_STATUS_READ_ERROR = 3,
  GV_MODEL_STATUS_WRITE_ERROR = 4,
  GV_MODEL_STATUS_RING_ERROR = 5,
  GV_MODEL_STATUS_RING_FULL = 6,
  GV_MODEL_STATUS_RING_NO_ROOM = 7,
  GV_MODEL_REJ_QUEUE_FULL = 8,
  GV_MODEL_REJ_SIZE = 9,
  GV_MODEL_REJ_QP = 10,
  GV_MODEL_REJ_ALIGN = 11,
  GV_MODEL_REJ_STRIDE = 12,
  GV_MODEL_REJ_OVERLAP = 13,
  GV_MODEL_REJ_RING = 14,
  GV_MODEL_REJ_PARAM = 15
};

enum { GV_MODEL_PIC_IDR = 0, GV_MODEL_PIC_P = 1, GV_MODEL_PIC_P_SKIP = 2, GV_MODEL_PIC_NONE = 3 };

/* writer decisions, in the order of gv_model_out_t.commits */
enum {
  GV_MODEL_COMMIT_OK = 0,
  GV_MODEL_COMMIT_REPLAY_CAP = 1,
  GV_MODEL_COMMIT_REPLAY_PCM = 2,
  GV_MODEL_COMMIT_CLOSED = 3
};

/* gv_model_mb_t.flags */
enum {
  GV_MODEL_MB_COMMITTED = 1,
  GV_MODEL_MB_STILL = 2,
  GV_MODEL_MB_MOVING = 4,
  GV_MODEL_MB_ROI = 8,
  GV_MODEL_MB_FILLER = 16,
  GV_MODEL_MB_ANALYSED = 32,
  GV_MODEL_MB_HISTORY = 64
};

/* reset values of PRE_HIST, PRE_COLD and RC_IDR */
enum {
  GV_MODEL_PRE_HIST_RESET = 0x0300f118,
  GV_MODEL_PRE_COLD_RESET = 0x08000030,
  GV_MODEL_RC_IDR_RESET = 6
};

/* rows first to first + count - 1 of a plane, none when count is 0 */
typedef struct {
  int32_t first;
  int32_t count;
} gv_model_rows_t;

typedef struct {
  /* stream context, raw register values */
  uint32_t size;
  uint32_t src_stride;
  uint32_t recon_stride;
  uint32_t recon_base0;
  uint32_t recon_base1;
  uint32_t mmap_base;
  uint32_t roi_base;
  uint32_t ring_base;
  uint32_t ring_size;
  uint32_t slice_cap;
  uint32_t idr_period;
  uint32_t mode;
  uint32_t qp_limits;
  uint32_t rc_target;
  uint32_t rc_bucket;
  uint32_t rc_ctrl;
  uint32_t pre_gain;
  uint32_t pre_still_offset;
  uint32_t pre_motion_offset;
  uint32_t pre_floor;
  uint32_t wake_threshold;
  uint32_t ring_rdptr;
  uint32_t ring_wrptr;

  /* job window, raw register values */
  uint32_t job_src_luma;
  uint32_t job_src_chroma;
  uint32_t job_ctrl;

  /* memory images */
  const uint8_t *src_luma;
  const uint8_t *src_chroma;
  const uint8_t *roi_mask;

  /* committed MBs before an abort of the running job, -1 for none; abort_at_replay set when the
     abort was taken after the writer had closed the slice for a cap replay of the next MB */
  int32_t abort_after;
  int32_t abort_at_replay;

  /* bus faults: whole rows of each plane whose reads failed, the 16 bytes that every failed read
     beat returned, a ring burst that failed twice after ring_error_after committed MBs, and write
     errors on the reconstruction and the motion map */
  gv_model_rows_t src_luma_failed;
  gv_model_rows_t src_chroma_failed;
  gv_model_rows_t ref_luma_failed;
  gv_model_rows_t ref_chroma_failed;
  uint8_t failed_beat[16];
  int32_t ring_error;
  int32_t ring_error_after;
  int32_t recon_write_error;
  int32_t mmap_write_error;

  /* PRE_HIST and PRE_COLD, raw register values; note that their reset values are not 0 */
  uint32_t pre_hist;
  uint32_t pre_cold;

  /* the motion map at MMAP_PREV as memory holds it at job start, mb_rows rows of the map pitch;
     NULL takes the map that the stream object wrote last */
  const uint8_t *mmap_prev;

  /* MB rows whose motion map read failed, in a picture with history */
  gv_model_rows_t mmap_read_failed;

  /* RC_IDR, raw register value; note that its reset value is not 0 */
  uint32_t rc_idr;
} gv_model_job_t;

typedef struct {
  int32_t kind;
  int32_t qp;
  int32_t deblock_qp;
  int32_t mv_x;
  int32_t mv_y;
  int32_t mb_bits;
  int32_t cbp;
  int32_t i16_mode;
  int32_t chroma_mode;
  int32_t zero_sad;
  int32_t flags;
  int32_t slice;
  /* Intra4x4 modes of blocks 10, 11, 14 and 15, four bits each from bit 0, 0 for other kinds */
  int32_t i4_bottom;
} gv_model_mb_t;

typedef struct {
  int32_t mb_addr;
  int32_t kind;
} gv_model_commit_t;

typedef struct {
  /* completion entry */
  int32_t status;
  int32_t pic_type;
  int32_t ref_buf;
  int32_t wake;
  uint32_t bytes;
  uint32_t ring_start;
  uint32_t ring_wrptr;
  int32_t slices;
  int32_t fillers;
  int32_t committed_mbs;

  /* stream state after the job, as the STATE, NOISE_FLOOR and BUCKET_LEVEL registers show it */
  uint32_t state;
  uint32_t noise_floor;
  uint32_t bucket_level;

  /* QP of the picture from rate control, or of the job, and of every MB row */
  int32_t pic_qp;
  const int32_t *row_qp;

  /* the picture's NAL units as written to the ring, without the wrap */
  const uint8_t *nal;

  /* reconstruction buffer contents, coded size, rows coded_width bytes apart */
  int32_t recon_written;
  int32_t recon_complete;
  int32_t recon_buf;
  int32_t coded_width;
  int32_t coded_height;
  const uint8_t *recon_luma;
  const uint8_t *recon_chroma;

  /* motion map, mmap_pitch bytes per MB row; only bytes with mmap_written set are written */
  int32_t mmap_pitch;
  int32_t mmap_rows;
  const uint8_t *mmap;
  const uint8_t *mmap_written;
  int32_t moving_count;

  /* decisions per MB in raster order, and every writer decision in order */
  int32_t mb_count;
  const gv_model_mb_t *mbs;
  int32_t commit_count;
  const gv_model_commit_t *commits;

  /* MMAP_PREV after the job, and whether the picture decided its MBs with history */
  uint32_t mmap_prev;
  int32_t mmap_history;
} gv_model_out_t;

/* stream state kept between jobs */
typedef struct {
  int32_t ref_valid;
  int32_t ref_buf;
  int32_t ref_damaged;
  int32_t skip_next;
  int32_t scene_change;
  int32_t prev_still;
  int32_t qp6;
  uint32_t frame_num;
  uint32_t idr_pic_id;
  uint32_t pics_since_idr;
  uint32_t noise_floor;
  uint32_t prev_sad_sum;
  uint32_t bucket_level;
  uint32_t ref_width;
  uint32_t ref_height;
  uint32_t ref_recon_stride;
  uint32_t ref_recon_base0;
  uint32_t ref_recon_base1;
  int32_t mmap_hist;
  uint32_t mmap_prev;
} gv_model_state_t;

typedef struct gv_model_stream gv_model_stream_t;

gv_model_stream_t *gv_model_stream_new(void);
void gv_model_stream_free(gv_model_stream_t *s);

/* one job; returns the status code of the completion, the rejection code of a job that the
   submission checks refuse (the stream is then unchanged), or -1 when the job cannot be modelled
   (a P picture without a reference of its size, ROI_EN without a mask image, no memory) */
int gv_model_encode(gv_model_stream_t *s, const gv_model_job_t *job, gv_model_out_t *out);

/* the submission checks after the queue check; returns 0 or the rejection code */
int gv_model_check(const gv_model_job_t *job);

/* STREAM_CMD.RESET_STATE */
void gv_model_stream_reset(gv_model_stream_t *s);

void gv_model_stream_get_state(const gv_model_stream_t *s, gv_model_state_t *state);
void gv_model_stream_set_state(gv_model_stream_t *s, const gv_model_state_t *state);

/* loads the reference picture, luma and interleaved CbCr planes with rows stride bytes apart;
   returns 0, or -1 for a size outside the limits */
int gv_model_stream_set_reference(gv_model_stream_t *s, const uint8_t *luma, const uint8_t *chroma,
                                  int32_t stride, int32_t coded_width, int32_t coded_height);

/* replaces one sample of the reference picture (plane 0 luma, 1 Cb, 2 Cr), as memory holds it
   after a failed write; returns 0, or -1 outside the picture */
int gv_model_stream_set_reference_sample(gv_model_stream_t *s, int plane, int x, int y, int value);

#ifdef __cplusplus
}
#endif

#endif
