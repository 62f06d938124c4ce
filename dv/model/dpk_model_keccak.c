#include <string.h>

#include "dpk_model_int.h"

static const uint64_t round_constants[24] = {
  UINT64_C(0x0000000000000001), UINT64_C(0x0000000000008082), UINT64_C(0x800000000000808A),
  UINT64_C(0x8000000080008000), UINT64_C(0x000000000000808B), UINT64_C(0x0000000080000001),
  UINT64_C(0x8000000080008081), UINT64_C(0x8000000000008009), UINT64_C(0x000000000000008A),
  UINT64_C(0x0000000000000088), UINT64_C(0x0000000080008009), UINT64_C(0x000000008000000A),
  UINT64_C(0x000000008000808B), UINT64_C(0x800000000000008B), UINT64_C(0x8000000000008089),
  UINT64_C(0x8000000000008003), UINT64_C(0x8000000000008002), UINT64_C(0x8000000000000080),
  UINT64_C(0x000000000000800A), UINT64_C(0x800000008000000A), UINT64_C(0x8000000080008081),
  UINT64_C(0x8000000000008080), UINT64_C(0x0000000080000001), UINT64_C(0x8000000080008008)
};

static const unsigned rotations[25] = {
  0, 1, 62, 28, 27,
  36, 44, 6, 55, 20,
  3, 10, 43, 25, 39,
  41, 45, 15, 21, 8,
  18, 2, 61, 56, 14
};

static uint64_t rotl64(uint64_t value, unsigned amount)
{
  return amount == 0 ? value : (value << amount) | (value >> (64 - amount));
}

/* lane (x, y) sits at index x + 5 * y */
void dpk_keccak_f1600(uint64_t state[25])
{
  for (unsigned round = 0; round < 24; round++) {
    uint64_t column[5];
    uint64_t moved[25];

    /* theta */
    for (unsigned x = 0; x < 5; x++)
      column[x] = state[x] ^ state[x + 5] ^ state[x + 10] ^ state[x + 15] ^ state[x + 20];
    for (unsigned x = 0; x < 5; x++) {
      uint64_t delta = column[(x + 4) % 5] ^ rotl64(column[(x + 1) % 5], 1);
      for (unsigned y = 0; y < 25; y += 5)
        state[x + y] ^= delta;
    }

    /* rho and pi */
    for (unsigned x = 0; x < 5; x++)
      for (unsigned y = 0; y < 5; y++)
        moved[y + 5 * ((2 * x + 3 * y) % 5)] = rotl64(state[x + 5 * y], rotations[x + 5 * y]);

    /* chi */
    for (unsigned y = 0; y < 25; y += 5)
      for (unsigned x = 0; x < 5; x++)
        state[x + y] = moved[x + y] ^ (~moved[(x + 1) % 5 + y] & moved[(x + 2) % 5 + y]);

    /* iota */
    state[0] ^= round_constants[round];
  }
}

static void xor_byte(uint64_t state[25], unsigned position, uint8_t value)
{
  state[position / 8] ^= (uint64_t)value << (8 * (position % 8));
}

void dpk_sponge_init(struct dpk_shake *shake, unsigned mode)
{
  memset(shake, 0, sizeof(*shake));
  shake->rate = (mode & DPK_HASH_RATE72) ? DPK_RATE_72 : DPK_RATE_SHAKE;
  shake->suffix = (mode & DPK_HASH_SHA3) ? 0x06 : 0x1F;
}

void dpk_shake_init(struct dpk_shake *shake)
{
  dpk_sponge_init(shake, 0);
}

void dpk_shake_absorb(struct dpk_shake *shake, const uint8_t *data, size_t length)
{
  for (size_t i = 0; i < length; i++) {
    xor_byte(shake->state, shake->position, data[i]);
    if (++shake->position == shake->rate) {
      dpk_keccak_f1600(shake->state);
      shake->position = 0;
    }
  }
}

void dpk_shake_finish(struct dpk_shake *shake)
{
  xor_byte(shake->state, shake->position, shake->suffix);
  xor_byte(shake->state, shake->rate - 1, 0x80);
  dpk_keccak_f1600(shake->state);
  shake->position = 0;
  shake->squeezing = 1;
}

void dpk_shake_squeeze(struct dpk_shake *shake, uint8_t *out, size_t length)
{
  for (size_t i = 0; i < length; i++) {
    if (shake->position == shake->rate) {
      dpk_keccak_f1600(shake->state);
      shake->position = 0;
    }
    out[i] = (uint8_t)(shake->state[shake->position / 8] >> (8 * (shake->position % 8)));
    shake->position++;
  }
}

void dpk_shake_words(struct dpk_shake *shake, const uint64_t *words, size_t count)
{
  for (size_t i = 0; i < count; i++) {
    uint8_t bytes[8];
    dpk_store64(bytes, words[i]);
    dpk_shake_absorb(shake, bytes, 8);
  }
}

void dpk_hash(const uint8_t *data, size_t length, uint8_t domain, int domain_first, unsigned mode,
              uint8_t *out, size_t out_length)
{
  struct dpk_shake shake;

  dpk_sponge_init(&shake, mode);
  if (domain_first)
    dpk_shake_absorb(&shake, &domain, 1);
  dpk_shake_absorb(&shake, data, length);
  if (!domain_first)
    dpk_shake_absorb(&shake, &domain, 1);
  dpk_shake_finish(&shake);
  dpk_shake_squeeze(&shake, out, out_length);
}

void dpk_store64(uint8_t *bytes, uint64_t word)
{
  for (unsigned b = 0; b < 8; b++)
    bytes[b] = (uint8_t)(word >> (8 * b));
}

uint64_t dpk_load64(const uint8_t *bytes)
{
  uint64_t word = 0;
  for (unsigned b = 0; b < 8; b++)
    word |= (uint64_t)bytes[b] << (8 * b);
  return word;
}
