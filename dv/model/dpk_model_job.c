#include <stdlib.h>
#include <string.h>

#include "dpk_model_int.h"

#define OP_KEYGEN 1u
#define OP_ENCAPS 2u
#define OP_DECAPS 3u

#define ST_OK      0u
#define ST_DESC    1u
#define ST_PARAM   2u
#define ST_WINDOW  3u
#define ST_ENTROPY 5u

#define FLAG_LANES  0x03u
#define FLAG_HIDING 0x04u
#define FLAG_KEY_MEM 0x08u
#define FLAG_KEY_PORT 0x10u

#define RESEED_WORDS 24u

struct params {
  unsigned n;
  unsigned m;
  unsigned omega;
  unsigned omega_r;
  unsigned l;
  unsigned lw;
  uint32_t threshold;
  struct dpk_code code;
  uint8_t dom_g;
  uint8_t dom_h;
  uint8_t dom_i;
  uint8_t dom_j;
  uint8_t dom_xof;
};

struct image_entry {
  uint64_t addr;
  uint64_t data;
  size_t order;
};

struct job {
  const struct dpk_model_input *input;
  struct dpk_model_output *output;
  struct params params;
  uint64_t desc[16];
  struct image_entry *image;
  size_t image_count;
  int error;
};

static uint64_t field(uint64_t word, unsigned lsb, unsigned width)
{
  return (word >> lsb) & ((UINT64_C(1) << width) - 1);
}

static void decode_params(const uint64_t param[16], struct params *p)
{
  memset(p, 0, sizeof(*p));
  p->n = (unsigned)field(param[0], 0, 16);
  p->m = (p->n + 63) / 64;
  p->omega = (unsigned)field(param[0], 16, 8);
  p->omega_r = (unsigned)field(param[0], 24, 8);
  p->l = (unsigned)field(param[0], 32, 16);
  p->lw = p->l / 64;
  p->threshold = (uint32_t)field(param[1], 32, 24);
  p->code.n1 = (unsigned)field(param[2], 0, 8);
  p->code.k = (unsigned)field(param[2], 8, 8);
  p->code.delta = (unsigned)field(param[2], 16, 8);
  p->code.rm_dup = (unsigned)field(param[2], 24, 8);
  p->code.field_poly = (unsigned)field(param[2], 32, 8);
  for (unsigned j = 0; j < 64 && j < 2 * p->code.delta; j++)
    p->code.generator[j] = (uint8_t)field(param[4 + j / 8], 8 * (j % 8), 8);
  if (p->code.delta <= 32)
    p->code.generator[2 * p->code.delta] = 1;
  p->dom_g = (uint8_t)field(param[3], 0, 8);
  p->dom_h = (uint8_t)field(param[3], 8, 8);
  p->dom_i = (uint8_t)field(param[3], 16, 8);
  p->dom_j = (uint8_t)field(param[3], 24, 8);
  p->dom_xof = (uint8_t)field(param[3], 32, 8);
}

/* admission checks */

uint32_t dpk_model_check_desc(const uint64_t desc[16])
{
  unsigned opcode = (unsigned)field(desc[0], 0, 8);
  unsigned flags = (unsigned)field(desc[0], 8, 8);
  int key_out = (flags & (FLAG_KEY_MEM | FLAG_KEY_PORT)) != 0;

  if (opcode < OP_KEYGEN || opcode > OP_DECAPS)
    return ST_DESC;
  if ((flags & FLAG_LANES) == 3)
    return ST_DESC;
  if (field(desc[0], 16, 16) != 0 || (flags & 0xE0) != 0)
    return ST_DESC;
  for (unsigned w = 1; w < 8; w++)
    if ((desc[w] >> 32) != 0 || (desc[w] & 7) != 0)
      return ST_DESC;
  for (unsigned w = 8; w < 16; w++)
    if (desc[w] != 0)
      return ST_DESC;
  if (opcode == OP_KEYGEN && key_out)
    return ST_DESC;
  if (opcode != OP_KEYGEN && !key_out)
    return ST_DESC;
  return ST_OK;
}

uint32_t dpk_model_check_param(const uint64_t param[16], const uint64_t desc[16])
{
  struct params p;
  uint64_t n_mu = field(param[1], 0, 24);
  uint64_t product;
  unsigned flags = (unsigned)field(desc[0], 8, 8);

  decode_params(param, &p);
  product = n_mu * p.n;

  if (p.n < 64)
    return ST_PARAM;
  if (!(product <= (UINT64_C(1) << 24) && (UINT64_C(1) << 24) < product + p.n))
    return ST_PARAM;
  if ((uint64_t)p.threshold != product)
    return ST_PARAM;
  if (p.omega < 1 || 2 * p.omega + 64 > 512)
    return ST_PARAM;
  if (p.omega_r < 1 || 3 * p.omega_r + 64 > 512)
    return ST_PARAM;
  if (p.l < 1 || p.l > p.n || p.l != p.code.n1 * 128 * p.code.rm_dup)
    return ST_PARAM;
  if (p.code.n1 > 128 || p.code.delta < 1 || p.code.delta > 32 || p.code.k < 1 || p.code.k > 32)
    return ST_PARAM;
  if (p.code.n1 != p.code.k + 2 * p.code.delta)
    return ST_PARAM;
  if (p.code.rm_dup < 1)
    return ST_PARAM;
  if ((p.code.field_poly & 1) == 0 || p.code.generator[0] == 0)
    return ST_PARAM;

  /* reserved bits and generator bytes at and above 2 delta */
  if ((param[0] >> 48) != 0)
    return ST_PARAM;
  if (field(param[1], 24, 8) != 0 || (param[1] >> 56) != 0)
    return ST_PARAM;
  if ((param[2] >> 40) != 0 || (param[3] >> 40) != 0)
    return ST_PARAM;
  for (unsigned j = 2 * p.code.delta; j < 64; j++)
    if (field(param[4 + j / 8], 8 * (j % 8), 8) != 0)
      return ST_PARAM;
  for (unsigned w = 12; w < 16; w++)
    if (param[w] != 0)
      return ST_PARAM;

  if ((flags & FLAG_HIDING) && p.m < 16)
    return ST_PARAM;
  return ST_OK;
}

static int in_window(const struct dpk_model_setup *setup, uint64_t addr, uint64_t bytes)
{
  if (!setup->window_valid)
    return 1;
  return setup->win_base <= addr && addr + bytes <= setup->win_end;
}

static uint32_t check_buffers(const struct dpk_model_setup *setup, const uint64_t desc[16],
                              const struct params *p)
{
  unsigned opcode = (unsigned)field(desc[0], 0, 8);
  unsigned flags = (unsigned)field(desc[0], 8, 8);
  uint64_t ek_bytes = 32 + 8 * (uint64_t)p->m;
  uint64_t ct_bytes = 8 * (uint64_t)p->m + 8 * (uint64_t)p->lw + 16;
  int ok = in_window(setup, desc[2], ek_bytes);

  if (opcode == OP_KEYGEN || opcode == OP_DECAPS)
    ok = ok && in_window(setup, desc[3], 96) && in_window(setup, desc[4], 96);
  if (opcode == OP_ENCAPS || opcode == OP_DECAPS) {
    ok = ok && in_window(setup, desc[5], ct_bytes);
    if (flags & FLAG_KEY_MEM)
      ok = ok && in_window(setup, desc[6], 32) && in_window(setup, desc[7], 32);
  }
  return ok ? ST_OK : ST_WINDOW;
}

/* memory image, the last entry of an address wins */

static int compare_entries(const void *left, const void *right)
{
  const struct image_entry *a = left;
  const struct image_entry *b = right;

  if (a->addr != b->addr)
    return a->addr < b->addr ? -1 : 1;
  return a->order < b->order ? -1 : (a->order > b->order);
}

static int load_image(struct job *job)
{
  const struct dpk_model_input *input = job->input;

  job->image_count = input->image_count;
  if (job->image_count == 0)
    return 0;
  job->image = malloc(job->image_count * sizeof(*job->image));
  if (!job->image)
    return -1;
  for (size_t i = 0; i < job->image_count; i++) {
    job->image[i].addr = input->image_addr[i];
    job->image[i].data = input->image_data[i];
    job->image[i].order = i;
  }
  qsort(job->image, job->image_count, sizeof(*job->image), compare_entries);
  return 0;
}

static uint64_t read_word(struct job *job, uint64_t addr)
{
  size_t low = 0;
  size_t high = job->image_count;

  while (low < high) {
    size_t middle = low + (high - low) / 2;
    if (job->image[middle].addr <= addr)
      low = middle + 1;
    else
      high = middle;
  }
  if (low == 0 || job->image[low - 1].addr != addr) {
    job->error = DPK_MODEL_ERR_IMAGE;
    return 0;
  }
  return job->image[low - 1].data;
}

static void read_words(struct job *job, uint64_t addr, uint64_t *words, unsigned count)
{
  for (unsigned i = 0; i < count; i++)
    words[i] = read_word(job, addr + 8 * (uint64_t)i);
}

static void emit(struct job *job, uint64_t addr, uint64_t data, uint32_t kind)
{
  struct dpk_model_output *output = job->output;

  if (output->write_count >= output->write_capacity) {
    job->error = DPK_MODEL_ERR_CAPACITY;
    return;
  }
  output->writes[output->write_count].addr = addr;
  output->writes[output->write_count].data = data;
  output->writes[output->write_count].kind = kind;
  output->writes[output->write_count].partner = 0;
  output->write_count++;
}

static void emit_words(struct job *job, uint64_t addr, const uint64_t *words, unsigned count,
                       uint32_t kind)
{
  for (unsigned i = 0; i < count; i++)
    emit(job, addr + 8 * (uint64_t)i, words[i], kind);
}

/* share 0 words then share 1 words, each naming its partner */
static void emit_shares(struct job *job, uint64_t addr0, uint64_t addr1, const uint64_t *share0,
                        const uint64_t *share1, unsigned count)
{
  size_t first = job->output->write_count;

  emit_words(job, addr0, share0, count, DPK_MODEL_SHARE0);
  emit_words(job, addr1, share1, count, DPK_MODEL_SHARE1);
  if (job->error)
    return;
  for (unsigned i = 0; i < count; i++) {
    job->output->writes[first + i].partner = (uint32_t)(first + count + i);
    job->output->writes[first + count + i].partner = (uint32_t)(first + i);
  }
}

static void words_to_bytes(const uint64_t *words, unsigned count, uint8_t *bytes)
{
  for (unsigned i = 0; i < count; i++)
    dpk_store64(bytes + 8 * i, words[i]);
}

static void bytes_to_words(const uint8_t *bytes, unsigned count, uint64_t *words)
{
  for (unsigned i = 0; i < count; i++)
    words[i] = dpk_load64(bytes + 8 * i);
}

static void toggle_support(uint64_t *vector, const uint32_t *support, unsigned weight)
{
  for (unsigned i = 0; i < weight; i++)
    vector[support[i] / 64] ^= UINT64_C(1) << (support[i] % 64);
}

/* entropy */

/* The first share-1 word of a secret draw starts a new run and is not compared with the word
   before it. */
static int health_fails(const struct dpk_model_input *input, const size_t *restart,
                        unsigned restarts)
{
  unsigned cutoff = input->setup.entropy_cutoff & 0xFF;
  size_t run = 0;

  if (cutoff < 2)
    cutoff = 2;
  for (size_t i = 0; i < input->entropy_count; i++) {
    int fresh = (i == 0);
    for (unsigned r = 0; r < restarts; r++)
      fresh |= (i == restart[r]);
    run = (!fresh && input->entropy[i] == input->entropy[i - 1]) ? run + 1 : 1;
    if (run >= cutoff)
      return 1;
  }
  return 0;
}

/* A secret of W words takes v_0 to v_(2W-1), share 0 word j being v_j and share 1 word j
   being v_(W+j). */
static void draw_secret(struct job *job, unsigned *next, unsigned words, uint64_t *share0,
                        uint64_t *share1)
{
  const uint64_t *entropy = job->input->entropy + *next;

  for (unsigned j = 0; j < words; j++) {
    share0[j] = entropy[j];
    share1[j] = entropy[words + j];
  }
  *next += 2 * words;
}

/* hash functions */

static void hash_ek(const struct params *p, const uint64_t *ek, uint8_t hash[32])
{
  struct dpk_shake shake;

  dpk_shake_init(&shake);
  dpk_shake_words(&shake, ek, 4 + p->m);
  dpk_shake_absorb(&shake, &p->dom_h, 1);
  dpk_shake_finish(&shake);
  dpk_shake_squeeze(&shake, hash, 32);
}

static void hash_g(const struct params *p, const uint8_t hash_ek_bytes[32], const uint8_t *message,
                   const uint64_t salt[2], uint8_t key[32], uint8_t theta[32])
{
  struct dpk_shake shake;
  uint8_t out[64];

  dpk_shake_init(&shake);
  dpk_shake_absorb(&shake, hash_ek_bytes, 32);
  dpk_shake_absorb(&shake, message, p->code.k);
  dpk_shake_words(&shake, salt, 2);
  dpk_shake_absorb(&shake, &p->dom_g, 1);
  dpk_shake_finish(&shake);
  dpk_shake_squeeze(&shake, out, 64);
  memcpy(key, out, 32);
  memcpy(theta, out + 32, 32);
}

/* PKE encryption body shared by encapsulation and the re-encryption of decapsulation */
static void encrypt(const struct params *p, const uint64_t *ek, const uint8_t *message,
                    const uint8_t theta[32], uint64_t *u, uint64_t *v)
{
  uint32_t r1[DPK_MAX_SUPPORT];
  uint32_t r2[DPK_MAX_SUPPORT];
  uint32_t e[DPK_MAX_SUPPORT];
  uint64_t h[DPK_MAX_WORDS];
  uint64_t product[DPK_MAX_WORDS];
  uint64_t encoded[DPK_MAX_WORDS];
  uint8_t seed_ek[32];
  uint8_t codeword[DPK_MAX_N1];

  dpk_sample_fixed_weight(theta, p->dom_xof, p->n, p->omega_r, r2, e, r1);

  words_to_bytes(ek, 4, seed_ek);
  dpk_sample_vect(seed_ek, p->dom_xof, p->n, h);

  dpk_ring_mul_sparse(u, h, r2, p->omega_r, p->n);
  toggle_support(u, r1, p->omega_r);

  dpk_ring_mul_sparse(product, ek + 4, r2, p->omega_r, p->n);
  toggle_support(product, e, p->omega_r);

  dpk_rs_encode(&p->code, message, codeword);
  dpk_rm_encode(&p->code, codeword, encoded);
  for (unsigned w = 0; w < p->lw; w++)
    v[w] = encoded[w] ^ product[w];
}

static void deliver_key(struct job *job, const uint64_t share0[4], const uint64_t share1[4])
{
  unsigned flags = (unsigned)field(job->desc[0], 8, 8);

  if (flags & FLAG_KEY_MEM)
    emit_shares(job, job->desc[6], job->desc[7], share0, share1, 4);
  if (flags & FLAG_KEY_PORT) {
    memcpy(job->output->key[0], share0, 32);
    memcpy(job->output->key[1], share1, 32);
    job->output->key_beats = 2;
  }
}

/* operations */

static void run_keygen(struct job *job, unsigned *next)
{
  const struct params *p = &job->params;
  uint64_t seed_kem[2][4];
  uint64_t sigma[2][4];
  uint64_t seed_kem_words[4];
  uint64_t dk[2][12];
  uint8_t seed_kem_bytes[32];
  uint8_t seeds[64];
  uint32_t y[DPK_MAX_SUPPORT];
  uint32_t x[DPK_MAX_SUPPORT];
  uint64_t h[DPK_MAX_WORDS];
  uint64_t ek[4 + DPK_MAX_WORDS];

  draw_secret(job, next, 4, seed_kem[0], seed_kem[1]);
  draw_secret(job, next, 4, sigma[0], sigma[1]);
  for (unsigned j = 0; j < 4; j++)
    seed_kem_words[j] = seed_kem[0][j] ^ seed_kem[1][j];

  words_to_bytes(seed_kem_words, 4, seed_kem_bytes);
  dpk_hash(seed_kem_bytes, 32, p->dom_i, seeds, 64);
  memset(dk, 0, sizeof(dk));
  bytes_to_words(seeds, 4, dk[0]);
  for (unsigned j = 0; j < 4; j++) {
    dk[0][4 + j] = sigma[0][j];
    dk[1][4 + j] = sigma[1][j];
    dk[0][8 + j] = seed_kem[0][j];
    dk[1][8 + j] = seed_kem[1][j];
  }
  bytes_to_words(seeds + 32, 4, ek);

  dpk_sample_fixed_weight_rej(seeds, p->dom_xof, p->n, p->threshold, p->omega, y, x);
  dpk_sample_vect(seeds + 32, p->dom_xof, p->n, h);
  dpk_ring_mul_sparse(ek + 4, h, y, p->omega, p->n);
  toggle_support(ek + 4, x, p->omega);

  emit_words(job, job->desc[2], ek, 4 + p->m, DPK_MODEL_PUBLIC);
  emit_shares(job, job->desc[3], job->desc[4], dk[0], dk[1], 12);
}

static void run_encaps(struct job *job, unsigned *next)
{
  const struct params *p = &job->params;
  unsigned message_words = (p->code.k + 7) / 8;
  uint64_t message[2][4];
  uint64_t message_words_xor[4];
  uint64_t salt[2];
  uint64_t ek[4 + DPK_MAX_WORDS];
  uint64_t u[DPK_MAX_WORDS];
  uint64_t v[DPK_MAX_WORDS];
  uint64_t key_words[4];
  uint64_t zero[4] = {0, 0, 0, 0};
  uint8_t message_bytes[32];
  uint8_t hash[32];
  uint8_t key[32];
  uint8_t theta[32];

  draw_secret(job, next, message_words, message[0], message[1]);
  for (unsigned j = 0; j < message_words; j++)
    message_words_xor[j] = message[0][j] ^ message[1][j];
  words_to_bytes(message_words_xor, message_words, message_bytes);
  salt[0] = job->input->entropy[(*next)++];
  salt[1] = job->input->entropy[(*next)++];

  read_words(job, job->desc[2], ek, 4 + p->m);
  if (job->error)
    return;
  hash_ek(p, ek, hash);
  hash_g(p, hash, message_bytes, salt, key, theta);
  encrypt(p, ek, message_bytes, theta, u, v);

  emit_words(job, job->desc[5], u, p->m, DPK_MODEL_PUBLIC);
  emit_words(job, job->desc[5] + 8 * (uint64_t)p->m, v, p->lw, DPK_MODEL_PUBLIC);
  emit_words(job, job->desc[5] + 8 * (uint64_t)(p->m + p->lw), salt, 2, DPK_MODEL_PUBLIC);

  bytes_to_words(key, 4, key_words);
  deliver_key(job, key_words, zero);
}

static void run_decaps(struct job *job)
{
  const struct params *p = &job->params;
  unsigned ct_words = p->m + p->lw + 2;
  uint64_t ct[2 * DPK_MAX_WORDS + 2];
  uint64_t dk[2][8];
  uint64_t ek[4 + DPK_MAX_WORDS];
  uint64_t secret[8];
  uint64_t product[DPK_MAX_WORDS];
  uint64_t received[DPK_MAX_WORDS];
  uint64_t u_again[DPK_MAX_WORDS];
  uint64_t v_again[DPK_MAX_WORDS];
  uint64_t key_words[4];
  uint64_t zero[4] = {0, 0, 0, 0};
  uint32_t y[DPK_MAX_SUPPORT];
  uint8_t seed_dk[32];
  uint8_t hash[32];
  uint8_t codeword[DPK_MAX_N1];
  uint8_t message[32];
  uint8_t key[32];
  uint8_t theta[32];
  int match = 1;

  read_words(job, job->desc[5], ct, ct_words);
  read_words(job, job->desc[3], dk[0], 8);
  read_words(job, job->desc[4], dk[1], 8);
  read_words(job, job->desc[2], ek, 4 + p->m);
  if (job->error)
    return;
  for (unsigned j = 0; j < 8; j++)
    secret[j] = dk[0][j] ^ dk[1][j];

  hash_ek(p, ek, hash);

  words_to_bytes(secret, 4, seed_dk);
  dpk_sample_fixed_weight_rej(seed_dk, p->dom_xof, p->n, p->threshold, p->omega, y, NULL);
  dpk_ring_mul_sparse(product, ct, y, p->omega, p->n);
  for (unsigned w = 0; w < p->lw; w++)
    received[w] = ct[p->m + w] ^ product[w];
  dpk_rm_decode(&p->code, received, codeword);
  dpk_rs_decode(&p->code, codeword, message);

  hash_g(p, hash, message, ct + p->m + p->lw, key, theta);
  encrypt(p, ek, message, theta, u_again, v_again);
  for (unsigned w = 0; w < p->m; w++)
    match = match && u_again[w] == ct[w];
  for (unsigned w = 0; w < p->lw; w++)
    match = match && v_again[w] == ct[p->m + w];
  job->output->decaps_match = (uint32_t)match;

  if (!match) {
    struct dpk_shake shake;
    dpk_shake_init(&shake);
    dpk_shake_absorb(&shake, hash, 32);
    dpk_shake_words(&shake, secret + 4, 4);
    dpk_shake_words(&shake, ct, ct_words);
    dpk_shake_absorb(&shake, &p->dom_j, 1);
    dpk_shake_finish(&shake);
    dpk_shake_squeeze(&shake, key, 32);
  }

  bytes_to_words(key, 4, key_words);
  deliver_key(job, key_words, zero);
}

static uint64_t record_word0(const uint64_t desc[16], uint32_t ctx, uint32_t status)
{
  return field(desc[0], 32, 32) | (uint64_t)status << 32 | field(desc[0], 0, 8) << 40 |
         (uint64_t)(ctx & 0xF) << 48;
}

int dpk_model_job(const struct dpk_model_input *input, struct dpk_model_output *output)
{
  struct job job;
  unsigned opcode;
  unsigned next = RESEED_WORDS;
  unsigned needed = RESEED_WORDS;
  uint32_t status;

  if (!input || !output || !input->desc || !input->param)
    return DPK_MODEL_ERR_ARG;
  if (input->image_count && (!input->image_addr || !input->image_data))
    return DPK_MODEL_ERR_ARG;
  if (input->entropy_count && !input->entropy)
    return DPK_MODEL_ERR_ARG;
  if (output->write_capacity && !output->writes)
    return DPK_MODEL_ERR_ARG;

  memset(&job, 0, sizeof(job));
  job.input = input;
  job.output = output;
  memcpy(job.desc, input->desc, sizeof(job.desc));
  output->write_count = 0;
  output->key_beats = 0;
  output->entropy_used = 0;
  output->decaps_match = 0;
  memset(output->key, 0, sizeof(output->key));

  /* admission checks in their order */
  opcode = (unsigned)field(job.desc[0], 0, 8);
  decode_params(input->param, &job.params);
  status = dpk_model_check_desc(job.desc);
  if (status == ST_OK && !in_window(&input->setup, job.desc[1], 128))
    status = ST_WINDOW;
  if (status == ST_OK)
    status = dpk_model_check_param(input->param, job.desc);
  if (status == ST_OK)
    status = check_buffers(&input->setup, job.desc, &job.params);

  if (status == ST_OK) {
    size_t restart[2] = {0, 0};
    unsigned restarts = 0;
    if (opcode == OP_KEYGEN) {
      needed += 16;
      restart[0] = 24 + 4;
      restart[1] = 32 + 4;
      restarts = 2;
    } else if (opcode == OP_ENCAPS) {
      needed += 2 * ((job.params.code.k + 7) / 8) + 2;
      restart[0] = 24 + (job.params.code.k + 7) / 8;
      restarts = 1;
    }
    if (health_fails(input, restart, restarts))
      status = ST_ENTROPY;
    else if (input->entropy_count < needed)
      return DPK_MODEL_ERR_ENTROPY;
  }

  if (status == ST_OK) {
    if (load_image(&job))
      return DPK_MODEL_ERR_ARG;
    if (opcode == OP_KEYGEN)
      run_keygen(&job, &next);
    else if (opcode == OP_ENCAPS)
      run_encaps(&job, &next);
    else
      run_decaps(&job);
    free(job.image);
    if (job.error)
      return job.error;
    output->entropy_used = next;
  } else {
    output->write_count = 0;
  }

  output->cpl[0] = record_word0(job.desc, input->setup.ctx, status);
  output->cpl[1] = (uint64_t)(input->setup.desc_index & 0xFFFF) << 32;
  return DPK_MODEL_OK;
}

int dpk_encode(const uint64_t param[16], const uint8_t *message, uint8_t *codeword,
               uint64_t *vector)
{
  struct params p;

  decode_params(param, &p);
  if (p.code.n1 > DPK_MAX_N1 || p.code.delta > 32 || p.code.n1 != p.code.k + 2 * p.code.delta)
    return -1;
  dpk_rs_encode(&p.code, message, codeword);
  dpk_rm_encode(&p.code, codeword, vector);
  return 0;
}

int dpk_decode(const uint64_t param[16], const uint64_t *vector, uint8_t *codeword,
               uint8_t *message)
{
  struct params p;

  decode_params(param, &p);
  if (p.code.n1 > DPK_MAX_N1 || p.code.delta > 32 || p.code.n1 != p.code.k + 2 * p.code.delta)
    return -1;
  dpk_rm_decode(&p.code, vector, codeword);
  dpk_rs_decode(&p.code, codeword, message);
  return 0;
}
