#ifndef DPK_MODEL_H
#define DPK_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* return values of dpk_model_job, the job's own outcome is in the completion record */
#define DPK_MODEL_OK           0
#define DPK_MODEL_ERR_ARG      1
#define DPK_MODEL_ERR_IMAGE    2
#define DPK_MODEL_ERR_ENTROPY  3
#define DPK_MODEL_ERR_CAPACITY 4

/* Share writes carry the model's own split, so only a share-0 word xor its partner share-1 word
   can be compared with the block. The key beats are compared the same way. */
enum dpk_model_kind {
  DPK_MODEL_PUBLIC = 0,
  DPK_MODEL_SHARE0 = 1,
  DPK_MODEL_SHARE1 = 2
};

/* one 8-byte aligned word, only the bytes with their strobe bit set are written and the others
   are zero in data */
struct dpk_model_write {
  uint64_t addr;
  uint64_t data;
  uint32_t strb;
  uint32_t kind;
  uint32_t partner;
};

/* ka_enabled is bit ctx of KA_CTRL.ENABLE as the DESC check sees it */
struct dpk_model_setup {
  uint32_t ctx;
  uint32_t desc_index;
  uint32_t window_valid;
  uint32_t win_base;
  uint32_t win_end;
  uint32_t entropy_cutoff;
  uint32_t ka_enabled;
};

struct dpk_model_input {
  struct dpk_model_setup setup;
  const uint64_t *desc;
  const uint64_t *param;
  const uint64_t *image_addr;
  const uint64_t *image_data;
  size_t image_count;
  const uint64_t *entropy;
  size_t entropy_count;
};

struct dpk_model_output {
  struct dpk_model_write *writes;
  size_t write_capacity;
  size_t write_count;
  uint64_t cpl[2];
  uint64_t key[2][4];
  uint32_t key_beats;
  uint32_t entropy_used;
  uint32_t decaps_match;
};

int dpk_model_job(const struct dpk_model_input *input, struct dpk_model_output *output);

/* Values of a decapsulation that no output of the job may carry, from the job's own inputs.
   K_bar is formed whatever the compare gives. seed_KEM is the XOR of the dk share buffers'
   seed_KEM field, which the decapsulation itself never reads, so the image must hold it. */
struct dpk_model_decaps_values {
  uint8_t key_prime[32];
  uint8_t key_bar[32];
  uint8_t message[32];
  uint8_t theta[32];
  uint8_t seed_dk[32];
  uint8_t sigma[32];
  uint8_t seed_kem[32];
  uint32_t message_bytes;
  uint32_t seed_bytes;
  uint32_t sigma_bytes;
  uint32_t match;
};

int dpk_model_decaps_values(const struct dpk_model_input *input,
                            struct dpk_model_decaps_values *values);

/* admission checks alone, 0 when they pass or the status code */
uint32_t dpk_model_check_desc(const uint64_t desc[16], uint32_t ka_enabled);
uint32_t dpk_model_check_param(const uint64_t param[16], const uint64_t desc[16]);

/* sponge of one hash, SHAKE256 with both bits clear */
#define DPK_HASH_SHA3 1u
#define DPK_HASH_RATE72 2u

/* sampler options of the parameter block (fw_be, fw_chunk, fwr_pad) */
#define DPK_SAMPLE_BIG_ENDIAN 1u
#define DPK_SAMPLE_CHUNKED 2u
#define DPK_SAMPLE_PADDED 4u

/* XOF(seed), the domain byte before or after the seed */
struct dpk_xof_seed {
  const uint8_t *bytes;
  size_t length;
  uint8_t domain;
  int domain_first;
  unsigned mode;
};

/* primitives, exported for the self-test */
void dpk_hash(const uint8_t *data, size_t length, uint8_t domain, int domain_first, unsigned mode,
              uint8_t *out, size_t out_length);
void dpk_ring_mul_sparse(uint64_t *out, const uint64_t *dense, const uint32_t *support,
                         unsigned weight, unsigned n);
void dpk_sample_fixed_weight_rej(const struct dpk_xof_seed *seed, unsigned n, uint32_t threshold,
                                 unsigned omega, unsigned options, uint32_t *y, uint32_t *x);
void dpk_sample_fixed_weight(const struct dpk_xof_seed *seed, unsigned n, unsigned omega_r,
                             unsigned options, uint32_t *r2, uint32_t *e, uint32_t *r1);
void dpk_sample_vect(const struct dpk_xof_seed *seed, unsigned n, uint64_t *h);
int dpk_encode(const uint64_t param[16], const uint8_t *message, uint8_t *codeword,
               uint64_t *vector);
int dpk_decode(const uint64_t param[16], const uint64_t *vector, uint8_t *codeword,
               uint8_t *message);

#ifdef __cplusplus
}
#endif

#endif
