// Tag rules bound to every tagpipe

// The unit test places keys in sets of its own choice, not by their hash
`ifdef BZT_TAGPIPE_FREE_SETS
`define BZT_TAGPIPE_HASHED_SETS 1'b0
`else
`define BZT_TAGPIPE_HASHED_SETS 1'b1
`endif

bind bzt_tagpipe bzt_tagpipe_rules #(
    .NumTenants(NumTenants),
    .NumSets   (NumSets),
    .NumWays   (NumWays),
    .HashedSets(`BZT_TAGPIPE_HASHED_SETS)
) u_rules (
    `include "bzt_tagpipe_ports.svh"
);
