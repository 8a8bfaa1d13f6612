// APB4 master and register helpers

module bzt_apb
  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  output logic                psel_i,
  output logic                penable_i,
  output logic                pwrite_i,
  output logic [ApbAddrW-1:0] paddr_i,
  output logic [31:0]         pwdata_i,
  output logic [3:0]          pstrb_i,
  output logic [2:0]          pprot_i,
  input  logic                pready_o,
  input  logic [31:0]         prdata_o,
  input  logic                pslverr_o
);

  semaphore bus = new(1);

  initial begin
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
  end

  // One transfer, setup then access phase
  task automatic transfer(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    int wait_cycles;
    bus.get(1);
    @(posedge clk_i);
    psel_i <= 1'b1;
    penable_i <= 1'b0;
    pwrite_i <= write;
    paddr_i <= addr;
    pwdata_i <= write ? data : '0;
    pstrb_i <= write ? strobe : '0;
    pprot_i <= '0;
    @(posedge clk_i);
    penable_i <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk_i);
      wait_cycles++;
    end while (!pready_o && wait_cycles < 16);
    if (!pready_o) fail($sformatf("apb: no PREADY at %h", addr));
    rdata = prdata_o;
    error = pslverr_o;
    psel_i <= 1'b0;
    penable_i <= 1'b0;
    bus.put(1);
  endtask

  // Drop a transfer cut short by a reset, and free the bus for the next one
  task automatic abort();
    psel_i <= 1'b0;
    penable_i <= 1'b0;
    bus = new(1);
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    transfer(1'b1, addr, data, 4'hF, unused, error);
    if (error) fail($sformatf("apb: PSLVERR on write of %h to %h", data, addr));
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic error;
    transfer(1'b0, addr, '0, 4'h0, data, error);
    if (error) fail($sformatf("apb: PSLVERR on read of %h", addr));
  endtask

  task automatic write_expect_error(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                    input logic [3:0] strobe);
    logic [31:0] unused;
    logic error;
    transfer(1'b1, addr, data, strobe, unused, error);
    if (!error) fail($sformatf("apb: no PSLVERR on write of %h to %h", data, addr));
  endtask

  task automatic read_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("apb: read of %h expected %h seen %h (mask %h)", addr, expected, data, mask));
    end
  endtask

  // Register helpers
  function automatic logic [ApbAddrW-1:0] table_reg(input int table_id, input logic [ApbAddrW-1:0] offset);
    return RegTableBase + ApbAddrW'(table_id * TableStride) + offset;
  endfunction

  function automatic logic [ApbAddrW-1:0] tenant_reg(input int tenant, input logic [ApbAddrW-1:0] offset);
    return RegTenantBase + ApbAddrW'(tenant * TenantStride) + offset;
  endfunction

  function automatic logic [ApbAddrW-1:0] counter_reg(input int tenant, input counter_e counter);
    return RegCounterBase + ApbAddrW'(tenant * CounterStride) + ApbAddrW'(4 * int'(counter));
  endfunction

  // Program a table and mirror it in the reference model
  task automatic set_table(input int table_id, input bit enable, input format_e format,
                           input int owner, input logic [AddrW-1:0] base, input longint unsigned rows);
    write(table_reg(table_id, RegTableBaseLo), {base[31:8], 8'h00});
    write(table_reg(table_id, RegTableBaseHi), {24'h0, base[39:32]});
    write(table_reg(table_id, RegTableRows), {3'b000, 29'(rows)});
    write(table_reg(table_id, RegTableCtrl), {25'h0, 3'(owner), 2'b00, format, enable});
    ref_model.set_descriptor(table_id, enable, format, owner, base, rows);
  endtask

  task automatic set_way_mask(input int tenant, input logic [15:0] mask);
    write(tenant_reg(tenant, RegTenantWayMask), {16'h0, mask});
  endtask

  task automatic set_weight(input int tenant, input int weight);
    write(tenant_reg(tenant, RegTenantWeight), 32'(weight));
  endtask

  task automatic read_counter(input int tenant, input counter_e counter, output logic [31:0] value);
    read(counter_reg(tenant, counter), value);
  endtask

  // Run a maintenance command and wait for its done bit
  task automatic maintain(input maint_op_e op, input maint_scope_e scope, input int table_id,
                          input int tenant, input longint unsigned timeout);
    int place;
    place = scope == SCOPE_ALL ? MaintPlaceAll : scope == SCOPE_TENANT ? tenant :
            ref_model.desc[table_id].owner;
    write(RegMaintCmd, {13'h0, 3'(tenant), 2'b00, 6'(table_id), 4'h0, scope, op});
    wait_done(place, timeout, $sformatf("maintenance op %0d scope %0d", op, scope));
  endtask

  // Clear the poison of a table, or of every table, and wait until it takes effect
  task automatic poison_clear(input int table_id, input bit all, input longint unsigned timeout);
    int place;
    place = all ? MaintPlaceAll : ref_model.desc[table_id].owner;
    write(RegPoisonClear, {23'h0, all, 2'b00, 6'(table_id)});
    wait_done(place, timeout, $sformatf("poison clear of table %0d", table_id));
  endtask

  // Wait for the done bit of a maintenance place and clear it
  task automatic wait_done(input int place, input longint unsigned timeout, input string what);
    logic [31:0] done;
    longint unsigned start;
    start = cycle;
    do begin
      read(RegMaintDone, done);
    end while (!done[place] && cycle - start < timeout);
    if (!done[place]) fail($sformatf("apb: %s not done in %0d cycles", what, timeout));
    write(RegMaintDone, 32'(1) << place);
  endtask

endmodule
