#include <string.h>

#include "gv_cavlc_model.h"
#include "gv_enc_internal.h"
#include "gv_fme_model.h"
#include "gv_i4_ref.h"
#include "gv_ime_model.h"
#include "gv_tq_model.h"

static int min_int(int a, int b) { return a < b ? a : b; }

/* motion-map history */

int gv_enc_roi_bit(const gv_enc_picture_t *pic, int mb_x, int mb_y) {
  if (!pic->prm.roi_enable) return 1;
  const uint8_t *row = &pic->roi_mask[(size_t)mb_y * pic->roi_row_bytes];
  return (row[mb_x / 8] >> (mb_x % 8)) & 1;
}

static void read_history(const gv_enc_picture_t *pic, gv_enc_mb_t *mb) {
  mb->history = pic->history && !pic->mmap_row_failed[mb->mb_y];
  mb->old_level =
      mb->history ? pic->mmap_old[(size_t)mb->mb_y * pic->mmap_pitch + mb->mb_x] >> 3 : 0;
}

/* the MB and its scaled largest quadrant against the picture and level thresholds, or against
   the cold threshold without history */
static int decide_moving(const gv_enc_picture_t *pic, const gv_enc_mb_t *mb, int scaled) {
  const gv_enc_params_t *prm = &pic->prm;
  int sad = mb->zero_sad;
  if (!mb->history) return sad > pic->cold_threshold || scaled > pic->cold_threshold;
  int level_threshold =
      (int)((((256LL * mb->old_level + 128) * prm->level_gain) >> 4) + prm->level_offset);
  return (sad > pic->motion_threshold && sad > level_threshold) ||
         (scaled > pic->motion_threshold && scaled > level_threshold);
}

/* the level falls at once, and rises by at most LEVEL_STEP only when no vector explains the
   change; a moving MB without history starts from 0, because its SAD measures the object */
static int new_level(const gv_enc_picture_t *pic, const gv_enc_mb_t *mb) {
  int sad = mb->zero_sad;
  int cur = min_int(31, sad >> 8);
  if (!mb->history) return mb->moving ? 0 : cur;
  if (cur <= mb->old_level) return cur;
  if (16LL * mb->best_sad < (long long)pic->prm.explain * sad) return mb->old_level;
  return min_int(cur, mb->old_level + pic->prm.level_step);
}

void gv_enc_map_uncounted(gv_model_stream_t *s, const gv_enc_picture_t *pic, int mb_x, int mb_y,
                          int p_skip) {
  if (!pic->analysed || !pic->prm.mmap_enable) return;
  size_t at = (size_t)mb_y * pic->mmap_pitch + mb_x;
  int history = pic->history && !pic->mmap_row_failed[mb_y];
  int level = history ? pic->mmap_old[at] >> 3 : 0;
  s->mmap[at] = (uint8_t)((level << 3) | (p_skip << 2) | (gv_enc_roi_bit(pic, mb_x, mb_y) << 1));
  s->mmap_written[at] = 1;
}

/* neighbours */

static int available(const gv_enc_picture_t *pic, int mb_x, int mb_y, int dx, int dy) {
  int x = mb_x + dx;
  int y = mb_y + dy;
  if (x < 0 || y < 0 || x >= pic->prm.mb_cols) return 0;
  return y * pic->prm.mb_cols + x >= pic->slice_first_mb;
}

static void nbr_args(const gv_model_stream_t *s, const gv_enc_picture_t *pic, const gv_enc_mb_t *mb,
                     int dx, int dy, int *out) {
  int avail = available(pic, mb->mb_x, mb->mb_y, dx, dy);
  out[0] = avail;
  out[1] = 0;
  out[2] = 0;
  out[3] = 0;
  if (avail) {
    const gv_enc_nbr_t *n = &s->nbr[(mb->mb_y + dy) * pic->prm.mb_cols + mb->mb_x + dx];
    out[1] = n->inter;
    out[2] = n->mv_x;
    out[3] = n->mv_y;
  }
}

typedef struct {
  int mb_x;
  int mb_y;
  int have_left;
  int have_above;
  int have_corner;
} intra_place_t;

static intra_place_t place_of(const gv_enc_picture_t *pic, const gv_enc_mb_t *mb) {
  intra_place_t place = {mb->mb_x, mb->mb_y, available(pic, mb->mb_x, mb->mb_y, -1, 0),
                         available(pic, mb->mb_x, mb->mb_y, 0, -1),
                         available(pic, mb->mb_x, mb->mb_y, -1, -1)};
  return place;
}

/* edge samples of an intra MB from the reconstruction, or with the left column from the source
   when S2 estimates them */
static void edge_of(const gv_enc_pic_t *left_pic, const gv_enc_pic_t *rec, const intra_place_t *at,
                    int plane, gv_enc_edge_t *edge) {
  int size = plane ? 8 : 16;
  int width = plane ? rec->width / 2 : rec->width;
  int x0 = size * at->mb_x;
  int y0 = size * at->mb_y;
  const uint8_t *left = left_pic->plane[plane];
  const uint8_t *above = rec->plane[plane];

  memset(edge, 0, sizeof(*edge));
  edge->have_left = at->have_left;
  edge->have_above = at->have_above;
  edge->have_corner = at->have_corner;
  for (int k = 0; k < size; k++) {
    if (edge->have_left) edge->left[k] = left[(size_t)(y0 + k) * width + x0 - 1];
    if (edge->have_above) edge->above[k] = above[(size_t)(y0 - 1) * width + x0 + k];
  }
  if (edge->have_corner) edge->corner = above[(size_t)(y0 - 1) * width + x0 - 1];
}

/* SATD of a 16x16 or 8x8 prediction against the source, before the final halving */
static int hadamard_total(const gv_enc_pic_t *src, int plane, int x0, int y0, const int *pred,
                          int size) {
  int width = plane ? src->width / 2 : src->width;
  int total = 0;
  int diff[16];
  for (int by = 0; by < size; by += 4) {
    for (int bx = 0; bx < size; bx += 4) {
      for (int k = 0; k < 16; k++) {
        int x = bx + (k & 3);
        int y = by + (k >> 2);
        diff[k] = src->plane[plane][(size_t)(y0 + y) * width + x0 + x] - pred[y * size + x];
      }
      total += gv_enc_hadamard_sum(diff);
    }
  }
  return total;
}

int gv_enc_intra_choice(const gv_enc_pic_t *src, const gv_enc_pic_t *rec, int mb_x, int mb_y,
                        int have_left, int have_above, int have_corner, int *i16_mode,
                        int *chroma_mode) {
  intra_place_t at = {mb_x, mb_y, have_left, have_above, have_corner};
  gv_enc_edge_t edge;
  gv_enc_edge_t cedge[2];
  int pred[256];
  int best = -1;
  int best_chroma = -1;

  edge_of(src, rec, &at, 0, &edge);
  for (int mode = 0; mode < 4; mode++) {
    if (!gv_enc_i16_mode_ok(&edge, mode)) continue;
    gv_enc_i16_pred(&edge, mode, pred);
    int satd = hadamard_total(src, 0, 16 * mb_x, 16 * mb_y, pred, 16) >> 1;
    if (best < 0 || satd < best) {
      best = satd;
      *i16_mode = mode;
    }
  }

  edge_of(src, rec, &at, 1, &cedge[0]);
  edge_of(src, rec, &at, 2, &cedge[1]);
  for (int mode = 0; mode < 4; mode++) {
    if (!gv_enc_chroma_mode_ok(&cedge[0], mode)) continue;
    int total = 0;
    for (int comp = 0; comp < 2; comp++) {
      gv_enc_chroma_pred(&cedge[comp], mode, pred);
      total += hadamard_total(src, 1 + comp, 8 * mb_x, 8 * mb_y, pred, 8);
    }
    int satd = total >> 1;
    if (best_chroma < 0 || satd < best_chroma) {
      best_chroma = satd;
      *chroma_mode = mode;
    }
  }
  return best;
}

static int choose_intra_modes(const gv_model_stream_t *s, const gv_enc_picture_t *pic,
                              gv_enc_mb_t *mb) {
  intra_place_t at = place_of(pic, mb);
  return gv_enc_intra_choice(&s->src, &s->rec, at.mb_x, at.mb_y, at.have_left, at.have_above,
                             at.have_corner, &mb->i16_mode, &mb->chroma_mode);
}

/* Intra4x4 estimate of S2 on source samples, with B's reconstructed bottom row above and A's
   source right column on the left */
static int estimate_i4(const gv_model_stream_t *s, const gv_enc_picture_t *pic,
                       const gv_enc_mb_t *mb) {
  const gv_enc_pic_t *src = &s->src;
  const gv_enc_pic_t *rec = &s->rec;
  int x0 = 16 * mb->mb_x;
  int y0 = 16 * mb->mb_y;
  gv_i4_est_in_t in;
  gv_i4_est_out_t out;

  memset(&in, 0, sizeof(in));
  in.qp = mb->qp;
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++)
      in.src[y][x] = src->plane[0][(size_t)(y0 + y) * src->width + x0 + x];
  in.above_ok = available(pic, mb->mb_x, mb->mb_y, 0, -1);
  in.left_ok = available(pic, mb->mb_x, mb->mb_y, -1, 0);
  for (int k = 0; k < 16; k++) {
    if (in.above_ok) in.above[k] = rec->plane[0][(size_t)(y0 - 1) * rec->width + x0 + k];
    if (in.left_ok) in.left[k] = src->plane[0][(size_t)(y0 + k) * src->width + x0 - 1];
  }
  gv_i4_estimate(&in, &out);
  return out.cost;
}

/* S3 residual paths */

static int luma4x4_raster(int idx) {
  int x = (idx & 1) | ((idx >> 1) & 2);
  int y = ((idx >> 1) & 1) | ((idx >> 2) & 2);
  return 4 * y + x;
}

static void block_of(const int *samples, int width, int bx, int by, int *block16) {
  for (int k = 0; k < 16; k++) block16[k] = samples[(by + (k >> 2)) * width + bx + (k & 3)];
}

static void store_luma_block(gv_enc_mb_t *mb, int raster, const int *recon16) {
  int bx = 4 * (raster & 3);
  int by = 4 * (raster >> 2);
  for (int k = 0; k < 16; k++) mb->luma[by + (k >> 2)][bx + (k & 3)] = (uint8_t)recon16[k];
}

static void code_luma_inter(gv_enc_mb_t *mb, const int *src256, const int *pred256) {
  int src16[16];
  int pred16[16];
  int res16[16];
  int coef[16];
  int recon16[16];

  for (int idx = 0; idx < 16; idx++) {
    int raster = luma4x4_raster(idx);
    int *level = &mb->lvl[(GV_BLK_LUMA0 + idx) * 16];
    block_of(src256, 16, 4 * (raster & 3), 4 * (raster >> 2), src16);
    block_of(pred256, 16, 4 * (raster & 3), 4 * (raster >> 2), pred16);
    for (int k = 0; k < 16; k++) res16[k] = src16[k] - pred16[k];
    gv_ref_fwd4x4(res16, coef);
    gv_ref_quant4x4(coef, mb->qp, 0, 0, level);
    int nonzero = 0;
    for (int k = 0; k < 16; k++) nonzero |= level[k] != 0;
    if (nonzero) {
      mb->cbp_luma |= 1 << (idx >> 2);
      mb->nz |= 1 << raster;
    }
    gv_ref_dequant_idct4x4(level, mb->qp, 0, 0, res16);
    gv_ref_recon4x4(pred16, res16, recon16);
    store_luma_block(mb, raster, recon16);
  }
}

static void code_luma_i16(gv_enc_mb_t *mb, const int *src256, const int *pred256) {
  int src16[16];
  int pred16[16];
  int res16[16];
  int coef[16];
  int recon16[16];
  int dc16[16];
  int dc_level[16];
  int dc_rec[16];

  for (int idx = 0; idx < 16; idx++) {
    int raster = luma4x4_raster(idx);
    int *level = &mb->lvl[(GV_BLK_LUMA0 + idx) * 16];
    block_of(src256, 16, 4 * (raster & 3), 4 * (raster >> 2), src16);
    block_of(pred256, 16, 4 * (raster & 3), 4 * (raster >> 2), pred16);
    for (int k = 0; k < 16; k++) res16[k] = src16[k] - pred16[k];
    gv_ref_fwd4x4(res16, coef);
    dc16[raster] = coef[0];
    gv_ref_quant4x4(coef, mb->qp, 1, 1, level);
    for (int k = 1; k < 16; k++) {
      if (level[k] != 0) {
        mb->cbp_luma = 15;
        mb->nz |= 1 << raster;
      }
    }
  }

  gv_ref_luma_dc(dc16, mb->qp, dc_level, dc_rec);
  for (int k = 0; k < 16; k++) mb->lvl[GV_BLK_LUMA_DC * 16 + k] = dc_level[k];

  for (int idx = 0; idx < 16; idx++) {
    int raster = luma4x4_raster(idx);
    block_of(pred256, 16, 4 * (raster & 3), 4 * (raster >> 2), pred16);
    gv_ref_dequant_idct4x4(&mb->lvl[(GV_BLK_LUMA0 + idx) * 16], mb->qp, 1, dc_rec[raster], res16);
    gv_ref_recon4x4(pred16, res16, recon16);
    store_luma_block(mb, raster, recon16);
    if (dc_rec[raster] != 0) mb->nz |= 1 << raster;
  }
}

static void code_chroma(gv_enc_mb_t *mb, const int *src128, const int *pred128, int intra) {
  int qpc = gv_ref_chroma_qp(mb->qp);
  int any_ac = 0;
  int any_dc = 0;

  for (int comp = 0; comp < 2; comp++) {
    const int *src64 = &src128[64 * comp];
    const int *pred64 = &pred128[64 * comp];
    int pred16[4][16];
    int src16[16];
    int coef[16];
    int res16[16];
    int recon16[16];
    int dc4[4];
    int dc_level[4];
    int dc_rec[4];

    for (int idx = 0; idx < 4; idx++) {
      int *level = &mb->lvl[((comp ? GV_BLK_CR0 : GV_BLK_CB0) + idx) * 16];
      block_of(src64, 8, 4 * (idx & 1), 4 * (idx >> 1), src16);
      block_of(pred64, 8, 4 * (idx & 1), 4 * (idx >> 1), pred16[idx]);
      for (int k = 0; k < 16; k++) res16[k] = src16[k] - pred16[idx][k];
      gv_ref_fwd4x4(res16, coef);
      dc4[idx] = coef[0];
      gv_ref_quant4x4(coef, qpc, intra, 1, level);
      for (int k = 1; k < 16; k++) any_ac |= level[k] != 0;
    }

    gv_ref_chroma_dc(dc4, qpc, intra, dc_level, dc_rec);
    for (int k = 0; k < 4; k++) {
      mb->lvl[(comp ? GV_BLK_CR_DC : GV_BLK_CB_DC) * 16 + k] = dc_level[k];
      any_dc |= dc_level[k] != 0;
    }

    for (int idx = 0; idx < 4; idx++) {
      gv_ref_dequant_idct4x4(&mb->lvl[((comp ? GV_BLK_CR0 : GV_BLK_CB0) + idx) * 16], qpc, 1,
                             dc_rec[idx], res16);
      gv_ref_recon4x4(pred16[idx], res16, recon16);
      for (int k = 0; k < 16; k++)
        mb->chroma[comp][4 * (idx >> 1) + (k >> 2)][4 * (idx & 1) + (k & 3)] = (uint8_t)recon16[k];
    }
  }
  mb->cbp_chroma = any_ac ? 2 : (any_dc ? 1 : 0);
}

void gv_enc_residual(gv_enc_mb_t *mb, int intra16, const int *src384, const int *pred384) {
  memset(mb->lvl, 0, sizeof(mb->lvl));
  mb->cbp_luma = 0;
  mb->cbp_chroma = 0;
  mb->nz = 0;
  if (intra16)
    code_luma_i16(mb, src384, pred384);
  else
    code_luma_inter(mb, src384, pred384);
  code_chroma(mb, &src384[256], &pred384[256], intra16);
}

/* Intra4x4 luma block loop on true reconstructed neighbours, then the chroma as for Intra16x16 */
static void code_i4(const gv_model_stream_t *s, const gv_enc_picture_t *pic, gv_enc_mb_t *mb,
                    const int *src384, const int *chroma_pred128) {
  static const int right_blocks[4] = {5, 7, 13, 15};
  static const int bottom_blocks[4] = {10, 11, 14, 15};
  const gv_enc_pic_t *rec = &s->rec;
  const uint8_t *luma = rec->plane[0];
  int width = rec->width;
  int x0 = 16 * mb->mb_x;
  int y0 = 16 * mb->mb_y;
  gv_i4_mb_in_t in;
  gv_i4_mb_out_t out;

  /* neighbours */
  memset(&in, 0, sizeof(in));
  in.qp = mb->qp;
  for (int k = 0; k < 256; k++) in.src[k >> 4][k & 15] = (uint8_t)src384[k];
  in.a_ok = available(pic, mb->mb_x, mb->mb_y, -1, 0);
  in.b_ok = available(pic, mb->mb_x, mb->mb_y, 0, -1);
  in.c_ok = available(pic, mb->mb_x, mb->mb_y, 1, -1);
  in.d_ok = available(pic, mb->mb_x, mb->mb_y, -1, -1);
  const gv_enc_nbr_t *left_nbr = in.a_ok ? &s->nbr[mb->mb_addr - 1] : NULL;
  const gv_enc_nbr_t *above_nbr = in.b_ok ? &s->nbr[mb->mb_addr - pic->prm.mb_cols] : NULL;
  for (int k = 0; k < 16; k++) {
    if (in.a_ok) in.left[k] = luma[(size_t)(y0 + k) * width + x0 - 1];
    if (in.b_ok) in.above[k] = luma[(size_t)(y0 - 1) * width + x0 + k];
  }
  for (int k = 0; k < 4; k++) {
    if (in.c_ok) in.above_right[k] = luma[(size_t)(y0 - 1) * width + x0 + 16 + k];
    in.a_modes[k] = left_nbr && left_nbr->i4 ? left_nbr->i4_mode[right_blocks[k]] : 2;
    in.b_modes[k] = above_nbr && above_nbr->i4 ? above_nbr->i4_mode[bottom_blocks[k]] : 2;
  }
  if (in.d_ok) in.above_left = luma[(size_t)(y0 - 1) * width + x0 - 1];
  gv_i4_mb(&in, &out);

  /* luma levels, modes and reconstruction */
  memset(mb->lvl, 0, sizeof(mb->lvl));
  mb->cbp_luma = out.cbp_luma;
  mb->cbp_chroma = 0;
  mb->nz = 0;
  for (int idx = 0; idx < 16; idx++) {
    memcpy(&mb->lvl[(GV_BLK_LUMA0 + idx) * 16], out.level[idx], sizeof(out.level[idx]));
    if (out.total[idx] != 0) mb->nz |= 1 << luma4x4_raster(idx);
    mb->i4_mode[idx] = out.mode[idx];
    mb->syn[GV_SYN_I4_PREV + idx] = out.prev_flag[idx];
    mb->syn[GV_SYN_I4_REM + idx] = out.rem_mode[idx];
  }
  memcpy(mb->luma, out.recon, sizeof(mb->luma));

  code_chroma(mb, &src384[256], chroma_pred128, 1);
}

/* source samples of the MB: luma, Cb and Cr in raster order */
static void mb_source(const gv_enc_pic_t *src, const gv_enc_mb_t *mb, int *src384) {
  int half_width = src->width / 2;
  for (int k = 0; k < 256; k++)
    src384[k] =
        src->plane[0][(size_t)(16 * mb->mb_y + (k >> 4)) * src->width + 16 * mb->mb_x + (k & 15)];
  for (int comp = 0; comp < 2; comp++)
    for (int k = 0; k < 64; k++)
      src384[256 + 64 * comp + k] =
          src->plane[1 + comp]
                    [(size_t)(8 * mb->mb_y + (k >> 3)) * half_width + 8 * mb->mb_x + (k & 7)];
}

static void copy_prediction(uint8_t words[48][16], int skip, int *pred384) {
  int luma_word = skip ? 16 : 0;
  int chroma_word = skip ? 40 : 32;
  for (int k = 0; k < 256; k++) pred384[k] = words[luma_word + (k >> 4)][k & 15];
  for (int k = 0; k < 64; k++) {
    pred384[256 + k] = words[chroma_word + (k >> 3)][k & 7];
    pred384[320 + k] = words[chroma_word + (k >> 3)][8 + (k & 7)];
  }
}

static void set_recon(gv_enc_mb_t *mb, const int *samples384) {
  for (int k = 0; k < 256; k++) mb->luma[k >> 4][k & 15] = (uint8_t)samples384[k];
  for (int comp = 0; comp < 2; comp++)
    for (int k = 0; k < 64; k++)
      mb->chroma[comp][k >> 3][k & 7] = (uint8_t)samples384[256 + 64 * comp + k];
}

/* MB type decision of S2 and coding of S3 and S4 for one pass */
void gv_enc_run_mb(gv_model_stream_t *s, gv_enc_picture_t *pic, gv_enc_mb_t *mb) {
  const gv_enc_params_t *prm = &pic->prm;
  const gv_enc_pic_t *src = &s->src;
  int p_picture = pic->pic_type == GV_MODEL_PIC_P || pic->pic_type == GV_MODEL_PIC_P_SKIP;
  int ime_mode = GV_IME_BYPASS;
  int ime_res[GV_IME_RESULTS];
  int fme_res[GV_FME_RES_COUNT];
  uint8_t words[48][16];
  int mvp_x = 0;
  int mvp_y = 0;
  int skip_x = 0;
  int skip_y = 0;

  mb->zero_sad = 0;
  mb->quadrant_sad = 0;
  mb->best_sad = 0;
  mb->still = 0;
  mb->moving = 0;
  mb->roi = 0;
  mb->i16_mode = 0;
  mb->chroma_mode = 0;
  memset(mb->i4_mode, 0, sizeof(mb->i4_mode));
  memset(mb->syn, 0, sizeof(mb->syn));
  mb->cbp_luma = 0;
  mb->cbp_chroma = 0;
  mb->nz = 0;
  memset(mb->lvl, 0, sizeof(mb->lvl));
  memset(ime_res, 0, sizeof(ime_res));
  memset(fme_res, 0, sizeof(fme_res));

  /* S1 */
  if (!mb->filler_s1) {
    if (pic->pic_type == GV_MODEL_PIC_P)
      ime_mode = mb->force_pcm ? GV_IME_ZERO_ONLY : GV_IME_SEARCH;
    if (pic->idr && pic->zero_only) ime_mode = GV_IME_ZERO_ONLY;
  }
  read_history(pic, mb);
  if (ime_mode != GV_IME_BYPASS) {
    int args[GV_IME_ARGS];
    mb->zero_sad = gv_enc_sad(&s->ref, src, mb->mb_x, mb->mb_y, 0, 0);
    mb->quadrant_sad = gv_enc_quadrant_sad(&s->ref, src, mb->mb_x, mb->mb_y);
    int left_moving = pic->decided_moving && pic->decided_x == mb->mb_x - 1 &&
                      pic->decided_y == mb->mb_y;
    int quadrant_scale = left_moving ? 16 : 13;
    mb->moving = decide_moving(pic, mb, (quadrant_scale * mb->quadrant_sad) >> 2);
    mb->still = !mb->moving && mb->zero_sad < pic->still_threshold;
    pic->decided_x = mb->mb_x;
    pic->decided_y = mb->mb_y;
    pic->decided_moving = mb->moving;
    mb->roi = 1;
    if (prm->roi_enable) {
      const uint8_t *row = &pic->roi_mask[(size_t)mb->mb_y * pic->roi_row_bytes];
      mb->roi = (row[mb->mb_x / 8] >> (mb->mb_x % 8)) & 1;
    }
    args[GV_IME_ARG_MB_X] = mb->mb_x;
    args[GV_IME_ARG_MB_Y] = mb->mb_y;
    args[GV_IME_ARG_MB_ADDR] = mb->mb_addr;
    args[GV_IME_ARG_SLICE_FIRST] = pic->slice_first_mb;
    args[GV_IME_ARG_QP] = mb->qp;
    args[GV_IME_ARG_MODE] = ime_mode;
    args[GV_IME_ARG_STILL] = mb->still;
    args[GV_IME_ARG_LEFT_X] = pic->ime_left_x;
    args[GV_IME_ARG_LEFT_Y] = pic->ime_left_y;
    nbr_args(s, pic, mb, 0, -1, &args[GV_IME_ARG_B]);
    nbr_args(s, pic, mb, 1, -1, &args[GV_IME_ARG_C]);
    nbr_args(s, pic, mb, -1, -1, &args[GV_IME_ARG_D]);
    gv_enc_ime(&s->ref, src, args, ime_res);
    mb->best_sad = ime_res[GV_IME_RES_SAD];
  }
  pic->ime_left_x = ime_res[GV_IME_RES_MV_X];
  pic->ime_left_y = ime_res[GV_IME_RES_MV_Y];

  /* S2 */
  if (p_picture) {
    int args[GV_FME_ARG_COUNT];
    args[GV_FME_ARG_MB_X] = mb->mb_x;
    args[GV_FME_ARG_MB_Y] = mb->mb_y;
    args[GV_FME_ARG_QP] = mb->qp;
    args[GV_FME_ARG_WORK] = pic->pic_type == GV_MODEL_PIC_P_SKIP || mb->filler
                                ? GV_FME_WORK_SKIP_ONLY
                            : mb->still                          ? GV_FME_WORK_STILL
                                                                 : GV_FME_WORK_REFINE;
    args[GV_FME_ARG_IME_X] = ime_res[GV_IME_RES_MV_X];
    args[GV_FME_ARG_IME_Y] = ime_res[GV_IME_RES_MV_Y];
    args[GV_FME_ARG_NBR + 0] = available(pic, mb->mb_x, mb->mb_y, -1, 0);
    args[GV_FME_ARG_NBR + 1] = pic->fme_left_inter;
    args[GV_FME_ARG_NBR + 2] = pic->fme_left_x;
    args[GV_FME_ARG_NBR + 3] = pic->fme_left_y;
    nbr_args(s, pic, mb, 0, -1, &args[GV_FME_ARG_NBR + 4]);
    nbr_args(s, pic, mb, 1, -1, &args[GV_FME_ARG_NBR + 8]);
    nbr_args(s, pic, mb, -1, -1, &args[GV_FME_ARG_NBR + 12]);
    gv_enc_fme(&s->ref, src, args, fme_res, words);
    mvp_x = fme_res[GV_FME_RES_MVP_X];
    mvp_y = fme_res[GV_FME_RES_MVP_Y];
    skip_x = fme_res[GV_FME_RES_SKIP_X];
    skip_y = fme_res[GV_FME_RES_SKIP_Y];
  }

  if (mb->force_pcm) {
    mb->kind = GV_MB_I_PCM;
  } else if (pic->idr && mb->filler) {
    mb->kind = GV_MB_I16;
    mb->i16_mode = GV_I16_DC;
    mb->chroma_mode = GV_CHROMA_DC;
  } else if (!pic->idr && fme_res[GV_FME_RES_FORCED]) {
    mb->kind = fme_res[GV_FME_RES_FORCED_KIND] == 0 ? GV_MB_P_SKIP : GV_MB_P_L0;
  } else {
    int cost16 = choose_intra_modes(s, pic, mb) + gv_ime_model_lambda(mb->qp) * 8;
    int cost4 = estimate_i4(s, pic, mb);
    int intra_cost = cost4 < cost16 ? cost4 : cost16;
    mb->kind = cost4 < cost16 ? GV_MB_I4 : GV_MB_I16;
    if (!pic->idr && (!mb->moving || fme_res[GV_FME_RES_COST] <= intra_cost))
      mb->kind = GV_MB_P_L0;
  }
  mb->mv_x = 0;
  mb->mv_y = 0;
  if (mb->kind == GV_MB_P_L0 || mb->kind == GV_MB_P_SKIP) {
    mb->mv_x = fme_res[GV_FME_RES_MV_X];
    mb->mv_y = fme_res[GV_FME_RES_MV_Y];
  }
  pic->fme_left_inter = mb->kind == GV_MB_P_L0 || mb->kind == GV_MB_P_SKIP;
  pic->fme_left_x = mb->mv_x;
  pic->fme_left_y = mb->mv_y;

  /* S3 */
  int src384[384];
  int pred384[384];
  mb_source(src, mb, src384);
  if (mb->kind == GV_MB_P_SKIP) {
    copy_prediction(words, 1, pred384);
    set_recon(mb, pred384);
  } else if (mb->kind == GV_MB_P_L0) {
    copy_prediction(words, 0, pred384);
    gv_enc_residual(mb, 0, src384, pred384);
    if (mb->mv_x == skip_x && mb->mv_y == skip_y && mb->cbp_luma == 0 && mb->cbp_chroma == 0) {
      mb->kind = GV_MB_P_SKIP;
      mb->nz = 0;
    }
  } else if (mb->kind == GV_MB_I16) {
    intra_place_t at = place_of(pic, mb);
    gv_enc_edge_t edge;
    edge_of(&s->rec, &s->rec, &at, 0, &edge);
    gv_enc_i16_pred(&edge, mb->i16_mode, pred384);
    for (int comp = 0; comp < 2; comp++) {
      edge_of(&s->rec, &s->rec, &at, 1 + comp, &edge);
      gv_enc_chroma_pred(&edge, mb->chroma_mode, &pred384[256 + 64 * comp]);
    }

    /* a filler sends its prediction as its source, so it codes no residual */
    if (mb->filler) memcpy(src384, pred384, sizeof(src384));
    gv_enc_residual(mb, 1, src384, pred384);
  } else if (mb->kind == GV_MB_I4) {
    intra_place_t at = place_of(pic, mb);
    gv_enc_edge_t edge;
    for (int comp = 0; comp < 2; comp++) {
      edge_of(&s->rec, &s->rec, &at, 1 + comp, &edge);
      gv_enc_chroma_pred(&edge, mb->chroma_mode, &pred384[256 + 64 * comp]);
    }
    code_i4(s, pic, mb, src384, &pred384[256]);
  } else {
    for (int k = 0; k < 384; k++) mb->lvl[k] = src384[k];
    set_recon(mb, src384);
  }

  /* QP rules */
  int qp_pred = mb->first_in_slice ? mb->qp : pic->qp_pred;
  int has_delta = mb->kind == GV_MB_I16 || ((mb->kind == GV_MB_P_L0 || mb->kind == GV_MB_I4) &&
                                            (mb->cbp_luma != 0 || mb->cbp_chroma != 0));
  mb->mb_qp = has_delta ? mb->qp : qp_pred;
  mb->chain_qp = mb->kind == GV_MB_I_PCM ? qp_pred : mb->mb_qp;
  mb->deblock_qp = mb->kind == GV_MB_I_PCM ? 0 : mb->mb_qp;

  /* S4 */
  int *syn = mb->syn;
  syn[GV_SYN_KIND] = mb->kind;
  syn[GV_SYN_SLICE_I] = pic->idr;
  syn[GV_SYN_I16_MODE] = mb->i16_mode;
  syn[GV_SYN_CHROMA_MODE] = mb->chroma_mode;
  syn[GV_SYN_MVD_X] = mb->mv_x - mvp_x;
  syn[GV_SYN_MVD_Y] = mb->mv_y - mvp_y;
  syn[GV_SYN_CBP_LUMA] = mb->cbp_luma;
  syn[GV_SYN_CBP_CHROMA] = mb->cbp_chroma;
  syn[GV_SYN_QP_DELTA] = has_delta ? mb->qp - qp_pred : 0;
  syn[GV_SYN_ABOVE_AVAIL] = available(pic, mb->mb_x, mb->mb_y, 0, -1);
  syn[GV_SYN_LEFT_AVAIL] = available(pic, mb->mb_x, mb->mb_y, -1, 0);
  if (syn[GV_SYN_ABOVE_AVAIL]) {
    const int *tc = s->nbr[mb->mb_addr - prm->mb_cols].tc;
    for (int k = 0; k < 4; k++) syn[GV_SYN_ABOVE_TC + GV_NBR_LUMA + k] = tc[GV_TC_LUMA_BOTTOM + k];
    for (int k = 0; k < 2; k++) {
      syn[GV_SYN_ABOVE_TC + GV_NBR_CB + k] = tc[GV_TC_CB_BOTTOM + k];
      syn[GV_SYN_ABOVE_TC + GV_NBR_CR + k] = tc[GV_TC_CR_BOTTOM + k];
    }
  }
  if (syn[GV_SYN_LEFT_AVAIL]) {
    const int *tc = s->nbr[mb->mb_addr - 1].tc;
    for (int k = 0; k < 4; k++) syn[GV_SYN_LEFT_TC + GV_NBR_LUMA + k] = tc[GV_TC_LUMA_RIGHT + k];
    for (int k = 0; k < 2; k++) {
      syn[GV_SYN_LEFT_TC + GV_NBR_CB + k] = tc[GV_TC_CB_RIGHT + k];
      syn[GV_SYN_LEFT_TC + GV_NBR_CR + k] = tc[GV_TC_CR_RIGHT + k];
    }
  }
  int info[GV_INFO_SIZE];
  mb->nbits = gv_cavlc_write(syn, mb->lvl, mb->bits, mb->tc, info);
  mb->align_pos = info[GV_INFO_ALIGN_POS];
}

void gv_enc_commit_mb(gv_model_stream_t *s, gv_enc_picture_t *pic, const gv_enc_mb_t *mb) {
  const gv_enc_params_t *prm = &pic->prm;
  gv_enc_nbr_t *n = &s->nbr[mb->mb_addr];
  gv_model_mb_t *info = &s->mbs[mb->mb_addr];
  gv_enc_pic_t *rec = &s->rec;
  int half_width = rec->width / 2;

  n->inter = mb->kind == GV_MB_P_L0 || mb->kind == GV_MB_P_SKIP;
  n->mv_x = mb->mv_x;
  n->mv_y = mb->mv_y;
  memcpy(n->tc, mb->tc, sizeof(n->tc));
  n->i4 = mb->kind == GV_MB_I4;
  memcpy(n->i4_mode, mb->i4_mode, sizeof(n->i4_mode));
  pic->qp_pred = mb->chain_qp;
  s->dbf_nz[mb->mb_addr] = mb->nz;

  for (int y = 0; y < 16; y++)
    memcpy(&rec->plane[0][(size_t)(16 * mb->mb_y + y) * rec->width + 16 * mb->mb_x], mb->luma[y],
           16);
  for (int comp = 0; comp < 2; comp++)
    for (int y = 0; y < 8; y++)
      memcpy(&rec->plane[1 + comp][(size_t)(8 * mb->mb_y + y) * half_width + 8 * mb->mb_x],
             mb->chroma[comp][y], 8);

  info->kind = mb->kind;
  info->qp = mb->mb_qp;
  info->deblock_qp = mb->deblock_qp;
  info->mv_x = mb->mv_x;
  info->mv_y = mb->mv_y;
  info->mb_bits = mb->kind == GV_MB_P_SKIP ? 0 : mb->nbits;
  info->cbp = mb->cbp_luma | (mb->cbp_chroma << 4);
  info->i16_mode = mb->i16_mode;
  info->chroma_mode = mb->chroma_mode;
  info->i4_bottom = 0;
  if (mb->kind == GV_MB_I4)
    info->i4_bottom = mb->i4_mode[10] | mb->i4_mode[11] << 4 | mb->i4_mode[14] << 8 |
                      mb->i4_mode[15] << 12;
  info->zero_sad = mb->zero_sad;
  info->slice = pic->slice_index;
  info->flags = GV_MODEL_MB_COMMITTED;
  if (mb->still) info->flags |= GV_MODEL_MB_STILL;
  if (mb->moving) info->flags |= GV_MODEL_MB_MOVING;
  if (mb->roi) info->flags |= GV_MODEL_MB_ROI;
  if (mb->filler) info->flags |= GV_MODEL_MB_FILLER;
  if (mb->history) info->flags |= GV_MODEL_MB_HISTORY;
  int counted = !mb->filler && !mb->not_analysed;
  if (pic->analysed && !counted)
    gv_enc_map_uncounted(s, pic, mb->mb_x, mb->mb_y, mb->kind == GV_MB_P_SKIP);
  if (!pic->analysed || !counted) return;
  info->flags |= GV_MODEL_MB_ANALYSED;

  /* pre-analysis statistics and motion map, counted at commit */
  int sad = mb->zero_sad;
  pic->hist[min_int(GV_ENC_HIST_BINS - 1, sad >> 6)]++;
  pic->sad_sum += (uint32_t)sad;
  pic->counted++;
  pic->still_count += mb->still;
  if (mb->moving && mb->roi) {
    pic->moving_count++;
    if (prm->wake_threshold != 0 && pic->moving_count == prm->wake_threshold) pic->wake = 1;
  }
  if (prm->mmap_enable) {
    int pitch = (prm->mb_cols + 15) / 16 * 16;
    size_t at = (size_t)mb->mb_y * pitch + mb->mb_x;
    s->mmap[at] = (uint8_t)(mb->moving | (mb->roi << 1) | ((mb->kind == GV_MB_P_SKIP) << 2) |
                            (new_level(pic, mb) << 3));
    s->mmap_written[at] = 1;
  }
}
