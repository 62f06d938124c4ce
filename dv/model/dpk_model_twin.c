#include <string.h>

#include "dpk_model_int.h"

/* The valid twin of a ciphertext c*: m' as decapsulation decodes it from c*, then the ciphertext
   that encapsulation under the same ek gives for m' and the salt of c*. The buffers come in one
   word per call, because an open-array import does not build in every simulator. */

#define TWIN_EK 0u
#define TWIN_DK 1u
#define TWIN_CT 2u
#define TWIN_BUFFERS 3u
#define TWIN_WORDS 8192u
#define TWIN_CT_WORDS 2048u
#define TWIN_RESEED_WORDS 24u
#define TWIN_ENTROPY_WORDS 64u

#define TWIN_DESC_ADDR 0x1000u
#define TWIN_PARAM_ADDR 0x2000u
#define TWIN_EK_ADDR 0x10000u
#define TWIN_CT_ADDR 0x30000u
#define TWIN_FLAG_KEY_PORT 0x10u

static uint64_t twin_in[TWIN_BUFFERS][TWIN_WORDS];
static uint64_t twin_ct[TWIN_CT_WORDS];
static uint64_t twin_image_addr[TWIN_WORDS];
static uint64_t twin_image_data[TWIN_WORDS];
static struct dpk_model_write twin_writes[TWIN_CT_WORDS];
static uint8_t twin_message[32];
static uint64_t twin_key[4];

static uint64_t bits(uint64_t word, unsigned lsb, unsigned width)
{
  return (word >> lsb) & ((UINT64_C(1) << width) - 1);
}

static void read_field(const uint64_t *words, unsigned offset, unsigned count, uint8_t *bytes)
{
  for (unsigned i = 0; i < count; i++)
    bytes[i] = (uint8_t)(words[(offset + i) / 8] >> (8 * ((offset + i) % 8)));
}

void dpk_model_twin_word(unsigned int buffer, unsigned int index, unsigned long long word)
{
  if (buffer < TWIN_BUFFERS && index < TWIN_WORDS)
    twin_in[buffer][index] = word;
}

/* m' = Decode(v + Truncate(u * y, l)), with y from seed_dk and the bits of u at and above n
   cleared */
static int decode_message(const uint64_t param[16], uint8_t *message)
{
  unsigned n = (unsigned)bits(param[0], 0, 16);
  unsigned omega = (unsigned)bits(param[0], 16, 8);
  unsigned l = (unsigned)bits(param[0], 32, 16);
  unsigned seed_bytes = (unsigned)bits(param[13], 48, 6);
  uint32_t threshold = (uint32_t)bits(param[1], 32, 24);
  uint8_t seed_dk[32];
  uint8_t u_field[DPK_MAX_WORDS * 8];
  uint8_t v_field[DPK_MAX_WORDS * 8];
  uint64_t u[DPK_MAX_WORDS];
  uint64_t received[DPK_MAX_WORDS];
  uint32_t y[DPK_MAX_SUPPORT];
  uint8_t codeword[DPK_MAX_N1];
  struct dpk_xof_seed seed;

  if (n < 64 || n > 64 * DPK_MAX_WORDS || omega > DPK_MAX_SUPPORT || l > n || seed_bytes > 32)
    return -1;
  read_field(twin_in[TWIN_DK], (unsigned)bits(param[14], 0, 16), seed_bytes, seed_dk);
  read_field(twin_in[TWIN_CT], (unsigned)bits(param[15], 0, 16), (n + 7) / 8, u_field);
  read_field(twin_in[TWIN_CT], (unsigned)bits(param[15], 16, 16), l / 8, v_field);

  seed.bytes = seed_dk;
  seed.length = seed_bytes;
  seed.domain = (uint8_t)bits(param[3], 32, 8);
  seed.domain_first = (int)bits(param[12], 49, 1);
  seed.mode = dpk_param_hash_mode(param, DPK_HASH_XOF);
  dpk_sample_fixed_weight_rej(&seed, n, threshold, omega, dpk_param_sample_options(param), y,
                              NULL);

  memset(u, 0, sizeof(u));
  for (unsigned i = 0; i < (n + 7) / 8; i++)
    u[i / 8] |= (uint64_t)u_field[i] << (8 * (i % 8));
  dpk_ring_clear_tail(u, n);
  dpk_ring_mul_sparse(received, u, y, omega, n);
  for (unsigned i = 0; i < l / 8; i++)
    received[i / 8] ^= (uint64_t)v_field[i] << (8 * (i % 8));
  return dpk_decode(param, received, codeword, message);
}

/* The model's own encapsulation, on entropy words that draw m' as share 0, a zero spacer word
   and a zero share 1, and then the salt of c*. Bytes of the twin outside u, v and the salt are
   those of c*. */
int dpk_model_twin_run(const unsigned long long *param)
{
  uint64_t param_words[16];
  uint64_t desc[16];
  uint64_t entropy[TWIN_ENTROPY_WORDS];
  struct dpk_model_input input;
  struct dpk_model_output output;
  unsigned k;
  unsigned message_words;
  unsigned salt_bytes;
  unsigned salt_words;
  unsigned ek_words;
  unsigned ct_words;
  unsigned next;
  uint8_t salt[16];
  int result;

  for (unsigned i = 0; i < 16; i++)
    param_words[i] = param[i];
  k = (unsigned)bits(param_words[2], 8, 8);
  salt_bytes = (unsigned)bits(param_words[13], 56, 5);
  ek_words = ((unsigned)bits(param_words[13], 32, 16) + 7) / 8;
  ct_words = ((unsigned)bits(param_words[15], 48, 16) + 7) / 8;
  message_words = (k + 7) / 8;
  salt_words = (salt_bytes + 7) / 8;
  if (k < 1 || k > 32 || salt_bytes < 1 || salt_bytes > 16 || ct_words > TWIN_CT_WORDS ||
      ek_words > TWIN_WORDS)
    return DPK_MODEL_ERR_ARG;

  memset(twin_message, 0, sizeof(twin_message));
  if (decode_message(param_words, twin_message))
    return DPK_MODEL_ERR_ARG;
  read_field(twin_in[TWIN_CT], (unsigned)bits(param_words[15], 32, 16), salt_bytes, salt);

  /* distinct reseed words, so the health test stays quiet */
  memset(entropy, 0, sizeof(entropy));
  for (unsigned i = 0; i < TWIN_RESEED_WORDS; i++)
    entropy[i] = UINT64_C(0x9E3779B97F4A7C15) * (i + 1);
  next = TWIN_RESEED_WORDS;
  for (unsigned i = 0; i < k; i++)
    entropy[next + i / 8] |= (uint64_t)twin_message[i] << (8 * (i % 8));
  next += 2 * message_words + 1;
  for (unsigned i = 0; i < salt_bytes; i++)
    entropy[next + i / 8] |= (uint64_t)salt[i] << (8 * (i % 8));
  next += salt_words;

  memset(desc, 0, sizeof(desc));
  desc[0] = 2u | (uint64_t)TWIN_FLAG_KEY_PORT << 8;
  desc[1] = TWIN_PARAM_ADDR;
  desc[2] = TWIN_EK_ADDR;
  desc[5] = TWIN_CT_ADDR;
  for (unsigned w = 0; w < ek_words; w++) {
    twin_image_addr[w] = TWIN_EK_ADDR + 8 * (uint64_t)w;
    twin_image_data[w] = twin_in[TWIN_EK][w];
  }

  memset(&input, 0, sizeof(input));
  memset(&output, 0, sizeof(output));
  input.setup.entropy_cutoff = 16;
  input.desc = desc;
  input.param = param_words;
  input.image_addr = twin_image_addr;
  input.image_data = twin_image_data;
  input.image_count = ek_words;
  input.entropy = entropy;
  input.entropy_count = next;
  output.writes = twin_writes;
  output.write_capacity = TWIN_CT_WORDS;
  result = dpk_model_job(&input, &output);
  if (result != DPK_MODEL_OK)
    return result;
  if (bits(output.cpl[0], 32, 8) != 0 || output.key_beats != 2)
    return DPK_MODEL_ERR_ARG;

  memcpy(twin_ct, twin_in[TWIN_CT], sizeof(twin_ct));
  for (size_t i = 0; i < output.write_count; i++) {
    unsigned w = (unsigned)((twin_writes[i].addr - TWIN_CT_ADDR) / 8);
    if (twin_writes[i].addr < TWIN_CT_ADDR || w >= ct_words)
      return DPK_MODEL_ERR_ARG;
    for (unsigned b = 0; b < 8; b++) {
      uint64_t mask = UINT64_C(0xFF) << (8 * b);
      if ((twin_writes[i].strb >> b) & 1)
        twin_ct[w] = (twin_ct[w] & ~mask) | (twin_writes[i].data & mask);
    }
  }
  for (unsigned i = 0; i < 4; i++)
    twin_key[i] = output.key[0][i] ^ output.key[1][i];
  return DPK_MODEL_OK;
}

unsigned long long dpk_model_twin_ct(unsigned int index)
{
  return index < TWIN_CT_WORDS ? twin_ct[index] : 0;
}

unsigned char dpk_model_twin_message(unsigned int index)
{
  return index < sizeof(twin_message) ? twin_message[index] : 0;
}

unsigned long long dpk_model_twin_key(unsigned int index)
{
  return index < 4 ? twin_key[index] : 0;
}
