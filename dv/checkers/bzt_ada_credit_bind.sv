// Adagrad response credit rules bound to every issue unit

bind bzt_ada_issue bzt_ada_credit_rules #(
    .NumTenants(NumTenants)
) u_credit_rules (
    `include "bzt_ada_credit_ports.svh"
);
