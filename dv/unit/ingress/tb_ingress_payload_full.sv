// Payload buffer at eight tenants, both places of a bank queue

module tb_ingress_payload_full
  import bzt_pkg::*;
(
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned NumTenants = MaxTenants;
  localparam int unsigned TenantIdxW = $clog2(NumTenants);
  localparam int unsigned MaxWait = 50;

  // The two moves of tenant 6, then one row for each of tenants 0 to 4
  localparam int unsigned MovedRows = 2 + 5;

  logic                           rst_n = 1'b0;
  logic                           pay_tvalid;
  logic                           pay_tready;
  data_t                          pay_tdata;
  tenant_t                        pay_tid;
  logic                           pay_tlast;
  logic          [NumTenants-1:0] pay_credit;
  err_evt_t                       err;
  logic          [NumTenants-1:0] ready;
  logic                           move;
  logic          [TenantIdxW-1:0] move_tenant;
  rid_t                           move_rid;
  beat_wr_t                       pay_wr;

  bzt_ingress_payload #(
      .NumTenants(NumTenants)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .pay_tvalid_i (pay_tvalid),
      .pay_tready_o (pay_tready),
      .pay_tdata_i  (pay_tdata),
      .pay_tid_i    (pay_tid),
      .pay_tlast_i  (pay_tlast),
      .pay_credit_o (pay_credit),
      .err_o        (err),
      .ready_o      (ready),
      .move_i       (move),
      .move_tenant_i(move_tenant),
      .move_rid_i   (move_rid),
      .pay_wr_o     (pay_wr)
  );

  data_t [BeatsPerRow-1:0] rows     [NumTenants][2];
  data_t [BeatsPerRow-1:0] expected [MovedRows];
  int                      beats_seen[MovedRows];
  int                      errors = 0;
  bit                      queue_full_seen = 1'b0;

  assign errors_o = errors;

  task automatic fail(input string message);
    $error("tb_ingress_payload_full: %s", message);
    errors++;
  endtask

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  task automatic idle();
    pay_tvalid  = 1'b0;
    pay_tdata   = '0;
    pay_tid     = '0;
    pay_tlast   = 1'b0;
    move        = 1'b0;
    move_tenant = '0;
    move_rid    = '0;
  endtask

  // Drive one cycle's inputs after the edge, to be taken at the next one
  task automatic step();
    @(posedge clk_i);
    #1;
    idle();
  endtask

  task automatic send_beat(input int tenant, input int row, input int beat);
    pay_tvalid = 1'b1;
    pay_tid    = tenant_t'(tenant);
    pay_tdata  = rows[tenant][row][beat];
    pay_tlast  = (beat == BeatsPerRow - 1);
  endtask

  task automatic start_move(input int tenant, input int index);
    if (!ready[tenant]) fail($sformatf("tenant %0d has no row to move", tenant));
    move        = 1'b1;
    move_tenant = TenantIdxW'(tenant);
    move_rid    = rid_t'(index);
  endtask

  task automatic wait_ready(input int tenant);
    int waited = 0;
    while (!ready[tenant] && waited < MaxWait) begin
      step();
      waited++;
    end
    if (!ready[tenant]) fail($sformatf("row of tenant %0d never complete", tenant));
  endtask

  // Collect the moved beats by response row
  always @(posedge clk_i) begin
    if (rst_n && pay_wr.valid) begin
      if (32'(pay_wr.rid) >= MovedRows) begin
        fail($sformatf("move beat of row %0d not sent", pay_wr.rid));
      end else begin
        if (pay_wr.data !== expected[pay_wr.rid][pay_wr.beat]) begin
          fail($sformatf("row %0d beat %0d data", pay_wr.rid, pay_wr.beat));
        end
        beats_seen[pay_wr.rid]++;
      end
    end
    if (rst_n && err.valid) fail("payload refused");
    if (rst_n && dut.g_banks[0].u_bank.queue_count_q == 2'd2) queue_full_seen = 1'b1;
  end

  initial begin
    done_o = 1'b0;
    idle();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      for (int row = 0; row < 2; row++) begin
        for (int beat = 0; beat < BeatsPerRow; beat++) begin
          rows[tenant][row][beat] = random_data();
        end
      end
    end
    for (int index = 0; index < MovedRows; index++) beats_seen[index] = 0;
    expected[0] = rows[6][0];
    expected[1] = rows[6][1];
    for (int tenant = 0; tenant < 5; tenant++) expected[2+tenant] = rows[tenant][0];

    repeat (3) @(posedge clk_i);
    #1;
    rst_n = 1'b1;
    step();

    // Give tenant 6 two complete rows
    for (int row = 0; row < 2; row++) begin
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        send_beat(6, row, beat);
        step();
      end
    end
    wait_ready(6);

    // Move both rows back to back, so bank 0 is read in M+1 and M+5. Beat 0
    // of five tenants in M+1 to M+5 keeps one write waiting in bank 0 until
    // the second read, which meets the fifth beat with the first still queued.
    start_move(6, 0);
    step();
    for (int tenant = 0; tenant < 5; tenant++) begin
      send_beat(tenant, 0, 0);
      if (tenant == 3) start_move(6, 1);
      step();
    end

    // Finish the five rows and move each out
    for (int beat = 1; beat < BeatsPerRow; beat++) begin
      for (int tenant = 0; tenant < 5; tenant++) begin
        send_beat(tenant, 0, beat);
        step();
      end
    end
    for (int tenant = 0; tenant < 5; tenant++) begin
      wait_ready(tenant);
      start_move(tenant, 2 + tenant);
      repeat (BeatsPerRow) step();
    end
    repeat (8) step();

    for (int index = 0; index < MovedRows; index++) begin
      if (beats_seen[index] != BeatsPerRow) begin
        fail($sformatf("row %0d moved %0d beats", index, beats_seen[index]));
      end
    end
    if (!queue_full_seen) fail("bank 0 never held two waiting beats");
    $display("tb_ingress_payload_full: %0d rows moved, %0d errors", MovedRows, errors);
    done_o = 1'b1;
  end

endmodule
