// Write-back buffer rules bound to every wbuf

bind bzt_wbuf bzt_wbuf_rules #(
    .NumTrackers(NumTrackers),
    .Entries    (NumEntries)
) u_rules (
    `include "bzt_wbuf_ports.svh"
);
