// Replay rate of misses with eight merged waiters each, half of them updates

module tb_perf_merge_miss;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int Tenants = 1;
  localparam int Groups = 384;
  localparam int Waiters = 8;
  localparam longint unsigned FirstRow = 1 << 12;

  `BZT_HARNESS

  typedef struct {
    int              responses;
    longint unsigned first_response;
    longint unsigned last_response;
    longint unsigned last_r;
  } group_t;

  bit              measuring;
  longint unsigned measured_cycles;
  longint unsigned responses;
  longint unsigned first_accept_cycle;
  longint unsigned last_response_cycle;
  int              row_of_tag      [Tenants][128];
  group_t          groups          [Tenants * Groups];
  int              group_of_ar     [int];

  function automatic int group_index(input int tenant, input longint unsigned row);
    return tenant * Groups + int'(row - FirstRow);
  endfunction

  // Follow each request, its fill and its response at the ports
  always @(posedge tb.clk) begin
    if (measuring) begin
      measured_cycles++;
      if (tb.req_valid && int'(tb.req_tenant) < Tenants) begin
        if (first_accept_cycle == 0) first_accept_cycle = cycle;
        row_of_tag[tb.req_tenant][tb.req_tag] = int'(tb.req_row);
      end
      if (tb.arvalid && tb.arready) begin
        longint unsigned row;
        int tenant;
        tenant = int'((tb.araddr - tb.table_base(0)) / 40'h0_1000_0000);
        row = (tb.araddr - tb.table_base(tenant)) / 256;
        group_of_ar[int'(tb.arid)] = group_index(tenant, row);
      end
      if (tb.rvalid && tb.rready && tb.rlast && group_of_ar.exists(int'(tb.rid))) begin
        groups[group_of_ar[int'(tb.rid)]].last_r = cycle;
      end
      if (tb.rsp_tvalid && tb.rsp_tready && tb.rsp_tlast && int'(tb.rsp_tid) < Tenants) begin
        rsp_user_t user;
        int index;
        user = rsp_user_t'(tb.rsp_tuser);
        index = group_index(int'(tb.rsp_tid), row_t'(row_of_tag[tb.rsp_tid][user.tag]));
        if (groups[index].responses == 0) groups[index].first_response = cycle;
        groups[index].last_response = cycle;
        groups[index].responses++;
        responses++;
        last_response_cycle = cycle;
      end
    end
  end

  initial begin
    real waiter_cycles, replay_cycles, response_rate;
    int  counted;

    tb.setup("tb_perf_merge_miss", 400_000, 1 << 20);
    tb.fixed_memory(150, 1'b0, 1'b0);
    for (int index = 0; index < Tenants * Groups; index++) groups[index] = '{0, 0, 0, 0};

    // Give the idle tenants no reserved response rows, so that the rows do not limit the stream
    for (int tenant = Tenants; tenant < tb.NumTenants; tenant++) begin
      tb.u_apb.write(tb.u_apb.tenant_reg(tenant, RegTenantRspQuota), {16'h0, 8'(tb.NumRespRows), 8'h0});
    end

    // Eight requests a row, updates and lookups taking turns, the first an
    // update on even rows and a lookup on odd rows. The memory latency is
    // longer than the time the eight take to issue, so every one merges.
    measuring = 1'b1;
    $display("tb_perf_merge_miss: %0d misses over %0d tenants, %0d waiters each", Tenants * Groups, Tenants,
             Waiters);
    for (int group = 0; group < Groups; group++) begin
      for (int waiter = 0; waiter < Waiters; waiter++) begin
        for (int tenant = 0; tenant < Tenants; tenant++) begin
          row_t row;
          row = row_t'(FirstRow + longint'(group));
          if ((waiter + group) % 2 == 0) tb.update(tenant, tenant, row, random_payload(1'b0));
          else tb.lookup(tenant, tenant, row);
        end
      end
    end
    tb.wait_idle(300000, "merge stream");
    measuring = 1'b0;

    // Cycles between the responses of one row, and from its last R beat to its last response
    waiter_cycles = 0.0;
    replay_cycles = 0.0;
    counted = 0;
    foreach (groups[index]) begin
      if (groups[index].responses != Waiters) begin
        fail($sformatf("tb_perf_merge_miss: row %0d answered %0d of %0d requests", index,
                       groups[index].responses, Waiters));
      end else if (groups[index].last_r != 0) begin
        waiter_cycles += real'(groups[index].last_response - groups[index].first_response) / (Waiters - 1);
        replay_cycles += real'(groups[index].last_response - groups[index].last_r);
        counted++;
      end
    end
    if (counted == 0) fail("tb_perf_merge_miss: no row was read");
    else begin
      waiter_cycles /= counted;
      replay_cycles /= counted;
    end
    response_rate = real'(responses) / real'(last_response_cycle - first_accept_cycle + 1);
    $display("tb_perf_merge_miss: %0d reads, %0d responses over %0d cycles, %0d rows measured",
             tb.u_mem.read_bursts, responses, last_response_cycle - first_accept_cycle + 1, counted);
    $display("MEASURE merge_cycles_per_waiter=%0.2f", waiter_cycles);
    $display("MEASURE merge_last_r_to_last_response_cycles=%0.1f", replay_cycles);
    $display("MEASURE merge_response_rate=%0.4f limit=0.25", response_rate);
    if (tb.u_mem.read_bursts != Tenants * Groups) begin
      fail($sformatf("tb_perf_merge_miss: %0d reads for %0d rows, so not every request merged",
                     tb.u_mem.read_bursts, Tenants * Groups));
    end

    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
