/* Register header ahead of the model headers */

#include <stdio.h>

#include "ard_regs.h"

#include "ard_api.h"
#include "ard_const.h"

/* The self-test includes the headers in the other order. Either way the
 * build runs with -Werror, so a name defined twice with other tokens
 * fails here. */
int main(void)
{
    int failed = ARD_T_PH1 != 11 || ARD_T_BANKREG != 14 ||
                 ARD_OP_FLUSH != 6 || ARD_CS_BAD_CMD != 5;

    printf("headers: register header first, then the model headers: %s\n",
           failed ? "values differ" : "clean");
    printf("%u passed, %u failed\n", failed ? 0 : 1, failed ? 1 : 0);
    return failed;
}
