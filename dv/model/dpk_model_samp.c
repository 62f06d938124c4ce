#include <string.h>

#include "dpk_model_int.h"

void dpk_xof_init(struct dpk_shake *xof, const struct dpk_xof_seed *seed)
{
  dpk_shake_init(xof);
  if (seed->domain_first)
    dpk_shake_absorb(xof, &seed->domain, 1);
  dpk_shake_absorb(xof, seed->bytes, seed->length);
  if (!seed->domain_first)
    dpk_shake_absorb(xof, &seed->domain, 1);
  dpk_shake_finish(xof);
}

static int contains(const uint32_t *set, unsigned count, uint32_t value)
{
  for (unsigned i = 0; i < count; i++)
    if (set[i] == value)
      return 1;
  return 0;
}

/* next omega distinct accepted samples of the 24-bit stream */
static void fill_rejection(struct dpk_shake *xof, unsigned n, uint32_t threshold, unsigned omega,
                           uint32_t *support)
{
  unsigned count = 0;

  while (count < omega) {
    uint8_t bytes[3];
    uint32_t value;
    dpk_shake_squeeze(xof, bytes, 3);
    value = (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16;
    if (value >= threshold)
      continue;
    value %= n;
    if (!contains(support, count, value))
      support[count++] = value;
  }
}

void dpk_sample_fixed_weight_rej(const struct dpk_xof_seed *seed, unsigned n, uint32_t threshold,
                                 unsigned omega, uint32_t *y, uint32_t *x)
{
  struct dpk_shake xof;

  dpk_xof_init(&xof, seed);
  fill_rejection(&xof, n, threshold, omega, y);
  if (x)
    fill_rejection(&xof, n, threshold, omega, x);
}

static void fill_fixed(struct dpk_shake *xof, unsigned n, unsigned weight, uint32_t *support)
{
  for (unsigned i = 0; i < weight; i++) {
    uint8_t bytes[4];
    uint64_t random;
    dpk_shake_squeeze(xof, bytes, 4);
    random = (uint64_t)bytes[0] | (uint64_t)bytes[1] << 8 | (uint64_t)bytes[2] << 16 |
             (uint64_t)bytes[3] << 24;
    support[i] = i + (uint32_t)((random * (uint64_t)(n - i)) >> 32);
  }

  for (unsigned i = weight; i-- > 0;)
    if (contains(support + i + 1, weight - i - 1, support[i]))
      support[i] = i;
}

void dpk_sample_fixed_weight(const struct dpk_xof_seed *seed, unsigned n, unsigned omega_r,
                             uint32_t *r2, uint32_t *e, uint32_t *r1)
{
  struct dpk_shake xof;

  dpk_xof_init(&xof, seed);
  fill_fixed(&xof, n, omega_r, r2);
  fill_fixed(&xof, n, omega_r, e);
  fill_fixed(&xof, n, omega_r, r1);
}

void dpk_sample_vect(const struct dpk_xof_seed *seed, unsigned n, uint64_t *h)
{
  struct dpk_shake xof;
  unsigned words = (n + 63) / 64;

  dpk_xof_init(&xof, seed);
  for (unsigned w = 0; w < words; w++) {
    uint8_t bytes[8];
    dpk_shake_squeeze(&xof, bytes, 8);
    h[w] = dpk_load64(bytes);
  }
  dpk_ring_clear_tail(h, n);
}
