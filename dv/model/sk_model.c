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

int sk_model_transform_weights(const sk_layer_t *l, const int8_t *wt,
                               int16_t *u) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;
  if (l->op == SK_OP_1X1) return SK_MODEL_BAD_LAYER;

  for (int k = 0; k < l->k; k++)
    for (int c = 0; c < l->c; c++) {
      int g[9];
      for (int tap = 0; tap < 9; tap++) g[tap] = weight_at(l, wt, k, c, tap);
      weight_transform(g, &u[((long)k * l->c + c) * 16]);
    }
  return SK_MODEL_OK;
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
    sk_model_transform_weights(l, wt, u);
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

/* ---------------------------------------------------------------- */
/* Loop geometry                                                    */
/* ---------------------------------------------------------------- */
static int cb_count(const sk_layer_t *l) { return (l->c + 7) / 8; }

static int kb_count(const sk_layer_t *l) { return (l->k + 7) / 8; }

int sk_model_kgroup_kbs(const sk_layer_t *l) {
  int kbs = 64 / cb_count(l);
  return kbs < 1 ? 1 : kbs > 8 ? 8 : kbs;
}

int sk_model_kgroups(const sk_layer_t *l) {
  int kbs = sk_model_kgroup_kbs(l);
  return (kb_count(l) + kbs - 1) / kbs;
}

int sk_model_chunks(const sk_layer_t *l) { return (cb_count(l) + 7) / 8; }

/* The first r chunks hold q + 1 cbs and the others q */
int sk_model_chunk_first(const sk_layer_t *l, int chunk) {
  int n = sk_model_chunks(l);
  int q = cb_count(l) / n;
  int r = cb_count(l) - n * q;
  return chunk * q + (chunk < r ? chunk : r);
}

/* ---------------------------------------------------------------- */
/* Sparse stream                                                    */
/* ---------------------------------------------------------------- */
#define ADDRESS_TOP ((uint64_t)1 << 40)

static int popcount16(unsigned bits) {
  int count = 0;
  for (; bits != 0; bits &= bits - 1) count++;
  return count;
}

static long kb_stream_bytes(const sk_layer_t *l, const uint16_t *occ, int kb) {
  long blocks = 0;
  for (int cb = 0; cb < cb_count(l); cb++)
    blocks += popcount16(occ[(long)kb * cb_count(l) + cb]);
  return (4L * cb_count(l) + SK_BLOCK_BYTES * blocks + 31) / 32 * 32;
}

long sk_model_sparse_bytes(const sk_layer_t *l, const uint16_t *occ) {
  long bytes = 0;
  for (int kb = 0; kb < kb_count(l); kb++) bytes += kb_stream_bytes(l, occ, kb);
  return bytes;
}

/* Weight of row ci, column co in block (kb, cb, p); zero past C or K */
static int16_t block_weight(const sk_layer_t *l, const int16_t *u, int kb,
                            int cb, int p, int ci, int co) {
  int k = 8 * kb + co;
  int c = 8 * cb + ci;
  if (k >= l->k || c >= l->c) return 0;
  return u[((long)k * l->c + c) * 16 + p];
}

int sk_model_sparse_pack(const sk_layer_t *l, const int16_t *u,
                         const uint16_t *occ, const uint16_t *guest,
                         uint8_t *stream, long capacity) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;
  if (l->op == SK_OP_1X1) return SK_MODEL_BAD_LAYER;
  if (capacity < sk_model_sparse_bytes(l, occ)) return SK_MODEL_BAD_SIZE;

  for (long i = 0; i < (long)l->k * l->c * 16; i++)
    if (u[i] < U_MIN || u[i] > U_MAX) return SK_MODEL_BAD_WEIGHT;

  int cbs = cb_count(l);
  long offset = 0;
  for (int kb = 0; kb < kb_count(l); kb++) {
    long end = offset + kb_stream_bytes(l, occ, kb);
    for (long i = offset; i < end; i++) stream[i] = 0;

    /* Table */
    for (int cb = 0; cb < cbs; cb++) {
      uint8_t *entry = &stream[offset + 4L * cb];
      unsigned o = occ[(long)kb * cbs + cb];
      unsigned g = guest[(long)kb * cbs + cb];
      entry[0] = o & 0xff;
      entry[1] = o >> 8;
      entry[2] = g & 0xff;
      entry[3] = g >> 8;
    }

    /* Blocks: 12-bit fields packed from bit 0 of each 12-byte row */
    uint8_t *block = &stream[offset + 4L * cbs];
    for (int cb = 0; cb < cbs; cb++)
      for (int p = 0; p < 16; p++) {
        if (!(occ[(long)kb * cbs + cb] >> p & 1)) continue;
        for (int ci = 0; ci < 8; ci++)
          for (int co = 0; co < 8; co++) {
            unsigned field = (uint16_t)block_weight(l, u, kb, cb, p, ci, co) &
                             0xfff;
            int bit = 12 * co;
            uint8_t *row = &block[12 * ci];
            row[bit / 8] |= (uint8_t)(field << (bit % 8));
            row[bit / 8 + 1] |= (uint8_t)(field >> (8 - bit % 8));
          }
        block += SK_BLOCK_BYTES;
      }
    offset = end;
  }
  return SK_MODEL_OK;
}

/* Home blocks of position r and guest blocks of position r - 1, per array,
   over the given cbs and kbs */
static void add_array_blocks(const sk_layer_t *l, const uint16_t *occ,
                             const uint16_t *guest, int kb0, int kb1, int cb0,
                             int cb1, int counts[SK_ARRAYS]) {
  for (int kb = kb0; kb < kb1; kb++)
    for (int cb = cb0; cb < cb1; cb++) {
      long entry = (long)kb * cb_count(l) + cb;
      for (int p = 0; p < 16; p++) {
        if (!(occ[entry] >> p & 1)) continue;
        counts[(guest[entry] >> p & 1) ? (p + 1) % SK_ARRAYS : p]++;
      }
    }
}

static void group_kbs(const sk_layer_t *l, int group, int *kb0, int *kb1) {
  *kb0 = group * sk_model_kgroup_kbs(l);
  *kb1 = *kb0 + sk_model_kgroup_kbs(l);
  if (*kb1 > kb_count(l)) *kb1 = kb_count(l);
}

int sk_model_sparse_array_blocks(const sk_layer_t *l, const uint16_t *occ,
                                 const uint16_t *guest, int *counts) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;

  int chunks = sk_model_chunks(l);
  for (int group = 0; group < sk_model_kgroups(l); group++) {
    int kb0, kb1;
    group_kbs(l, group, &kb0, &kb1);
    for (int chunk = 0; chunk < chunks; chunk++) {
      int *row = &counts[((long)group * chunks + chunk) * SK_ARRAYS];
      for (int r = 0; r < SK_ARRAYS; r++) row[r] = 0;
      add_array_blocks(l, occ, guest, kb0, kb1, sk_model_chunk_first(l, chunk),
                       sk_model_chunk_first(l, chunk + 1), row);
    }
  }
  return SK_MODEL_OK;
}

long sk_model_sparse_pass_cycles(const sk_layer_t *l, const uint16_t *occ,
                                 const uint16_t *guest, int group) {
  if (sk_model_check(l) != SK_MODEL_OK) return -1;
  if (group < 0 || group >= sk_model_kgroups(l)) return -1;

  int kb0, kb1;
  long cycles = 0;
  group_kbs(l, group, &kb0, &kb1);
  for (int chunk = 0; chunk < sk_model_chunks(l); chunk++) {
    int counts[SK_ARRAYS] = {0};
    int most = 0;
    add_array_blocks(l, occ, guest, kb0, kb1, sk_model_chunk_first(l, chunk),
                     sk_model_chunk_first(l, chunk + 1), counts);
    for (int r = 0; r < SK_ARRAYS; r++)
      if (counts[r] > most) most = counts[r];
    cycles += 4L * most;
  }
  return cycles;
}

int sk_model_sparse_parse(const sk_layer_t *l, uint64_t wt_addr,
                          const uint8_t *stream, long size, int16_t *u,
                          uint16_t *occ, uint16_t *guest) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;
  if (l->op == SK_OP_1X1) return SK_MODEL_BAD_LAYER;
  if (wt_addr >= ADDRESS_TOP || wt_addr % 32 != 0) return SK_MODEL_BAD_LAYER;

  int cbs = cb_count(l);
  long offset = 0;
  uint16_t *occ_all = (uint16_t *)malloc(sizeof(uint16_t) * kb_count(l) * cbs);
  uint16_t *guest_all =
      (uint16_t *)malloc(sizeof(uint16_t) * kb_count(l) * cbs);
  rc = SK_MODEL_NO_MEMORY;
  if (occ_all == NULL || guest_all == NULL) goto done;

  if (u != NULL)
    for (long i = 0; i < (long)l->k * l->c * 16; i++) u[i] = 0;

  rc = SK_MODEL_OK;
  for (int group = 0; group < sk_model_kgroups(l) && rc == SK_MODEL_OK;
       group++) {
    int kb0, kb1;
    group_kbs(l, group, &kb0, &kb1);

    for (int kb = kb0; kb < kb1; kb++) {
      /* Table */
      if (offset + 4L * cbs > size) {
        rc = SK_MODEL_BAD_SIZE;
        goto done;
      }
      for (int cb = 0; cb < cbs; cb++) {
        const uint8_t *entry = &stream[offset + 4L * cb];
        long index = (long)kb * cbs + cb;
        occ_all[index] = (uint16_t)(entry[0] | entry[1] << 8);
        guest_all[index] = (uint16_t)(entry[2] | entry[3] << 8);
        if (guest_all[index] & ~occ_all[index]) {
          rc = SK_MODEL_GUEST_EMPTY;
          goto done;
        }
      }

      long bytes = kb_stream_bytes(l, occ_all, kb);
      if (wt_addr + (uint64_t)offset + (uint64_t)bytes > ADDRESS_TOP) {
        rc = SK_MODEL_PAST_END;
        goto done;
      }
      if (offset + bytes > size) {
        rc = SK_MODEL_BAD_SIZE;
        goto done;
      }

      /* Blocks */
      const uint8_t *block = &stream[offset + 4L * cbs];
      for (int cb = 0; cb < cbs; cb++)
        for (int p = 0; p < 16; p++) {
          if (!(occ_all[(long)kb * cbs + cb] >> p & 1)) continue;
          for (int ci = 0; ci < 8; ci++)
            for (int co = 0; co < 8; co++) {
              int k = 8 * kb + co;
              int c = 8 * cb + ci;
              int bit = 12 * co;
              const uint8_t *row = &block[12 * ci];
              unsigned field =
                  ((row[bit / 8] | row[bit / 8 + 1] << 8) >> (bit % 8)) & 0xfff;
              if (u != NULL && k < l->k && c < l->c)
                u[((long)k * l->c + c) * 16 + p] =
                    (int16_t)(field >= 0x800 ? (int)field - 0x1000 : (int)field);
            }
          block += SK_BLOCK_BYTES;
        }
      offset += bytes;
    }

    /* Bank and block list capacity of the k-group */
    int counts[SK_ARRAYS] = {0};
    add_array_blocks(l, occ_all, guest_all, kb0, kb1, 0, cbs, counts);
    for (int r = 0; r < SK_ARRAYS; r++)
      if (counts[r] > SK_BANK_BLOCKS) rc = SK_MODEL_BANK_OVERFLOW;
  }

  if (rc == SK_MODEL_OK) {
    for (long i = 0; i < (long)kb_count(l) * cbs; i++) {
      if (occ != NULL) occ[i] = occ_all[i];
      if (guest != NULL) guest[i] = guest_all[i];
    }
  }

done:
  free(occ_all);
  free(guest_all);
  return rc;
}

/* ---------------------------------------------------------------- */
/* Guest balancing                                                  */
/* ---------------------------------------------------------------- */
/* Loads of the arrays for guest counts x */
static int loads_within(const int n[SK_ARRAYS], const int x[SK_ARRAYS],
                        int low, int high) {
  for (int r = 0; r < SK_ARRAYS; r++) {
    int load = n[r] - x[(r + 1) % SK_ARRAYS] + x[r];
    if (load < low || load > high) return 0;
  }
  return 1;
}

/*
 * Find guest counts that keep every array between low and high blocks. For
 * each x_0, the values each later x can take form one interval; walk them
 * forward, close the ring at x_16 = x_0, then pick values backward.
 */
static int split_within(const int n[SK_ARRAYS], int low, int high,
                        int x[SK_ARRAYS]) {
  int first[SK_ARRAYS + 1], last[SK_ARRAYS + 1];

  for (int x0 = 0; x0 <= n[SK_ARRAYS - 1]; x0++) {
    first[0] = last[0] = x0;
    int open = 1;
    for (int r = 0; r < SK_ARRAYS && open; r++) {
      int lo = first[r] + n[r] - high;
      int hi = last[r] + n[r] - low;
      first[r + 1] = lo > 0 ? lo : 0;
      last[r + 1] = hi < n[r] ? hi : n[r];
      open = first[r + 1] <= last[r + 1];
    }
    if (!open || x0 < first[SK_ARRAYS] || x0 > last[SK_ARRAYS]) continue;

    int next = x0;
    for (int r = SK_ARRAYS - 1; r >= 1; r--) {
      int lo = next - n[r] + low;
      x[r] = lo > first[r] ? lo : first[r];
      next = x[r];
    }
    x[0] = x0;
    return 1;
  }
  return 0;
}

int sk_model_sparse_balance(const int n[SK_ARRAYS], int x[SK_ARRAYS]) {
  int total = 0, most = 0;
  for (int r = 0; r < SK_ARRAYS; r++) {
    if (n[r] < 0) return SK_MODEL_BAD_WEIGHT;
    total += n[r];
    if (n[r] > most) most = n[r];
  }

  /* Ring prefix sum: array r is due floor((r+1)S/16) - floor(rS/16) */
  int prefix = 0, base = 0;
  for (int r = 0; r < SK_ARRAYS; r++) {
    int deficit = r * total / SK_ARRAYS - prefix;
    if (deficit > base) base = deficit;
    prefix += n[r];
  }
  prefix = 0;
  for (int r = 0; r < SK_ARRAYS; r++) {
    x[r] = base + prefix - r * total / SK_ARRAYS;
    prefix += n[r];
  }
  int valid = 1;
  for (int r = 0; r < SK_ARRAYS; r++)
    if (x[(r + 1) % SK_ARRAYS] > n[r]) valid = 0;
  if (valid) return SK_MODEL_OK;

  /* Smallest largest load, then largest smallest load, by bisection */
  int lo = (total + SK_ARRAYS - 1) / SK_ARRAYS, hi = most;
  while (lo < hi) {
    int mid = (lo + hi) / 2;
    if (split_within(n, 0, mid, x))
      hi = mid;
    else
      lo = mid + 1;
  }
  int high = lo;
  lo = 0;
  hi = total / SK_ARRAYS;
  while (lo < hi) {
    int mid = (lo + hi + 1) / 2;
    if (split_within(n, mid, high, x))
      lo = mid;
    else
      hi = mid - 1;
  }
  split_within(n, lo, high, x);
  return loads_within(n, x, lo, high) ? SK_MODEL_OK : SK_MODEL_BAD_WEIGHT;
}

int sk_model_sparse_mark(const sk_layer_t *l, const uint16_t *occ,
                         uint16_t *guest) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;

  int cbs = cb_count(l);
  for (long i = 0; i < (long)kb_count(l) * cbs; i++) guest[i] = 0;

  for (int group = 0; group < sk_model_kgroups(l); group++) {
    int kb0, kb1;
    group_kbs(l, group, &kb0, &kb1);
    for (int chunk = 0; chunk < sk_model_chunks(l); chunk++) {
      int cb0 = sk_model_chunk_first(l, chunk);
      int cb1 = sk_model_chunk_first(l, chunk + 1);
      int n[SK_ARRAYS] = {0}, x[SK_ARRAYS];
      for (int kb = kb0; kb < kb1; kb++)
        for (int cb = cb0; cb < cb1; cb++)
          for (int p = 0; p < 16; p++)
            n[p] += (occ[(long)kb * cbs + cb] >> p) & 1;

      rc = sk_model_sparse_balance(n, x);
      if (rc != SK_MODEL_OK) return rc;

      /* Walk each position's blocks backward in (cb, kb) order */
      for (int p = 0; p < 16; p++) {
        int left = x[(p + 1) % SK_ARRAYS];
        for (int cb = cb1 - 1; cb >= cb0 && left > 0; cb--)
          for (int kb = kb1 - 1; kb >= kb0 && left > 0; kb--) {
            long entry = (long)kb * cbs + cb;
            if (!(occ[entry] >> p & 1)) continue;
            guest[entry] |= (uint16_t)(1u << p);
            left--;
          }
      }
    }
  }
  return SK_MODEL_OK;
}

/* ---------------------------------------------------------------- */
/* Sparse layer                                                     */
/* ---------------------------------------------------------------- */
int sk_model_sparse_layer(const sk_layer_t *l, const int8_t *in,
                          uint64_t wt_addr, const uint8_t *stream, long size,
                          const uint8_t *par, int8_t *out, int64_t *acc) {
  int rc = sk_model_check(l);
  if (rc != SK_MODEL_OK) return rc;
  if (l->op == SK_OP_1X1) return SK_MODEL_BAD_LAYER;

  long n = out_count(l);
  int16_t *u = (int16_t *)malloc(sizeof(int16_t) * 16 * l->k * l->c);
  int64_t *wide = (int64_t *)malloc(sizeof(int64_t) * n);
  rc = SK_MODEL_NO_MEMORY;
  if (u == NULL || wide == NULL) goto done;

  rc = sk_model_sparse_parse(l, wt_addr, stream, size, u, NULL, NULL);
  if (rc == SK_MODEL_OK) rc = winograd(l, in, u, wide);
  if (rc != SK_MODEL_OK) goto done;

  if (acc != NULL)
    for (long i = 0; i < n; i++) acc[i] = wide[i];
  rc = sk_model_postproc(l, wide, par, out);

done:
  free(u);
  free(wide);
  return rc;
}
