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
    .key_q        (key_q),
    .trk_busy     (trk_busy_o),
    .trk_newest   (u_track.newest_q),
    .trk_wait     (trk_wait_all),
    .trk_aw       (u_track.aw_q),
    .trk_pred     (u_track.pred_q),
    .trk_key      (u_track.key_q),
    .trk_entry    (u_track.entry_q),
    .entry_trk    (trk_q),
    .entry_req    (req_q),
    .entry_sent   (sent_q),
    .entry_poison (poison_q),
    .entry_complete(complete),
    .pick_valid   (pick_q.valid),
    .pick_trk     (pick_q.trk),
    .trk_comp     (u_track.comp_q.valid),
    .trk_comp_id  (u_track.comp_q.trk)
);
