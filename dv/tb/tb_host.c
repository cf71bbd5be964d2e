/* Host coroutine and register bus requests */

#define _GNU_SOURCE

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <ucontext.h>

#include "ard_regs.h"
#include "svdpi.h"
#include "tb_env.h"
#include "tb_gen.h"

/* The table compiler and model keep large arrays on the stack */
#define TB_STACK_BYTES (256u << 20)
#define TB_STALL_REPORT 2000

static ucontext_t sim_context;
static ucontext_t test_context;
static int test_started;
static int test_finished;

/* Request posted by the test, reply from the bus */
static int request_kind;
static uint32_t request_addr;
static uint32_t request_data;
static unsigned request_strb;
static unsigned request_option;
static int reply_resp;
static uint32_t reply_data;
static int64_t reply_accept = -1;
static int64_t reply_cycle = -1;
static int reply_pending;
static int64_t push_cycle = -1;
static int bus_plain;

static int64_t now_cycle = -1;
static unsigned powerup_edges;
static int64_t wake_cycle = -1;
static uint64_t budget_cycles = 2000000;
static int budget_reported;
static int irq_level;
static unsigned error_count;
static uint64_t rng_state = 0x9E3779B97F4A7C15ull;
static char case_dir[512];
static char source_dir[512];
static char test_name[64];

/* Registered tests */
#define TB_TESTS_MAX 64
static struct {
    const char *name;
    void (*body)(void);
} tests[TB_TESTS_MAX];
static unsigned test_count;
static void (*test_body)(void);

void tb_register(const char *name, void (*body)(void))
{
    if (test_count < TB_TESTS_MAX) {
        tests[test_count].name = name;
        tests[test_count].body = body;
        test_count++;
    }
}

/* Leave the test and return to the simulator */
static void tb_yield(void)
{
    swapcontext(&test_context, &sim_context);
}

static void tb_test_entry(void)
{
    tb_info("test %s starts", test_name);
    test_body();
    tb_info("test %s body finished", test_name);
    test_finished = 1;
    request_kind = TB_REQ_DONE;
    for (;;) {
        tb_yield();
    }
}

void tb_info(const char *format, ...)
{
    va_list args;

    printf("[%8lld] ", (long long)now_cycle);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
    fflush(stdout);
}

void tb_fail(const char *format, ...)
{
    va_list args;

    error_count++;
    if (error_count > 50) {
        return;
    }
    printf("[%8lld] FAIL: ", (long long)now_cycle);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf("\n");
    if (error_count == 50) {
        printf("further failures are counted, not printed\n");
    }
    fflush(stdout);
}

void tb_fail_sv(const char *text)
{
    tb_fail("%s", text);
}

unsigned tb_errors(void)
{
    return error_count;
}

int tb_expect_u32(const char *what, uint32_t seen, uint32_t expected)
{
    if (seen == expected) {
        return 1;
    }
    tb_fail("%s: 0x%08x, expected 0x%08x", what, seen, expected);
    return 0;
}

uint64_t tb_rand(void)
{
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 0x2545F4914F6CDD1Dull;
}

uint32_t tb_rand_range(uint32_t low, uint32_t high)
{
    uint64_t span = (uint64_t)high - low + 1;

    return low + (uint32_t)(tb_rand() % span);
}

const char *tb_case_dir(void)
{
    return case_dir;
}

const char *tb_source_dir(void)
{
    return source_dir;
}

int64_t tb_now(void)
{
    return now_cycle;
}

void tb_set_budget(uint64_t cycles)
{
    budget_cycles = cycles;
}

void tb_extend_budget(uint64_t cycles)
{
    budget_cycles += cycles;
}

int tb_irq(void)
{
    return irq_level;
}

void tb_wait_until(int64_t cycle)
{
    if (cycle <= now_cycle) {
        return;
    }
    wake_cycle = cycle;
    request_kind = TB_REQ_NONE;
    tb_yield();
}

void tb_wait(uint64_t cycles)
{
    tb_wait_until(now_cycle + (int64_t)cycles);
}

/* Post one bus request and sleep until its reply */
static int tb_transfer(int kind, uint32_t addr, uint32_t data, unsigned strb,
                       uint32_t *rdata)
{
    int64_t start = now_cycle;

    request_kind = kind;
    request_addr = addr;
    request_data = data;
    request_strb = strb;

    /* Vary the order of address and data, and delay the response ready
     * now and then, with the test's own random stream */
    request_option = 0;
    if (!bus_plain) {
        request_option = (unsigned)(tb_rand() % 3);
        if (tb_rand() % 8 == 0) {
            request_option |= (unsigned)(1 + tb_rand() % 3) << 4;
        }
    }
    reply_pending = 1;
    tb_yield();

    /* Some registers may stall for long, and every long stall is shown */
    if (reply_cycle - start > TB_STALL_REPORT) {
        tb_info("%s of 0x%03x answered after %lld cycles",
                kind == TB_REQ_WRITE ? "write" : "read", addr,
                (long long)(reply_cycle - start));
    }
    if (rdata != NULL) {
        *rdata = reply_data;
    }
    return reply_resp;
}

int tb_reg_write_strb(uint32_t addr, uint32_t data, unsigned strb)
{
    int resp = tb_transfer(TB_REQ_WRITE, addr, data, strb, NULL);

    tb_dev_note_write(addr, reply_accept);
    if (addr == ARD_REG_CMD_PUSH) {
        push_cycle = reply_accept;
    }

    /* The log stream follows CTRL.LOG_ENABLE */
    if (addr == ARD_REG_CTRL && strb == 0xF && resp == TB_RESP_OKAY) {
        tb_traffic_log_enable((int)(data & ARD_CTRL_LOG_ENABLE));
    }
    if (strb == 0xF && resp == TB_RESP_OKAY) {
        tb_gen_note_write(addr, data);
    }
    return resp;
}

int tb_reg_write(uint32_t addr, uint32_t data)
{
    return tb_reg_write_strb(addr, data, 0xF);
}

int tb_reg_read(uint32_t addr, uint32_t *data)
{
    return tb_transfer(TB_REQ_READ, addr, 0, 0, data);
}

void tb_bus_plain(int plain)
{
    bus_plain = plain;
}

int64_t tb_last_accept(void)
{
    return reply_accept;
}

int64_t tb_last_reply(void)
{
    return reply_cycle;
}

int64_t tb_last_push(void)
{
    return push_cycle;
}

void tb_reset(unsigned cycles)
{
    request_kind = TB_REQ_RESET;
    request_data = cycles;
    tb_traffic_reset();
    tb_dev_reset();
    tb_yield();
}

int tb_dpi_init(int seed, const char *name, const char *cases,
                const char *sources)
{
    rng_state ^= (uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ull;
    snprintf(test_name, sizeof test_name, "%s", name);
    snprintf(case_dir, sizeof case_dir, "%s", cases);
    snprintf(source_dir, sizeof source_dir, "%s", sources);
    for (unsigned i = 0; i < test_count; i++) {
        if (strcmp(tests[i].name, name) == 0) {
            test_body = tests[i].body;
        }
    }
    if (test_body == NULL) {
        printf("testbench: no test named '%s'; tests:", name);
        for (unsigned i = 0; i < test_count; i++) {
            printf(" %s", tests[i].name);
        }
        printf("\n");
        return 1;
    }
    printf("testbench: test %s, seed %d, generated cases in %s\n", name,
           seed, case_dir);
    tb_traffic_init();
    return 0;
}

void tb_host_reply(int resp, int rdata, int64_t accept_cycle,
                   int64_t cycle)
{
    reply_resp = resp;
    reply_data = (uint32_t)rdata;
    reply_accept = accept_cycle;
    reply_cycle = cycle;
    reply_pending = 0;
}

/* Called first on every edge */
void tb_edge(int64_t cycle)
{
    now_cycle = cycle;
    if (cycle < 0 && !test_started) {
        powerup_edges++;
    }
}

unsigned tb_powerup_edges(void)
{
    return powerup_edges;
}

/* Called on every edge while the bus is idle: resume the test when its
 * wait is over or its reply has come, and hand back its next request */
void tb_host_step(int64_t cycle, svBit irq, int *kind, int *addr, int *data,
                  int *strb, int *option)
{
    now_cycle = cycle;
    irq_level = irq;
    *kind = TB_REQ_NONE;
    *addr = 0;
    *data = 0;
    *strb = 0;
    *option = 0;

    if (cycle >= 0 && (uint64_t)cycle > budget_cycles && !budget_reported) {
        budget_reported = 1;
        tb_fail("cycle budget of %llu exceeded",
                (unsigned long long)budget_cycles);
        *kind = TB_REQ_DONE;
        return;
    }
    if (budget_reported) {
        *kind = TB_REQ_DONE;
        return;
    }

    if (!test_started) {
        test_started = 1;
        getcontext(&test_context);
        test_context.uc_stack.ss_sp = malloc(TB_STACK_BYTES);
        test_context.uc_stack.ss_size = TB_STACK_BYTES;
        test_context.uc_link = NULL;
        if (test_context.uc_stack.ss_sp == NULL) {
            tb_fail("no memory for the test stack");
            *kind = TB_REQ_DONE;
            return;
        }
        makecontext(&test_context, tb_test_entry, 0);
    } else if (test_finished) {
        *kind = TB_REQ_DONE;
        return;
    } else if (request_kind == TB_REQ_NONE && cycle < wake_cycle) {
        return;
    }

    swapcontext(&sim_context, &test_context);

    *kind = request_kind;
    *addr = (int)request_addr;
    *data = (int)request_data;
    *strb = (int)request_strb;
    *option = (int)request_option;
    if (request_kind == TB_REQ_RESET) {
        request_kind = TB_REQ_NONE;
        wake_cycle = 0;
    }
}

int tb_final(void)
{
    tb_traffic_final();
    printf("testbench: test %s %s with %u errors at cycle %lld\n",
           test_name, error_count == 0 ? "passed" : "FAILED", error_count,
           (long long)now_cycle);
    fflush(stdout);
    return (int)error_count;
}
