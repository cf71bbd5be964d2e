/* RFC table compiler */

#ifndef ARD_COMPILE_H
#define ARD_COMPILE_H

#include <stddef.h>
#include <stdint.h>

#include "ard_rule.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ARD_MAX_PREFIXES 2048
#define ARD_LBL_LEAVES (ARD_LBL_L4_NODES * ARD_LBL_WAYS)

/* One table of one bank as the host writes it: depth entries of width
 * bits, entry a at data[a * words], bit k in word k / 32 bit k % 32. */
typedef struct ard_table {
    unsigned id;
    unsigned depth;
    unsigned width;
    unsigned words;
    uint32_t *data;
} ard_table;

/* A compiled rule set: every table of one bank, by ARD_T_* id */
typedef struct ard_tables {
    ard_table table[ARD_NUM_TABLES];
    unsigned src_labels;
    unsigned dst_labels;
    unsigned sport_classes;
    unsigned dport_classes;
    unsigned proto_classes;
    unsigned t1_classes;
    unsigned t2_classes;
} ard_tables;

/* Width in bits and depth of a table id */
unsigned ard_table_width(unsigned id);
unsigned ard_table_depth(unsigned id);

/* Allocate every table of a bank, zero-filled; returns 0 or -1 */
int ard_tables_alloc(ard_tables *tables);
void ard_tables_free(ard_tables *tables);

/*
 * Build the label nodes of one lane from its distinct prefixes. Prefix i
 * has label i; addresses no prefix covers get leaf {uncovered, 0}.
 * level[k] receives 1, 9, 81, 729 nodes for k = 0..3, as table entries
 * (first_table is ARD_T_LBL_SRC1 or ARD_T_LBL_DST1 within tables).
 * Returns 0, or -1 with the reason.
 */
int ard_label_build(const ard_prefix *prefixes, unsigned count,
                    ard_tables *tables, unsigned first_table, char *reason,
                    size_t reason_len);

/* Longest-match label by linear search: {uncovered, label} as 12 bits */
unsigned ard_label_linear(const ard_prefix *prefixes, unsigned count,
                          const ard_line *line);

/* Label lookup through the nodes, as the hardware walks them */
unsigned ard_label_lookup(const ard_tables *tables, unsigned first_table,
                          const ard_line *line);

/*
 * Compile up to 4,096 RFC rules into tables (allocated here). A rule set
 * that does not fit (over 2,048 distinct prefixes in a field, a class
 * product over 65,536 for T1 or T3 or over 131,072 for T2, or more
 * intervals than the label tree holds) is rejected: returns -1 with the
 * reason and leaves nothing allocated.
 */
int ard_compile(const ard_rule *rules, unsigned count, ard_tables *tables,
                char *reason, size_t reason_len);

/* Classify through compiled tables, as the hardware does */
ard_match ard_tables_classify(const ard_tables *tables, const ard_key *key);

/* Index of the protocol table for a key */
unsigned ard_proto_index(const ard_key *key);

#ifdef __cplusplus
}
#endif

#endif
