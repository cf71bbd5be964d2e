/* Reference model behind the testbench */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tb_ref.h"

static ard_model *model;
static int sizes_set;
static ard_model_config sizes;

/* Start-up times of a design built with fewer counters and buckets */
void tb_dpi_sizes(int init_done_cycle, int scan_start_cycle)
{
    sizes.init_done_cycle = (uint64_t)init_done_cycle;
    sizes.scan_start_cycle = (uint64_t)scan_start_cycle;
    sizes_set = 1;
    printf("testbench: model with INIT_DONE at cycle %d, first scan at cycle %d\n",
           init_done_cycle, scan_start_cycle);
}

void tb_ref_init(void)
{
    ard_model_config config;

    ard_model_default_config(&config);
    if (sizes_set) {
        config.init_done_cycle = sizes.init_done_cycle;
        config.scan_start_cycle = sizes.scan_start_cycle;
    }
    model = ard_model_new(&config);
    if (model == NULL) {
        tb_fail("reference model not created");
    }
}

void tb_ref_reset(void)
{
    ard_model_reset(model);
}

ard_model *tb_model_raw(void)
{
    return model;
}

ard_model *tb_model(void)
{
    if (tb_now() > 0) {
        ard_model_advance(model, (uint64_t)tb_now());
    }
    return model;
}

int64_t tb_ref_time(void)
{
    return (int64_t)ard_model_time(model);
}

void tb_ref_submit(tb_pkt *pkt)
{
    uint64_t *cycles = malloc(pkt->beats * sizeof *cycles);
    ard_pkt_result result;
    int64_t index;

    if (ard_model_time(model) > (uint64_t)pkt->cycle[0] + ARD_D + 1) {
        tb_fail("port %d packet %u: model time %llu already past its slot",
                pkt->port, pkt->index,
                (unsigned long long)ard_model_time(model));
    }
    for (unsigned k = 0; k < pkt->beats; k++) {
        cycles[k] = (uint64_t)pkt->cycle[k];
    }
    index = ard_model_packet(model, (unsigned)pkt->port, pkt->data, pkt->len,
                             cycles, pkt->mac_error, &result);
    free(cycles);
    pkt->slot = result.overrun ? 0 : result.slot;
    if (index != (int64_t)pkt->index) {
        tb_fail("port %d packet %u: model took it as %lld", pkt->port,
                pkt->index, (long long)index);
    }
}

void tb_ref_result(tb_pkt *pkt, ard_pkt_result *result)
{
    int status;

    /* Go no further than the packet needs, so that host calls made later
     * can still act at the cycle the design took them */
    if (pkt->slot > 0) {
        ard_model_advance(model, pkt->slot + 1);
    }
    status = ard_model_result_index(model, (unsigned)pkt->port, pkt->index,
                                    result);
    if (status != 0) {
        tb_fail("port %d packet %u: model has no verdict (%d)", pkt->port,
                pkt->index, status);
        memset(result, 0, sizeof *result);
        result->reason = ARD_RSN_OVERRUN;
        result->rule = ARD_RULE_NONE;
    }
}
