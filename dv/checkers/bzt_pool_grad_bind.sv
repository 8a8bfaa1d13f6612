// Gradient row buffer rules bound to every gradient buffer

bind bzt_pool_cmd_grad bzt_pool_grad_rules u_rules (
    `include "bzt_pool_grad_ports.svh"
);
