// Verdict and state function checker binding

// The state function has no clock, so the checker is bound to the flow
// table and samples the update stage through it
bind ard_ftab ard_state_chk u_ard_state_chk (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .op_pkt         (u_upd.u_state.op_pkt),
    .op_insert      (u_upd.u_state.op_insert),
    .op_query       (u_upd.u_state.op_query),
    .op_delete      (u_upd.u_state.op_delete),
    .action         (u_upd.u_state.action),
    .hit            (u_upd.u_state.hit),
    .wr_update      (u_upd.u_state.wr_update),
    .wr_new         (u_upd.u_state.wr_new),
    .wr_host        (u_upd.u_state.wr_host),
    .wr_remove      (u_upd.u_state.wr_remove),
    .wr_place       (u_upd.u_state.wr_place),
    .refresh        (u_upd.u_state.refresh),
    .set_gen        (u_upd.u_state.set_gen),
    .vd_fwd         (u_upd.u_state.vd_fwd),
    .vd_reason      (u_upd.u_state.vd_reason),
    .host_status    (u_upd.u_state.host_status),
    .st_out_of_state(u_upd.u_state.st_out_of_state),
    .st_insert      (u_upd.u_state.st_insert),
    .st_remove      (u_upd.u_state.st_remove)
);
