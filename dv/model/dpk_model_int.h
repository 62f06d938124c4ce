#ifndef DPK_MODEL_INT_H
#define DPK_MODEL_INT_H

#include <stddef.h>
#include <stdint.h>

#include "dpk_model.h"

#define DPK_RATE_SHAKE 136u
#define DPK_RATE_72 72u
#define DPK_MAX_WORDS 1024u
#define DPK_MAX_SUPPORT 256u
#define DPK_MAX_N1 128u

/* sponge */
struct dpk_shake {
  uint64_t state[25];
  unsigned position;
  unsigned rate;
  uint8_t suffix;
  int squeezing;
};

void dpk_keccak_f1600(uint64_t state[25]);
void dpk_sponge_init(struct dpk_shake *shake, unsigned mode);
void dpk_shake_init(struct dpk_shake *shake);
void dpk_shake_absorb(struct dpk_shake *shake, const uint8_t *data, size_t length);
void dpk_shake_words(struct dpk_shake *shake, const uint64_t *words, size_t count);
void dpk_shake_finish(struct dpk_shake *shake);
void dpk_shake_squeeze(struct dpk_shake *shake, uint8_t *out, size_t length);
void dpk_store64(uint8_t *bytes, uint64_t word);
uint64_t dpk_load64(const uint8_t *bytes);

/* ring */
void dpk_ring_clear_tail(uint64_t *vector, unsigned bits);
void dpk_ring_from_support(uint64_t *out, const uint32_t *support, unsigned weight, unsigned n);

/* samplers */
void dpk_xof_init(struct dpk_shake *xof, const struct dpk_xof_seed *seed);

/* hashes by their bit in hash_sha3 and hash_rate72 */
#define DPK_HASH_G 0u
#define DPK_HASH_H 1u
#define DPK_HASH_I 2u
#define DPK_HASH_J 3u
#define DPK_HASH_XOF 4u

/* decoders the twin shares with the job */
unsigned dpk_param_hash_mode(const uint64_t param[16], unsigned hash);
unsigned dpk_param_sample_options(const uint64_t param[16]);

/* codes */
struct dpk_code {
  unsigned n1;
  unsigned k;
  unsigned delta;
  unsigned rm_dup;
  unsigned field_poly;
  uint8_t generator[2 * 32 + 1];
};

uint8_t dpk_gf_mul(unsigned field_poly, uint8_t a, uint8_t b);
uint8_t dpk_gf_inv(unsigned field_poly, uint8_t a);
void dpk_rs_encode(const struct dpk_code *code, const uint8_t *message, uint8_t *codeword);
void dpk_rs_decode(const struct dpk_code *code, const uint8_t *received, uint8_t *message);
void dpk_rm_encode(const struct dpk_code *code, const uint8_t *codeword, uint64_t *vector);
void dpk_rm_decode(const struct dpk_code *code, const uint64_t *vector, uint8_t *codeword);

#endif
