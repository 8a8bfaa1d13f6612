// MSHR rules bound to every mshr

bind bzt_mshr bzt_mshr_rules #(
    .NumTenants(NumTenants),
    .NumMshrs  (NumMshrs)
) u_rules (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tenant_cfg_i(tenant_cfg_i),
    .reserve_i   (reserve_i),
    .slot_i      (slot_i),
    .match_o     (match_o),
    .cmd_i       (cmd_i),
    .retire_o    (retire_o),
    .fill_req_o  (fill_req_o),
    .fill_ready_i(fill_ready_i),
    .write_done_i(write_done_i),
    .valid_q     (valid_q),
    .open_q      (open_q),
    .key_q       (key_q),
    .retired_q   (retired_q),
    .free_valid_q(free_valid_q),
    .free_id_o   (free_id_o),
    .tenant_q    (tenant_q),
    .quota_count (quota_count)
);
