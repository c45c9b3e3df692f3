/* ------------------------------------------------------------------------
 * sk_model.c : Skoll-CNN layer-level reference model
 * ------------------------------------------------------------------------ */
#include "sk_model.h"

#include <stdlib.h>

/* ---------------------------------------------------------------- */
/* Winograd F(2x2,3x3) matrices                                     */
/* ---------------------------------------------------------------- */
static const int bt[4][4] = {
    {1, 0, -1, 0}, {0, 1, 1, 0}, {0, -1, 1, 0}, {0, 1, 0, -1}};
static const int g2[4][3] = {{2, 0, 0}, {1, 1, 1}, {1, -1, 1}, {0, 0, 2}};
static const int at[2][4] = {{1, 1, 1, 0}, {0, 1, -1, -1}};

#define U_MIN (-2048)
#define U_MAX 2047

/* ---------------------------------------------------------------- */
/* Layer geometry                                                   */
/* ---------------------------------------------------------------- */
int sk_model_check(const sk_layer_t *l) {
  if (l == NULL) return SK_MODEL_BAD_LAYER;
  if (l->op < SK_OP_3X3_PAD0 || l->op > SK_OP_1X1) return SK_MODEL_BAD_LAYER;
  if (l->relu != 0 && l->relu != 1) return SK_MODEL_BAD_LAYER;
  if (l->h < 1 || l->h > 4096 || l->w < 1 || l->w > 4096)
    return SK_MODEL_BAD_LAYER;
  if (l->op == SK_OP_3X3_PAD0 && (l->h < 3 || l->w < 3))
    return SK_MODEL_BAD_LAYER;
  if (l->c < 1 || l->c > 2048 || l->k < 1 || l->k > 4096)
    return SK_MODEL_BAD_LAYER;
  return SK_MODEL_OK;
}

int sk_model_out_h(const sk_layer_t *l) {
  return l->op == SK_OP_3X3_PAD0 ? l->h - 2 : l->h;
}

int sk_model_out_w(const sk_layer_t *l) {
  return l->op == SK_OP_3X3_PAD0 ? l->w - 2 : l->w;
}

long sk_model_weight_bytes(const sk_layer_t *l) {
  long blocks = (long)((l->k + 7) / 8) * ((l->c + 7) / 8);
  return blocks * (l->op == SK_OP_1X1 ? 64 : 576);
}

static long out_count(const sk_layer_t *l) {
  return (long)sk_model_out_h(l) * sk_model_out_w(l) * l->k;
}

/* ---------------------------------------------------------------- */
/* DRAM formats                                                     */
/* ---------------------------------------------------------------- */
static int weight_at(const sk_layer_t *l, const int8_t *wt, int k, int c,
                     int tap) {
  long block = (long)(k / 8) * ((l->c + 7) / 8) + c / 8;
  if (l->op == SK_OP_1X1) return wt[block * 64 + (c % 8) * 8 + k % 8];
  return wt[block * 576 + (c % 8) * 72 + (k % 8) * 9 + tap];
}

static int32_t to_signed(uint32_t v) {
  return v & 0x80000000u ? (int32_t)(v - 0x80000000u) + INT32_MIN : (int32_t)v;
}

static int32_t le32(const uint8_t *p) {
  return to_signed((uint32_t)p[0] | (uint32_t)p[1] << 8 |
                   (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24);
}

static int pixel(const sk_layer_t *l, const int8_t *in, int y, int x, int c) {
  if (y < 0 || y >= l->h || x < 0 || x >= l->w) return 0;
  return in[((long)y * l->w + x) * l->c + c];
}

/* ---------------------------------------------------------------- */
/* Transforms                                                       */
/* ---------------------------------------------------------------- */
static void input_transform(const sk_layer_t *l, const int8_t *in, int y0,
                            int x0, int c, int32_t v[16]) {
  int d[4][4], t[4][4];

  for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++) d[a][b] = pixel(l, in, y0 + a, x0 + b, c);

  for (int i = 0; i < 4; i++)
    for (int b = 0; b < 4; b++) {
      t[i][b] = 0;
      for (int a = 0; a < 4; a++) t[i][b] += bt[i][a] * d[a][b];
    }

  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      v[4 * i + j] = 0;
      for (int b = 0; b < 4; b++) v[4 * i + j] += t[i][b] * bt[j][b];
    }
}

static void weight_transform(const int g[9], int16_t u[16]) {
  int t[4][3];

  for (int i = 0; i < 4; i++)
    for (int s = 0; s < 3; s++) {
      t[i][s] = 0;
      for (int r = 0; r < 3; r++) t[i][s] += g2[i][r] * g[3 * r + s];
    }

  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      int sum = 0;
      for (int s = 0; s < 3; s++) sum += t[i][s] * g2[j][s];
      u[4 * i + j] = (int16_t)sum;
    }
}

static void output_transform(const int32_t m[16], int64_t y[2][2]) {
  for (int p = 0; p < 2; p++)
    for (int q = 0; q < 2; q++) {
      y[p][q] = 0;
      for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
          y[p][q] += (int64_t)at[p][i] * at[q][j] * m[4 * i + j];
    }
}

/* ---------------------------------------------------------------- */
/* Winograd-domain convolution                                      */
/* ---------------------------------------------------------------- */
static int winograd(const sk_layer_t *l, const int8_t *in, const int16_t *u,
                    int64_t *acc) {
  int ho = sk_model_out_h(l);
  int wo = sk_model_out_w(l);
  int pad = l->op == SK_OP_3X3_PAD1 ? 1 : 0;
  int32_t *v = (int32_t *)malloc(sizeof(int32_t) * 16 * l->c);
  if (v == NULL) return SK_MODEL_NO_MEMORY;

  for (int ty = 0; ty < (ho + 1) / 2; ty++)
    for (int tx = 0; tx < (wo + 1) / 2; tx++) {
      for (int c = 0; c < l->c; c++)
        input_transform(l, in, 2 * ty - pad, 2 * tx - pad, c, &v[16 * c]);

      for (int k = 0; k < l->k; k++) {
        uint32_t sum[16] = {0};
        int32_t m[16];
        int64_t y[2][2];
        const int16_t *uk = &u[(long)k * l->c * 16];
        for (int c = 0; c < l->c; c++)
          for (int pos = 0; pos < 16; pos++)
            sum[pos] += (uint32_t)(uk[16 * c + pos] * v[16 * c + pos]);

        /* M wraps modulo 2^32. Only U = -2048 against V = -512 over all
           2,048 channels reaches it, never dense weights */
        for (int pos = 0; pos < 16; pos++) m[pos] = to_signed(sum[pos]);

        output_transform(m, y);

        /* Partial edge tiles drop their missing pixels */
        for (int p = 0; p < 2; p++)
          for (int q = 0; q < 2; q++) {
            int oy = 2 * ty + p;
            int ox = 2 * tx + q;
            if (oy < ho && ox < wo)
              acc[((long)oy * wo + ox) * l->k + k] = (y[p][q] + 2) >> 2;
          }
      }
    }

  free(v);
  return SK_MODEL_OK;
}

int sk_model_winograd_acc(const sk_layer_t *l, const int8_t *in,
                          const int16_t *u, int64_t *acc) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;
  if (l->op == SK_OP_1X1) return SK_MODEL_BAD_LAYER;

  for (long i = 0; i < (long)l->k * l->c * 16; i++)
    if (u[i] < U_MIN || u[i] > U_MAX) return SK_MODEL_BAD_WEIGHT;

  return winograd(l, in, u, acc);
}

/* ---------------------------------------------------------------- */
/* Direct convolution                                               */
/* ---------------------------------------------------------------- */
int sk_model_direct(const sk_layer_t *l, const int8_t *in, const int8_t *wt,
                    int32_t *acc) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;

  int ho = sk_model_out_h(l);
  int wo = sk_model_out_w(l);
  int taps = l->op == SK_OP_1X1 ? 1 : 3;
  int pad = l->op == SK_OP_3X3_PAD1 ? 1 : 0;

  for (int y = 0; y < ho; y++)
    for (int x = 0; x < wo; x++)
      for (int k = 0; k < l->k; k++) {
        int32_t sum = 0;
        for (int c = 0; c < l->c; c++)
          for (int r = 0; r < taps; r++)
            for (int s = 0; s < taps; s++)
              sum += pixel(l, in, y + r - pad, x + s - pad, c) *
                     weight_at(l, wt, k, c, taps * r + s);
        acc[((long)y * wo + x) * l->k + k] = sum;
      }

  return SK_MODEL_OK;
}

/* ---------------------------------------------------------------- */
/* Post-processing                                                  */
/* ---------------------------------------------------------------- */
int8_t sk_model_requant(int64_t acc, int32_t bias, int32_t mult, int shift,
                        int relu) {
  int64_t t = acc + bias;
  if (t > INT32_MAX) t = INT32_MAX;
  if (t < INT32_MIN) t = INT32_MIN;

  int64_t p = t * mult;
  int64_t q = p;

  /* Add the rounding bit after the shift: p + 2^(s-1) overflows 64 bits
     for p = 2^62 and s = 63 */
  if (shift > 0) q = (p >> shift) + ((p >> (shift - 1)) & 1);

  if (relu && q < 0) q = 0;
  if (q > 127) q = 127;
  if (q < -128) q = -128;
  return (int8_t)q;
}

int sk_model_postproc(const sk_layer_t *l, const int64_t *acc,
                      const uint8_t *par, int8_t *out) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;

  for (long i = 0; i < out_count(l); i++) {
    const uint8_t *entry = &par[(i % l->k) * 16];
    out[i] = sk_model_requant(acc[i], le32(entry), le32(entry + 4),
                              entry[8] & 63, l->relu);
  }
  return SK_MODEL_OK;
}

/* ---------------------------------------------------------------- */
/* Whole layer                                                      */
/* ---------------------------------------------------------------- */
int sk_model_layer(const sk_layer_t *l, const int8_t *in, const int8_t *wt,
                   const uint8_t *par, int8_t *out, int32_t *acc) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;

  long n = out_count(l);
  int64_t *wide = (int64_t *)malloc(sizeof(int64_t) * n);
  int16_t *u = NULL;
  int32_t *plain = NULL;
  rc = SK_MODEL_NO_MEMORY;
  if (wide == NULL) goto done;

  /* 1x1 layers run as plain GEMM */
  if (l->op == SK_OP_1X1) {
    plain = (int32_t *)malloc(sizeof(int32_t) * n);
    if (plain == NULL) goto done;
    rc = sk_model_direct(l, in, wt, plain);
    for (long i = 0; i < n; i++) wide[i] = plain[i];
  } else {
    u = (int16_t *)malloc(sizeof(int16_t) * 16 * l->k * l->c);
    if (u == NULL) goto done;
    for (int k = 0; k < l->k; k++)
      for (int c = 0; c < l->c; c++) {
        int g[9];
        for (int tap = 0; tap < 9; tap++) g[tap] = weight_at(l, wt, k, c, tap);
        weight_transform(g, &u[((long)k * l->c + c) * 16]);
      }
    rc = winograd(l, in, u, wide);
  }
  if (rc != SK_MODEL_OK) goto done;

  if (acc != NULL)
    for (long i = 0; i < n; i++) acc[i] = (int32_t)wide[i];
  rc = sk_model_postproc(l, wide, par, out);

done:
  free(wide);
  free(u);
  free(plain);
  return rc;
}
