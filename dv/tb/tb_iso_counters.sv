// STALLS against its definition, and counters read and cleared under traffic

module tb_iso_counters;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

`include "bzt_iso_common.svh"

  localparam int Tenant = 0;
  localparam int Other = 1;
  localparam int TableRows = 4096;
  localparam int HotRows = 32;
  localparam int HoldCycles = 500;

  longint unsigned last_payload_cycle;

  // Last payload beat of the tenant
  always @(posedge tb.clk) begin
    if (tb.pay_tvalid && tb.pay_tready && int'(tb.pay_tid) == Tenant && tb.pay_tlast) last_payload_cycle = cycle;
  end

  typedef enum int {
    KIND_HIT,
    KIND_MISS,
    KIND_DECERR
  } kind_e;

  function automatic kind_e kind_of(input logic [AddrW-1:0] addr, input bit miss);
    longint unsigned row;
    row = (addr - tb.table_base(Tenant)) >> 8;
    if (row >= TableRows) return KIND_DECERR;
    return miss ? KIND_MISS : KIND_HIT;
  endfunction

  // A counter cleared between cycles start and finish must end between the events surely after the
  // clear and the events not surely before it
  task automatic check_cleared(input string name, input counter_e counter, input kind_e kind,
                               input longint unsigned start, input longint unsigned finish);
    logic [31:0] value;
    int low, high;
    tb.u_apb.read_counter(Tenant, counter, value);
    low = 0;
    high = 0;
    foreach (monitor.samples[Tenant][index]) begin
      if (kind_of(monitor.samples[Tenant][index].addr, monitor.samples[Tenant][index].miss) == kind) begin
        if (monitor.samples[Tenant][index].accept_cycle > finish) low++;
        if (monitor.samples[Tenant][index].first_cycle >= start) high++;
      end
    end
    $display("tb_iso_counters: %s cleared under traffic, reads %0d, allowed %0d to %0d", name, value, low, high);
    if (int'(value) < low || int'(value) > high) begin
      fail($sformatf("tb_iso_counters: %s reads %0d after its clear, allowed %0d to %0d", name, value, low, high));
    end
  endtask

  initial begin
    logic [31:0] stalls_before, stalls_after, value, previous;
    longint unsigned accept, hold, clear_start[3], clear_finish[3];
    counters_t earlier[2], later[2];
    row_t fresh;

    tb.start("tb_iso_counters", 2_000_000);
    tb.hosts_default();
    tb.default_tables(TableRows);
    for (int row = 0; row < HotRows; row++) begin
      tb.lookup(Tenant, Tenant, row_t'(row));
      tb.lookup(Other, Other, row_t'(row));
    end
    tb.wait_idle(50000, "warm-up");

    $display("tb_iso_counters: an update whose payload is held %0d cycles", HoldCycles);
    host_cfg[Tenant].payload_percent = 0;
    tb.u_apb.read_counter(Tenant, CTR_STALL, stalls_before);
    tb.update(Tenant, Tenant, row_t'(1), random_payload(1'b0));
    while (!(tb.req_valid && int'(tb.req_tenant) == Tenant)) @(posedge tb.clk);
    accept = cycle;
    repeat (HoldCycles) @(posedge tb.clk);
    host_cfg[Tenant].payload_percent = 100;
    wait_tenant(Tenant, 5000, "held update");
    tb.u_apb.read_counter(Tenant, CTR_STALL, stalls_after);
    hold = last_payload_cycle - accept;
    $display("MEASURE counters_stalls_held=%0d payload_after=%0d", stalls_after - stalls_before, hold);
    if (stalls_after - stalls_before < hold - 1 || stalls_after - stalls_before > hold + 4) begin
      fail($sformatf("tb_iso_counters: STALLS rose by %0d over a payload %0d cycles after its request",
                     stalls_after - stalls_before, hold));
    end

    $display("tb_iso_counters: two tenants' hit streams, whose heads only wait for slots and the round robin");
    read_counters(Tenant, earlier[0]);
    read_counters(Other, earlier[1]);
    for (int index = 0; index < 2000; index++) begin
      tb.lookup(Tenant, Tenant, row_t'(index % HotRows));
      tb.lookup(Other, Other, row_t'((index * 5) % HotRows));
    end
    tb.wait_idle(100000, "hit streams");
    read_counters(Tenant, later[0]);
    read_counters(Other, later[1]);
    check_counters("hit streams", Tenant, earlier[0], later[0], '{2000, 0, 0, 0, 0, 0, 0});
    check_counters("hit streams", Other, earlier[1], later[1], '{2000, 0, 0, 0, 0, 0, 0});

    $display("tb_iso_counters: counters read and cleared under a mix of hits, misses and decode errors");
    monitor.clear_samples();
    fresh = row_t'(HotRows);
    for (int index = 0; index < 3000; index++) begin
      case ($urandom_range(0, 2))
        0: tb.lookup(Tenant, Tenant, row_t'($urandom_range(0, HotRows - 1)));
        1: begin
          tb.lookup(Tenant, Tenant, fresh);
          fresh++;
        end
        default: tb.lookup(Tenant, Tenant, row_t'(TableRows + $urandom_range(0, 1000)));
      endcase
    end
    previous = 0;
    for (int step = 0; step < 30; step++) begin
      repeat (200) @(posedge tb.clk);
      if (step == 10 || step == 15 || step == 20) begin
        int which;
        counter_e counter;
        which = (step - 10) / 5;
        counter = which == 0 ? CTR_HIT : which == 1 ? CTR_MISS : CTR_DECERR;
        clear_start[which] = cycle;
        tb.u_apb.write(tb.u_apb.counter_reg(Tenant, counter), 32'h1234_5678);
        clear_finish[which] = cycle;
        if (which == 0) previous = 0;
      end
      tb.u_apb.read_counter(Tenant, CTR_HIT, value);
      if (value < previous) fail($sformatf("tb_iso_counters: HITS went from %0d to %0d under traffic", previous, value));
      previous = value;
    end
    wait_tenant(Tenant, 200000, "mixed traffic");
    repeat (64) @(posedge tb.clk);
    check_cleared("HITS", CTR_HIT, KIND_HIT, clear_start[0], clear_finish[0]);
    check_cleared("MISSES", CTR_MISS, KIND_MISS, clear_start[1], clear_finish[1]);
    check_cleared("DECERRS", CTR_DECERR, KIND_DECERR, clear_start[2], clear_finish[2]);

    tb.flush_and_check(MAINT_FLUSH, "flush after the counter checks");
    tb.finish();
  end

endmodule
