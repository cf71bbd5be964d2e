/* Register offsets used by the flow-table bench */

#include "ftab_regs.h"

#include "ard_regs.h"

const ftab_regmap ftab_regs = {
    ARD_REG_STATUS,
    ARD_REG_SALT0,
    ARD_REG_SALT1,
    ARD_REG_DEFAULT_ACTION,
    ARD_REG_NOPOLICY_ACTION,
    ARD_REG_COLLISION_ACTION,
    ARD_REG_EXC_ACTION,
    ARD_REG_TIMEOUT(0),
    ARD_STATUS_ACTIVE_EPOCH,
    ARD_STATUS_POLICY_VALID,
    ARD_STATUS_POLICY_GEN_SHIFT,
    ARD_STATUS_POLICY_GEN_MASK,
};
