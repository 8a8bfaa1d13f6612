// Masked RRIP victim choice

module bzt_tagpipe_victim
  import bzt_pkg::*;
#(
    parameter int unsigned NumWays = bzt_pkg::NumWays
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  way_mask_t               mask_i,
    input  way_mask_t               valid_i,
    input  way_mask_t               reserved_i,
    input  rrpv_t     [NumWays-1:0] rrpv_i,
    output logic                    has_way_o,
    output logic                    free_way_o,
    output way_t                    way_o,
    output rrpv_t     [NumWays-1:0] rrpv_o
);

  `include "bzt_assert.svh"

  localparam rrpv_t RrpvMax = '1;
  localparam way_mask_t WaysBuilt = way_mask_t'((64'd1 << NumWays) - 1);

  way_mask_t             candidates;
  way_mask_t             invalid;
  way_mask_t [RrpvMax:0] at_level;
  rrpv_t                 max_rrpv;
  rrpv_t                 age;
  way_mask_t             chosen;
  way_mask_t             lowest;

  // Sort candidates by state
  assign candidates = mask_i & ~reserved_i & WaysBuilt;
  assign invalid    = candidates & ~valid_i;

  always_comb begin
    at_level = '0;
    for (int level = 0; level <= RrpvMax; level++) begin
      for (int way = 0; way < NumWays; way++) begin
        at_level[level][way] = candidates[way] && (rrpv_i[way] == rrpv_t'(level));
      end
    end
  end

  // Find the largest RRPV among candidates
  always_comb begin
    max_rrpv = '0;
    for (int level = 1; level <= RrpvMax; level++) begin
      if (at_level[level] != '0) max_rrpv = rrpv_t'(level);
    end
  end

  // Take the lowest invalid candidate, else the lowest at the largest RRPV
  assign chosen = (invalid != '0) ? invalid : at_level[max_rrpv];
  assign lowest = chosen & (~chosen + 1'b1);

  always_comb begin
    way_o = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (lowest[way]) way_o |= way_t'(way);
    end
  end

  assign has_way_o = candidates != '0;
  assign free_way_o = invalid != '0;

  // Age every candidate until the victim reaches the largest value
  assign age = RrpvMax - max_rrpv;

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      rrpv_o[way] = (candidates[way] && !free_way_o) ? rrpv_i[way] + age : rrpv_i[way];
    end
  end

  `BZT_ASSERT(VictimIsCandidate, has_way_o |-> candidates[way_o])
  `BZT_ASSERT(VictimAtMax, (has_way_o && !free_way_o) |-> (rrpv_o[way_o] == RrpvMax))
  `BZT_ASSERT_ONEHOT0(OneVictim, lowest)

endmodule
