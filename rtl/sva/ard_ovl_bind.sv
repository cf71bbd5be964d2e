// Overlay checker binding

bind ard_ovl ard_ovl_chk u_ard_ovl_chk (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .op_valid      (op_valid),
    .rfc_valid     (rfc_valid),
    .rfc_match     (rfc_match),
    .rfc_action    (rfc_action),
    .rfc_rule      (rfc_rule),
    .default_action(default_action),
    .ovl_we        (ovl_we),
    .cls_valid     (cls_valid),
    .cls_data      (cls_data)
);
