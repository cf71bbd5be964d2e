/* Reference model behind the testbench */

#ifndef TB_REF_H
#define TB_REF_H

#include "ard_model.h"
#include "tb_traffic.h"

void tb_ref_init(void);
void tb_dpi_sizes(int init_done_cycle, int scan_start_cycle);
void tb_ref_reset(void);

/* Hand a queued packet to the model, and the model's current time */
void tb_ref_submit(tb_pkt *pkt);
int64_t tb_ref_time(void);

/* Decided outcome of a packet at its first output beat. When the model
 * has none the test fails and a drop is assumed. */
void tb_ref_result(tb_pkt *pkt, ard_pkt_result *result);

/* The model as it stands, and brought up to the current cycle */
ard_model *tb_model_raw(void);
ard_model *tb_model(void);

#endif
