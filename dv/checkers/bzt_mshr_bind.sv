// MSHR rules bound to every mshr

bind bzt_mshr bzt_mshr_rules #(
    .NumTenants(NumTenants),
    .NumMshrs  (NumMshrs)
) u_rules (
    `include "bzt_mshr_ports.svh"
);
