#include <stdlib.h>
#include <string.h>

#include "gv_enc_internal.h"
#include "gv_enc_model.h"
#include "gv_ep_model.h"

enum { NAL_SPS = 0x67, NAL_PPS = 0x68, NAL_IDR = 0x65, NAL_P = 0x61 };

/* ring reserve: the slice of an early close, and each IDR filler after this MB */
enum { CLOSE_SLICE_BYTES = 96, IDR_CLOSE_PER_MB = 4 };

/* mb_type 3, chroma DC, mb_qp_delta 0 and an empty DC block */
enum { IDR_FILLER_BITS = 0x27, IDR_FILLER_LENGTH = 8 };

typedef struct {
  int in_slice;
  int bits;
  int ep_done;
  int ep_bytes;
  int ep_zeros;
} mark_t;

static void reserve_bytes(uint8_t **buffer, int *capacity, int needed) {
  if (needed <= *capacity) return;
  int grown = *capacity ? *capacity : 4096;
  while (grown < needed) grown *= 2;
  *buffer = (uint8_t *)realloc(*buffer, (size_t)grown);
  *capacity = grown;
}

static void put_bit(gv_enc_writer_t *w, int bit) {
  int byte = w->bits >> 3;
  int shift = 7 - (w->bits & 7);
  reserve_bytes(&w->rbsp, &w->rbsp_cap, byte + 1);
  if (shift == 7) w->rbsp[byte] = 0;
  if (bit) w->rbsp[byte] |= (uint8_t)(1u << shift);
  w->bits++;
}

static void put_bits(gv_enc_writer_t *w, unsigned value, int length) {
  for (int i = length - 1; i >= 0; i--) put_bit(w, (value >> i) & 1);
}

static int ue_bits(unsigned value) {
  unsigned code = value + 1;
  int length = 0;
  while ((code >> length) > 1) length++;
  return 2 * length + 1;
}

static void put_ue(gv_enc_writer_t *w, unsigned value) {
  int length = ue_bits(value) / 2;
  put_bits(w, 0, length);
  put_bits(w, value + 1, length + 1);
}

static void put_se(gv_enc_writer_t *w, int value) {
  put_ue(w, value > 0 ? 2u * (unsigned)value - 1u : 2u * (unsigned)(-value));
}

static void trailing_bits(gv_enc_writer_t *w) {
  put_bit(w, 1);
  while (w->bits & 7) put_bit(w, 0);
}

static void restart_rbsp(gv_enc_writer_t *w) {
  w->bits = 0;
  w->ep_done = 0;
  w->ep_bytes = 0;
  w->ep_zeros = 0;
}

/* running count of the NAL payload bytes after emulation prevention, full bytes only */
static void ep_advance(gv_enc_writer_t *w) {
  int full = w->bits >> 3;
  while (w->ep_done < full) {
    int byte = w->rbsp[w->ep_done++];
    if (w->ep_zeros >= 2 && byte <= 3) {
      w->ep_bytes++;
      w->ep_zeros = 0;
    }
    w->ep_bytes++;
    w->ep_zeros = byte == 0 ? w->ep_zeros + 1 : 0;
  }
}

static void emit_nal(gv_enc_writer_t *w, int header) {
  int length = w->bits >> 3;
  reserve_bytes(&w->out, &w->out_cap, w->out_size + 5 + length + length / 2 + 1);
  uint8_t *at = w->out + w->out_size;
  at[0] = 0;
  at[1] = 0;
  at[2] = 0;
  at[3] = 1;
  at[4] = (uint8_t)header;
  w->out_size += 5 + gv_ref_ep(w->rbsp, length, at + 5);
  restart_rbsp(w);
}

static mark_t mark_of(const gv_enc_writer_t *w) {
  mark_t mark = {w->in_slice, w->bits, w->ep_done, w->ep_bytes, w->ep_zeros};
  return mark;
}

/* the bits after the mark in its byte are cleared, because put_bit only sets bits */
static void restore(gv_enc_writer_t *w, const mark_t *mark) {
  w->in_slice = mark->in_slice;
  w->bits = mark->bits;
  if (w->bits & 7) w->rbsp[w->bits >> 3] &= (uint8_t)(0xff00u >> (w->bits & 7));
  w->ep_done = mark->ep_done;
  w->ep_bytes = mark->ep_bytes;
  w->ep_zeros = mark->ep_zeros;
}

void gv_enc_writer_start(gv_enc_writer_t *w) {
  w->out_size = 0;
  w->slices = 0;
  w->in_slice = 0;
  w->pending = 0;
  restart_rbsp(w);
}

void gv_enc_writer_release(gv_enc_writer_t *w) {
  free(w->out);
  free(w->rbsp);
  w->out = NULL;
  w->rbsp = NULL;
  w->out_cap = 0;
  w->rbsp_cap = 0;
}

/* H.264 Table A-1, size limit min(MaxFS, MaxMBPS / 30) and side limit sqrt(8 MaxFS) */
int gv_enc_level_idc(int mb_cols, int mb_rows) {
  static const int size_limit[12] = {49,   100,  200,  396,  660,  675,
                                     1350, 3600, 5120, 8192, 8704, 19660};
  static const int side_limit[12] = {28, 56, 56, 56, 79, 113, 113, 169, 202, 256, 263, 420};
  static const int level[12] = {10, 11, 12, 13, 21, 22, 30, 31, 32, 40, 42, 50};
  for (int k = 0; k < 12; k++)
    if (mb_cols * mb_rows <= size_limit[k] && mb_cols <= side_limit[k] && mb_rows <= side_limit[k])
      return level[k];
  return 51;
}

void gv_enc_writer_param_sets(gv_enc_writer_t *w) {
  int crop = w->crop_right != 0 || w->crop_bottom != 0;

  /* SPS */
  restart_rbsp(w);
  put_bits(w, 66, 8);
  put_bits(w, 0xc0, 8);
  put_bits(w, (unsigned)gv_enc_level_idc(w->mb_cols, w->mb_rows), 8);
  put_ue(w, 0);
  put_ue(w, 12);
  put_ue(w, 2);
  put_ue(w, 1);
  put_bit(w, 0);
  put_ue(w, (unsigned)w->mb_cols - 1);
  put_ue(w, (unsigned)w->mb_rows - 1);
  put_bit(w, 1);
  put_bit(w, 1);
  put_bit(w, crop);
  if (crop) {
    put_ue(w, 0);
    put_ue(w, (unsigned)w->crop_right / 2);
    put_ue(w, 0);
    put_ue(w, (unsigned)w->crop_bottom / 2);
  }
  put_bit(w, 0);
  trailing_bits(w);
  emit_nal(w, NAL_SPS);

  /* PPS */
  put_ue(w, 0);
  put_ue(w, 0);
  put_bits(w, 0, 2);
  put_ue(w, 0);
  put_ue(w, 0);
  put_ue(w, 0);
  put_bits(w, 0, 3);
  put_se(w, 0);
  put_se(w, 0);
  put_se(w, 0);
  put_bits(w, 0, 3);
  trailing_bits(w);
  emit_nal(w, NAL_PPS);
}

static void slice_header(gv_enc_writer_t *w, int first_mb, int qp) {
  restart_rbsp(w);
  put_ue(w, (unsigned)first_mb);
  put_ue(w, w->idr ? 2 : 0);
  put_ue(w, 0);
  put_bits(w, (unsigned)w->frame_num & 0xffff, 16);
  if (w->idr) {
    put_ue(w, (unsigned)w->idr_pic_id);
    put_bits(w, 0, 2);
  } else {
    put_bits(w, 0, 2);
    put_bit(w, 0);
  }
  put_se(w, qp - 26);
}

static void close_slice(gv_enc_writer_t *w) {
  if (!w->idr && w->pending > 0) put_ue(w, (unsigned)w->pending);
  trailing_bits(w);
  emit_nal(w, w->idr ? NAL_IDR : NAL_P);
  w->in_slice = 0;
  w->pending = 0;
}

int gv_enc_writer_mb(gv_enc_writer_t *w, int mb_addr, int skip, const int *bits, int nbits,
                     int align_pos, int qp) {
  mark_t mark = mark_of(w);
  int p_slice = !w->idr;
  int layer = 0;

  if (!w->in_slice) slice_header(w, mb_addr, qp);
  if (p_slice && !skip) put_ue(w, (unsigned)w->pending);
  if (!skip) {
    for (int i = 0; i < nbits; i++) {
      if (i == align_pos) {
        while (w->bits & 7) {
          put_bit(w, 0);
          layer++;
        }
      }
      put_bit(w, bits[i]);
      layer++;
    }
  }

  /* H.264 Annex A.3.1 */
  if (layer > GV_ENC_PCM_LIMIT) {
    restore(w, &mark);
    return GV_MODEL_COMMIT_REPLAY_PCM;
  }

  /* closing cost: the bits left, the skip run to the end of the picture and the stop bit */
  ep_advance(w);
  int count = 5 + w->ep_bytes;
  int pending_after = skip ? w->pending + 1 : 0;
  int run_end = p_slice ? pending_after + (w->mb_count - 1 - mb_addr) : 0;
  int close_bits = (w->bits & 7) + (run_end > 0 ? ue_bits((unsigned)run_end) : 0) + 1;
  int close_bytes = (close_bits + 7) / 8;
  int close_cost = close_bytes + 1 + (close_bytes - 1) / 3;

  long long used = (long long)w->out_size + count;
  long long reserve = CLOSE_SLICE_BYTES;
  if (p_slice)
    reserve += close_cost;
  else
    reserve += IDR_CLOSE_PER_MB * (long long)(w->mb_count - 1 - mb_addr);
  if (w->ring_free - used < reserve) {
    restore(w, &mark);
    return GV_MODEL_COMMIT_CLOSED;
  }

  if (mark.in_slice && w->cap != 0 && count + close_cost > w->cap) {
    restore(w, &mark);
    close_slice(w);
    return GV_MODEL_COMMIT_REPLAY_CAP;
  }

  w->pending = pending_after;
  if (!w->in_slice) {
    w->in_slice = 1;
    w->slices++;
  }
  w->mb_end_bits = gv_enc_writer_bits(w);
  if (mb_addr == w->mb_count - 1) close_slice(w);
  return GV_MODEL_COMMIT_OK;
}

/* closing cost of an I slice, whose trailer is the stop bit alone */
static int idr_close_cost(const gv_enc_writer_t *w) {
  int close_bytes = ((w->bits & 7) + 1 + 7) / 8;
  return close_bytes + 1 + (close_bytes - 1) / 3;
}

int gv_enc_writer_close(gv_enc_writer_t *w, int next_mb) {
  /* the open slice ends with its own skip run, and one new slice skips the rest */
  if (!w->idr) {
    if (w->in_slice) close_slice(w);
    slice_header(w, next_mb, w->pic_qp);
    w->in_slice = 1;
    w->slices++;
    w->pending = w->mb_count - next_mb;
    close_slice(w);
    return w->mb_count - next_mb;
  }

  /* I16x16 DC fillers without residual, in slices of their own */
  if (w->in_slice) close_slice(w);
  for (int m = next_mb; m < w->mb_count; m++) {
    mark_t mark = mark_of(w);
    if (!w->in_slice) slice_header(w, m, w->pic_qp);
    put_bits(w, IDR_FILLER_BITS, IDR_FILLER_LENGTH);
    ep_advance(w);
    if (mark.in_slice && w->cap != 0 && 5 + w->ep_bytes + idr_close_cost(w) > w->cap) {
      restore(w, &mark);
      close_slice(w);
      slice_header(w, m, w->pic_qp);
      put_bits(w, IDR_FILLER_BITS, IDR_FILLER_LENGTH);
    }
    if (!w->in_slice) {
      w->in_slice = 1;
      w->slices++;
    }
  }
  if (w->in_slice) close_slice(w);
  return w->mb_count - next_mb;
}

void gv_enc_writer_save(const gv_enc_writer_t *w, gv_enc_writer_mark_t *mark) {
  mark->in_slice = w->in_slice;
  mark->pending = w->pending;
  mark->bits = w->bits;
  mark->ep_done = w->ep_done;
  mark->ep_bytes = w->ep_bytes;
  mark->ep_zeros = w->ep_zeros;
  mark->slices = w->slices;
  mark->out_size = w->out_size;
}

/* the slice's bytes before the mark are still in the buffer, also after a close */
void gv_enc_writer_load(gv_enc_writer_t *w, const gv_enc_writer_mark_t *mark) {
  mark_t position = {mark->in_slice, mark->bits, mark->ep_done, mark->ep_bytes, mark->ep_zeros};
  restore(w, &position);
  w->pending = mark->pending;
  w->slices = mark->slices;
  w->out_size = mark->out_size;
}

long long gv_enc_writer_bits(const gv_enc_writer_t *w) {
  if (!w->in_slice) return 8LL * w->out_size;
  return 8LL * (w->out_size + 5 + w->ep_bytes) + (w->bits & 7);
}
