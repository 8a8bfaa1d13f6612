// Tag rules bound to every tagpipe

// The unit test places keys in sets of its own choice, not by their hash
`ifdef BZT_TAGPIPE_FREE_SETS
`define BZT_TAGPIPE_HASHED_SETS 1'b0
`else
`define BZT_TAGPIPE_HASHED_SETS 1'b1
`endif

bind bzt_tagpipe bzt_tagpipe_rules #(
    .NumTenants(NumTenants),
    .NumSets   (NumSets),
    .NumWays   (NumWays),
    .HashedSets(`BZT_TAGPIPE_HASHED_SETS)
) u_rules (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .slot_i      (slot_i),
    .retire_i    (retire_i),
    .tenant_cfg_i(tenant_cfg_i),
    .mshr_cmd_o  (mshr_cmd_o),
    .ret_allocate(ret_allocate),
    .valid_q     (valid_q),
    .reserved_q  (reserved_q),
    .slot_s2_q   (slot_s2_q),
    .set_s2_q    (set_s2_q),
    .valid_s2_q  (valid_s2_q),
    .keys        (keys)
);
