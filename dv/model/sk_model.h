/* ------------------------------------------------------------------------
 * sk_model.h : Skoll-CNN layer-level reference model
 * ------------------------------------------------------------------------ */
#ifndef SK_MODEL_H
#define SK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Operations, as in the descriptor OP field */
#define SK_OP_3X3_PAD0 0
#define SK_OP_3X3_PAD1 1
#define SK_OP_1X1      2

/* Return codes */
#define SK_MODEL_OK         0
#define SK_MODEL_BAD_LAYER  1
#define SK_MODEL_BAD_WEIGHT 2
#define SK_MODEL_NO_MEMORY  3
#define SK_MODEL_BAD_SIZE   4

/* Sparse stream format errors */
#define SK_MODEL_GUEST_EMPTY   5
#define SK_MODEL_BANK_OVERFLOW 6
#define SK_MODEL_PAST_END      7

/* Sparse build capacities */
#define SK_ARRAYS      16
#define SK_BANK_BLOCKS 64
#define SK_BLOCK_BYTES 96

typedef struct {
  int op;
  int relu;
  int h, w, c, k;
} sk_layer_t;

/* Layer geometry */
int sk_model_check(const sk_layer_t *l);
int sk_model_out_h(const sk_layer_t *l);
int sk_model_out_w(const sk_layer_t *l);
long sk_model_weight_bytes(const sk_layer_t *l);

/*
 * Tensors are dense NHWC int8: in is H x W x C, out is Ho x Wo x K.
 * wt and par are byte images of the DRAM weight and parameter formats.
 * acc may be NULL.
 */
int sk_model_layer(const sk_layer_t *l, const int8_t *in, const int8_t *wt,
                   const uint8_t *par, int8_t *out, int32_t *acc);

/* Direct convolution of the same operands, for cross-checks */
int sk_model_direct(const sk_layer_t *l, const int8_t *in, const int8_t *wt,
                    int32_t *acc);

/*
 * 3x3 layers only. u holds pre-transformed 12-bit weights as
 * u[(k * C + c) * 16 + 4 * i + j] for Winograd position (i, j).
 * acc receives (Y + 2) >>> 2, which can exceed 32 bits for arbitrary u.
 */
int sk_model_winograd_acc(const sk_layer_t *l, const int8_t *in,
                          const int16_t *u, int64_t *acc);

/* Dense 3x3 weights in the DRAM format to u, in the layout above */
int sk_model_transform_weights(const sk_layer_t *l, const int8_t *wt,
                               int16_t *u);

/* Post-processing of one value and of a whole layer */
int8_t sk_model_requant(int64_t acc, int32_t bias, int32_t mult, int shift,
                        int relu);
int sk_model_postproc(const sk_layer_t *l, const int64_t *acc,
                      const uint8_t *par, int8_t *out);

/* ---------------------------------------------------------------- */
/* Sparse weights                                                   */
/* ---------------------------------------------------------------- */
/*
 * occ and guest hold one 16-bit bitmap per (kb, cb), at kb * CB + cb, bit p
 * for Winograd position p. u uses the layout of sk_model_winograd_acc.
 */

/* Loop geometry: kbs per k-group, k-groups, chunks per pass, first cb of a
   chunk */
int sk_model_kgroup_kbs(const sk_layer_t *l);
int sk_model_kgroups(const sk_layer_t *l);
int sk_model_chunks(const sk_layer_t *l);
int sk_model_chunk_first(const sk_layer_t *l, int chunk);

/* Stream length in bytes, every kb padded to 32 bytes */
long sk_model_sparse_bytes(const sk_layer_t *l, const uint16_t *occ);

/*
 * Write the stream of the occupied blocks with the given marks. Marks are
 * not checked, so that broken streams can be made; u outside 12 bits gives
 * SK_MODEL_BAD_WEIGHT.
 */
int sk_model_sparse_pack(const sk_layer_t *l, const int16_t *u,
                         const uint16_t *occ, const uint16_t *guest,
                         uint8_t *stream, long capacity);

/*
 * Read a stream at byte address wt_addr back. Format errors give
 * SK_MODEL_GUEST_EMPTY, SK_MODEL_BANK_OVERFLOW or SK_MODEL_PAST_END, and a
 * stream longer than size gives SK_MODEL_BAD_SIZE. Any output may be NULL.
 */
int sk_model_sparse_parse(const sk_layer_t *l, uint64_t wt_addr,
                          const uint8_t *stream, long size, int16_t *u,
                          uint16_t *occ, uint16_t *guest);

/*
 * Ring prefix sum over the blocks n[r] of each position in one chunk.
 * x[r] receives the blocks of position (r - 1) mod 16 that array r takes as
 * guest. Where the ring prefix sum would hand on more blocks than a position
 * holds, the split with the smallest largest count is chosen instead, and
 * of those the one with the largest smallest count.
 */
int sk_model_sparse_balance(const int n[SK_ARRAYS], int x[SK_ARRAYS]);

/* Balanced marks for every chunk of every k-group. The last x blocks of a
   position in (cb, kb) order become guests */
int sk_model_sparse_mark(const sk_layer_t *l, const uint16_t *occ,
                         uint16_t *guest);

/*
 * Blocks computed by each array, counts[(group * chunks + chunk) * 16 + r].
 * Guest marks on empty positions are not counted.
 */
int sk_model_sparse_array_blocks(const sk_layer_t *l, const uint16_t *occ,
                                 const uint16_t *guest, int *counts);

/* Array cycles of one pass of a k-group: 4 per block of the busiest array
   of each chunk */
long sk_model_sparse_pass_cycles(const sk_layer_t *l, const uint16_t *occ,
                                 const uint16_t *guest, int group);

/* Whole 3x3 layer from a sparse stream; acc may be NULL */
int sk_model_sparse_layer(const sk_layer_t *l, const int8_t *in,
                          uint64_t wt_addr, const uint8_t *stream, long size,
                          const uint8_t *par, int8_t *out, int64_t *acc);

#ifdef __cplusplus
}
#endif

#endif
