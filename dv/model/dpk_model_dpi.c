#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "dpk_model.h"

#define DEFAULT_ENTROPY_CUTOFF 16u

/* Every array crosses one word per call: open arrays do not build in Verilator. The testbench
   stages the inputs, runs the job, then reads the results back by index. */

struct word_list {
  uint64_t *words;
  size_t count;
  size_t capacity;
};

static struct dpk_model_setup next_setup = {0, 0, 0, 0, 0, DEFAULT_ENTROPY_CUTOFF, 0};
static struct word_list staged_image_addr;
static struct word_list staged_image_data;
static struct word_list staged_entropy;
static struct dpk_model_write *folded_writes;
static size_t folded_count;
static struct dpk_model_write *last_writes;
static size_t last_count;

static int list_push(struct word_list *list, uint64_t word)
{
  if (list->count == list->capacity) {
    size_t capacity = list->capacity ? 2 * list->capacity : 1024;
    uint64_t *words = realloc(list->words, capacity * sizeof(*words));
    if (!words)
      return DPK_MODEL_ERR_ARG;
    list->words = words;
    list->capacity = capacity;
  }
  list->words[list->count++] = word;
  return DPK_MODEL_OK;
}

static void clear_results(void)
{
  free(folded_writes);
  free(last_writes);
  folded_writes = NULL;
  last_writes = NULL;
  folded_count = 0;
  last_count = 0;
}

/* settings for the next job only, the descriptor index and window come from the context registers
   at admission */
void dpk_model_setup(unsigned int desc_index, unsigned int win_base, unsigned int win_end,
                     unsigned int entropy_cutoff)
{
  next_setup.desc_index = desc_index;
  next_setup.window_valid = 1;
  next_setup.win_base = win_base;
  next_setup.win_end = win_end;
  next_setup.entropy_cutoff = entropy_cutoff;
}

/* the job context's KA_CTRL.ENABLE bit for the next job only, nonzero when set */
void dpk_model_setup_ka(unsigned int enabled)
{
  next_setup.ka_enabled = enabled != 0;
}

/* staged inputs of the next job */
void dpk_model_clear(void)
{
  staged_image_addr.count = 0;
  staged_image_data.count = 0;
  staged_entropy.count = 0;
}

int dpk_model_put_image(unsigned long long addr, unsigned long long data)
{
  if (list_push(&staged_image_addr, addr) != DPK_MODEL_OK)
    return DPK_MODEL_ERR_ARG;
  return list_push(&staged_image_data, data);
}

int dpk_model_put_entropy(unsigned long long word)
{
  return list_push(&staged_entropy, word);
}

/* Each share-0 buffer word is returned as share 0 xor share 1 and share-1 buffer words are left
   out, because the block's own split is random. The key beats keep the model's split. The strobe
   of a word marks the bytes the job writes, the others must keep their old value. At most
   capacity folded words are kept, as the testbench sized its arrays. */
int dpk_model_start(unsigned int ctx, const unsigned long long *desc,
                    const unsigned long long *param, unsigned int capacity,
                    unsigned int *write_count, unsigned long long *cpl,
                    unsigned long long *key_words, unsigned int *key_count)
{
  struct dpk_model_input input;
  struct dpk_model_output output;
  uint64_t desc_words[16];
  uint64_t param_words[16];
  size_t kept = 0;
  int result;

  memset(&input, 0, sizeof(input));
  memset(&output, 0, sizeof(output));
  input.setup = next_setup;
  input.setup.ctx = ctx;
  next_setup = (struct dpk_model_setup){0, 0, 0, 0, 0, DEFAULT_ENTROPY_CUTOFF, 0};
  *write_count = 0;
  *key_count = 0;
  memset(cpl, 0, 2 * sizeof(*cpl));
  memset(key_words, 0, 8 * sizeof(*key_words));
  clear_results();

  if (ctx > 15) {
    dpk_model_clear();
    return DPK_MODEL_ERR_ARG;
  }

  for (unsigned i = 0; i < 16; i++) {
    desc_words[i] = desc[i];
    param_words[i] = param[i];
  }
  input.desc = desc_words;
  input.param = param_words;
  input.image_count = staged_image_addr.count;
  input.image_addr = staged_image_addr.words;
  input.image_data = staged_image_data.words;
  input.entropy_count = staged_entropy.count;
  input.entropy = staged_entropy.words;

  output.write_capacity = 2 * (size_t)capacity;
  output.writes = malloc((output.write_capacity ? output.write_capacity : 1) *
                         sizeof(*output.writes));
  folded_writes = malloc((capacity ? capacity : 1) * sizeof(*folded_writes));
  if (!output.writes || !folded_writes) {
    result = DPK_MODEL_ERR_ARG;
    goto done;
  }

  result = dpk_model_job(&input, &output);
  if (result != DPK_MODEL_OK)
    goto done;

  /* fold the share-1 word of the same offset into each share-0 word */
  for (size_t i = 0; i < output.write_count; i++) {
    const struct dpk_model_write *write = &output.writes[i];
    if (write->kind == DPK_MODEL_SHARE1)
      continue;
    if (kept == capacity) {
      result = DPK_MODEL_ERR_CAPACITY;
      goto done;
    }
    folded_writes[kept] = *write;
    if (write->kind == DPK_MODEL_SHARE0)
      folded_writes[kept].data ^= output.writes[write->partner].data;
    kept++;
  }

  folded_count = kept;
  last_writes = output.writes;
  last_count = output.write_count;
  output.writes = NULL;

  *write_count = (unsigned int)kept;
  cpl[0] = output.cpl[0];
  cpl[1] = output.cpl[1];
  for (unsigned b = 0; b < output.key_beats; b++)
    for (unsigned i = 0; i < 4; i++)
      key_words[4 * b + i] = output.key[b][i];
  *key_count = output.key_beats;

done:
  if (result != DPK_MODEL_OK)
    clear_results();
  free(output.writes);
  dpk_model_clear();
  return result;
}

/* one folded write of the last job */
int dpk_model_get_write(unsigned int index, unsigned long long *addr, unsigned long long *data,
                        unsigned int *strb)
{
  if (index >= folded_count)
    return DPK_MODEL_ERR_ARG;
  *addr = folded_writes[index].addr;
  *data = folded_writes[index].data;
  *strb = folded_writes[index].strb;
  return DPK_MODEL_OK;
}

/* the last job's writes with both shares as the model holds them, kind 0 public, 1 share 0 and
   2 share 1 */
unsigned int dpk_model_last_count(void)
{
  return (unsigned int)last_count;
}

int dpk_model_get_last_write(unsigned int index, unsigned long long *addr,
                             unsigned long long *data, unsigned int *strb, unsigned int *kind)
{
  if (index >= last_count)
    return DPK_MODEL_ERR_ARG;
  *addr = last_writes[index].addr;
  *data = last_writes[index].data;
  *strb = last_writes[index].strb;
  *kind = last_writes[index].kind;
  return DPK_MODEL_OK;
}

/* Values of a decapsulation that no output may carry, from the image staged as for
   dpk_model_start. Value 0 is K', 1 K' xor K_bar, 2 m', 3 theta', 4 seed_dk, 5 sigma, 6 seed_KEM
   and 7 K_bar. */
static struct dpk_model_decaps_values decaps_last;
static int decaps_ready;

int dpk_model_decaps_run(const unsigned long long *desc, const unsigned long long *param)
{
  struct dpk_model_input input;
  uint64_t desc_words[16];
  uint64_t param_words[16];
  int result;

  memset(&input, 0, sizeof(input));
  for (unsigned i = 0; i < 16; i++) {
    desc_words[i] = desc[i];
    param_words[i] = param[i];
  }
  input.desc = desc_words;
  input.param = param_words;
  input.image_count = staged_image_addr.count;
  input.image_addr = staged_image_addr.words;
  input.image_data = staged_image_data.words;
  result = dpk_model_decaps_values(&input, &decaps_last);
  decaps_ready = result == DPK_MODEL_OK;
  dpk_model_clear();
  return result;
}

static const uint8_t *decaps_value(unsigned int value, unsigned int *bytes)
{
  static uint8_t difference[32];

  switch (value) {
  case 0:
    *bytes = 32;
    return decaps_last.key_prime;
  case 1:
    for (unsigned i = 0; i < 32; i++)
      difference[i] = decaps_last.key_prime[i] ^ decaps_last.key_bar[i];
    *bytes = 32;
    return difference;
  case 2:
    *bytes = decaps_last.message_bytes;
    return decaps_last.message;
  case 3:
    *bytes = 32;
    return decaps_last.theta;
  case 4:
    *bytes = decaps_last.seed_bytes;
    return decaps_last.seed_dk;
  case 5:
    *bytes = decaps_last.sigma_bytes;
    return decaps_last.sigma;
  case 6:
    *bytes = decaps_last.seed_bytes;
    return decaps_last.seed_kem;
  case 7:
    *bytes = 32;
    return decaps_last.key_bar;
  default:
    *bytes = 0;
    return NULL;
  }
}

/* length of a value in bytes, 0 for an unknown value or before a successful run */
unsigned int dpk_model_decaps_bytes(unsigned int value)
{
  unsigned int bytes;

  if (!decaps_ready || !decaps_value(value, &bytes))
    return 0;
  return bytes;
}

/* word index of a value, byte 8 * index first; bytes past the value's length read as zero */
unsigned long long dpk_model_decaps_word(unsigned int value, unsigned int index)
{
  unsigned int bytes;
  const uint8_t *data;
  uint64_t word = 0;

  if (!decaps_ready || !(data = decaps_value(value, &bytes)))
    return 0;
  for (unsigned b = 0; b < 8; b++)
    if (8 * index + b < bytes)
      word |= (uint64_t)data[8 * index + b] << (8 * b);
  return word;
}

/* 1 when the re-encryption equals the ciphertext */
unsigned int dpk_model_decaps_match(void)
{
  return decaps_ready ? decaps_last.match : 0;
}
