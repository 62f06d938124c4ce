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
#define FLAG_SUPPLIED 0x20u

#define RESEED_WORDS 24u
#define HASH_BYTES 32u
#define SEED_BYTES_MAX 32u
#define SALT_BYTES_MAX 16u
#define MESSAGE_BYTES_MAX 32u
#define CT_BYTES_MAX 16384u

/* field codes of the hash inputs */
#define FIELDS_H 2u
#define FIELDS_G 3u
#define FIELDS_J 5u
#define H_SEED_EK 0u
#define H_S 1u
#define G_HASH_EK 0u
#define G_MSG 1u
#define G_SALT 2u
#define J_HASH_EK 0u
#define J_SIGMA 1u
#define J_U 2u
#define J_V 3u
#define J_SALT 4u

struct layout {
  uint16_t order_h;
  uint16_t order_g;
  uint16_t order_j;
  int first_i;
  int first_xof;
  unsigned seed_bytes;
  unsigned sigma_bytes;
  unsigned salt_bytes;
  unsigned off_seed_ek;
  unsigned off_s;
  unsigned ek_bytes;
  unsigned off_seed_dk;
  unsigned off_sigma;
  unsigned off_seed_kem;
  unsigned dk_bytes;
  unsigned off_u;
  unsigned off_v;
  unsigned off_salt;
  unsigned ct_bytes;
};

struct params {
  unsigned n;
  unsigned m;
  unsigned omega;
  unsigned omega_r;
  unsigned l;
  unsigned lw;
  unsigned s_bytes;
  unsigned v_bytes;
  uint32_t threshold;
  struct dpk_code code;
  uint8_t dom_g;
  uint8_t dom_h;
  uint8_t dom_i;
  uint8_t dom_j;
  uint8_t dom_xof;
  unsigned hash_mode[5];
  unsigned sample_options;
  int ks_std;
  struct layout layout;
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

/* one input field of a hash */
struct span {
  const uint8_t *bytes;
  size_t length;
};

static uint64_t field(uint64_t word, unsigned lsb, unsigned width)
{
  return (word >> lsb) & ((UINT64_C(1) << width) - 1);
}

static void decode_layout(const uint64_t param[16], struct layout *layout)
{
  layout->order_h = (uint16_t)field(param[12], 0, 16);
  layout->order_g = (uint16_t)field(param[12], 16, 16);
  layout->order_j = (uint16_t)field(param[12], 32, 16);
  layout->first_i = (int)field(param[12], 48, 1);
  layout->first_xof = (int)field(param[12], 49, 1);
  layout->off_seed_ek = (unsigned)field(param[13], 0, 16);
  layout->off_s = (unsigned)field(param[13], 16, 16);
  layout->ek_bytes = (unsigned)field(param[13], 32, 16);
  layout->seed_bytes = (unsigned)field(param[13], 48, 6);
  layout->sigma_bytes = (unsigned)field(param[2], 40, 6);
  if (layout->sigma_bytes == 0)
    layout->sigma_bytes = layout->seed_bytes;
  layout->salt_bytes = (unsigned)field(param[13], 56, 5);
  layout->off_seed_dk = (unsigned)field(param[14], 0, 16);
  layout->off_sigma = (unsigned)field(param[14], 16, 16);
  layout->off_seed_kem = (unsigned)field(param[14], 32, 16);
  layout->dk_bytes = (unsigned)field(param[14], 48, 16);
  layout->off_u = (unsigned)field(param[15], 0, 16);
  layout->off_v = (unsigned)field(param[15], 16, 16);
  layout->off_salt = (unsigned)field(param[15], 32, 16);
  layout->ct_bytes = (unsigned)field(param[15], 48, 16);
}

unsigned dpk_param_hash_mode(const uint64_t param[16], unsigned hash)
{
  return (unsigned)(field(param[3], 40 + hash, 1) * DPK_HASH_SHA3 |
                    field(param[3], 48 + hash, 1) * DPK_HASH_RATE72);
}

unsigned dpk_param_sample_options(const uint64_t param[16])
{
  return (unsigned)(field(param[2], 49, 1) * DPK_SAMPLE_BIG_ENDIAN |
                    field(param[2], 50, 1) * DPK_SAMPLE_CHUNKED |
                    field(param[2], 51, 1) * DPK_SAMPLE_PADDED);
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
  p->s_bytes = (p->n + 7) / 8;
  p->v_bytes = p->l / 8;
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
  for (unsigned hash = DPK_HASH_G; hash <= DPK_HASH_XOF; hash++)
    p->hash_mode[hash] = dpk_param_hash_mode(param, hash);
  p->sample_options = dpk_param_sample_options(param);
  p->ks_std = (int)field(param[2], 48, 1);
  decode_layout(param, &p->layout);
}

static struct dpk_xof_seed xof_seed(const struct params *p, const uint8_t *seed, size_t length)
{
  struct dpk_xof_seed xof = {seed, length, p->dom_xof, p->layout.first_xof,
                            p->hash_mode[DPK_HASH_XOF]};
  return xof;
}

/* the fields in the programmed order, the domain byte first when bit 15 is set */
static void hash_fields(uint16_t order, const struct span *fields, unsigned count, uint8_t domain,
                        unsigned mode, uint8_t *out, size_t out_length)
{
  struct dpk_shake shake;
  int domain_first = (order >> 15) & 1;

  dpk_sponge_init(&shake, mode);
  if (domain_first)
    dpk_shake_absorb(&shake, &domain, 1);
  for (unsigned position = 0; position < count; position++) {
    const struct span *input = &fields[(order >> (3 * position)) & 7];
    dpk_shake_absorb(&shake, input->bytes, input->length);
  }
  if (!domain_first)
    dpk_shake_absorb(&shake, &domain, 1);
  dpk_shake_finish(&shake);
  dpk_shake_squeeze(&shake, out, out_length);
}

/* admission checks */

/* the used positions hold a permutation of the codes and the unused positions are zero */
static int order_valid(uint16_t order, unsigned count)
{
  unsigned seen = 0;

  if ((order & 0x7FFFu) >> (3 * count) != 0)
    return 0;
  for (unsigned position = 0; position < count; position++) {
    unsigned code = (order >> (3 * position)) & 7;
    if (code >= count || (seen >> code) & 1)
      return 0;
    seen |= 1u << code;
  }
  return 1;
}

struct extent {
  unsigned offset;
  unsigned length;
};

/* every field inside its buffer and no two fields overlapping */
static int buffer_valid(const struct extent *fields, unsigned count, unsigned size)
{
  for (unsigned i = 0; i < count; i++) {
    if ((uint64_t)fields[i].offset + fields[i].length > size)
      return 0;
    for (unsigned j = 0; j < i; j++)
      if (fields[i].offset < fields[j].offset + fields[j].length &&
          fields[j].offset < fields[i].offset + fields[i].length)
        return 0;
  }
  return 1;
}

static int layout_valid(const struct params *p, const uint64_t param[16])
{
  const struct layout *layout = &p->layout;
  struct extent ek[2] = {{layout->off_seed_ek, layout->seed_bytes}, {layout->off_s, p->s_bytes}};
  struct extent dk[3] = {{layout->off_seed_dk, layout->seed_bytes},
                         {layout->off_sigma, layout->sigma_bytes},
                         {layout->off_seed_kem, layout->seed_bytes}};
  struct extent ct[3] = {{layout->off_u, p->s_bytes},
                         {layout->off_v, p->v_bytes},
                         {layout->off_salt, layout->salt_bytes}};

  /* reserved bits of w12 and w13 */
  if ((param[12] >> 50) != 0)
    return 0;
  if (field(param[13], 54, 2) != 0 || (param[13] >> 61) != 0)
    return 0;
  if (layout->seed_bytes < 1 || layout->seed_bytes > SEED_BYTES_MAX)
    return 0;
  if (layout->salt_bytes < 1 || layout->salt_bytes > SALT_BYTES_MAX)
    return 0;
  if (field(param[2], 40, 6) > SEED_BYTES_MAX)
    return 0;
  if (!order_valid(layout->order_h, FIELDS_H) || !order_valid(layout->order_g, FIELDS_G) ||
      !order_valid(layout->order_j, FIELDS_J))
    return 0;
  if (layout->ct_bytes > CT_BYTES_MAX)
    return 0;
  return buffer_valid(ek, 2, layout->ek_bytes) && buffer_valid(dk, 3, layout->dk_bytes) &&
         buffer_valid(ct, 3, layout->ct_bytes);
}

uint32_t dpk_model_check_desc(const uint64_t desc[16], uint32_t ka_enabled)
{
  unsigned opcode = (unsigned)field(desc[0], 0, 8);
  unsigned flags = (unsigned)field(desc[0], 8, 8);
  int key_out = (flags & (FLAG_KEY_MEM | FLAG_KEY_PORT)) != 0;
  int supplied = (flags & FLAG_SUPPLIED) != 0;

  if (opcode < OP_KEYGEN || opcode > OP_DECAPS)
    return ST_DESC;
  if ((flags & FLAG_LANES) == 3)
    return ST_DESC;
  if (field(desc[0], 16, 16) != 0 || (flags & 0xC0) != 0)
    return ST_DESC;
  for (unsigned w = 1; w < 9; w++)
    if ((desc[w] >> 32) != 0 || (desc[w] & 7) != 0)
      return ST_DESC;
  for (unsigned w = 9; w < 16; w++)
    if (desc[w] != 0)
      return ST_DESC;
  if (opcode == OP_KEYGEN && key_out)
    return ST_DESC;
  if (opcode != OP_KEYGEN && !key_out)
    return ST_DESC;
  if (opcode == OP_DECAPS && supplied)
    return ST_DESC;
  if (supplied && !ka_enabled)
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
  if (p.omega_r < 1 || 3 * p.omega_r > 512)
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
  if (field(param[2], 46, 2) != 0 || (param[2] >> 52) != 0)
    return ST_PARAM;
  if (field(param[3], 45, 3) != 0 || (param[3] >> 53) != 0)
    return ST_PARAM;
  for (unsigned j = 2 * p.code.delta; j < 64; j++)
    if (field(param[4 + j / 8], 8 * (j % 8), 8) != 0)
      return ST_PARAM;
  if (!layout_valid(&p, param))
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
  uint64_t ek_bytes = 8 * (((uint64_t)p->layout.ek_bytes + 7) / 8);
  uint64_t dk_bytes = 8 * (((uint64_t)p->layout.dk_bytes + 7) / 8);
  uint64_t ct_bytes = 8 * (((uint64_t)p->layout.ct_bytes + 7) / 8);
  int ok = in_window(setup, desc[2], ek_bytes);

  if (opcode == OP_KEYGEN || opcode == OP_DECAPS)
    ok = ok && in_window(setup, desc[3], dk_bytes) && in_window(setup, desc[4], dk_bytes);
  if (opcode == OP_ENCAPS || opcode == OP_DECAPS) {
    ok = ok && in_window(setup, desc[5], ct_bytes);
    if (flags & FLAG_KEY_MEM)
      ok = ok && in_window(setup, desc[6], 32) && in_window(setup, desc[7], 32);
  }
  if (opcode == OP_ENCAPS && (flags & FLAG_SUPPLIED)) {
    uint64_t message_bytes = 8 * (((uint64_t)p->code.k + 7) / 8);
    uint64_t salt_bytes = 8 * (((uint64_t)p->layout.salt_bytes + 7) / 8);
    ok = ok && in_window(setup, desc[3], message_bytes) &&
         in_window(setup, desc[4], message_bytes) && in_window(setup, desc[8], salt_bytes);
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

static void read_bytes(struct job *job, uint64_t addr, uint8_t *bytes, size_t count)
{
  uint64_t word = 0;
  uint64_t word_addr = 1;

  for (size_t i = 0; i < count; i++) {
    uint64_t byte_addr = addr + i;
    if ((byte_addr & ~UINT64_C(7)) != word_addr) {
      word_addr = byte_addr & ~UINT64_C(7);
      word = read_word(job, word_addr);
    }
    bytes[i] = (uint8_t)(word >> (8 * (byte_addr & 7)));
  }
}

static void emit(struct job *job, uint64_t addr, uint64_t data, uint32_t strb, uint32_t kind)
{
  struct dpk_model_output *output = job->output;

  if (output->write_count >= output->write_capacity) {
    job->error = DPK_MODEL_ERR_CAPACITY;
    return;
  }
  output->writes[output->write_count].addr = addr;
  output->writes[output->write_count].data = data;
  output->writes[output->write_count].strb = strb;
  output->writes[output->write_count].kind = kind;
  output->writes[output->write_count].partner = 0;
  output->write_count++;
}

/* an output buffer as the job leaves it, bytes outside the fields are never written */
struct buffer {
  unsigned size;
  uint8_t *bytes[2];
  uint8_t *written;
};

static int buffer_open(struct buffer *buffer, unsigned size)
{
  size_t rounded = 8 * (((size_t)size + 7) / 8) + 8;

  buffer->size = size;
  buffer->bytes[0] = calloc(rounded, 1);
  buffer->bytes[1] = calloc(rounded, 1);
  buffer->written = calloc(rounded, 1);
  return buffer->bytes[0] && buffer->bytes[1] && buffer->written ? 0 : -1;
}

static void buffer_close(struct buffer *buffer)
{
  free(buffer->bytes[0]);
  free(buffer->bytes[1]);
  free(buffer->written);
}

static void buffer_put(struct buffer *buffer, unsigned share, unsigned offset, const uint8_t *bytes,
                       size_t count)
{
  memcpy(buffer->bytes[share] + offset, bytes, count);
  memset(buffer->written + offset, 1, count);
}

static uint64_t buffer_word(const uint8_t *bytes, const uint8_t *written, unsigned w,
                            uint32_t *strb)
{
  uint64_t word = 0;

  *strb = 0;
  for (unsigned b = 0; b < 8; b++) {
    if (!written[8 * w + b])
      continue;
    word |= (uint64_t)bytes[8 * w + b] << (8 * b);
    *strb |= 1u << b;
  }
  return word;
}

static void emit_public(struct job *job, uint64_t addr, const struct buffer *buffer)
{
  for (unsigned w = 0; w < (buffer->size + 7) / 8; w++) {
    uint32_t strb;
    uint64_t word = buffer_word(buffer->bytes[0], buffer->written, w, &strb);
    if (strb)
      emit(job, addr + 8 * (uint64_t)w, word, strb, DPK_MODEL_PUBLIC);
  }
}

/* share 0 words then share 1 words, each naming its partner */
static void emit_shares(struct job *job, uint64_t addr0, uint64_t addr1,
                        const struct buffer *buffer)
{
  size_t first = job->output->write_count;
  size_t count;

  for (unsigned share = 0; share < 2; share++) {
    for (unsigned w = 0; w < (buffer->size + 7) / 8; w++) {
      uint32_t strb;
      uint64_t word = buffer_word(buffer->bytes[share], buffer->written, w, &strb);
      if (strb)
        emit(job, (share ? addr1 : addr0) + 8 * (uint64_t)w, word, strb,
             share ? DPK_MODEL_SHARE1 : DPK_MODEL_SHARE0);
    }
  }
  if (job->error)
    return;
  count = (job->output->write_count - first) / 2;
  for (size_t i = 0; i < count; i++) {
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

/* a packed vector field, the bytes past its end read as zero in the last word */
static void field_to_vector(const uint8_t *bytes, unsigned count, uint64_t *words, unsigned word_count)
{
  memset(words, 0, 8 * (size_t)word_count);
  for (unsigned i = 0; i < count; i++)
    words[i / 8] |= (uint64_t)bytes[i] << (8 * (i % 8));
}

static void vector_to_field(const uint64_t *words, unsigned count, uint8_t *bytes)
{
  for (unsigned i = 0; i < count; i++)
    bytes[i] = (uint8_t)(words[i / 8] >> (8 * (i % 8)));
}

static void toggle_support(uint64_t *vector, const uint32_t *support, unsigned weight)
{
  for (unsigned i = 0; i < weight; i++)
    vector[support[i] / 64] ^= UINT64_C(1) << (support[i] % 64);
}

/* entropy */

/* Every word is compared with the one before it. */
static int health_fails(const struct dpk_model_input *input)
{
  unsigned cutoff = input->setup.entropy_cutoff & 0xFF;
  size_t run = 0;

  if (cutoff < 2)
    cutoff = 2;
  for (size_t i = 0; i < input->entropy_count; i++) {
    run = (i != 0 && input->entropy[i] == input->entropy[i - 1]) ? run + 1 : 1;
    if (run >= cutoff)
      return 1;
  }
  return 0;
}

static unsigned words_of_bytes(unsigned bytes)
{
  return (bytes + 7) / 8;
}

/* A secret of W words takes v_0 to v_(2W), share 0 word j being v_j and share 1 word j
   being v_(W+1+j), with the spacer v_W between them. Each share keeps the first length bytes of
   its words. */
static void draw_secret(struct job *job, unsigned *next, unsigned length, uint8_t *share0,
                        uint8_t *share1)
{
  const uint64_t *entropy = job->input->entropy + *next;
  unsigned words = words_of_bytes(length);
  uint8_t bytes[2][8 * 4];

  words_to_bytes(entropy, words, bytes[0]);
  words_to_bytes(entropy + words + 1, words, bytes[1]);
  memcpy(share0, bytes[0], length);
  memcpy(share1, bytes[1], length);
  *next += 2 * words + 1;
}

static void xor_bytes(uint8_t *out, const uint8_t *left, const uint8_t *right, size_t count)
{
  for (size_t i = 0; i < count; i++)
    out[i] = left[i] ^ right[i];
}

/* hash functions */

static void hash_ek(const struct params *p, const uint8_t *seed_ek, const uint8_t *s,
                    uint8_t hash[HASH_BYTES])
{
  struct span fields[FIELDS_H] = {{seed_ek, p->layout.seed_bytes}, {s, p->s_bytes}};

  hash_fields(p->layout.order_h, fields, FIELDS_H, p->dom_h, p->hash_mode[DPK_HASH_H], hash,
              HASH_BYTES);
}

static void hash_g(const struct params *p, const uint8_t hash_ek_bytes[HASH_BYTES],
                   const uint8_t *message, const uint8_t *salt, uint8_t key[HASH_BYTES],
                   uint8_t theta[HASH_BYTES])
{
  struct span fields[FIELDS_G] = {
      {hash_ek_bytes, HASH_BYTES}, {message, p->code.k}, {salt, p->layout.salt_bytes}};
  uint8_t out[2 * HASH_BYTES];

  hash_fields(p->layout.order_g, fields, FIELDS_G, p->dom_g, p->hash_mode[DPK_HASH_G], out,
              sizeof(out));
  memcpy(key, out, HASH_BYTES);
  memcpy(theta, out + HASH_BYTES, HASH_BYTES);
}

/* PKE encryption body shared by encapsulation and the re-encryption of decapsulation, u and v
   as packed fields */
static void encrypt(const struct params *p, const uint8_t *seed_ek, const uint64_t *s,
                    const uint8_t *message, const uint8_t theta[HASH_BYTES], uint8_t *u_field,
                    uint8_t *v_field)
{
  uint32_t r1[DPK_MAX_SUPPORT];
  uint32_t r2[DPK_MAX_SUPPORT];
  uint32_t e[DPK_MAX_SUPPORT];
  uint64_t h[DPK_MAX_WORDS];
  uint64_t u[DPK_MAX_WORDS];
  uint64_t product[DPK_MAX_WORDS];
  uint64_t encoded[DPK_MAX_WORDS];
  uint64_t v[DPK_MAX_WORDS];
  uint8_t codeword[DPK_MAX_N1];
  struct dpk_xof_seed theta_seed = xof_seed(p, theta, HASH_BYTES);
  struct dpk_xof_seed ek_seed = xof_seed(p, seed_ek, p->layout.seed_bytes);

  dpk_sample_fixed_weight(&theta_seed, p->n, p->omega_r, p->sample_options, r2, e, r1);
  dpk_sample_vect(&ek_seed, p->n, h);

  dpk_ring_mul_sparse(u, h, r2, p->omega_r, p->n);
  toggle_support(u, r1, p->omega_r);

  dpk_ring_mul_sparse(product, s, r2, p->omega_r, p->n);
  toggle_support(product, e, p->omega_r);

  dpk_rs_encode(&p->code, message, codeword);
  dpk_rm_encode(&p->code, codeword, encoded);
  for (unsigned w = 0; w < p->lw; w++)
    v[w] = encoded[w] ^ product[w];

  vector_to_field(u, p->s_bytes, u_field);
  vector_to_field(v, p->v_bytes, v_field);
}

static void deliver_key(struct job *job, const uint8_t share0[HASH_BYTES],
                        const uint8_t share1[HASH_BYTES])
{
  unsigned flags = (unsigned)field(job->desc[0], 8, 8);
  struct buffer key;

  if ((flags & FLAG_KEY_MEM) && buffer_open(&key, HASH_BYTES) == 0) {
    buffer_put(&key, 0, 0, share0, HASH_BYTES);
    buffer_put(&key, 1, 0, share1, HASH_BYTES);
    emit_shares(job, job->desc[6], job->desc[7], &key);
  } else if (flags & FLAG_KEY_MEM) {
    job->error = DPK_MODEL_ERR_ARG;
  }
  if (flags & FLAG_KEY_MEM)
    buffer_close(&key);
  if (flags & FLAG_KEY_PORT) {
    bytes_to_words(share0, 4, job->output->key[0]);
    bytes_to_words(share1, 4, job->output->key[1]);
    job->output->key_beats = 2;
  }
}

/* operations */

/* the shares of a secret in its two share buffers */
static void read_shares(struct job *job, unsigned offset, unsigned length, uint8_t *share0,
                        uint8_t *share1)
{
  read_bytes(job, job->desc[3] + offset, share0, length);
  read_bytes(job, job->desc[4] + offset, share1, length);
}

static void run_keygen(struct job *job, unsigned *next)
{
  const struct params *p = &job->params;
  const struct layout *layout = &p->layout;
  unsigned seed_bytes = layout->seed_bytes;
  unsigned sigma_bytes = layout->sigma_bytes;
  int supplied = (field(job->desc[0], 8, 8) & FLAG_SUPPLIED) != 0;
  uint8_t seed_kem[2][SEED_BYTES_MAX];
  uint8_t sigma[2][SEED_BYTES_MAX];
  uint8_t seed_kem_value[SEED_BYTES_MAX];
  uint8_t seed_pke[SEED_BYTES_MAX];
  uint8_t seeds[2 * SEED_BYTES_MAX];
  uint8_t zero[SEED_BYTES_MAX];
  uint8_t s_field[DPK_MAX_WORDS * 8];
  uint32_t y[DPK_MAX_SUPPORT];
  uint32_t x[DPK_MAX_SUPPORT];
  uint64_t h[DPK_MAX_WORDS];
  uint64_t s[DPK_MAX_WORDS];
  struct dpk_xof_seed dk_seed;
  struct dpk_xof_seed ek_seed;
  struct buffer ek;
  struct buffer dk;

  memset(zero, 0, sizeof(zero));
  if (supplied) {
    read_shares(job, layout->off_seed_kem, seed_bytes, seed_kem[0], seed_kem[1]);
    if (!p->ks_std)
      read_shares(job, layout->off_sigma, sigma_bytes, sigma[0], sigma[1]);
  } else {
    draw_secret(job, next, seed_bytes, seed_kem[0], seed_kem[1]);
    if (!p->ks_std)
      draw_secret(job, next, sigma_bytes, sigma[0], sigma[1]);
  }
  xor_bytes(seed_kem_value, seed_kem[0], seed_kem[1], seed_bytes);

  /* seed_PKE and sigma from one XOF stream */
  if (p->ks_std) {
    struct dpk_xof_seed kem_seed = xof_seed(p, seed_kem_value, seed_bytes);
    struct dpk_shake xof;
    dpk_xof_init(&xof, &kem_seed);
    dpk_shake_squeeze(&xof, seed_pke, seed_bytes);
    dpk_shake_squeeze(&xof, sigma[0], sigma_bytes);
    memcpy(sigma[1], zero, sigma_bytes);
  } else {
    memcpy(seed_pke, seed_kem_value, seed_bytes);
  }
  dpk_hash(seed_pke, seed_bytes, p->dom_i, layout->first_i, p->hash_mode[DPK_HASH_I], seeds,
           2 * seed_bytes);

  dk_seed = xof_seed(p, seeds, seed_bytes);
  ek_seed = xof_seed(p, seeds + seed_bytes, seed_bytes);
  dpk_sample_fixed_weight_rej(&dk_seed, p->n, p->threshold, p->omega, p->sample_options, y, x);
  dpk_sample_vect(&ek_seed, p->n, h);
  dpk_ring_mul_sparse(s, h, y, p->omega, p->n);
  toggle_support(s, x, p->omega);
  vector_to_field(s, p->s_bytes, s_field);

  if (buffer_open(&ek, layout->ek_bytes) || buffer_open(&dk, layout->dk_bytes)) {
    job->error = DPK_MODEL_ERR_ARG;
  } else {
    buffer_put(&ek, 0, layout->off_seed_ek, seeds + seed_bytes, seed_bytes);
    buffer_put(&ek, 0, layout->off_s, s_field, p->s_bytes);
    buffer_put(&dk, 0, layout->off_seed_dk, seeds, seed_bytes);
    buffer_put(&dk, 1, layout->off_seed_dk, zero, seed_bytes);
    for (unsigned share = 0; share < 2; share++) {
      buffer_put(&dk, share, layout->off_sigma, sigma[share], sigma_bytes);
      buffer_put(&dk, share, layout->off_seed_kem, seed_kem[share], seed_bytes);
    }
    emit_public(job, job->desc[2], &ek);
    emit_shares(job, job->desc[3], job->desc[4], &dk);
  }
  buffer_close(&ek);
  buffer_close(&dk);
}

/* ek fields as read, s also as a vector with the bits at and above n cleared */
struct ek_fields {
  uint8_t seed_ek[SEED_BYTES_MAX];
  uint8_t s_field[DPK_MAX_WORDS * 8];
  uint64_t s[DPK_MAX_WORDS];
};

static void read_ek(struct job *job, struct ek_fields *ek)
{
  const struct params *p = &job->params;

  read_bytes(job, job->desc[2] + p->layout.off_seed_ek, ek->seed_ek, p->layout.seed_bytes);
  read_bytes(job, job->desc[2] + p->layout.off_s, ek->s_field, p->s_bytes);
  field_to_vector(ek->s_field, p->s_bytes, ek->s, p->m);
  dpk_ring_clear_tail(ek->s, p->n);
}

static void run_encaps(struct job *job, unsigned *next)
{
  const struct params *p = &job->params;
  const struct layout *layout = &p->layout;
  uint8_t message[2][MESSAGE_BYTES_MAX];
  uint8_t message_value[MESSAGE_BYTES_MAX];
  uint8_t salt[SALT_BYTES_MAX];
  uint8_t salt_words[8 * 2];
  uint8_t hash[HASH_BYTES];
  uint8_t key[HASH_BYTES];
  uint8_t zero[HASH_BYTES];
  uint8_t theta[HASH_BYTES];
  uint8_t u[DPK_MAX_WORDS * 8];
  uint8_t v[DPK_MAX_WORDS * 8];
  unsigned salt_word_count = words_of_bytes(layout->salt_bytes);
  struct ek_fields *ek = malloc(sizeof(*ek));
  struct buffer ct;

  if (!ek) {
    job->error = DPK_MODEL_ERR_ARG;
    return;
  }
  if (field(job->desc[0], 8, 8) & FLAG_SUPPLIED) {
    read_shares(job, 0, p->code.k, message[0], message[1]);
    read_bytes(job, job->desc[8], salt, layout->salt_bytes);
  } else {
    draw_secret(job, next, p->code.k, message[0], message[1]);
    words_to_bytes(job->input->entropy + *next, salt_word_count, salt_words);
    memcpy(salt, salt_words, layout->salt_bytes);
    *next += salt_word_count;
  }
  xor_bytes(message_value, message[0], message[1], p->code.k);

  read_ek(job, ek);
  if (job->error) {
    free(ek);
    return;
  }
  hash_ek(p, ek->seed_ek, ek->s_field, hash);
  hash_g(p, hash, message_value, salt, key, theta);
  encrypt(p, ek->seed_ek, ek->s, message_value, theta, u, v);
  free(ek);

  if (buffer_open(&ct, layout->ct_bytes)) {
    job->error = DPK_MODEL_ERR_ARG;
  } else {
    buffer_put(&ct, 0, layout->off_u, u, p->s_bytes);
    buffer_put(&ct, 0, layout->off_v, v, p->v_bytes);
    buffer_put(&ct, 0, layout->off_salt, salt, layout->salt_bytes);
    emit_public(job, job->desc[5], &ct);
  }
  buffer_close(&ct);

  memset(zero, 0, sizeof(zero));
  deliver_key(job, key, zero);
}

/* everything a decapsulation computes, K_bar included whether or not the compare matches */
static void decaps_values(struct job *job, struct dpk_model_decaps_values *values)
{
  const struct params *p = &job->params;
  const struct layout *layout = &p->layout;
  unsigned seed_bytes = layout->seed_bytes;
  unsigned sigma_bytes = layout->sigma_bytes;
  uint8_t seed_dk[2][SEED_BYTES_MAX];
  uint8_t sigma[2][SEED_BYTES_MAX];
  uint8_t u[DPK_MAX_WORDS * 8];
  uint8_t v[DPK_MAX_WORDS * 8];
  uint8_t salt[SALT_BYTES_MAX];
  uint8_t u_again[DPK_MAX_WORDS * 8];
  uint8_t v_again[DPK_MAX_WORDS * 8];
  uint64_t u_vector[DPK_MAX_WORDS];
  uint64_t v_vector[DPK_MAX_WORDS];
  uint64_t product[DPK_MAX_WORDS];
  uint64_t received[DPK_MAX_WORDS];
  uint32_t y[DPK_MAX_SUPPORT];
  uint8_t hash[HASH_BYTES];
  uint8_t codeword[DPK_MAX_N1];
  struct dpk_xof_seed dk_seed;
  struct ek_fields *ek = malloc(sizeof(*ek));

  memset(values, 0, sizeof(*values));
  if (!ek) {
    job->error = DPK_MODEL_ERR_ARG;
    return;
  }
  read_bytes(job, job->desc[5] + layout->off_u, u, p->s_bytes);
  read_bytes(job, job->desc[5] + layout->off_v, v, p->v_bytes);
  read_bytes(job, job->desc[5] + layout->off_salt, salt, layout->salt_bytes);
  for (unsigned share = 0; share < 2; share++) {
    uint64_t base = job->desc[3 + share];
    read_bytes(job, base + layout->off_seed_dk, seed_dk[share], seed_bytes);
    read_bytes(job, base + layout->off_sigma, sigma[share], sigma_bytes);
  }
  read_ek(job, ek);
  if (job->error) {
    free(ek);
    return;
  }
  values->seed_bytes = seed_bytes;
  values->sigma_bytes = sigma_bytes;
  values->message_bytes = p->code.k;
  xor_bytes(values->seed_dk, seed_dk[0], seed_dk[1], seed_bytes);
  xor_bytes(values->sigma, sigma[0], sigma[1], sigma_bytes);

  hash_ek(p, ek->seed_ek, ek->s_field, hash);

  dk_seed = xof_seed(p, values->seed_dk, seed_bytes);
  dpk_sample_fixed_weight_rej(&dk_seed, p->n, p->threshold, p->omega, p->sample_options, y,
                              NULL);
  field_to_vector(u, p->s_bytes, u_vector, p->m);
  dpk_ring_clear_tail(u_vector, p->n);
  field_to_vector(v, p->v_bytes, v_vector, p->lw);
  dpk_ring_mul_sparse(product, u_vector, y, p->omega, p->n);
  for (unsigned w = 0; w < p->lw; w++)
    received[w] = v_vector[w] ^ product[w];
  dpk_rm_decode(&p->code, received, codeword);
  dpk_rs_decode(&p->code, codeword, values->message);

  hash_g(p, hash, values->message, salt, values->key_prime, values->theta);
  encrypt(p, ek->seed_ek, ek->s, values->message, values->theta, u_again, v_again);
  free(ek);
  values->match = memcmp(u_again, u, p->s_bytes) == 0 && memcmp(v_again, v, p->v_bytes) == 0;

  {
    struct span fields[FIELDS_J] = {{hash, HASH_BYTES},
                                    {values->sigma, sigma_bytes},
                                    {u, p->s_bytes},
                                    {v, p->v_bytes},
                                    {salt, layout->salt_bytes}};
    hash_fields(layout->order_j, fields, FIELDS_J, p->dom_j, p->hash_mode[DPK_HASH_J],
                values->key_bar, HASH_BYTES);
  }
}

static void run_decaps(struct job *job)
{
  struct dpk_model_decaps_values values;
  uint8_t zero[HASH_BYTES];

  decaps_values(job, &values);
  if (job->error)
    return;
  job->output->decaps_match = values.match;
  memset(zero, 0, sizeof(zero));
  deliver_key(job, values.match ? values.key_prime : values.key_bar, zero);
}

static uint64_t record_word0(const uint64_t desc[16], uint32_t ctx, uint32_t status)
{
  int supplied = status != ST_DESC && (field(desc[0], 8, 8) & FLAG_SUPPLIED) != 0;

  return field(desc[0], 32, 32) | (uint64_t)status << 32 | field(desc[0], 0, 8) << 40 |
         (uint64_t)(ctx & 0xF) << 48 | (uint64_t)supplied << 52;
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
  status = dpk_model_check_desc(job.desc, input->setup.ka_enabled);
  if (status == ST_OK && !in_window(&input->setup, job.desc[1], 128))
    status = ST_WINDOW;
  if (status == ST_OK)
    status = dpk_model_check_param(input->param, job.desc);
  if (status == ST_OK)
    status = check_buffers(&input->setup, job.desc, &job.params);

  /* a known-answer job takes the reseed words alone */
  if (status == ST_OK && !(field(job.desc[0], 8, 8) & FLAG_SUPPLIED)) {
    if (opcode == OP_KEYGEN) {
      needed += 2 * words_of_bytes(job.params.layout.seed_bytes) + 1;
      if (!job.params.ks_std)
        needed += 2 * words_of_bytes(job.params.layout.sigma_bytes) + 1;
    } else if (opcode == OP_ENCAPS) {
      unsigned words = words_of_bytes(job.params.code.k);
      needed += 2 * words + 1 + words_of_bytes(job.params.layout.salt_bytes);
    }
  }
  if (status == ST_OK) {
    if (health_fails(input))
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

int dpk_model_decaps_values(const struct dpk_model_input *input,
                            struct dpk_model_decaps_values *values)
{
  struct job job;
  struct dpk_model_output output;
  uint8_t seed_kem[2][SEED_BYTES_MAX];
  unsigned seed_bytes;

  if (!input || !values || !input->desc || !input->param)
    return DPK_MODEL_ERR_ARG;
  if (input->image_count && (!input->image_addr || !input->image_data))
    return DPK_MODEL_ERR_ARG;
  memset(values, 0, sizeof(*values));
  memset(&job, 0, sizeof(job));
  memset(&output, 0, sizeof(output));
  job.input = input;
  job.output = &output;
  memcpy(job.desc, input->desc, sizeof(job.desc));
  if (field(job.desc[0], 0, 8) != OP_DECAPS)
    return DPK_MODEL_ERR_ARG;
  decode_params(input->param, &job.params);
  if (dpk_model_check_param(input->param, job.desc) != ST_OK)
    return DPK_MODEL_ERR_ARG;
  if (load_image(&job))
    return DPK_MODEL_ERR_ARG;

  decaps_values(&job, values);
  seed_bytes = job.params.layout.seed_bytes;
  if (!job.error)
    read_shares(&job, job.params.layout.off_seed_kem, seed_bytes, seed_kem[0], seed_kem[1]);
  if (!job.error)
    xor_bytes(values->seed_kem, seed_kem[0], seed_kem[1], seed_bytes);
  free(job.image);
  if (job.error)
    memset(values, 0, sizeof(*values));
  return job.error;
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
