/* Design review case on the words of completions */

#include <stdio.h>
#include <string.h>

#include "t_review.h"

#define COMPLETION_LIMIT_CYCLES 20000
#define UNKNOWN_OPCODE 7u
#define SHORT_TIMEOUT_US 999u
#define UDP_TIMEOUT_US 30000000u
#define FLUSH_RULE_ABOVE 4352u
#define HOST_RULE 21u

/* Fields that the specification fixes for a completion, or -2 for a word
 * of no fixed value (the age word of the delete depends on the
 * microsecond the two backends ran it in) */
typedef struct expected_words {
    int status;
    int64_t word[ARD_CPL_DATA_WORDS];
} expected_words;

/* Stage the arguments on both backends, push, and take both completions */
static void run_case(const char *what, unsigned opcode, const uint32_t *args,
                     const expected_words *expected)
{
    uint32_t design[ARD_CPL_DATA_WORDS];
    uint32_t model[ARD_CPL_DATA_WORDS];
    uint32_t count = 0;
    int64_t until;

    tb_info("case: %s", what);
    for (unsigned j = 0; j < ARD_CMD_DATA_WORDS; j++) {
        tb_write_both(ARD_REG_CMD_DATA(j), args[j]);
    }
    tb_expect_same("CMD_PUSH", ard_reg_write(tb_rtl(), ARD_REG_CMD_PUSH, opcode),
                   ard_reg_write(tb_mdl_now(), ARD_REG_CMD_PUSH, opcode));

    /* Wait for the design's completion */
    until = tb_now() + COMPLETION_LIMIT_CYCLES;
    while ((count & 0xF) == 0) {
        if (tb_now() > until) {
            tb_fail("%s: no completion within %d cycles", what,
                    COMPLETION_LIMIT_CYCLES);
            return;
        }
        tb_wait(8);
        tb_reg_read(ARD_REG_CPL_COUNT, &count);
    }

    /* Compare every word with the model and with the specification */
    for (unsigned j = 0; j < ARD_CPL_DATA_WORDS; j++) {
        char name[96];

        tb_reg_read(ARD_REG_CPL_DATA(j), &design[j]);
        ard_reg_read(tb_mdl(), ARD_REG_CPL_DATA(j), &model[j]);
        if (j > 0 && expected->word[j] == -2) {
            continue;
        }
        if (j == 0) {
            design[0] &= 0xFF;
            model[0] &= 0xFF;
        }
        snprintf(name, sizeof name, "%s, CPL_DATA[%u] of the design and model",
                 what, j);
        tb_expect_u32(name, design[j], model[j]);
        if (j > 0) {
            snprintf(name, sizeof name, "%s, CPL_DATA[%u] as specified", what,
                     j);
            tb_expect_u32(name, design[j], (uint32_t)expected->word[j]);
        }
    }
    tb_expect_u32("status", design[0] & 0xF, (uint32_t)expected->status);
    tb_expect_u32("opcode", design[0] >> 4 & 0xF, opcode);
    tb_write_both(ARD_REG_CPL_POP, 1);
}

/* Stage a UDP key from 10.1.0.1:5000 to 10.2.0.1:53 */
static void udp_args(uint32_t *args)
{
    memset(args, 0, 4 * ARD_CMD_DATA_WORDS);
    args[3] = 0x0A010001u;
    args[7] = 0x0A020001u;
    args[8] = 5000u | 53u << 16;
    args[9] = ARD_PROTO_UDP;
    args[10] = ARD_ST_UDP_NEW;
    args[11] = UDP_TIMEOUT_US;
    args[12] = HOST_RULE;
}

/* Every completion word of refused, missed and plain commands, as the
 * specification gives them and as the model gives them */
TB_TEST(review_cplwords)
{
    static const expected_words insert_words = {
        ARD_CS_DONE, {0, 0, 0, ARD_RULE_NONE, 0}};
    static const expected_words zero_words = {ARD_CS_BAD_CMD, {0, 0, 0, 0, 0}};
    static const uint32_t write_only[] = {ARD_REG_TBL_CMD, ARD_REG_OVL_CMD,
                                          ARD_REG_CMD_PUSH, ARD_REG_CPL_POP};
    expected_words expected;
    uint32_t args[ARD_CMD_DATA_WORDS];

    review_start("completion words of refused and missed commands", 200000);

    /* Write-only registers read as 0 */
    for (unsigned i = 0; i < sizeof write_only / sizeof write_only[0]; i++) {
        uint32_t value = ~0u;

        tb_expect_u32("response to a read of a write-only register",
                      (uint32_t)tb_reg_read(write_only[i], &value),
                      TB_RESP_OKAY);
        tb_expect_u32("value of a write-only register", value, 0);
    }

    /* A refused insert is an insert, and its completion carries no entry
     * fields, so the rule word holds NONE */
    udp_args(args);
    args[11] = SHORT_TIMEOUT_US;
    expected = insert_words;
    expected.status = ARD_CS_BAD_CMD;
    run_case("insert with a timeout below 1,000 us", ARD_CMD_FLOW_INSERT, args,
             &expected);

    udp_args(args);
    args[10] = ARD_ST_ESTABLISHED;
    run_case("insert of a UDP key in a TCP state", ARD_CMD_FLOW_INSERT, args,
             &expected);

    /* Refused commands of other opcodes carry zero */
    udp_args(args);
    run_case("unknown opcode", UNKNOWN_OPCODE, args, &zero_words);
    memset(args, 0, sizeof args);
    args[12] = FLUSH_RULE_ABOVE;
    run_case("flush of a rule above 4,351", ARD_CMD_FLOW_FLUSH, args,
             &zero_words);

    /* Plain inserts, then a query and a delete of the entry */
    udp_args(args);
    expected = insert_words;
    run_case("insert of a new key", ARD_CMD_FLOW_INSERT, args, &expected);
    expected.status = ARD_CS_EXISTS;
    run_case("insert of the same key", ARD_CMD_FLOW_INSERT, args, &expected);

    expected.status = ARD_CS_DONE;
    expected.word[1] = ARD_ST_UDP_NEW;
    expected.word[2] = -2;
    expected.word[3] = HOST_RULE;
    expected.word[4] = UDP_TIMEOUT_US;
    run_case("delete of the key", ARD_CMD_FLOW_DELETE, args, &expected);

    /* A miss carries no entry fields either */
    expected = insert_words;
    expected.status = ARD_CS_NOT_FOUND;
    run_case("query of the deleted key", ARD_CMD_FLOW_QUERY, args, &expected);
    tb_check_stats();
}
