// Directed cases from the protocol models

module tb_model_cases;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int Tenant = 0;

  `BZT_HARNESS

  int   round;
  row_t row_k0, row_k1;

  function automatic key_t key_of(input row_t row);
    key_t key;
    key.table_id = table_t'(Tenant);
    key.row = row;
    return key;
  endfunction

  function automatic logic [AddrW-1:0] addr_of(input row_t row);
    return tb.table_base(Tenant) + (AddrW'(row) << 8);
  endfunction

  // Two rows of one set, in a set not used before
  task automatic next_pair();
    int set;
    round++;
    set = (round * 13 + 5) % tb.NumSets;
    row_k0 = tb.row_in_set(Tenant, set, row_t'(round * 10000));
    row_k1 = tb.row_in_set(Tenant, set, row_k0 + 1);
    $display("tb_model_cases: round %0d, cycle %0d, set %0d, K0 row %0d, K1 row %0d", round, cycle, set,
             row_k0, row_k1);
  endtask

  // K0 resident and looked up twice, so that a K1 update is not admitted
  task automatic resident_k0();
    tb.lookup(Tenant, Tenant, row_k0);
    tb.wait_idle(5000, "K0 resident");
    tb.lookup(Tenant, Tenant, row_k0);
    tb.lookup(Tenant, Tenant, row_k0);
    tb.wait_idle(5000, "K0 counted");
  endtask

  initial begin
    tb.start("tb_model_cases", 2_000_000);
    tb.hosts_default();
    tb.default_tables(1 << 24);
    tb.u_apb.set_way_mask(Tenant, 16'h0001);
    tb.u_mem.write_latency_min = 400;
    tb.u_mem.write_latency_max = 400;

    // top_writeback_then_miss_lookup
    $display("tb_model_cases: rejected update written back, then a lookup while B is held");
    for (int index = 0; index < 4; index++) begin
      next_pair();
      resident_k0();
      tb.update(Tenant, Tenant, row_k1, random_payload(1'b0));
      tb.wait_idle(5000, "rejected update");
      tb.lookup(Tenant, Tenant, row_k1, index * 30);
      tb.wait_idle(5000, "lookup behind the write");
    end

    // top_held_fill_write_error
    $display("tb_model_cases: lookup held behind a write that fails");
    for (int index = 0; index < 2; index++) begin
      next_pair();
      resident_k0();
      tb.u_mem.inject_write_error_once(addr_of(row_k1), AXI_SLVERR);
      tb.update(Tenant, Tenant, row_k1, random_payload(1'b0));
      tb.wait_idle(5000, "rejected update");
      // The lookup may be served from the write-back entry before the W beats leave
      ref_model.maybe_poison_key(key_of(row_k1), 1'b1);
      tb.lookup(Tenant, Tenant, row_k1, index * 50);
      tb.wait_idle(5000, "held lookup");
      ref_model.maybe_poison_key(key_of(row_k1), 1'b0);
      repeat (500) @(posedge tb.clk);
      ref_model.poison_key(key_of(row_k1), 1'b1);
      tb.lookup(Tenant, Tenant, row_k1);
      tb.update(Tenant, Tenant, row_k1, random_payload(1'b0));
      tb.wait_idle(5000, "poisoned key");
      tb.u_apb.poison_clear(Tenant, 1'b0, 200000);
      ref_model.poison_key(key_of(row_k1), 1'b0);
      ref_model.forget_row(addr_of(row_k1));
      tb.lookup(Tenant, Tenant, row_k1);
      tb.wait_idle(5000, "after the clear");
    end

    // top_poison_clear_clean_copy
    $display("tb_model_cases: clear of a poisoned key with a clean copy resident");
    for (int index = 0; index < 2; index++) begin
      next_pair();
      tb.update(Tenant, Tenant, row_k1, random_payload(1'b0));
      tb.wait_idle(5000, "dirty K1");
      tb.u_mem.inject_write_error_once(addr_of(row_k1), AXI_SLVERR);
      tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, Tenant, Tenant, 100000);
      tb.u_apb.poison_clear(Tenant, 1'b0, 200000);
      ref_model.forget_row(addr_of(row_k1));
      tb.lookup(Tenant, Tenant, row_k1);
      tb.wait_idle(5000, "lookup after the clear");
      tb.lookup(Tenant, Tenant, row_k0);
      tb.lookup(Tenant, Tenant, row_k0);
      tb.wait_idle(5000, "evicting K1");
      tb.lookup(Tenant, Tenant, row_k1);
      tb.wait_idle(5000, "lookup after eviction");
    end

    // top_flush_update_flush
    $display("tb_model_cases: flush, update, flush, evict");
    for (int index = 0; index < 2; index++) begin
      next_pair();
      tb.update(Tenant, Tenant, row_k0, random_payload(1'b0));
      tb.wait_idle(5000, "dirty K0");
      tb.u_apb.maintain(MAINT_FLUSH, SCOPE_TABLE, Tenant, Tenant, 100000);
      tb.update(Tenant, Tenant, row_k0, random_payload(1'b0));
      tb.wait_idle(5000, "second update");
      tb.lookup(Tenant, Tenant, row_k1);
      tb.lookup(Tenant, Tenant, row_k1);
      tb.wait_idle(5000, "evicting K0");
      tb.lookup(Tenant, Tenant, row_k0);
      tb.wait_idle(5000, "lookup of K0");
    end

    // top_lookup_at_retirement: one AR for K0 whatever the second lookup's timing
    $display("tb_model_cases: second lookup around the retirement");
    tb.u_mem.read_latency_min = 100;
    tb.u_mem.read_latency_max = 100;
    for (int delay = 96; delay <= 136; delay += 2) begin
      longint unsigned reads_before;
      next_pair();
      reads_before = tb.u_mem.read_bursts;
      tb.lookup(Tenant, Tenant, row_k0);
      tb.lookup(Tenant, Tenant, row_k0, delay);
      tb.wait_idle(5000, "lookups around retirement");
      if (tb.u_mem.read_bursts - reads_before != 1) begin
        fail($sformatf("tb_model_cases: %0d reads of K0 for lookups %0d cycles apart",
                       tb.u_mem.read_bursts - reads_before, delay));
      end
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
