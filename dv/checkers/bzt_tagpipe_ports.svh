// Tag rules port connections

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
