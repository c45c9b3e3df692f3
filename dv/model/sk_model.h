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

/* Post-processing of one value and of a whole layer */
int8_t sk_model_requant(int64_t acc, int32_t bias, int32_t mult, int shift,
                        int relu);
int sk_model_postproc(const sk_layer_t *l, const int64_t *acc,
                      const uint8_t *par, int8_t *out);

#ifdef __cplusplus
}
#endif

#endif
