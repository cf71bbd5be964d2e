/* Register offsets used by the flow-table bench */

#ifndef FTAB_REGS_H
#define FTAB_REGS_H

#include <stdint.h>

/* Taken from the register header in a file of their own, because that
 * header and the model's constants both define the table ids */
typedef struct ftab_regmap {
    uint32_t status;
    uint32_t salt0;
    uint32_t salt1;
    uint32_t default_action;
    uint32_t nopolicy_action;
    uint32_t collision_action;
    uint32_t exc_action;
    uint32_t timeout0;
    uint32_t status_active_epoch;
    uint32_t status_policy_valid;
    unsigned status_gen_shift;
    uint32_t status_gen_mask;
} ftab_regmap;

extern const ftab_regmap ftab_regs;

#endif
