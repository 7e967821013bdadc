// Shared declarations of the reference model

#ifndef TIO_MODEL_H
#define TIO_MODEL_H

#include <stdint.h>

// The testbench builds may compile this code as C++.
#ifdef __cplusplus
extern "C" {
#endif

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

// DPI-C entry points
void tio_model_reset(uint64_t cycle);
void tio_model_event(uint64_t cycle, uint32_t w3, uint32_t w2, uint32_t w1, uint32_t w0,
                     uint32_t last);
void tio_model_apb_setup(uint64_t cycle);
void tio_model_apb(uint64_t cycle, uint32_t write, uint32_t addr, uint32_t wdata, uint32_t rdata,
                   uint32_t slverr);
void tio_model_beat(uint64_t cycle, uint32_t dest, uint32_t w3, uint32_t w2, uint32_t w1,
                    uint32_t w0, uint32_t last);
void tio_model_arb(uint64_t cycle, uint32_t staged, uint32_t credit, uint32_t grant,
                   uint32_t room);
void tio_model_final(uint64_t cycle, uint32_t drained);
unsigned tio_model_errors(void);
unsigned tio_model_checks(void);
unsigned tio_model_beats_owed(void);
unsigned tio_model_pending(uint32_t core);

#ifdef __cplusplus
}
#endif

#endif
