// Trigger reference model with a read of its level rows

// The model keeps its rows in file-scope state, so we build it in this unit
// instead of on its own and read the rows from here. The file list must then
// leave the model's own source out, or its functions are defined twice.
#include "../../model/tio_model.c"

#define TIO_CHAIN_NO_SLOT 0xFFFFFFFFu

#ifdef __cplusplus
extern "C" {
#endif
unsigned tio_chain_trigger_level(uint32_t instr, uint32_t side, uint32_t level);
#ifdef __cplusplus
}
#endif

// Quantity at one level of the row that the model holds for the instrument's
// slot, or TIO_CHAIN_NO_SLOT while the instrument is not mapped
unsigned tio_chain_trigger_level(uint32_t instr, uint32_t side, uint32_t level)
{
  const forward_t *entry;

  ensure_init();
  if (instr >= NUM_INSTR || side > 1 || level >= NUM_LEVELS) {
    return TIO_CHAIN_NO_SLOT;
  }
  entry = &m.forward[instr];
  if (!entry->valid) {
    return TIO_CHAIN_NO_SLOT;
  }
  return m.book[entry->slot][side][level];
}
