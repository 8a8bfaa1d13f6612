// Count-min sketch reference

package bzt_sketch_ref_pkg;

  import bzt_pkg::*;

  localparam int SketchCounters = SketchWords * SketchCountersPerWord;
  localparam int MaxCount = (1 << SketchCounterW) - 1;
  localparam int MaxLog2Words = 10;

  typedef logic [KeyW-1:0][SketchIdxW-1:0] matrix_t;

  // Predicted counters of every tenant, with each tenant's region and aging window
  class bzt_sketch_ref;

    int unsigned counters[SketchRows][SketchCounters];
    int unsigned num_tenants;
    int unsigned base_words[MaxTenants];
    int unsigned log2_words[MaxTenants];
    int unsigned window[MaxTenants];
    int unsigned lookups[MaxTenants];
    int unsigned halvings[MaxTenants];

    function new(input int unsigned tenants);
      num_tenants = tenants;
      for (int tenant = 0; tenant < MaxTenants; tenant++) begin
        base_words[tenant] = tenant * SketchWords / tenants;
        log2_words[tenant] = $clog2(SketchWords / tenants);
        window[tenant] = 0;
        lookups[tenant] = 0;
        halvings[tenant] = 0;
      end
      foreach (counters[row, index]) counters[row][index] = 0;
    endfunction

    function void set_region(input int tenant, input int unsigned base, input int unsigned log2);
      base_words[tenant] = base;
      log2_words[tenant] = log2;
    endfunction

    function void set_window(input int tenant, input int unsigned lookups_per_window);
      window[tenant] = lookups_per_window;
    endfunction

    function matrix_t matrix(input int row);
      case (row)
        0: return H3_SKETCH0;
        1: return H3_SKETCH1;
        2: return H3_SKETCH2;
        default: return H3_SKETCH3;
      endcase
    endfunction

    // Counter of one hash row in a region, which wraps past the last word
    function int unsigned index_in(input int unsigned base, input int unsigned log2, input key_t key,
                                   input int row);
      int unsigned size;
      size = SketchCountersPerWord << (log2 > MaxLog2Words ? MaxLog2Words : log2);
      return (base * SketchCountersPerWord + int'(h3_sketch(key, matrix(row))) % size) % SketchCounters;
    endfunction

    function int unsigned index(input int tenant, input key_t key, input int row);
      if (tenant >= int'(num_tenants)) return index_in(0, 0, key, row);
      return index_in(base_words[tenant], log2_words[tenant], key, row);
    endfunction

    function int unsigned estimate(input int tenant, input key_t key);
      int unsigned lowest;
      lowest = MaxCount;
      for (int row = 0; row < SketchRows; row++) begin
        int unsigned value;
        value = counters[row][index(tenant, key, row)];
        if (value < lowest) lowest = value;
      end
      return lowest;
    endfunction

    // Raise the counters at the minimum, count the lookup in its window, and return the estimate that
    // a miss compares. The lookup that completes a window is compared on the halved scale, so it
    // returns its estimate halved. The halving is taken at once, which holds only while the tenant's
    // previous sweep has finished.
    function int unsigned lookup(input int tenant, input key_t key);
      int unsigned lowest;
      lowest = estimate(tenant, key);
      if (lowest < MaxCount) begin
        for (int row = 0; row < SketchRows; row++) begin
          int unsigned at;
          at = index(tenant, key, row);
          if (counters[row][at] == lowest) counters[row][at] = lowest + 1;
        end
      end
      lookups[tenant]++;
      if (window[tenant] != 0 && lookups[tenant] % window[tenant] == 0) halve(tenant);
      return estimate(tenant, key);
    endfunction

    // Halve every counter of a tenant's region in all four rows
    function void halve(input int tenant);
      int unsigned size, first;
      size = SketchCountersPerWord << (log2_words[tenant] > MaxLog2Words ? MaxLog2Words : log2_words[tenant]);
      first = base_words[tenant] * SketchCountersPerWord;
      for (int row = 0; row < SketchRows; row++) begin
        for (int unsigned offset = 0; offset < size; offset++) begin
          int unsigned at;
          at = (first + offset) % SketchCounters;
          counters[row][at] = counters[row][at] >> 1;
        end
      end
      halvings[tenant]++;
    endfunction

    // True when two keys share no counter in a tenant's region
    function bit disjoint(input int tenant, input key_t first, input key_t second);
      for (int row = 0; row < SketchRows; row++) begin
        if (index(tenant, first, row) == index(tenant, second, row)) return 1'b0;
      end
      return 1'b1;
    endfunction

  endclass

endpackage
