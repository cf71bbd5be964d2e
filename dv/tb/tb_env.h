/* Testbench services for the C tests */

#ifndef TB_ENV_H
#define TB_ENV_H

#include <stdarg.h>
#include <stdint.h>

/* Host request kinds, as in tb_pkg.sv */
enum {
    TB_REQ_NONE = 0,
    TB_REQ_WRITE = 1,
    TB_REQ_READ = 2,
    TB_REQ_RESET = 3,
    TB_REQ_DONE = 4
};

#define TB_RESP_OKAY 0
#define TB_RESP_SLVERR 2

/* Each test program defines its body with TB_TEST(name) { ... }, and the
 * +test=name plusarg picks one. The body runs as a coroutine of the
 * simulator: every call below that takes simulated time returns to the
 * simulator and resumes on a later edge. */
void tb_register(const char *name, void (*body)(void));

#define TB_TEST(name)                                                     \
    static void tb_test_##name(void);                                     \
    __attribute__((constructor)) static void tb_register_##name(void)     \
    {                                                                     \
        tb_register(#name, tb_test_##name);                               \
    }                                                                     \
    static void tb_test_##name(void)

/* Cycle numbers count from the first edge after the latest reset (0) */
int64_t tb_now(void);
void tb_wait(uint64_t cycles);
void tb_wait_until(int64_t cycle);

/* A test that is still running after this many cycles fails. Loading a
 * rule set extends the budget by its own allowance. */
void tb_set_budget(uint64_t cycles);
void tb_extend_budget(uint64_t cycles);

/* Register bus transfers, which return the response code */
int tb_reg_write(uint32_t addr, uint32_t data);
int tb_reg_write_strb(uint32_t addr, uint32_t data, unsigned strb);
int tb_reg_read(uint32_t addr, uint32_t *data);

/* Transfers normally vary the order of address and data and delay the
 * response ready now and then; plain transfers present both at once and
 * take the response at once */
void tb_bus_plain(int plain);

/* Cycles of the previous transfer: request accepted, response taken */
int64_t tb_last_accept(void);
int64_t tb_last_reply(void);

/* Cycle at which the latest CMD_PUSH write was accepted */
int64_t tb_last_push(void);

/* Hold aresetn low for the given number of edges. Packets in flight are
 * forgotten and the reference model starts again. Returns at cycle 0. */
void tb_reset(unsigned cycles);

/* Edges at which aresetn was low before the test started */
unsigned tb_powerup_edges(void);

/* Level of irq at the latest edge */
int tb_irq(void);

/* Progress and failures */
void tb_info(const char *format, ...)
    __attribute__((format(printf, 1, 2)));
void tb_fail(const char *format, ...)
    __attribute__((format(printf, 1, 2)));
unsigned tb_errors(void);

/* Checks that count a failure and return whether they held */
int tb_expect_u32(const char *what, uint32_t seen, uint32_t expected);

/* Deterministic random numbers (seed from the +seed plusarg) */
uint64_t tb_rand(void);
uint32_t tb_rand_range(uint32_t low, uint32_t high);

/* Folders of the generated traffic files and of the written test inputs */
const char *tb_case_dir(void);
const char *tb_source_dir(void);

/* Hooks of the traffic side into the host coroutine */
void tb_traffic_init(void);
void tb_traffic_reset(void);
void tb_traffic_final(void);
void tb_traffic_log_enable(int enable);
void tb_dev_reset(void);
void tb_dev_note_write(uint32_t addr, int64_t accept_cycle);

#endif
