// Pooling reorder ring rules bound to every rob

bind bzt_pool_rob bzt_pool_rob_rules #(
    .NumSlots(NumSlots)
) u_rules (
    `include "bzt_pool_rob_ports.svh"
);
