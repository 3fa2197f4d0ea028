#ifndef GV_ENC_INTERNAL_H
#define GV_ENC_INTERNAL_H

#include <stdint.h>

#include "gv_cavlc_model.h"
#include "gv_enc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* coded (MB-aligned) picture, Cb and Cr as separate half-size planes */
typedef struct {
  int width;
  int height;
  uint8_t *plane[3];
} gv_enc_pic_t;

int gv_enc_pic_alloc(gv_enc_pic_t *pic, int width, int height);
void gv_enc_pic_free(gv_enc_pic_t *pic);
void gv_enc_pic_copy(gv_enc_pic_t *to, const gv_enc_pic_t *from);

/* samples clamped to the coded picture, as the reference window returns them */
int gv_enc_luma_at(const gv_enc_pic_t *pic, int x, int y);
int gv_enc_chroma_at(const gv_enc_pic_t *pic, int comp, int x, int y);

/* floor division by 2^bits, also for negative values */
int gv_enc_asr(int value, int bits);

/* sum of the absolute 4x4 Hadamard coefficients of a raster block */
int gv_enc_hadamard_sum(const int *diff16);

/* integer search, with the argument and result layouts of gv_ime_model.h */
int gv_enc_sad(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, int mb_x, int mb_y, int x, int y);
int gv_enc_quadrant_sad(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, int mb_x, int mb_y);
void gv_enc_ime(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, const int *args, int *res);

/* sub-pel refinement, with the layouts of gv_fme_model.h; pred holds the 48 words of the
   prediction buffer */
int gv_enc_luma_mc(const gv_enc_pic_t *ref, int x, int y, int mv_x, int mv_y);
int gv_enc_chroma_mc(const gv_enc_pic_t *ref, int comp, int x, int y, int mv_x, int mv_y);
void gv_enc_fme(const gv_enc_pic_t *ref, const gv_enc_pic_t *src, const int *args, int *res,
                uint8_t pred[48][16]);

/* intra prediction on one set of edge samples (16 for luma, 8 for one chroma component) */
typedef struct {
  int have_left;
  int have_above;
  int have_corner;
  int left[16];
  int above[16];
  int corner;
} gv_enc_edge_t;

enum { GV_I16_VERTICAL = 0, GV_I16_HORIZONTAL = 1, GV_I16_DC = 2, GV_I16_PLANE = 3 };
enum { GV_CHROMA_DC = 0, GV_CHROMA_HORIZONTAL = 1, GV_CHROMA_VERTICAL = 2, GV_CHROMA_PLANE = 3 };

int gv_enc_i16_mode_ok(const gv_enc_edge_t *edge, int mode);
void gv_enc_i16_pred(const gv_enc_edge_t *edge, int mode, int *pred256);
int gv_enc_chroma_mode_ok(const gv_enc_edge_t *edge, int mode);
void gv_enc_chroma_pred(const gv_enc_edge_t *edge, int mode, int *pred64);

/* bitstream writer */
typedef struct {
  int idr;
  int mb_cols;
  int mb_rows;
  int mb_count;
  int crop_right;
  int crop_bottom;
  int frame_num;
  int idr_pic_id;
  int pic_qp;
  int cap;
  long long ring_free;

  uint8_t *out;
  int out_size;
  int out_cap;
  int slices;

  int in_slice;
  int pending;
  uint8_t *rbsp;
  int rbsp_cap;
  int bits;
  int ep_done;
  int ep_bytes;
  int ep_zeros;

  /* bits accounted by the event of the last committed MB, before a close that follows it */
  long long mb_end_bits;
} gv_enc_writer_t;

enum { GV_ENC_PCM_LIMIT = 3200 };

void gv_enc_writer_start(gv_enc_writer_t *w);
void gv_enc_writer_release(gv_enc_writer_t *w);
void gv_enc_writer_param_sets(gv_enc_writer_t *w);
int gv_enc_level_idc(int mb_cols, int mb_rows);

/* one MB offered to the writer: the MB layer bits, one per element, and the alignment position
   of an I_PCM MB (-1 otherwise); returns a GV_MODEL_COMMIT_* decision */
int gv_enc_writer_mb(gv_enc_writer_t *w, int mb_addr, int skip, const int *bits, int nbits,
                     int align_pos, int qp);

/* early close before MB next_mb; returns the number of filler MBs */
int gv_enc_writer_close(gv_enc_writer_t *w, int next_mb);

/* writer position, to take back an MB that the writer committed */
typedef struct {
  int in_slice;
  int pending;
  int bits;
  int ep_done;
  int ep_bytes;
  int ep_zeros;
  int slices;
  int out_size;
} gv_enc_writer_mark_t;

void gv_enc_writer_save(const gv_enc_writer_t *w, gv_enc_writer_mark_t *mark);
void gv_enc_writer_load(gv_enc_writer_t *w, const gv_enc_writer_mark_t *mark);

/* bits of the picture accounted so far: the bytes written after emulation prevention, and the
   bits of the open slice that do not fill a byte yet */
long long gv_enc_writer_bits(const gv_enc_writer_t *w);

/* whole-model state shared by the picture loop and the MB pass */
enum { GV_ENC_HIST_BINS = 64 };

/* committed state of one MB that later MBs read */
typedef struct {
  int inter;
  int mv_x;
  int mv_y;
  int tc[GV_TC_SIZE];
  int i4;
  int i4_mode[16];
} gv_enc_nbr_t;

/* stream context and job window, decoded */
typedef struct {
  int width;
  int height;
  int mb_cols;
  int mb_rows;
  int mb_count;
  int src_stride;
  int recon_stride;
  int cap;
  int idr_period;
  int mmap_enable;
  int roi_enable;
  int still_gain;
  int motion_gain;
  int still_offset;
  int motion_offset;
  int percentile;
  int floor_max;
  int wake_threshold;
  int level_gain;
  int level_step;
  int explain;
  int level_offset;
  int cold_gain;
  int cold_offset;
  int force_idr;
  int qp;
  long long ring_size;
  long long ring_free;

  /* rate control */
  int rc_enable;
  int qp_min;
  int qp_max;
  int row_step;
  long long rc_target;
  int rc_idr_ratio;
  long long rc_bucket;
  int bucket_high;
  int scene_threshold;
} gv_enc_params_t;

/* rate control of one picture */
enum { GV_ENC_ROWS_MAX = 128 };

/* bits of each row up to the decision column and in all, at the picture's fractional QP */
typedef struct {
  uint16_t head[GV_ENC_ROWS_MAX];
  uint16_t row[GV_ENC_ROWS_MAX];
} gv_enc_rc_bank_t;

/* row table of a stream, kept by rate control beside the stream state */
typedef struct {
  gv_enc_rc_bank_t bank[2];
  int in_use;
  int valid;
  int rows;
  int cols;
  int q6;
  int unit;
} gv_enc_rc_table_t;

typedef struct {
  int pic_qp;
  int q6;
  int fraction;
  int idr;
  int fixed_rows;
  int rows;
  int cols;
  int lag;
  int column;

  /* targets in bytes, budget and minimum in units of 2^unit bits */
  long long effective_target;
  long long target;
  int unit;
  long long budget;
  long long minimum;

  /* floored table in use, or the flat one */
  int shaped;
  int spare;
  int table_q6;
  long long head[GV_ENC_ROWS_MAX];
  long long whole[GV_ENC_ROWS_MAX];

  int32_t planned[GV_ENC_ROWS_MAX];
  int32_t row_qp[GV_ENC_ROWS_MAX];
  int decided[GV_ENC_ROWS_MAX];
  int offsets[GV_ENC_ROWS_MAX];
  long long row_bits[GV_ENC_ROWS_MAX];
  long long row_start;
  int loop_step;
  gv_enc_rc_table_t *table;
} gv_enc_rc_t;

void gv_enc_rc_start(gv_enc_rc_t *rc, gv_enc_rc_table_t *table, const gv_enc_params_t *prm,
                     const gv_model_state_t *start, int pic_type, int analysed);

/* accounting event of a committed MB, with the bits of the picture accounted up to and including
   it, and the MBs counted and counted still by pre-analysis up to and including it */
void gv_enc_rc_mb(gv_enc_rc_t *rc, const gv_enc_params_t *prm, int mb_addr, long long bits,
                  int counted, int still);

/* rate fields of the stream state after the picture; start is the state at picture setup */
typedef struct {
  int pic_type;
  int complete;
  long long bytes;
  int analysed;
  uint32_t sad_sum;
  int counted;
  int still;
} gv_enc_rc_result_t;

void gv_enc_rc_finish(gv_enc_rc_t *rc, const gv_enc_params_t *prm,
                      const gv_model_state_t *start, const gv_enc_rc_result_t *result,
                      gv_model_state_t *st);

/* one pass of one MB through S1 to S4 */
typedef struct {
  int mb_addr;
  int mb_x;
  int mb_y;
  int qp;
  int first_in_slice;
  int force_pcm;

  /* marked by a failed read, at S1 (source or reference luma) or only at S2 (reference chroma) */
  int filler;
  int filler_s1;

  int zero_sad;
  int quadrant_sad;
  int best_sad;
  int still;
  int moving;
  int roi;

  /* background level read from the previous motion map, when the MB has history */
  int history;
  int old_level;

  int kind;
  int mv_x;
  int mv_y;
  int i16_mode;
  int chroma_mode;
  int i4_mode[16];
  int cbp_luma;
  int cbp_chroma;
  int mb_qp;
  int chain_qp;
  int deblock_qp;
  int nz;

  uint8_t luma[16][16];
  uint8_t chroma[2][8][8];
  int syn[GV_SYN_SIZE];
  int lvl[GV_LVL_SIZE];
  int tc[GV_TC_SIZE];
  int bits[GV_MAX_MB_BITS];
  int nbits;
  int align_pos;
} gv_enc_mb_t;

/* picture in progress */
typedef struct {
  gv_enc_params_t prm;
  int pic_type;
  int idr;
  int analysed;
  int zero_only;
  int still_threshold;
  int motion_threshold;
  const uint8_t *roi_mask;
  int roi_row_bytes;

  /* motion-map history: the previous map as read, and the MB rows whose read failed */
  int history;
  int cold_threshold;
  const uint8_t *mmap_old;
  int mmap_pitch;
  int mmap_row_failed[GV_ENC_ROWS_MAX];

  /* last decision answered, which lowers the quadrant margin of the MB to its right */
  int decided_x;
  int decided_y;
  int decided_moving;

  int slice_first_mb;
  int slice_index;
  int qp_pred;
  int ime_left_x;
  int ime_left_y;
  int fme_left_inter;
  int fme_left_x;
  int fme_left_y;

  int hist[GV_ENC_HIST_BINS];
  int counted;
  int still_count;
  uint32_t sad_sum;
  int moving_count;
  int wake;
} gv_enc_picture_t;

struct gv_model_stream {
  gv_model_state_t state;
  gv_enc_pic_t ref;
  gv_enc_pic_t src;
  gv_enc_pic_t rec;
  gv_enc_writer_t writer;
  gv_enc_mb_t pass;
  gv_enc_rc_t rc;
  gv_enc_rc_table_t rc_table;

  int mb_capacity;
  gv_enc_nbr_t *nbr;
  gv_model_mb_t *mbs;
  int *dbf_nz;
  uint8_t *mmap;
  uint8_t *mmap_written;
  uint8_t *mmap_last;
  uint8_t *recon_luma;
  uint8_t *recon_chroma;
  int recon_capacity;
  gv_model_commit_t *commits;
  int commit_count;
  int commit_capacity;
};

void gv_enc_run_mb(gv_model_stream_t *s, gv_enc_picture_t *pic, gv_enc_mb_t *mb);

/* S3 residual of an Intra16x16 or inter MB from its source and prediction (luma, Cb and Cr in
   raster order): levels, coded block pattern, nonzero flags and reconstruction */
void gv_enc_residual(gv_enc_mb_t *mb, int intra16, const int *src384, const int *pred384);

/* Intra16x16 and chroma mode choice of S2; returns the smallest Intra16x16 SATD */
int gv_enc_intra_choice(const gv_enc_pic_t *src, const gv_enc_pic_t *rec, int mb_x, int mb_y,
                        int have_left, int have_above, int have_corner, int *i16_mode,
                        int *chroma_mode);
void gv_enc_commit_mb(gv_model_stream_t *s, gv_enc_picture_t *pic, const gv_enc_mb_t *mb);

/* ROI bit of an MB, 1 with ROI_EN clear */
int gv_enc_roi_bit(const gv_enc_picture_t *pic, int mb_x, int mb_y);

/* motion map byte of an MB that pre-analysis does not count: a filler, or an MB of an early
   close; written only in an analysed picture with MMAP_EN */
void gv_enc_map_uncounted(gv_model_stream_t *s, const gv_enc_picture_t *pic, int mb_x, int mb_y,
                          int p_skip);

#ifdef __cplusplus
}
#endif

#endif
