// Time base checker binding

bind ard_age ard_age_chk #(
    .BUCKETS(BUCKETS)
) u_ard_age_chk (
    .aclk       (aclk),
    .aresetn    (aresetn),
    .op_valid   (op_valid),
    .op_data    (op_data),
    .scan_take  (scan_take),
    .reval_start(reval_start),
    .now_us     (now_us),
    .fmark      (fmark),
    .flush_rule (flush_rule),
    .scan_index (scan_index),
    .flush_done (flush_done),
    .reval_busy (reval_busy)
);
