// Adagrad state step rules bound to every state unit

bind bzt_ada_state bzt_ada_state_rules #(
    .StateRows(StateRows)
) u_rules (
    `include "bzt_ada_state_ports.svh"
);
