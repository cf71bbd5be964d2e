// Hash checker binding

bind ard_hash ard_hash_chk u_ard_hash_chk (
    .aclk      (aclk),
    .aresetn   (aresetn),
    .op_valid  (op_valid),
    .op_data   (op_data),
    .hash_salt0(hash_salt0),
    .hash_salt1(hash_salt1),
    .hop_valid (hop_valid),
    .hop_data  (hop_data),
    .hop_canon (hop_canon),
    .hop_dir   (hop_dir),
    .hop_index (hop_index)
);
