// Shared declarations of the reference model

#ifndef TIO_MODEL_H
#define TIO_MODEL_H

#include <stdint.h>

#define TIO_NUM_CORES 8
#define TIO_NUM_PRIOS 4
#define TIO_CREDIT_MAX 65535u

// Reporting
void tio_model_fail(uint64_t cycle, const char *format, ...)
    __attribute__((format(printf, 2, 3)));
void tio_model_count_check(void);

// Arbiter and credits
void tio_arb_reset(uint64_t cycle);
void tio_arb_set_prio(uint64_t cycle, unsigned core, unsigned prio);
void tio_arb_credit_write(uint64_t cycle, unsigned core, uint32_t amount);
void tio_arb_credit_read(uint64_t cycle, unsigned core, uint32_t value);
uint32_t tio_arb_error_bits(void);
void tio_arb_error_clear(uint32_t bits);
int tio_arb_cycle(uint64_t cycle, unsigned staged, unsigned credit,
                  unsigned grant, unsigned room);
void tio_arb_final(uint64_t cycle);

#endif
