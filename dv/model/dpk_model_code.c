#include <string.h>

#include "dpk_model_int.h"

/* Products reduce by x^8 + field_poly whatever it is, because the block does not check that it is
   primitive. Inverses assume a field. */
uint8_t dpk_gf_mul(unsigned field_poly, uint8_t a, uint8_t b)
{
  unsigned product = 0;
  unsigned shifted = a;

  for (unsigned t = 0; t < 8; t++) {
    if ((b >> t) & 1)
      product ^= shifted;
    shifted <<= 1;
    if (shifted & 0x100)
      shifted = (shifted & 0xFF) ^ (field_poly & 0xFF);
  }
  return (uint8_t)product;
}

uint8_t dpk_gf_inv(unsigned field_poly, uint8_t a)
{
  uint8_t result = 1;
  uint8_t power = a;

  /* a^254 */
  for (unsigned t = 1; t < 8; t++) {
    power = dpk_gf_mul(field_poly, power, power);
    result = dpk_gf_mul(field_poly, result, power);
  }
  return result;
}

static unsigned parity8(unsigned value)
{
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return value & 1;
}

static uint8_t gf_pow(unsigned field_poly, uint8_t a, unsigned exponent)
{
  uint8_t result = 1;
  for (unsigned t = 0; t < exponent; t++)
    result = dpk_gf_mul(field_poly, result, a);
  return result;
}

static uint8_t poly_eval(unsigned field_poly, const uint8_t *poly, unsigned terms, uint8_t point)
{
  uint8_t value = 0;
  for (unsigned t = terms; t-- > 0;)
    value = dpk_gf_mul(field_poly, value, point) ^ poly[t];
  return value;
}

void dpk_rs_encode(const struct dpk_code *code, const uint8_t *message, uint8_t *codeword)
{
  unsigned parity = 2 * code->delta;
  uint8_t remainder[64];

  /* long division of x^(2 delta) m(x) by the monic g(x) */
  memset(remainder, 0, sizeof(remainder));
  for (unsigned i = code->k; i-- > 0;) {
    uint8_t feedback = message[i] ^ remainder[parity - 1];
    for (unsigned j = parity - 1; j > 0; j--)
      remainder[j] = remainder[j - 1] ^ dpk_gf_mul(code->field_poly, feedback, code->generator[j]);
    remainder[0] = dpk_gf_mul(code->field_poly, feedback, code->generator[0]);
  }

  memcpy(codeword, remainder, parity);
  memcpy(codeword + parity, message, code->k);
}

void dpk_rs_decode(const struct dpk_code *code, const uint8_t *received, uint8_t *message)
{
  unsigned field = code->field_poly;
  unsigned parity = 2 * code->delta;
  uint8_t word[DPK_MAX_N1];
  uint8_t syndrome[64];
  uint8_t locator[65];
  uint8_t previous[65];
  uint8_t evaluator[64];
  uint8_t alpha = 2;
  unsigned degree = 0;
  unsigned gap = 1;
  uint8_t last_discrepancy = 1;

  memcpy(word, received, code->n1);

  /* syndromes at alpha^1 to alpha^(2 delta) */
  for (unsigned j = 0; j < parity; j++)
    syndrome[j] = poly_eval(field, word, code->n1, gf_pow(field, alpha, j + 1));

  /* Berlekamp-Massey */
  memset(locator, 0, sizeof(locator));
  memset(previous, 0, sizeof(previous));
  locator[0] = 1;
  previous[0] = 1;
  for (unsigned r = 0; r < parity; r++) {
    uint8_t discrepancy = syndrome[r];
    for (unsigned t = 1; t <= degree; t++)
      discrepancy ^= dpk_gf_mul(field, locator[t], syndrome[r - t]);

    if (discrepancy == 0) {
      gap++;
      continue;
    }

    uint8_t scale = dpk_gf_mul(field, discrepancy, dpk_gf_inv(field, last_discrepancy));
    uint8_t saved[65];
    memcpy(saved, locator, sizeof(saved));
    for (unsigned t = gap; t <= parity; t++)
      locator[t] ^= dpk_gf_mul(field, scale, previous[t - gap]);

    if (2 * degree <= r) {
      degree = r + 1 - degree;
      memcpy(previous, saved, sizeof(previous));
      last_discrepancy = discrepancy;
      gap = 1;
    } else {
      gap++;
    }
  }

  /* evaluator, S(x) locator(x) mod x^(2 delta) */
  for (unsigned t = 0; t < parity; t++) {
    uint8_t sum = 0;
    for (unsigned j = 0; j <= t; j++)
      sum ^= dpk_gf_mul(field, locator[j], syndrome[t - j]);
    evaluator[t] = sum;
  }

  /* Chien search and Forney */
  for (unsigned position = 0; position < code->n1; position++) {
    uint8_t inverse = dpk_gf_inv(field, gf_pow(field, alpha, position));
    if (poly_eval(field, locator, parity + 1, inverse) != 0)
      continue;

    uint8_t derivative = 0;
    uint8_t power = 1;
    for (unsigned t = 1; t <= parity; t++) {
      if (t % 2)
        derivative ^= dpk_gf_mul(field, locator[t], power);
      power = dpk_gf_mul(field, power, inverse);
    }
    if (derivative == 0)
      continue;
    word[position] ^= dpk_gf_mul(field, poly_eval(field, evaluator, parity, inverse),
                                 dpk_gf_inv(field, derivative));
  }

  memcpy(message, word + parity, code->k);
}

void dpk_rm_encode(const struct dpk_code *code, const uint8_t *codeword, uint64_t *vector)
{
  unsigned words = code->n1 * 2 * code->rm_dup;

  memset(vector, 0, 8 * (size_t)words);
  for (unsigned i = 0; i < code->n1; i++) {
    uint64_t half[2] = {0, 0};
    for (unsigned j = 0; j < 128; j++) {
      unsigned bit = (codeword[i] >> 7) ^ parity8(codeword[i] & j & 0x7F);
      half[j / 64] |= (uint64_t)bit << (j % 64);
    }
    for (unsigned r = 0; r < code->rm_dup; r++) {
      vector[2 * (i * code->rm_dup + r)] = half[0];
      vector[2 * (i * code->rm_dup + r) + 1] = half[1];
    }
  }
}

void dpk_rm_decode(const struct dpk_code *code, const uint64_t *vector, uint8_t *codeword)
{
  for (unsigned i = 0; i < code->n1; i++) {
    int transform[128];
    int best = 0;
    unsigned best_index = 0;

    for (unsigned j = 0; j < 128; j++) {
      int sum = 0;
      for (unsigned r = 0; r < code->rm_dup; r++) {
        unsigned word = 2 * (i * code->rm_dup + r) + j / 64;
        sum += (int)((vector[word] >> (j % 64)) & 1);
      }
      transform[j] = sum;
    }

    /* fast Hadamard transform */
    for (unsigned span = 1; span < 128; span <<= 1)
      for (unsigned base = 0; base < 128; base += 2 * span)
        for (unsigned j = base; j < base + span; j++) {
          int a = transform[j];
          int b = transform[j + span];
          transform[j] = a + b;
          transform[j + span] = a - b;
        }
    transform[0] -= 64 * (int)code->rm_dup;

    for (unsigned x = 0; x < 128; x++) {
      int magnitude = transform[x] < 0 ? -transform[x] : transform[x];
      if (magnitude > best) {
        best = magnitude;
        best_index = x;
      }
    }
    codeword[i] = (uint8_t)(best_index | (transform[best_index] >= 0 ? 0x80 : 0));
  }
}
