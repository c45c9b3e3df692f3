/* ------------------------------------------------------------------------
 * sk_model_dpi.c : DPI-C entry to the reference model
 * ------------------------------------------------------------------------ */
/*
 * import "DPI-C" function int sk_model_layer_dpi(input int op, input int relu, input int h, input int w, input int c, input int k, input byte unsigned in_t[], input byte unsigned wt[], input byte unsigned par[], output byte unsigned out_t[]);
 *
 * Pass fixed-size arrays: Verilator 5.052 does not take a dynamic array or
 * queue as the actual of an open array. Each array must hold at least its
 * tensor, which starts at the lowest index. Elements past the tensor are
 * ignored, and Verilator returns those of out_t as zero. A short array
 * returns SK_MODEL_BAD_SIZE.
 */
#include <stdlib.h>

#include "sk_model.h"
#include "svdpi.h"

/* Copy element by element, because the standard does not promise that
   open array elements are contiguous */
static void *copy_in(const svOpenArrayHandle handle, long count) {
  uint8_t *buffer = (uint8_t *)malloc(count > 0 ? count : 1);
  if (buffer == NULL) return NULL;
  int low = svLow(handle, 1);
  for (long i = 0; i < count; i++)
    buffer[i] = *(const uint8_t *)svGetArrElemPtr1(handle, low + (int)i);
  return buffer;
}

/* Keep C linkage when Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" int sk_model_layer_dpi(int op, int relu, int h, int w, int c, int k,
                                  const svOpenArrayHandle in_t,
                                  const svOpenArrayHandle wt,
                                  const svOpenArrayHandle par,
                                  const svOpenArrayHandle out_t);
#endif

int sk_model_layer_dpi(int op, int relu, int h, int w, int c, int k,
                       const svOpenArrayHandle in_t,
                       const svOpenArrayHandle wt,
                       const svOpenArrayHandle par,
                       const svOpenArrayHandle out_t) {
  sk_layer_t layer = {op, relu, h, w, c, k};
  int rc = sk_model_check(&layer);
  if (rc != SK_MODEL_OK) return rc;

  /* Sizes */
  long in_count = (long)h * w * c;
  long out_count = (long)sk_model_out_h(&layer) * sk_model_out_w(&layer) * k;
  if (svSize(in_t, 1) < in_count ||
      svSize(wt, 1) < sk_model_weight_bytes(&layer) ||
      svSize(par, 1) < 16L * k || svSize(out_t, 1) < out_count)
    return SK_MODEL_BAD_SIZE;

  /* Run */
  int8_t *in = (int8_t *)copy_in(in_t, in_count);
  int8_t *weights = (int8_t *)copy_in(wt, sk_model_weight_bytes(&layer));
  uint8_t *params = (uint8_t *)copy_in(par, 16L * k);
  int8_t *out = (int8_t *)malloc(out_count);
  rc = SK_MODEL_NO_MEMORY;
  if (in != NULL && weights != NULL && params != NULL && out != NULL)
    rc = sk_model_layer(&layer, in, weights, params, out, NULL);

  /* Results */
  if (rc == SK_MODEL_OK) {
    int low = svLow(out_t, 1);
    for (long i = 0; i < out_count; i++)
      *(int8_t *)svGetArrElemPtr1(out_t, low + (int)i) = out[i];
  }

  free(in);
  free(weights);
  free(params);
  free(out);
  return rc;
}
