// Stray responses cut short by a tenant change

module tb_pool_tenant_cut;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam logic [63:0] Formats = 64'h0000_0000_0000_00F0;

  typedef enum int {
    CUT_NEVER_ENDS,
    CUT_ENDS_AFTER,
    NEW_TENANT_ACROSS,
    BOTH_ACROSS,
    OLD_CREDITS
  } cut_case_e;

  int cases_run[5];

  // Beats first to first + count - 1 of a lookup response of four beats, each held until taken
  task automatic stray(input int tenant, input slot_id_t tag, input int first, input int count);
    for (int beat = first; beat < first + count; beat++) begin
      tb.u_server.raw_beats.push_back('{
          tenant: tenant_t'(tenant),
          user: '{tag: tag, opcode: OP_LOOKUP, status: status_e'($urandom_range(0, 3))},
          last: beat == BeatsPerRow - 1,
          data: {$urandom(), $urandom(), $urandom(), $urandom()},
          hold: 1'b1
      });
    end
  endtask

  task automatic wait_strays();
    while (tb.u_server.raw_beats.size() > 0 || tb.u_server.raw_sending) @(posedge tb.clk);
    repeat (4) @(posedge tb.clk);
  endtask

  // Bags over tables 0 to 7, tables 4 to 7 in BF16
  task automatic traffic(input int bags, input int bag_base);
    for (int bag = 0; bag < bags; bag++) begin
      direction_e direction;
      int size, table_id;
      direction = tb.Training && $urandom_range(0, 1) ? DIR_BACKWARD : DIR_FORWARD;
      size = $urandom_range(1, 12);
      table_id = $urandom_range(0, 7);
      if (direction == DIR_BACKWARD) tb.send_grad(tb.random_row(1'b0), $urandom_range(0, 10));
      for (int index = 0; index < size; index++) begin
        tb.send_entry(tb.make_entry((table_id & 4) | $urandom_range(0, 3),
                                    row_t'($urandom_range(0, 60)), tb.random_weight(1'b0),
                                    direction, 1'b0, bag_base + bag), index == size - 1);
      end
    end
  endtask

  // One tenant change from old to new with stray beats around it, then traffic of the new tenant
  task automatic change(input int round, input cut_case_e kind, input int old_tenant, input int new_tenant);
    slot_id_t old_tag, new_tag;
    bit taken;
    old_tag = slot_id_t'($urandom_range(0, tb.NumSlots - 1));
    new_tag = slot_id_t'($urandom_range(0, tb.NumSlots - 1));
    $display("tb_pool_tenant_cut: round %0d, %s, tenant %0d to %0d, tags %0d and %0d", round,
             kind.name(), old_tenant, new_tenant, old_tag, new_tag);

    // Stop intake and let the old tenant's traffic finish
    tb.wait_quiet(400000, $sformatf("traffic before round %0d", round));
    tb.enable(1'b0);
    tb.wait_status_idle(10000);
    tb.clear_errors();

    // Beats before the change. A first beat of the engine's tenant names no waiting slot, so the
    // response is dropped for its tag.
    case (kind)
      CUT_NEVER_ENDS, CUT_ENDS_AFTER: begin
        stray(old_tenant, old_tag, 0, 2);
        pool_ref.error_event(POOL_ERR_RSP_TAG, old_tag, '0, '0, '0);
      end
      NEW_TENANT_ACROSS: stray(new_tenant, new_tag, 0, 2);
      BOTH_ACROSS: begin
        stray(old_tenant, old_tag, 0, 2);
        stray(new_tenant, new_tag, 0, 1);
        pool_ref.error_event(POOL_ERR_RSP_TAG, old_tag, '0, '0, '0);
      end
      default: ;
    endcase
    wait_strays();

    tb.tenant_write(new_tenant, taken);
    if (!taken) fail($sformatf("tb_pool_tenant_cut: TENANT write of %0d refused while idle", new_tenant));
    tb.reg_expect(PoolRegTenant, 32'(new_tenant));

    // Beats after the change. A beat of the new tenant after it starts a new response, which is
    // dropped for its tag up to its last beat.
    case (kind)
      CUT_ENDS_AFTER: stray(old_tenant, old_tag, 2, 2);
      NEW_TENANT_ACROSS: begin
        stray(new_tenant, new_tag, 2, 2);
        pool_ref.error_event(POOL_ERR_RSP_TAG, new_tag, '0, '0, '0);
      end
      BOTH_ACROSS: begin
        stray(old_tenant, old_tag, 2, 1);
        stray(new_tenant, new_tag, 1, 3);
        stray(old_tenant, old_tag, 3, 1);
        pool_ref.error_event(POOL_ERR_RSP_TAG, new_tag, '0, '0, '0);
      end
      OLD_CREDITS: begin
        // Credit pulses of the old tenant are not counted after the change
        repeat (3) begin
          @(negedge tb.clk);
          tb.u_server.req_credit_o[old_tenant] = 1'b1;
          if (tb.Training) tb.u_server.pay_credit_o[old_tenant] = 1'b1;
        end
      end
      default: ;
    endcase
    wait_strays();

    // The log holds the events, the engine is idle with every credit, and the new tenant's traffic
    // is answered
    tb.check_log_model($sformatf("round %0d strays", round));
    tb.check_idle_status($sformatf("round %0d", round));
    tb.enable(1'b1);
    traffic(30, 16'h1000 * (round + 1));
    tb.wait_quiet(400000, $sformatf("traffic of tenant %0d", new_tenant));
    tb.check_counters($sformatf("round %0d", round));
    tb.check_log_model($sformatf("round %0d", round));
    cases_run[kind]++;
  endtask

  initial begin
    int tenant, next;
    tb.start("tb_pool_tenant_cut", 4_000_000);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 60;
    tb.u_server.req_ready_percent = 90;
    tb.u_server.pay_ready_percent = 90;
    tb.out_ready_percent = 90;
    tb.set_formats(Formats);
    tenant = $urandom_range(0, tb.NumTenants - 1);
    tb.set_tenant(tenant);
    traffic(20, 16'h0100);

    for (int round = 0; round < 15; round++) begin
      next = (tenant + $urandom_range(1, tb.NumTenants - 1)) % tb.NumTenants;
      change(round, cut_case_e'(round % 5), tenant, next);
      tenant = next;
    end

    $display("tb_pool_tenant_cut: rounds never ending %0d, ending after %0d, new tenant across %0d, both across %0d, old credits %0d",
             cases_run[CUT_NEVER_ENDS], cases_run[CUT_ENDS_AFTER], cases_run[NEW_TENANT_ACROSS],
             cases_run[BOTH_ACROSS], cases_run[OLD_CREDITS]);
    tb.check_idle_status("end");
    tb.finish();
  end

endmodule
