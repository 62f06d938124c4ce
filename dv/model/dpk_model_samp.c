#include <string.h>

#include "dpk_model_int.h"

/* XOF(seed) with a count of the bytes taken, for the samplers that restart at a word boundary */
struct stream {
  struct dpk_shake xof;
  size_t offset;
};

void dpk_xof_init(struct dpk_shake *xof, const struct dpk_xof_seed *seed)
{
  dpk_sponge_init(xof, seed->mode);
  if (seed->domain_first)
    dpk_shake_absorb(xof, &seed->domain, 1);
  dpk_shake_absorb(xof, seed->bytes, seed->length);
  if (!seed->domain_first)
    dpk_shake_absorb(xof, &seed->domain, 1);
  dpk_shake_finish(xof);
}

static void stream_open(struct stream *stream, const struct dpk_xof_seed *seed)
{
  dpk_xof_init(&stream->xof, seed);
  stream->offset = 0;
}

static void stream_read(struct stream *stream, uint8_t *bytes, size_t count)
{
  dpk_shake_squeeze(&stream->xof, bytes, count);
  stream->offset += count;
}

static void stream_skip(struct stream *stream, size_t count)
{
  uint8_t unused[64];

  while (count > 0) {
    size_t step = count < sizeof(unused) ? count : sizeof(unused);
    stream_read(stream, unused, step);
    count -= step;
  }
}

/* drop the rest of the current 64-bit stream word */
static void stream_align(struct stream *stream)
{
  stream_skip(stream, (8 - stream->offset % 8) % 8);
}

static int contains(const uint32_t *set, unsigned count, uint32_t value)
{
  for (unsigned i = 0; i < count; i++)
    if (set[i] == value)
      return 1;
  return 0;
}

/* next omega distinct accepted samples of the 24-bit stream */
static void fill_rejection(struct stream *stream, unsigned n, uint32_t threshold, unsigned omega,
                           unsigned options, uint32_t *support)
{
  unsigned chunk = 3 * omega;
  unsigned used = chunk;
  unsigned count = 0;

  while (count < omega) {
    uint8_t bytes[3];
    uint32_t value;

    if (options & DPK_SAMPLE_CHUNKED) {
      if (used == chunk) {
        stream_align(stream);
        used = 0;
      }
      used += 3;
    }
    stream_read(stream, bytes, 3);
    if (options & DPK_SAMPLE_BIG_ENDIAN)
      value = (uint32_t)bytes[0] << 16 | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2];
    else
      value = (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16;
    if (value >= threshold)
      continue;
    value %= n;
    if (!contains(support, count, value))
      support[count++] = value;
  }

  /* the next vector starts at a new chunk */
  if (options & DPK_SAMPLE_CHUNKED) {
    stream_skip(stream, chunk - used);
    stream_align(stream);
  }
}

void dpk_sample_fixed_weight_rej(const struct dpk_xof_seed *seed, unsigned n, uint32_t threshold,
                                 unsigned omega, unsigned options, uint32_t *y, uint32_t *x)
{
  struct stream stream;

  stream_open(&stream, seed);
  fill_rejection(&stream, n, threshold, omega, options, y);
  if (x)
    fill_rejection(&stream, n, threshold, omega, options, x);
}

static void fill_fixed(struct stream *stream, unsigned n, unsigned weight, unsigned options,
                       uint32_t *support)
{
  for (unsigned i = 0; i < weight; i++) {
    uint8_t bytes[4];
    uint64_t random;
    stream_read(stream, bytes, 4);
    random = (uint64_t)bytes[0] | (uint64_t)bytes[1] << 8 | (uint64_t)bytes[2] << 16 |
             (uint64_t)bytes[3] << 24;
    support[i] = i + (uint32_t)((random * (uint64_t)(n - i)) >> 32);
  }
  if (options & DPK_SAMPLE_PADDED)
    stream_align(stream);

  for (unsigned i = weight; i-- > 0;)
    if (contains(support + i + 1, weight - i - 1, support[i]))
      support[i] = i;
}

void dpk_sample_fixed_weight(const struct dpk_xof_seed *seed, unsigned n, unsigned omega_r,
                             unsigned options, uint32_t *r2, uint32_t *e, uint32_t *r1)
{
  struct stream stream;

  stream_open(&stream, seed);
  fill_fixed(&stream, n, omega_r, options, r2);
  fill_fixed(&stream, n, omega_r, options, e);
  fill_fixed(&stream, n, omega_r, options, r1);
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
