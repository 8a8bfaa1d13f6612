// Replay directed test

module tb_mshr_replay;
  import bzt_pkg::*;

  localparam int unsigned NumMshrs = MaxMshrs;
  localparam int unsigned NumRespRows = MaxRespRows;
  localparam int unsigned PoolSlots = 8;
  localparam int unsigned PoolCountW = $clog2(PoolSlots + 1);
  localparam int unsigned PauseCycles = 64;
  localparam int unsigned WatchdogCycles = 2000;
  localparam string Name = "tb_mshr_replay";

  // Cycles from a lookup's last R beat to its completion when every beat was
  // taken on the way in: queue write, egress beat, completion register
  localparam int unsigned TakenLimit = 8;

  // Waiters of another tenant ahead of U's first replayed waiter: one more of
  // each MSHR by the round robin, and two already taken from their lists
  localparam int unsigned OtherWaiters = 3;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic                                append;
  logic                                append_new;
  mshr_id_t                            append_id;
  rid_t                                append_rid;
  opcode_e                             append_opcode;
  logic           [    NumMshrs-1:0] ready;
  logic           [    NumMshrs-1:0] failed;
  format_e        [    NumMshrs-1:0] format_v;
  tenant_t        [    NumMshrs-1:0] tenant_v;
  logic           [    NumMshrs-1:0] busy;
  fill_beat_t                          fill_beat;
  logic                                fill_take;
  fill_rd_t                            rd;
  logic                                rd_grant;
  logic           [    NumBanks-1:0] rd_free;
  data_t                               rd_data;
  fill_beat_t                          result;
  logic           [    NumBanks-1:0] wrote;
  mshr_id_t       [    NumBanks-1:0] wrote_id;
  logic           [  PoolCountW-1:0] pool_free;
  rsp_beat_t                           rsp_beat;
  logic                                rsp_ready;
  pay_rd_t                             pay_rd;
  logic                                pay_ready;
  data_t                               pay_data;
  acc_in_t                             acc_in;
  logic                                acc_ready;
  acc_out_t                            acc_out;
  rsp_done_t                           done;

  always #5 clk = ~clk;

  bzt_mshr_replay #(
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows),
      .Training   (1'b1),
      .PoolSlots  (PoolSlots)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .append_i        (append),
      .append_new_i    (append_new),
      .append_id_i     (append_id),
      .append_rid_i    (append_rid),
      .append_opcode_i (append_opcode),
      .ready_i         (ready),
      .failed_i        (failed),
      .format_i        (format_v),
      .tenant_i        (tenant_v),
      .busy_o          (busy),
      .fill_beat_i     (fill_beat),
      .fill_take_o     (fill_take),
      .rd_o            (rd),
      .rd_grant_i      (rd_grant),
      .rd_free_i       (rd_free),
      .rd_data_i       (rd_data),
      .result_o        (result),
      .wrote_i         (wrote),
      .wrote_id_i      (wrote_id),
      .pool_free_i     (pool_free),
      .rsp_beat_o      (rsp_beat),
      .rsp_beat_ready_i(rsp_ready),
      .pay_rd_o        (pay_rd),
      .pay_rd_ready_i  (pay_ready),
      .pay_data_i      (pay_data),
      .acc_o           (acc_in),
      .acc_ready_i     (acc_ready),
      .acc_i           (acc_out),
      .done_o          (done)
  );

  // ---------------------------------------------------------------------------
  // Model and observation
  // ---------------------------------------------------------------------------

  int          cycle = 0;
  int          errors = 0;
  int          checks = 0;
  int          rid_entry       [NumRespRows];
  bit          rid_live        [NumRespRows];
  bit    [3:0] rid_beats       [NumRespRows];
  bit          rid_done        [NumRespRows];
  status_e     rid_status      [NumRespRows];
  int          rid_done_cyc    [NumRespRows];
  int          order           [NumMshrs][$];
  int          reads           [NumMshrs][NumBanks];
  int          last_r_cyc      [NumMshrs];
  int          ready_cyc       [NumMshrs];
  bit          read_pending;
  fill_rd_t    read_q;

  function automatic data_t row_data(int entry, int beat);
    data_t value;
    for (int word = 0; word < DataW / 32; word++) begin
      value[word*32+:32] = 32'hC0DE_0000 ^ (entry << 8) ^ (beat << 4) ^ word;
    end
    return value;
  endfunction

  task automatic fail(string message);
    $error("%s: cycle %0d: %s", Name, cycle, message);
    errors++;
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // Return fill-buffer data one cycle after each read
  always_ff @(posedge clk) begin
    read_pending <= rd.valid && rd_grant;
    read_q       <= rd;
  end
  assign rd_data = read_pending ? row_data(int'(read_q.mshr_id), int'(read_q.beat)) : '0;

  // Check every beat and completion as the rising edge takes it
  always @(posedge clk) begin
    int rid;
    int entry;
    if (rst_n) begin
      if (rd.valid && rd_grant) begin
        check(ready[rd.mshr_id], $sformatf("read of entry %0d before its fill", rd.mshr_id));
        reads[rd.mshr_id][rd.beat]++;
      end
      if (rsp_beat.valid && rsp_ready) begin
        rid = int'(rsp_beat.rid);
        if (!rid_live[rid] || rid_done[rid] || rid_beats[rid][rsp_beat.beat]) begin
          fail($sformatf("unexpected beat %0d of rid %0d", rsp_beat.beat, rid));
        end else begin
          check(rsp_beat.data == row_data(rid_entry[rid], int'(rsp_beat.beat)), $sformatf(
                "rid %0d beat %0d data differs", rid, rsp_beat.beat));
          rid_beats[rid][rsp_beat.beat] = 1'b1;
        end
      end
      if (done.valid) begin
        rid = int'(done.rid);
        entry = rid_entry[rid];
        if (!rid_live[rid] || rid_done[rid]) begin
          fail($sformatf("unexpected completion of rid %0d", rid));
        end else begin
          check(order[entry].size() != 0 && order[entry][0] == rid, $sformatf(
                "rid %0d completed out of merge order", rid));
          if (order[entry].size() != 0) void'(order[entry].pop_front());
          if (done.status == ST_OKAY) begin
            check(rid_beats[rid] == 4'hF, $sformatf("rid %0d completed without its row", rid));
          end
          rid_done[rid] = 1'b1;
          rid_status[rid] = done.status;
          rid_done_cyc[rid] = cycle;
        end
      end
    end
    cycle <= cycle + 1;
  end

  // Beats reach egress only for a lookup not yet answered
  BeatBeforeDone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_beat.valid |-> rid_live[rsp_beat.rid] && !rid_done[rsp_beat.rid])
  else $error("%s: beat after the completion", Name);

  // No replay reads an entry while its R beats are still arriving
  ReadAfterFill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd.valid |-> ready[rd.mshr_id] || failed[rd.mshr_id])
  else $error("%s: read before the fill", Name);

  // Lookups only, so gradacc and payload reads stay idle
  LookupsOnly :
  assert property (@(posedge clk) disable iff (!rst_n) !acc_in.valid && !pay_rd.valid && !fill_take)
  else $error("%s: update path used", Name);

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------

  task automatic step();
    @(negedge clk);
    append = 1'b0;
    fill_beat = '0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // Append one lookup to an entry, allocating it when first is set
  task automatic add_lookup(int entry, int rid, int tenant, bit first);
    append = 1'b1;
    append_new = first;
    append_id = mshr_id_t'(entry);
    append_rid = rid_t'(rid);
    append_opcode = OP_LOOKUP;
    if (first) begin
      tenant_v[entry] = tenant_t'(tenant);
      order[entry].delete();
      for (int beat = 0; beat < NumBanks; beat++) reads[entry][beat] = 0;
      last_r_cyc[entry] = -1;
      ready_cyc[entry] = -1;
    end
    rid_entry[rid] = entry;
    rid_live[rid] = 1'b1;
    rid_beats[rid] = '0;
    rid_done[rid] = 1'b0;
    rid_done_cyc[rid] = -1;
    order[entry].push_back(rid);
    step();
  endtask

  // Present one R beat in this cycle, then mark the fill once the last is in
  task automatic r_beat(int entry, int beat, bit error);
    fill_beat.valid = 1'b1;
    fill_beat.mshr_id = mshr_id_t'(entry);
    fill_beat.beat = beat_t'(beat);
    fill_beat.data = error ? '1 : row_data(entry, beat);
    fill_beat.error = error;
    last_r_cyc[entry] = cycle;
    step();
    if (error) failed[entry] = 1'b1;
    else if (beat == NumBanks - 1) begin
      ready[entry] = 1'b1;
      ready_cyc[entry] = cycle;
    end
  endtask

  task automatic burst(int entry);
    for (int beat = 0; beat < NumBanks; beat++) r_beat(entry, beat, 1'b0);
  endtask

  // Wait until every entry is idle, then free the entries and rows
  task automatic drain();
    int start = cycle;
    while (busy != '0 || done.valid) begin
      step();
      if (cycle - start > WatchdogCycles) begin
        fail($sformatf("replay did not drain, busy %h", busy));
        $fatal(1, "%s: FAIL with %0d errors", Name, errors);
      end
    end
    wait_cycles(2);
    for (int rid = 0; rid < NumRespRows; rid++) begin
      if (rid_live[rid] && !rid_done[rid]) fail($sformatf("rid %0d never completed", rid));
      rid_live[rid] = 1'b0;
    end
    ready = '0;
    failed = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Tenant V's lookup takes beats 0 to 2 and its burst pauses, while tenant
  // U's four fills arrive back to back or interleaved beat by beat
  task automatic run_paused(bit interleave);
    int entry_v = 5;
    int entries_u[4] = '{20, 21, 22, 23};
    int rid_v = 0;
    $display("%s: paused burst of tenant 1, tenant 0 fills %s", Name,
             interleave ? "interleaved" : "back to back");
    add_lookup(entry_v, rid_v, 1, 1'b1);
    for (int index = 0; index < 4; index++) add_lookup(entries_u[index], 10 + index, 0, 1'b1);
    for (int beat = 0; beat < 3; beat++) r_beat(entry_v, beat, 1'b0);

    if (interleave) begin
      for (int beat = 0; beat < NumBanks; beat++) begin
        foreach (entries_u[index]) r_beat(entries_u[index], beat, 1'b0);
      end
    end else begin
      foreach (entries_u[index]) burst(entries_u[index]);
    end
    wait_cycles(PauseCycles - 16);
    r_beat(entry_v, 3, 1'b0);
    drain();

    foreach (entries_u[index]) begin
      int rid = 10 + index;
      int entry = entries_u[index];
      $display("%s: MEASURE paused_other_done_cycles_after_last_r=%0d limit=%0d", Name,
               rid_done_cyc[rid] - last_r_cyc[entry], TakenLimit);
      check(rid_done_cyc[rid] - last_r_cyc[entry] <= TakenLimit, $sformatf(
            "tenant 0 lookup rid %0d waited %0d cycles behind the paused burst", rid,
            rid_done_cyc[rid] - last_r_cyc[entry]));
      for (int beat = 0; beat < NumBanks; beat++) begin
        check(reads[entry][beat] == 0, $sformatf("entry %0d replayed beat %0d", entry, beat));
      end
    end
    check(rid_done_cyc[rid_v] > last_r_cyc[entry_v], "paused lookup completed before beat 3");
    for (int beat = 0; beat < NumBanks; beat++) begin
      check(reads[entry_v][beat] == 0, $sformatf("paused entry replayed beat %0d", beat));
    end
  endtask

  // Egress stops while three fills arrive, so the queue fills. Each lookup
  // replays only the beats it did not take.
  task automatic run_queue_full();
    int entries[3] = '{30, 31, 32};
    $display("%s: queue full during three fills", Name);
    foreach (entries[index]) add_lookup(entries[index], 20 + index, 0, 1'b1);
    rsp_ready = 1'b0;
    burst(entries[0]);
    for (int beat = 0; beat < 3; beat++) r_beat(entries[1], beat, 1'b0);
    r_beat(entries[2], 0, 1'b0);
    r_beat(entries[1], 3, 1'b0);
    for (int beat = 1; beat < NumBanks; beat++) r_beat(entries[2], beat, 1'b0);
    wait_cycles(4);
    rsp_ready = 1'b1;
    drain();
    for (int beat = 0; beat < NumBanks; beat++) begin
      check(reads[entries[0]][beat] == 0, $sformatf("first fill replayed beat %0d", beat));
      check(reads[entries[1]][beat] == int'(beat == 3), $sformatf(
            "second fill read beat %0d %0d times", beat, reads[entries[1]][beat]));
      check(reads[entries[2]][beat] == int'(beat != 0), $sformatf(
            "third fill read beat %0d %0d times", beat, reads[entries[2]][beat]));
    end
  endtask

  // An R error after two taken beats fails the lookup and its merged waiter
  task automatic run_error_after_beats();
    int entry = 40;
    $display("%s: R error after two taken beats", Name);
    add_lookup(entry, 30, 2, 1'b1);
    add_lookup(entry, 31, 2, 1'b0);
    r_beat(entry, 0, 1'b0);
    r_beat(entry, 1, 1'b0);
    r_beat(entry, 2, 1'b1);
    drain();
    check(rid_status[30] == ST_POISON && rid_status[31] == ST_POISON, "failed fill not POISON");
    check(rid_beats[30] == 4'b0011, $sformatf("lead sent beats %b", rid_beats[30]));
    check(rid_beats[31] == '0, "merged waiter of a failed fill sent beats");
  endtask

  // Tenant V has ten lookups on one MSHR and tenant U two on another. U's
  // merged lookup waits for at most OtherWaiters of V's beyond its time alone.
  task automatic run_two_lists(int entry_v, int entry_u, int offset, int alone, output int delay);
    add_lookup(entry_u, 50, 0, 1'b1);
    add_lookup(entry_u, 51, 0, 1'b0);
    if (offset >= 0) begin
      add_lookup(entry_v, 0, 1, 1'b1);
      for (int index = 1; index < 10; index++) add_lookup(entry_v, index, 1, 1'b0);
      burst(entry_v);
      wait_cycles(offset);
    end
    burst(entry_u);
    drain();
    delay = rid_done_cyc[51] - ready_cyc[entry_u];
    if (offset >= 0) begin
      $display("%s: MEASURE two_lists_entries_%0d_%0d_offset_%0d_delay=%0d alone=%0d limit=%0d",
               Name, entry_v, entry_u, offset, delay, alone, alone + 4 * OtherWaiters);
      check(delay <= alone + 4 * OtherWaiters, $sformatf(
            "tenant 0 waiter waited %0d cycles, %0d alone, offset %0d", delay, alone, offset));
    end
  endtask

  task automatic run_two_lists_sweep();
    int alone;
    int delay;
    int worst;
    int pairs[2][2] = '{'{5, 3}, '{5, 9}};
    $display("%s: two tenants' waiter lists at the replay", Name);
    run_two_lists(0, 3, -1, 0, alone);
    $display("%s: MEASURE two_lists_alone=%0d", Name, alone);
    worst = 0;
    foreach (pairs[pair]) begin
      for (int offset = 0; offset <= 12; offset++) begin
        run_two_lists(pairs[pair][0], pairs[pair][1], offset, alone, delay);
        if (delay - alone > worst) worst = delay - alone;
      end
    end
    $display("%s: MEASURE two_lists_worst_extra=%0d limit=%0d", Name, worst, 4 * OtherWaiters);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    append = 1'b0;
    append_new = 1'b0;
    append_id = '0;
    append_rid = '0;
    append_opcode = OP_LOOKUP;
    ready = '0;
    failed = '0;
    format_v = '0;
    tenant_v = '0;
    fill_beat = '0;
    rd_grant = 1'b1;
    rd_free = '1;
    wrote = '0;
    wrote_id = '0;
    pool_free = PoolCountW'(PoolSlots);
    rsp_ready = 1'b1;
    pay_ready = 1'b1;
    pay_data = '0;
    acc_ready = 1'b1;
    acc_out = '0;
    for (int rid = 0; rid < NumRespRows; rid++) rid_live[rid] = 1'b0;

    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);

    run_paused(1'b0);
    run_paused(1'b1);
    run_queue_full();
    run_error_after_beats();
    run_two_lists_sweep();

    $display("%s: %0d checks", Name, checks);
    if (errors == 0) $display("%s: PASS", Name);
    else $fatal(1, "%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule
