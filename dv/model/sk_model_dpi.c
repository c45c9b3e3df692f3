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
 *
 * import "DPI-C" function int sk_model_sparse_layer_dpi(input int op, input int relu, input int h, input int w, input int c, input int k, input longint wt_addr, input byte unsigned in_t[], input byte unsigned wt[], input int wt_bytes, input byte unsigned par[], output byte unsigned out_t[]);
 * import "DPI-C" function int sk_model_transform_dpi(input int c, input int k, input byte unsigned wt[], output shortint u[]);
 * import "DPI-C" function int sk_model_sparse_mark_dpi(input int c, input int k, input shortint unsigned occ[], output shortint unsigned guest[]);
 * import "DPI-C" function int sk_model_sparse_pack_dpi(input int c, input int k, input shortint u[], input shortint unsigned occ[], input shortint unsigned guest[], output byte unsigned wt[], output int wt_bytes);
 * import "DPI-C" function int sk_model_sparse_blocks_dpi(input int c, input int k, input shortint unsigned occ[], input shortint unsigned guest[], output int counts[]);
 *
 * u is K x C x 16 in the layout of sk_model_winograd_acc, occ and guest are
 * KB x CB bitmaps, and counts is k-groups x chunks x 16. The sparse layer
 * returns the model's format error codes, so a test can expect BAD_WEIGHTS.
 */
#include <stdlib.h>
#include <string.h>

#include "sk_model.h"
#include "svdpi.h"

/* Copy element by element, because the standard does not promise that
   open array elements are contiguous */
static void *copy_in_wide(const svOpenArrayHandle handle, long count,
                          size_t size) {
  uint8_t *buffer = (uint8_t *)malloc(count > 0 ? count * size : 1);
  if (buffer == NULL) return NULL;
  int low = svLow(handle, 1);
  for (long i = 0; i < count; i++)
    memcpy(&buffer[i * size], svGetArrElemPtr1(handle, low + (int)i), size);
  return buffer;
}

static void *copy_in(const svOpenArrayHandle handle, long count) {
  return copy_in_wide(handle, count, 1);
}

static void copy_out(const svOpenArrayHandle handle, const void *data,
                     long count, size_t size) {
  int low = svLow(handle, 1);
  for (long i = 0; i < count; i++)
    memcpy(svGetArrElemPtr1(handle, low + (int)i),
           (const uint8_t *)data + i * size, size);
}

/* Keep C linkage when Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
int sk_model_layer_dpi(int op, int relu, int h, int w, int c, int k,
                       const svOpenArrayHandle in_t, const svOpenArrayHandle wt,
                       const svOpenArrayHandle par,
                       const svOpenArrayHandle out_t);
int sk_model_sparse_layer_dpi(int op, int relu, int h, int w, int c, int k,
                              long long wt_addr, const svOpenArrayHandle in_t,
                              const svOpenArrayHandle wt, int wt_bytes,
                              const svOpenArrayHandle par,
                              const svOpenArrayHandle out_t);
int sk_model_transform_dpi(int c, int k, const svOpenArrayHandle wt,
                           const svOpenArrayHandle u);
int sk_model_sparse_mark_dpi(int c, int k, const svOpenArrayHandle occ,
                             const svOpenArrayHandle guest);
int sk_model_sparse_pack_dpi(int c, int k, const svOpenArrayHandle u,
                             const svOpenArrayHandle occ,
                             const svOpenArrayHandle guest,
                             const svOpenArrayHandle wt, int *wt_bytes);
int sk_model_sparse_blocks_dpi(int c, int k, const svOpenArrayHandle occ,
                               const svOpenArrayHandle guest,
                               const svOpenArrayHandle counts);
}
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

/* ---------------------------------------------------------------- */
/* Sparse weights                                                   */
/* ---------------------------------------------------------------- */
int sk_model_sparse_layer_dpi(int op, int relu, int h, int w, int c, int k,
                              long long wt_addr, const svOpenArrayHandle in_t,
                              const svOpenArrayHandle wt, int wt_bytes,
                              const svOpenArrayHandle par,
                              const svOpenArrayHandle out_t) {
  sk_layer_t layer = {op, relu, h, w, c, k};
  int rc = sk_model_check(&layer);
  if (rc != SK_MODEL_OK) return rc;

  /* Sizes */
  long in_count = (long)h * w * c;
  long out_count = (long)sk_model_out_h(&layer) * sk_model_out_w(&layer) * k;
  if (wt_addr < 0 || wt_bytes < 0 || svSize(in_t, 1) < in_count ||
      svSize(wt, 1) < wt_bytes || svSize(par, 1) < 16L * k ||
      svSize(out_t, 1) < out_count)
    return SK_MODEL_BAD_SIZE;

  /* Run */
  int8_t *in = (int8_t *)copy_in(in_t, in_count);
  uint8_t *stream = (uint8_t *)copy_in(wt, wt_bytes);
  uint8_t *params = (uint8_t *)copy_in(par, 16L * k);
  int8_t *out = (int8_t *)malloc(out_count);
  rc = SK_MODEL_NO_MEMORY;
  if (in != NULL && stream != NULL && params != NULL && out != NULL)
    rc = sk_model_sparse_layer(&layer, in, (uint64_t)wt_addr, stream, wt_bytes,
                               params, out, NULL);

  /* Results */
  if (rc == SK_MODEL_OK) copy_out(out_t, out, out_count, 1);

  free(in);
  free(stream);
  free(params);
  free(out);
  return rc;
}

/* Layer with the given channel counts, for the weight-only calls */
static int weight_layer(int c, int k, sk_layer_t *layer) {
  sk_layer_t shape = {SK_OP_3X3_PAD1, 0, 1, 1, c, k};
  *layer = shape;
  return sk_model_check(layer);
}

static long bitmap_count(int c, int k) {
  return (long)((k + 7) / 8) * ((c + 7) / 8);
}

int sk_model_transform_dpi(int c, int k, const svOpenArrayHandle wt,
                           const svOpenArrayHandle u) {
  sk_layer_t layer;
  int rc = weight_layer(c, k, &layer);
  if (rc != SK_MODEL_OK) return rc;

  long u_count = 16L * c * k;
  if (svSize(wt, 1) < sk_model_weight_bytes(&layer) || svSize(u, 1) < u_count)
    return SK_MODEL_BAD_SIZE;

  int8_t *weights = (int8_t *)copy_in(wt, sk_model_weight_bytes(&layer));
  int16_t *transformed = (int16_t *)malloc(sizeof(int16_t) * u_count);
  rc = SK_MODEL_NO_MEMORY;
  if (weights != NULL && transformed != NULL)
    rc = sk_model_transform_weights(&layer, weights, transformed);
  if (rc == SK_MODEL_OK) copy_out(u, transformed, u_count, sizeof(int16_t));

  free(weights);
  free(transformed);
  return rc;
}

int sk_model_sparse_mark_dpi(int c, int k, const svOpenArrayHandle occ,
                             const svOpenArrayHandle guest) {
  sk_layer_t layer;
  int rc = weight_layer(c, k, &layer);
  if (rc != SK_MODEL_OK) return rc;

  long count = bitmap_count(c, k);
  if (svSize(occ, 1) < count || svSize(guest, 1) < count)
    return SK_MODEL_BAD_SIZE;

  uint16_t *occupied = (uint16_t *)copy_in_wide(occ, count, sizeof(uint16_t));
  uint16_t *marks = (uint16_t *)malloc(sizeof(uint16_t) * count);
  rc = SK_MODEL_NO_MEMORY;
  if (occupied != NULL && marks != NULL)
    rc = sk_model_sparse_mark(&layer, occupied, marks);
  if (rc == SK_MODEL_OK) copy_out(guest, marks, count, sizeof(uint16_t));

  free(occupied);
  free(marks);
  return rc;
}

int sk_model_sparse_pack_dpi(int c, int k, const svOpenArrayHandle u,
                             const svOpenArrayHandle occ,
                             const svOpenArrayHandle guest,
                             const svOpenArrayHandle wt, int *wt_bytes) {
  sk_layer_t layer;
  int rc = weight_layer(c, k, &layer);
  *wt_bytes = 0;
  if (rc != SK_MODEL_OK) return rc;

  long u_count = 16L * c * k;
  long count = bitmap_count(c, k);
  if (svSize(u, 1) < u_count || svSize(occ, 1) < count ||
      svSize(guest, 1) < count)
    return SK_MODEL_BAD_SIZE;

  int16_t *transformed = (int16_t *)copy_in_wide(u, u_count, sizeof(int16_t));
  uint16_t *occupied = (uint16_t *)copy_in_wide(occ, count, sizeof(uint16_t));
  uint16_t *marks = (uint16_t *)copy_in_wide(guest, count, sizeof(uint16_t));
  uint8_t *stream = NULL;
  long bytes = 0;
  rc = SK_MODEL_NO_MEMORY;
  if (transformed == NULL || occupied == NULL || marks == NULL) goto done;

  bytes = sk_model_sparse_bytes(&layer, occupied);
  rc = SK_MODEL_BAD_SIZE;
  if (svSize(wt, 1) < bytes) goto done;
  rc = SK_MODEL_NO_MEMORY;
  stream = (uint8_t *)malloc(bytes > 0 ? bytes : 1);
  if (stream == NULL) goto done;

  rc = sk_model_sparse_pack(&layer, transformed, occupied, marks, stream,
                            bytes);
  if (rc == SK_MODEL_OK) {
    copy_out(wt, stream, bytes, 1);
    *wt_bytes = (int)bytes;
  }

done:
  free(transformed);
  free(occupied);
  free(marks);
  free(stream);
  return rc;
}

int sk_model_sparse_blocks_dpi(int c, int k, const svOpenArrayHandle occ,
                               const svOpenArrayHandle guest,
                               const svOpenArrayHandle counts) {
  sk_layer_t layer;
  int rc = weight_layer(c, k, &layer);
  if (rc != SK_MODEL_OK) return rc;

  long count = bitmap_count(c, k);
  long rows = (long)sk_model_kgroups(&layer) * sk_model_chunks(&layer);
  if (svSize(occ, 1) < count || svSize(guest, 1) < count ||
      svSize(counts, 1) < rows * SK_ARRAYS)
    return SK_MODEL_BAD_SIZE;

  uint16_t *occupied = (uint16_t *)copy_in_wide(occ, count, sizeof(uint16_t));
  uint16_t *marks = (uint16_t *)copy_in_wide(guest, count, sizeof(uint16_t));
  int *blocks = (int *)malloc(sizeof(int) * rows * SK_ARRAYS);
  rc = SK_MODEL_NO_MEMORY;
  if (occupied != NULL && marks != NULL && blocks != NULL)
    rc = sk_model_sparse_array_blocks(&layer, occupied, marks, blocks);
  if (rc == SK_MODEL_OK) copy_out(counts, blocks, rows * SK_ARRAYS, sizeof(int));

  free(occupied);
  free(marks);
  free(blocks);
  return rc;
}
