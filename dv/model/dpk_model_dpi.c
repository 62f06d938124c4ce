#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "dpk_model.h"

#define DEFAULT_ENTROPY_CUTOFF 16u

static struct dpk_model_setup next_setup = {0, 0, 0, 0, 0, DEFAULT_ENTROPY_CUTOFF};
static struct dpk_model_write *last_writes;
static size_t last_count;

static size_t open_size(const svOpenArrayHandle handle)
{
  return handle ? (size_t)svSize(handle, 1) : 0;
}

static uint64_t *open_element(const svOpenArrayHandle handle, size_t index)
{
  return (uint64_t *)svGetArrElemPtr1(handle, svLow(handle, 1) + (int)index);
}

static uint32_t *open_strb(const svOpenArrayHandle handle, size_t index)
{
  return (uint32_t *)svGetArrElemPtr1(handle, svLow(handle, 1) + (int)index);
}

static uint64_t *copy_open(const svOpenArrayHandle handle, size_t count)
{
  uint64_t *copy = malloc((count ? count : 1) * sizeof(uint64_t));
  if (!copy)
    return NULL;
  for (size_t i = 0; i < count; i++)
    copy[i] = *open_element(handle, i);
  return copy;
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

/* Each share-0 buffer word is returned as share 0 xor share 1 and share-1 buffer words are left
   out, because the block's own split is random. The key beats keep the model's split. The strobe
   of a word marks the bytes the job writes, the others must keep their old value. */
int dpk_model_run_job(unsigned int ctx, const unsigned long long *desc,
                      const unsigned long long *param, const svOpenArrayHandle image_addr,
                      const svOpenArrayHandle image_data, const svOpenArrayHandle entropy,
                      const svOpenArrayHandle write_addr, const svOpenArrayHandle write_data,
                      const svOpenArrayHandle write_strb, unsigned int *write_count,
                      unsigned long long *cpl,
                      unsigned long long *key_words, unsigned int *key_count)
{
  struct dpk_model_input input;
  struct dpk_model_output output;
  uint64_t desc_words[16];
  uint64_t param_words[16];
  size_t capacity = open_size(write_addr);
  size_t image_count = open_size(image_addr);
  uint64_t *addresses = NULL;
  uint64_t *data = NULL;
  uint64_t *entropy_words = NULL;
  size_t kept = 0;
  int result;

  memset(&input, 0, sizeof(input));
  memset(&output, 0, sizeof(output));
  input.setup = next_setup;
  input.setup.ctx = ctx;
  next_setup = (struct dpk_model_setup){0, 0, 0, 0, 0, DEFAULT_ENTROPY_CUTOFF};
  *write_count = 0;
  *key_count = 0;
  memset(cpl, 0, 2 * sizeof(*cpl));
  memset(key_words, 0, 8 * sizeof(*key_words));

  if (ctx > 15 || open_size(image_data) != image_count || open_size(write_data) < capacity ||
      open_size(write_strb) < capacity)
    return DPK_MODEL_ERR_ARG;

  for (unsigned i = 0; i < 16; i++) {
    desc_words[i] = desc[i];
    param_words[i] = param[i];
  }
  input.desc = desc_words;
  input.param = param_words;

  input.image_count = image_count;
  input.entropy_count = open_size(entropy);
  addresses = copy_open(image_addr, image_count);
  data = copy_open(image_data, image_count);
  entropy_words = copy_open(entropy, input.entropy_count);
  output.write_capacity = 2 * capacity;
  output.writes = malloc((output.write_capacity ? output.write_capacity : 1) *
                         sizeof(*output.writes));
  if (!addresses || !data || !entropy_words || !output.writes) {
    result = DPK_MODEL_ERR_ARG;
    goto done;
  }
  input.image_addr = addresses;
  input.image_data = data;
  input.entropy = entropy_words;

  free(last_writes);
  last_writes = NULL;
  last_count = 0;

  result = dpk_model_job(&input, &output);
  if (result != DPK_MODEL_OK)
    goto done;

  /* fold the share-1 word of the same offset into each share-0 word */
  for (size_t i = 0; i < output.write_count; i++) {
    const struct dpk_model_write *write = &output.writes[i];
    uint64_t value = write->data;
    if (write->kind == DPK_MODEL_SHARE1)
      continue;
    if (write->kind == DPK_MODEL_SHARE0)
      value ^= output.writes[write->partner].data;
    if (kept == capacity) {
      result = DPK_MODEL_ERR_CAPACITY;
      goto done;
    }
    *open_element(write_addr, kept) = write->addr;
    *open_element(write_data, kept) = value;
    *open_strb(write_strb, kept) = write->strb;
    kept++;
  }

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
  free(addresses);
  free(data);
  free(entropy_words);
  free(output.writes);
  return result;
}

/* the last job's writes with both shares as the model holds them, kind 0 public, 1 share 0 and
   2 share 1 */
int dpk_model_last_writes(const svOpenArrayHandle write_addr, const svOpenArrayHandle write_data,
                          const svOpenArrayHandle write_strb, const svOpenArrayHandle write_kind,
                          unsigned int *write_count)
{
  size_t capacity = open_size(write_addr);

  *write_count = 0;
  if (open_size(write_data) < capacity || open_size(write_strb) < capacity ||
      open_size(write_kind) < capacity)
    return DPK_MODEL_ERR_ARG;
  if (last_count > capacity)
    return DPK_MODEL_ERR_CAPACITY;
  for (size_t i = 0; i < last_count; i++) {
    *open_element(write_addr, i) = last_writes[i].addr;
    *open_element(write_data, i) = last_writes[i].data;
    *open_strb(write_strb, i) = last_writes[i].strb;
    *(uint32_t *)svGetArrElemPtr1(write_kind, svLow(write_kind, 1) + (int)i) = last_writes[i].kind;
  }
  *write_count = (unsigned int)last_count;
  return DPK_MODEL_OK;
}
