// Accesses in the first cycle after a reset in mid-traffic

module tb_pool_first_cycle;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam logic [63:0] Formats = 64'h0000_0000_0000_00F0;

  typedef enum int {
    APB_NONE,
    APB_READ_STATUS,
    APB_WRITE_FORMAT,
    APB_WRITE_ENABLE,
    APB_WRITE_TENANT
  } apb_case_e;

  typedef enum int {
    RSP_NONE,
    RSP_WITHDRAWN,
    RSP_STRAY,
    RSP_OTHER_TENANT
  } rsp_case_e;

  typedef enum int {
    CREDIT_NONE,
    CREDIT_OTHER_TENANTS,
    CREDIT_OWN_TENANT
  } credit_case_e;

  typedef enum int {
    POINT_RESPONSE,
    POINT_PAYLOAD,
    POINT_OUTPUT_STOPPED,
    POINT_GRADIENT
  } reset_point_e;

  // What each round offers in the first cycle after reset
  typedef struct {
    apb_case_e    apb;
    bit           index;
    bit           gradient;
    rsp_case_e    response;
    credit_case_e credit;
  } round_t;

  round_t rounds[$];
  int reset_points[4];
  int rounds_run;

  // ---------------------------------------------------------------------------
  // First three cycles after each reset, sampled at the ports
  // ---------------------------------------------------------------------------

  bit watching;
  int since_reset;
  bit apb_setup_first, apb_wait_second, apb_access_third;
  bit index_offered_first, index_taken_early;
  bit grad_offered_first, grad_taken_second;
  bit rsp_offered_first, rsp_taken_first, rsp_valid_second, rsp_taken_second;
  logic [MaxTenants-1:0] req_credit_first, pay_credit_first, credit_second;

  always @(posedge tb.clk) begin
    since_reset = tb.rst_n ? since_reset + 1 : 0;
    if (watching && tb.rst_n) begin
      case (since_reset)
        1: begin
          apb_setup_first = tb.psel && !tb.penable;
          index_offered_first = tb.idx_tvalid && !tb.idx_tready;
          grad_offered_first = tb.grad_tvalid && !tb.grad_tready;
          rsp_offered_first = tb.rsp_tvalid;
          rsp_taken_first = tb.rsp_tvalid && tb.rsp_tready;
          req_credit_first = tb.req_credit;
          pay_credit_first = tb.Training ? tb.pay_credit : '0;
        end
        2: begin
          apb_wait_second = tb.psel && tb.penable && !tb.pready;
          grad_taken_second = tb.grad_tvalid && tb.grad_tready;
          rsp_valid_second = tb.rsp_tvalid;
          rsp_taken_second = tb.rsp_tvalid && tb.rsp_tready;
          credit_second = tb.req_credit | (tb.Training ? tb.pay_credit : '0);
        end
        3: apb_access_third = tb.psel && tb.penable && tb.pready;
        default: ;
      endcase
      if (since_reset <= 2 && tb.idx_tvalid && tb.idx_tready) index_taken_early = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  // Bags over tables 0 to 7, tables 4 to 7 in BF16 once the formats are written
  task automatic traffic(input int bags, input int bag_base, input bit backward);
    for (int bag = 0; bag < bags; bag++) begin
      direction_e direction;
      int size, table_id;
      direction = backward && tb.Training && $urandom_range(0, 1) ? DIR_BACKWARD : DIR_FORWARD;
      size = $urandom_range(0, 3) == 0 ? $urandom_range(10, 30) : $urandom_range(1, 6);
      table_id = $urandom_range(0, 7);
      if (direction == DIR_BACKWARD) tb.send_grad(tb.random_row(1'b0), $urandom_range(0, 20));
      for (int index = 0; index < size; index++) begin
        pool_entry_t entry;
        entry = tb.make_entry((table_id & 4) | $urandom_range(0, 3), row_t'($urandom_range(0, 40)),
                              tb.random_weight(1'b0), direction, $urandom_range(0, 30) == 0,
                              bag_base + bag);
        tb.send_entry(entry, index == size - 1, $urandom_range(0, 3) == 0 ? $urandom_range(1, 5) : 0);
      end
    end
  endtask

  // A backward bag of five entries over the FP32 tables
  task automatic backward_bag(input int bag_id);
    for (int index = 0; index < 5; index++)
      tb.send_entry(tb.make_entry(index % 4, row_t'(index), tb.random_weight(1'b0), DIR_BACKWARD, 1'b0,
                                  bag_id), index == 4);
  endtask

  // Wait for the state in which the next reset asserts, and say whether it was reached
  task automatic wait_reset_point(input reset_point_e point);
    int waited;
    bit reached;
    waited = 0;
    reached = 1'b0;
    while (!reached && waited < 20000) begin
      @(posedge tb.clk);
      waited++;
      case (point)
        POINT_RESPONSE:
        reached = tb.u_server.sending && !tb.u_server.sending_injected && tb.u_server.current_beat > 0;
        POINT_PAYLOAD: reached = tb.u_server.pay_beat[pool_ref.tenant] != 0;
        POINT_OUTPUT_STOPPED: reached = waited >= 3000;
        default: reached = tb.grad_monitor_beat != 0;
      endcase
    end
    if (reached) reset_points[point]++;
    $display("tb_pool_first_cycle: reset at cycle %0d, %s %sreached, %0d bags open, %0d requests at the row server",
             cycle, point.name(), reached ? "" : "not ", pool_ref.bags.size(), tb.u_server.done.size());
  endtask

  // ---------------------------------------------------------------------------
  // First-cycle stimulus
  // ---------------------------------------------------------------------------

  // A response of four beats, its first beat offered in the first cycle after reset
  task automatic queue_response(input tenant_t tenant, input slot_id_t tag, input bit hold);
    for (int beat = 0; beat < (hold ? BeatsPerRow : 1); beat++) begin
      tb.u_server.raw_beats.push_back('{
          tenant: tenant,
          user: '{tag: tag, opcode: OP_LOOKUP, status: ST_OKAY},
          last: beat == BeatsPerRow - 1,
          data: {$urandom(), $urandom(), $urandom(), $urandom()},
          hold: hold
      });
    end
  endtask

  // The access whose setup cycle is the first cycle after reset. It starts at the clock edge before the
  // release, so its PSEL is seen first at the edge that ends the first cycle.
  task automatic first_apb(input apb_case_e apb, input int tenant, input bit grad_offered);
    logic [31:0] data;
    logic error;
    case (apb)
      APB_READ_STATUS: begin
        tb.u_apb.transfer(1'b0, PoolRegStatus, '0, 4'h0, data, error);
        if (error || (data & (grad_offered ? 32'h8FFF_FFFF : 32'hFFFF_FFFF)) !==
                     {4'h0, tb.Training ? 4'(tb.PayCredits) : 4'h0, 8'(tb.ReqCredits), 15'h0, 1'b1})
          fail($sformatf("tb_pool_first_cycle: STATUS read in the first cycle gave %h, PSLVERR %b", data, error));
      end
      APB_WRITE_FORMAT: begin
        tb.u_apb.transfer(1'b1, PoolRegFormatLo, Formats[31:0], 4'hF, data, error);
        if (error) fail("tb_pool_first_cycle: PSLVERR on a FORMAT_LO write in the first cycle");
      end
      APB_WRITE_ENABLE: begin
        tb.u_apb.transfer(1'b1, PoolRegCtrl, 32'h1, 4'hF, data, error);
        if (error) fail("tb_pool_first_cycle: PSLVERR on a CTRL write in the first cycle");
      end
      APB_WRITE_TENANT: begin
        tb.u_apb.transfer(1'b1, PoolRegTenant, 32'(tenant), 4'hF, data, error);
        if (error) fail("tb_pool_first_cycle: TENANT write in the first cycle refused");
      end
      default: ;
    endcase
  endtask

  // Reset in mid-traffic, then offer what the round names in the first cycle after it
  task automatic run_round(input int round, input round_t spec);
    int other_tenant, new_tenant;
    slot_id_t stray_tag;
    logic [MaxTenants-1:0] credit_bits;
    longint unsigned taken_at_reset;
    bit gradient;
    reset_point_e point;
    logic [31:0] value;

    gradient = spec.gradient && tb.Training;
    point = reset_point_e'(round % 4);
    if (!tb.Training && point inside {POINT_PAYLOAD, POINT_GRADIENT}) point = POINT_RESPONSE;
    $display("tb_pool_first_cycle: round %0d: APB %s, index %0d, gradient %0d, response %s, credit %s",
             round, spec.apb.name(), spec.index, gradient, spec.response.name(), spec.credit.name());

    // Traffic, then reset under it
    traffic(60, 16'h1000 * (round + 1), 1'b1);
    if (point == POINT_OUTPUT_STOPPED) tb.out_ready_percent = 0;
    wait_reset_point(point);
    tb.reset_assert($urandom_range(1, 6));
    tb.out_ready_percent = 70;
    taken_at_reset = tb.idx_taken_count;

    // Entries, a gradient row, a response and credit pulses for the first cycle
    if (gradient) tb.send_grad(tb.random_row(1'b0));
    if (gradient && spec.index) backward_bag(16'h0E00 + round);
    if (spec.index) traffic(6, 16'h0F00 + 16 * round, gradient);
    other_tenant = $urandom_range(1, tb.NumTenants - 1);
    new_tenant = $urandom_range(1, tb.NumTenants - 1);
    stray_tag = slot_id_t'($urandom_range(0, tb.NumSlots - 1));
    case (spec.response)
      RSP_WITHDRAWN: queue_response('0, stray_tag, 1'b0);
      RSP_STRAY: queue_response('0, stray_tag, 1'b1);
      RSP_OTHER_TENANT: queue_response(tenant_t'(other_tenant), stray_tag, 1'b1);
      default: ;
    endcase
    credit_bits = '0;
    if (spec.credit == CREDIT_OWN_TENANT) credit_bits = 1;
    if (spec.credit == CREDIT_OTHER_TENANTS) credit_bits = MaxTenants'((1 << tb.NumTenants) - 2);

    index_taken_early = 1'b0;
    watching = 1'b1;
    fork
      first_apb(spec.apb, new_tenant, gradient);
      begin
        tb.reset_release();
        tb.u_server.present_raw_now();
        tb.u_server.req_credit_o = credit_bits;
        if (tb.Training) tb.u_server.pay_credit_o = credit_bits;
      end
    join
    repeat (4) @(posedge tb.clk);
    watching = 1'b0;

    // What the first cycle offered, and what was taken
    if (spec.apb != APB_NONE && !(apb_setup_first && apb_wait_second && apb_access_third))
      fail($sformatf("tb_pool_first_cycle: APB setup in the first cycle %b, wait in the second %b, access in the third %b",
                     apb_setup_first, apb_wait_second, apb_access_third));
    if (spec.index && !index_offered_first)
      fail("tb_pool_first_cycle: no entry offered and refused in the first cycle");
    if (index_taken_early) fail("tb_pool_first_cycle: an entry was taken in the first two cycles");
    if (gradient && !(grad_offered_first && grad_taken_second))
      fail($sformatf("tb_pool_first_cycle: gradient beat offered in the first cycle %b, taken in the second %b",
                     grad_offered_first, grad_taken_second));
    if (spec.response != RSP_NONE) begin
      if (!rsp_offered_first || rsp_taken_first)
        fail($sformatf("tb_pool_first_cycle: response beat offered in the first cycle %b, taken %b",
                       rsp_offered_first, rsp_taken_first));
      if (spec.response == RSP_WITHDRAWN && rsp_valid_second)
        fail("tb_pool_first_cycle: withdrawn response beat still offered in the second cycle");
      if (spec.response != RSP_WITHDRAWN && !rsp_taken_second)
        fail("tb_pool_first_cycle: held response beat not taken in the second cycle");
    end
    if (req_credit_first !== credit_bits || pay_credit_first !== (tb.Training ? credit_bits : '0) ||
        credit_second !== '0)
      fail($sformatf("tb_pool_first_cycle: credit pulses %b %b in the first cycle, %b in the second",
                     req_credit_first, pay_credit_first, credit_second));

    // A credit pulse of the engine's own tenant in the first cycle returns a
    // credit never spent, which is logged once for the cycle
    if (spec.credit == CREDIT_OWN_TENANT) pool_ref.error_event(POOL_ERR_CREDIT_SURPLUS, '0, '0, '0, '0);

    // A stray response of the engine's tenant is taken in the second cycle and dropped for its tag
    if (spec.response == RSP_STRAY) pool_ref.error_event(POOL_ERR_RSP_TAG, stray_tag, '0, '0, '0);

    // Registers the first access wrote
    case (spec.apb)
      APB_WRITE_FORMAT: begin
        tb.reg_expect(PoolRegFormatLo, Formats[31:0]);
        tb.set_formats(Formats);
      end
      APB_WRITE_TENANT: begin
        tb.reg_expect(PoolRegTenant, 32'(new_tenant));
        pool_ref.tenant = tenant_t'(new_tenant);
      end
      APB_WRITE_ENABLE: tb.reg_expect(PoolRegCtrl, 32'h1);
      default: ;
    endcase

    // Nothing taken before the enable, credits at their start values, and the log as the model says
    if (spec.apb != APB_WRITE_ENABLE) begin
      if (tb.idx_taken_count != taken_at_reset)
        fail("tb_pool_first_cycle: an entry was taken before CTRL.enable was set");
      tb.reg_expect(PoolRegStatus, {
                    4'h0, tb.Training ? 4'(tb.PayCredits) : 4'h0, 8'(tb.ReqCredits), 15'h0, 1'b1},
                    32'h0FFF_FFFF);
    end
    tb.reg_read(PoolRegErrCount, value);
    if (value != 32'(pool_ref.count_errors))
      fail($sformatf("tb_pool_first_cycle: ERR_COUNT %0d after the first cycle, expected %0d", value,
                     pool_ref.count_errors));
    tb.check_log_model("after the first cycle");

    // Traffic after it, checked against the model
    if (spec.apb != APB_WRITE_ENABLE) begin
      if (spec.apb != APB_WRITE_FORMAT) tb.set_formats(Formats);
      tb.enable(1'b1);
    end
    if (gradient && !spec.index) backward_bag(16'h0E00 + round);
    traffic(20, 16'h2000 + 16'h100 * round, 1'b1);
    tb.wait_quiet(400000, $sformatf("traffic after round %0d", round));
    tb.check_counters($sformatf("round %0d", round));
    tb.check_log_model($sformatf("round %0d", round));
    if (spec.apb == APB_WRITE_ENABLE) tb.set_formats(Formats);
    rounds_run++;
  endtask

  function automatic round_t make_round(input apb_case_e apb, input bit index, input bit gradient,
                                        input rsp_case_e response, input credit_case_e credit);
    round_t spec;
    spec.apb = apb;
    spec.index = index;
    spec.gradient = gradient;
    spec.response = response;
    spec.credit = credit;
    return spec;
  endfunction

  initial begin
    tb.start("tb_pool_first_cycle", 6_000_000);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 400;
    tb.u_server.req_ready_percent = 80;
    tb.u_server.pay_ready_percent = 80;
    tb.out_ready_percent = 70;
    tb.set_formats(Formats);
    tb.enable(1'b1);

    // Each access alone, then together. A credit pulse of the engine's own tenant returns a credit that
    // was never spent, a row-server error that is logged, so those rounds run apart, under +own_credit.
    if ($test$plusargs("own_credit")) begin
      rounds.push_back(make_round(APB_NONE, 1'b0, 1'b0, RSP_NONE, CREDIT_OWN_TENANT));
      rounds.push_back(make_round(APB_WRITE_FORMAT, 1'b1, 1'b1, RSP_WITHDRAWN, CREDIT_OWN_TENANT));
      rounds.push_back(make_round(APB_READ_STATUS, 1'b1, 1'b1, RSP_OTHER_TENANT, CREDIT_OWN_TENANT));
    end else begin
      rounds.push_back(make_round(APB_READ_STATUS, 1'b0, 1'b0, RSP_NONE, CREDIT_NONE));
      rounds.push_back(make_round(APB_WRITE_FORMAT, 1'b0, 1'b0, RSP_NONE, CREDIT_NONE));
      rounds.push_back(make_round(APB_WRITE_ENABLE, 1'b0, 1'b0, RSP_NONE, CREDIT_NONE));
      rounds.push_back(make_round(APB_WRITE_TENANT, 1'b0, 1'b0, RSP_NONE, CREDIT_NONE));
      rounds.push_back(make_round(APB_NONE, 1'b1, 1'b0, RSP_NONE, CREDIT_NONE));
      if (tb.Training) rounds.push_back(make_round(APB_NONE, 1'b0, 1'b1, RSP_NONE, CREDIT_NONE));
      rounds.push_back(make_round(APB_NONE, 1'b0, 1'b0, RSP_WITHDRAWN, CREDIT_NONE));
      rounds.push_back(make_round(APB_NONE, 1'b0, 1'b0, RSP_STRAY, CREDIT_NONE));
      rounds.push_back(make_round(APB_NONE, 1'b0, 1'b0, RSP_OTHER_TENANT, CREDIT_NONE));
      rounds.push_back(make_round(APB_NONE, 1'b0, 1'b0, RSP_NONE, CREDIT_OTHER_TENANTS));
      rounds.push_back(make_round(APB_WRITE_ENABLE, 1'b1, 1'b1, RSP_STRAY, CREDIT_OTHER_TENANTS));
      rounds.push_back(make_round(APB_WRITE_FORMAT, 1'b1, 1'b1, RSP_WITHDRAWN, CREDIT_OTHER_TENANTS));
      rounds.push_back(make_round(APB_READ_STATUS, 1'b1, 1'b1, RSP_OTHER_TENANT, CREDIT_OTHER_TENANTS));
    end
    foreach (rounds[round]) run_round(round, rounds[round]);

    $display("tb_pool_first_cycle: %0d rounds, resets with a response under way %0d, between payload beats %0d, output stopped %0d, gradient row half taken %0d",
             rounds_run, reset_points[POINT_RESPONSE], reset_points[POINT_PAYLOAD],
             reset_points[POINT_OUTPUT_STOPPED], reset_points[POINT_GRADIENT]);
    if (rounds.size() > 4 &&
        (reset_points[POINT_RESPONSE] == 0 || reset_points[POINT_OUTPUT_STOPPED] == 0 ||
         (tb.Training && (reset_points[POINT_PAYLOAD] == 0 || reset_points[POINT_GRADIENT] == 0))))
      fail("tb_pool_first_cycle: a planned reset point was never reached");
    tb.check_idle_status("end");
    tb.finish();
  end

endmodule
