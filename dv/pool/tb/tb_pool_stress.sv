// Random bags under backpressure, errors, and format and tenant writes

module tb_pool_stress;

  import bzt_pkg::*;
  import bzt_pool_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_pool_ref_pkg::*;

  `BZT_POOL_HARNESS

  localparam int NumTablesUsed = 12;
  localparam int RowsPerTable = 96;

  int total_bags = 700;
  int bags_pushed;
  bit frozen[NumTables];
  bit feeding;
  int format_writes;
  int tenant_changes;
  int tenant_refusals;

  // A table of the given format that no format write holds, or -1
  function automatic int pick_table(input format_e format);
    int candidates[$];
    for (int table_id = 0; table_id < NumTablesUsed; table_id++) begin
      if (!frozen[table_id] && format_e'(tb.format_mirror[table_id]) == format)
        candidates.push_back(table_id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  function automatic int entry_gap();
    return $urandom_range(0, 99) < 85 ? 0 : $urandom_range(1, 12);
  endfunction

  function automatic int grad_gap();
    int draw;
    draw = $urandom_range(0, 99);
    if (draw < 70) return 0;
    if (draw < 92) return $urandom_range(1, 40);
    return $urandom_range(100, 600);
  endfunction

  // One random bag, with empty entries, refused entries and repeated rows
  task automatic push_bag();
    direction_e direction;
    format_e format;
    int size, size_class, first_table, bag_id;
    bag_id = 16'h8000 + bags_pushed;
    direction = tb.Training && $urandom_range(0, 99) < 45 ? DIR_BACKWARD : DIR_FORWARD;
    format = format_e'($urandom_range(0, 1));
    first_table = pick_table(format);
    if (first_table < 0) begin
      format = format_e'(!format);
      first_table = pick_table(format);
    end
    size_class = $urandom_range(0, 19);
    case (size_class)
      0: size = 0;
      1, 2, 3, 4: size = $urandom_range(9, 40);
      5: size = $urandom_range(41, 80);
      default: size = $urandom_range(1, 8);
    endcase
    if (direction == DIR_BACKWARD) tb.send_grad(tb.random_row(1'b1), grad_gap());

    // An empty bag is one empty entry
    if (size == 0) begin
      tb.send_entry(tb.make_entry(first_table, '0, '0, direction, 1'b1, bag_id), 1'b1, entry_gap());
      bags_pushed++;
      return;
    end

    for (int index = 0; index < size; index++) begin
      int table_id, choice;
      direction_e entry_direction;
      bit empty;
      table_id = index == 0 ? first_table : pick_table(format);
      entry_direction = direction;
      empty = 1'b0;
      choice = $urandom_range(0, 99);
      if (index > 0 && choice < 3) begin
        empty = 1'b1;
      end else if (index > 0 && choice < 5 && tb.Training) begin
        entry_direction = direction_e'(!direction);
      end else if (index > 0 && choice < 8 && pick_table(format_e'(!format)) >= 0) begin
        table_id = pick_table(format_e'(!format));
      end else if (!tb.Training && choice >= 98) begin
        entry_direction = DIR_BACKWARD;
      end
      if (table_id < 0) table_id = first_table;
      tb.send_entry(tb.make_entry(
                    table_id,
                    row_t'($urandom_range(
                        0, RowsPerTable - 1
                    )),
                    tb.random_weight(
                        1'b1
                    ),
                    entry_direction,
                    empty,
                    bag_id
                    ), index == size - 1, entry_gap());
    end
    bags_pushed++;
  endtask

  // Keep the index queue short, so that format writes take effect soon after they are made
  task automatic feeder();
    while (bags_pushed < total_bags) begin
      if (feeding && tb.idx_items.size() < 24) push_bag();
      else @(posedge tb.clk);
    end
  endtask

  // Flip the format of a table once no queued or recent entry names it
  task automatic format_write();
    int table_id, waited;
    longint unsigned target;
    table_id = $urandom_range(0, NumTablesUsed - 1);
    frozen[table_id] = 1'b1;
    target = tb.idx_taken_count + tb.idx_items.size() + IntakeDepth + 8;
    waited = 0;
    while (tb.idx_taken_count < target && waited < 3000) begin
      @(posedge tb.clk);
      waited++;
    end

    // Traffic stalled: wait until no entry naming the table can be in the engine
    while (tb.idx_taken_count < target && (tb.idx_items.size() > 0 || pool_ref.busy()))
      @(posedge tb.clk);
    tb.set_format(table_id, format_e'(!tb.format_mirror[table_id]));
    format_writes++;
    frozen[table_id] = 1'b0;
  endtask

  // Conditions change under traffic
  task automatic disturb();
    int disturbance;
    disturbance = $urandom_range(0, 10);
    repeat ($urandom_range(1000, 4000)) @(posedge tb.clk);
    case (disturbance)
      0, 1: begin
        tb.out_ready_percent = $urandom_range(20, 100);
        tb.u_server.req_ready_percent = $urandom_range(30, 100);
        tb.u_server.pay_ready_percent = $urandom_range(30, 100);
      end
      2: begin
        if ($urandom_range(0, 1)) begin
          tb.u_server.latency_min = 20;
          tb.u_server.latency_max = 400;
        end else begin
          tb.u_server.latency_min = $urandom_range(20, 400);
          tb.u_server.latency_max = tb.u_server.latency_min;
        end
        tb.u_server.credit_delay_max = $urandom_range(3, 30);
        tb.u_server.issue_gap = $urandom_range(1, 4);
      end
      3, 4, 5: format_write();
      6: begin
        bit taken;
        tb.tenant_write($urandom_range(0, tb.NumTenants - 1), taken);
        if (!taken) tenant_refusals++;
      end
      7: begin
        tb.set_tenant($urandom_range(0, tb.NumTenants - 1));
        tenant_changes++;
      end
      8: begin
        tb.idx_valid_percent  = $urandom_range(30, 100);
        tb.grad_valid_percent = $urandom_range(20, 100);
      end
      9: begin
        // A short phase of heavy backpressure on the output or the payload port
        if ($urandom_range(0, 1)) tb.out_ready_percent = $urandom_range(1, 10);
        else tb.u_server.pay_ready_percent = $urandom_range(1, 10);
        repeat ($urandom_range(500, 3000)) @(posedge tb.clk);
        tb.out_ready_percent = $urandom_range(50, 100);
        tb.u_server.pay_ready_percent = $urandom_range(50, 100);
      end
      default: begin
        // Pause the index source, so that gradient rows run ahead
        feeding = 1'b0;
        repeat ($urandom_range(200, 1500)) @(posedge tb.clk);
        feeding = 1'b1;
      end
    endcase
  endtask

  // ERR_COUNT never runs ahead of the model, which counts every event no later than the engine does
  task automatic watch_errors();
    logic [31:0] count, status;
    int reported;
    reported = 0;
    while (bags_pushed < total_bags) begin
      repeat (200) @(posedge tb.clk);
      tb.reg_read(PoolRegErrCount, count);
      tb.reg_read(PoolRegStatus, status);
      if (status[15:8] > tb.NumSlots || status[23:16] > tb.ReqCredits || status[27:24] > tb.PayCredits ||
          status[30:28] > GradRows || (status[0] && (status[15:8] != 0 || status[23:16] != tb.ReqCredits ||
                                                      status[27:24] != (tb.Training ? tb.PayCredits : 0)))) begin
        fail($sformatf("tb_pool_stress: STATUS %h out of its bounds at cycle %0d", status, cycle));
      end
      if (longint'(count) > pool_ref.count_errors && reported < 3) begin
        reported++;
        fail($sformatf(
             "tb_pool_stress: ERR_COUNT reads %0d at cycle %0d, the model counted %0d events",
             count,
             cycle,
             pool_ref.count_errors
             ));
        for (
            int index = pool_ref.error_events.size() - 4;
            index < pool_ref.error_events.size();
            index++
        ) begin
          if (index >= 0) begin
            $display(
                "tb_pool_stress: model event %0d: code %0d tag %0d table %0d row %0d bag id %h",
                index, pool_ref.error_events[index].code, pool_ref.error_events[index].tag,
                pool_ref.error_events[index].table_id, pool_ref.error_events[index].row,
                pool_ref.error_events[index].bag_id);
          end
        end
      end
    end
  endtask

  initial begin
    logic [63:0] formats;
    int value;
    tb.start("tb_pool_stress", 4_000_000);
    if ($value$plusargs("bags=%d", value)) total_bags = value;
    formats = {$urandom(), $urandom()};
    tb.set_formats(formats);
    tb.u_server.latency_min = 20;
    tb.u_server.latency_max = 400;
    tb.u_server.credit_delay_max = 12;
    tb.u_server.issue_gap = $urandom_range(1, 4);
    tb.u_server.req_ready_percent = $urandom_range(50, 100);
    tb.u_server.pay_ready_percent = $urandom_range(50, 100);
    tb.u_server.poison_percent = 2;
    tb.u_server.decerr_percent = 2;
    tb.u_server.inject_percent = 2;
    tb.out_ready_percent = $urandom_range(30, 100);
    tb.idx_valid_percent = $urandom_range(60, 100);
    tb.grad_valid_percent = $urandom_range(40, 100);
    tb.set_tenant($urandom_range(0, tb.NumTenants - 1));
    $display("tb_pool_stress: %0d bags, formats %h, tenant %0d", total_bags, formats,
             pool_ref.tenant);

    feeding = 1'b1;
    fork
      feeder();
      watch_errors();
      begin
        while (bags_pushed < total_bags) disturb();
      end
      begin
        while (bags_pushed < total_bags) begin
          repeat (20000) @(posedge tb.clk);
          $display("tb_pool_stress: cycle %0d, %0d bags pushed, %0d checked", cycle, bags_pushed,
                   pool_ref.bags_checked);
        end
      end
    join

    tb.out_ready_percent = 100;
    tb.wait_quiet(1_000_000, "stress traffic");
    $display("tb_pool_stress: %0d format writes, %0d tenant changes, %0d tenant writes refused",
             format_writes, tenant_changes, tenant_refusals);
    tb.check_counters("end");
    tb.check_log_among("end");
    tb.check_idle_status("end");
    tb.finish();
  end

endmodule
