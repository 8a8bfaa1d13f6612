// Write-back buffer rules bound to every wbuf

bind bzt_wbuf bzt_wbuf_rules #(
    .NumTrackers(NumTrackers),
    .Entries    (NumEntries)
) u_rules (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .slot_i       (slot_i),
    .match_o      (match_o),
    .alloc_i      (alloc_i),
    .write_req_o  (write_req_o),
    .write_ready_i(write_ready_i),
    .write_done_o (write_done_o),
    .trk_alloc_id (trk_alloc_id),
    .valid_q      (valid_q),
    .superseded_q (superseded_q),
    .key_q        (key_q)
);
