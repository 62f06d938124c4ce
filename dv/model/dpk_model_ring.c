#include <string.h>

#include "dpk_model_int.h"

void dpk_ring_clear_tail(uint64_t *vector, unsigned bits)
{
  unsigned words = (bits + 63) / 64;

  if (bits % 64)
    vector[words - 1] &= (UINT64_C(1) << (bits % 64)) - 1;
}

void dpk_ring_from_support(uint64_t *out, const uint32_t *support, unsigned weight, unsigned n)
{
  memset(out, 0, 8 * (size_t)((n + 63) / 64));
  for (unsigned i = 0; i < weight; i++)
    out[support[i] / 64] |= UINT64_C(1) << (support[i] % 64);
}

/* The product is accumulated over 2n bits without reduction and folded once at the end. The
   dense operand is masked to n bits on a copy because callers may hand in words as read. */
void dpk_ring_mul_sparse(uint64_t *out, const uint64_t *dense, const uint32_t *support,
                         unsigned weight, unsigned n)
{
  unsigned words = (n + 63) / 64;
  uint64_t operand[DPK_MAX_WORDS];
  uint64_t wide[2 * DPK_MAX_WORDS + 2];

  memcpy(operand, dense, 8 * (size_t)words);
  dpk_ring_clear_tail(operand, n);
  memset(wide, 0, sizeof(wide));

  for (unsigned i = 0; i < weight; i++) {
    unsigned shift_words = support[i] / 64;
    unsigned shift_bits = support[i] % 64;
    for (unsigned w = 0; w < words; w++) {
      wide[w + shift_words] ^= operand[w] << shift_bits;
      if (shift_bits)
        wide[w + shift_words + 1] ^= operand[w] >> (64 - shift_bits);
    }
  }

  /* fold bits n to 2n-2 onto 0 to n-2 */
  memcpy(out, wide, 8 * (size_t)words);
  dpk_ring_clear_tail(out, n);
  for (unsigned w = 0; w < words; w++) {
    unsigned base = n + 64 * w;
    unsigned lo_word = base / 64;
    unsigned lo_bit = base % 64;
    uint64_t high = wide[lo_word] >> lo_bit;
    if (lo_bit)
      high |= wide[lo_word + 1] << (64 - lo_bit);
    out[w] ^= high;
  }
  dpk_ring_clear_tail(out, n);
}
