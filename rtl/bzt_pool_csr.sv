// Pooling engine register file

module bzt_pool_csr
  import bzt_pkg::*;
  import bzt_pool_pkg::*;
#(
    parameter bit          Training   = 1'b1,
    parameter int unsigned NumSlots   = MaxSlots,
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned ReqCredits = DefaultReqCredits,
    parameter int unsigned PayCredits = DefaultPayCredits
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [ApbStrbW-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o,

    // Configuration
    output logic                    enable_o,
    output logic    [NumTables-1:0] format_o,
    output tenant_t                 tenant_o,
    output logic                    tenant_hold_o,

    // Engine state
    input pool_status_t                     status_i,
    input logic         [GradRowCountW-1:0] grad_rows_i,

    // Error events
    input pool_err_evt_t cmd_err_i,
    input pool_err_evt_t rsp_err_i,
    input pool_err_evt_t row_err_i,
    input pool_err_evt_t credit_err_i,

    // Counter events
    input logic ctr_row_i,
    input logic ctr_update_i,
    input logic ctr_stall_i,
    input logic ctr_fwd_bag_i,
    input logic ctr_bwd_bag_i,
    input logic ctr_err_bag_i
);

  `include "bzt_assert.svh"

  localparam int unsigned CounterW = 32;
  localparam int unsigned NumErrSources = 5;
  localparam int unsigned ErrCountW = $clog2(NumErrSources + 1);
  localparam int unsigned FormatRegs = NumTables / ApbDataW;

  // Register layouts
  typedef struct packed {
    logic [3:0] grad_rows;
    logic [3:0] pay_credits;
    logic [7:0] req_credits;
    logic [7:0] slots;
    logic [3:0] tenants;
    logic [2:0] reserved;
    logic       training;
  } config_reg_t;

  typedef struct packed {
    logic       reserved1;
    logic [2:0] grad_rows;
    logic [3:0] pay_credits;
    logic [7:0] req_credits;
    logic [7:0] slots;
    logic [6:0] reserved0;
    logic       idle;
  } status_reg_t;

  typedef struct packed {
    logic [9:0] reserved2;
    table_t     table_id;
    logic       reserved1;
    slot_id_t   tag;
    pool_err_e  code;
    logic [1:0] reserved0;
    logic       overflow;
    logic       valid;
  } err_status_reg_t;

  typedef struct packed {
    logic [3:0] reserved;
    row_t       row;
  } err_row_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    bag_id_t     bag_id;
  } err_bag_reg_t;

  typedef struct packed {
    logic [28:0] reserved;
    tenant_t     tenant;
  } tenant_reg_t;

  function automatic logic [CounterW-1:0] saturating_add(logic [CounterW-1:0] value,
                                                         logic [ErrCountW-1:0] increment);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + (CounterW + 1)'(increment);
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // Keep only the fields that the event's code names
  function automatic pool_err_evt_t err_fields(pool_err_evt_t event_in);
    pool_err_evt_t event_out;
    event_out = event_in;
    unique case (event_in.code)
      POOL_ERR_ROW_POISON, POOL_ERR_ROW_DECERR: ;
      POOL_ERR_FORMAT, POOL_ERR_DIRECTION, POOL_ERR_BACKWARD: event_out.tag = '0;
      POOL_ERR_RSP_TAG, POOL_ERR_RSP_LENGTH, POOL_ERR_RSP_OPCODE: begin
        event_out.table_id = '0;
        event_out.row = '0;
        event_out.bag_id = '0;
      end
      default: begin
        event_out.tag = '0;
        event_out.table_id = '0;
        event_out.row = '0;
        event_out.bag_id = '0;
      end
    endcase
    return event_out;
  endfunction

  // ---------------------------------------------------------------------------
  // APB front end
  // ---------------------------------------------------------------------------

  // Decide the access in its first access cycle, the wait cycle; pready_o
  // rises in the next
  logic                wait_cycle;
  logic                pwrite_q;
  logic [ApbAddrW-1:0] addr;
  logic [ApbDataW-1:0] pwdata_q;
  logic                bad_strobe;
  logic                write_fire;
  logic [ApbDataW-1:0] read_data;
  logic                refuse_access;

  bzt_apb_port u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .check_o         (wait_cycle),
      .write_o         (pwrite_q),
      .addr_o          (addr),
      .wdata_o         (pwdata_q),
      .partial_strobe_o(bad_strobe),
      .accept_o        (write_fire),
      .rdata_i         (read_data),
      .refuse_i        (refuse_access)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic id;
    logic block_config;
    logic irq_status;
    logic irq_enable;
    logic ctrl;
    logic tenant;
    logic status;
    logic format_lo;
    logic format_hi;
    logic err_status;
    logic err_row;
    logic err_bag;
    logic err_count;
    logic err_clear;
  } reg_sel_t;

  reg_sel_t                       sel;
  logic     [PoolNumCounters-1:0] counter_sel;

  always_comb begin
    sel.id           = addr == PoolRegId;
    sel.block_config = addr == PoolRegConfig;
    sel.irq_status   = addr == PoolRegIrqStatus;
    sel.irq_enable   = addr == PoolRegIrqEnable;
    sel.ctrl         = addr == PoolRegCtrl;
    sel.tenant       = addr == PoolRegTenant;
    sel.status       = addr == PoolRegStatus;
    sel.format_lo    = addr == PoolRegFormatLo;
    sel.format_hi    = addr == PoolRegFormatHi;
    sel.err_status   = addr == PoolRegErrStatus;
    sel.err_row      = addr == PoolRegErrRow;
    sel.err_bag      = addr == PoolRegErrBag;
    sel.err_count    = addr == PoolRegErrCount;
    sel.err_clear    = addr == PoolRegErrClear;
    for (int counter = 0; counter < int'(PoolNumCounters); counter++) begin
      counter_sel[counter] = addr == PoolRegCounterBase + ApbAddrW'(counter * PoolCounterStride);
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                                enable_q;
  logic                                                enable_d;
  tenant_t                                             tenant_q;
  tenant_t                                             tenant_d;
  logic            [     FormatRegs-1:0][ApbDataW-1:0] format_q;
  logic            [     FormatRegs-1:0][ApbDataW-1:0] format_d;
  logic                                                irq_status_q;
  logic                                                irq_status_d;
  logic                                                irq_enable_q;
  logic                                                irq_enable_d;
  logic                                                irq_q;
  logic                                                irq_d;
  pool_err_evt_t                                       err_log_q;
  pool_err_evt_t                                       err_log_d;
  logic                                                err_overflow_q;
  logic                                                err_overflow_d;
  logic            [       CounterW-1:0]               err_count_q;
  logic            [       CounterW-1:0]               err_count_d;
  logic            [PoolNumCounters-1:0][CounterW-1:0] counter_q;
  logic            [PoolNumCounters-1:0][CounterW-1:0] counter_d;

  // ---------------------------------------------------------------------------
  // Wait cycle: read data, errors and the tenant check
  // ---------------------------------------------------------------------------

  config_reg_t                                         config_value;
  status_reg_t                                         status_value;
  err_status_reg_t                                     err_status_value;
  tenant_reg_t                                         write_tenant;
  logic                                                write_to_ro;
  logic                                                tenant_refused;
  logic                                                access_write;

  always_comb begin
    config_value = '0;
    config_value.training = Training;
    config_value.tenants = 4'(NumTenants);
    config_value.slots = 8'(NumSlots);
    config_value.req_credits = 8'(ReqCredits);
    config_value.pay_credits = Training ? 4'(PayCredits) : '0;
    config_value.grad_rows = Training ? 4'(GradRows) : '0;

    status_value = '0;
    status_value.idle = status_i.idle;
    status_value.slots = 8'(status_i.slots);
    status_value.req_credits = status_i.req_credits;
    status_value.pay_credits = 4'(status_i.pay_credits);
    status_value.grad_rows = 3'(grad_rows_i);

    err_status_value = '0;
    err_status_value.valid = err_log_q.valid;
    err_status_value.overflow = err_overflow_q;
    err_status_value.code = err_log_q.code;
    err_status_value.tag = err_log_q.tag;
    err_status_value.table_id = err_log_q.table_id;
  end

  // Read one register; unlisted and write-only offsets read zero
  always_comb begin
    read_data = '0;
    if (sel.id) read_data = PoolIdValue;
    if (sel.block_config) read_data = config_value;
    if (sel.irq_status) read_data = ApbDataW'(irq_status_q);
    if (sel.irq_enable) read_data = ApbDataW'(irq_enable_q);
    if (sel.ctrl) read_data = ApbDataW'(enable_q);
    if (sel.tenant) read_data = ApbDataW'(tenant_q);
    if (sel.status) read_data = status_value;
    if (sel.format_lo) read_data = format_q[0];
    if (sel.format_hi) read_data = format_q[1];
    if (sel.err_status) read_data = err_status_value;
    if (sel.err_row) read_data = err_row_reg_t'{reserved: '0, row: err_log_q.row};
    if (sel.err_bag) read_data = err_bag_reg_t'{reserved: '0, bag_id: err_log_q.bag_id};
    if (sel.err_count) read_data = err_count_q;
    for (int counter = 0; counter < int'(PoolNumCounters); counter++) begin
      if (counter_sel[counter]) read_data = counter_q[counter];
    end
  end

  // Refuse partial strobes at any address, read-only registers and a tenant
  // write unless the engine is idle and the tenant exists
  assign write_tenant = tenant_reg_t'(pwdata_q);
  assign access_write = wait_cycle && pwrite_q;
  assign write_to_ro = sel.id || sel.block_config || sel.status || sel.err_status ||
      sel.err_row || sel.err_bag || sel.err_count;
  assign tenant_refused = sel.tenant &&
      (!status_i.idle || (32'(write_tenant.tenant) >= NumTenants));

  assign refuse_access = write_to_ro || tenant_refused;

  // Reserved bits of written values are dropped
  logic unused_reserved;
  assign unused_reserved = ^write_tenant.reserved;

  // Hold issue in the wait cycle of a tenant write, so that the idle state it
  // is checked against cannot change under it
  assign tenant_hold_o   = access_write && sel.tenant;

  // ---------------------------------------------------------------------------
  // Writes and events
  // ---------------------------------------------------------------------------

  pool_err_evt_t [  NumErrSources-1:0] err_source;
  pool_err_evt_t                       tenant_err;
  logic          [      ErrCountW-1:0] err_events;
  logic                                err_clear;
  logic          [PoolNumCounters-1:0] counter_inc;

  // Refused tenant writes are logged, other refused writes are not
  always_comb begin
    tenant_err = '0;
    tenant_err.valid = access_write && !bad_strobe && tenant_refused;
    tenant_err.code = POOL_ERR_TENANT;
  end

  // Sources in priority order, highest first
  assign err_source = {credit_err_i, tenant_err, cmd_err_i, row_err_i, rsp_err_i};
  assign err_clear  = write_fire && sel.err_clear;

  // Configuration registers
  always_comb begin
    enable_d = enable_q;
    tenant_d = tenant_q;
    format_d = format_q;
    irq_enable_d = irq_enable_q;
    if (write_fire && sel.ctrl) enable_d = pwdata_q[0];
    if (write_fire && sel.tenant) tenant_d = write_tenant.tenant;
    if (write_fire && sel.format_lo) format_d[0] = pwdata_q;
    if (write_fire && sel.format_hi) format_d[1] = pwdata_q;
    if (write_fire && sel.irq_enable) irq_enable_d = pwdata_q[0];
  end

  // Log the first error after a clear; the clear goes first, so an event of
  // the same cycle is still logged and counted
  always_comb begin
    err_log_d = err_log_q;
    err_overflow_d = err_overflow_q;
    err_count_d = err_count_q;
    err_events = '0;
    if (err_clear) begin
      err_log_d = '0;
      err_overflow_d = 1'b0;
      err_count_d = '0;
    end
    for (int source = 0; source < int'(NumErrSources); source++) begin
      if (err_source[source].valid) begin
        err_events += ErrCountW'(1);
        if (err_log_d.valid) err_overflow_d = 1'b1;
        else err_log_d = err_fields(err_source[source]);
      end
    end
    err_count_d = saturating_add(err_count_d, err_events);
  end

  // Raise the interrupt; an error event wins over a clear of the same cycle
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_fire && sel.irq_status && pwdata_q[0]) irq_status_d = 1'b0;
    if (err_events != '0) irq_status_d = 1'b1;
    irq_d = irq_status_d && irq_enable_d;
  end

  // Count events; a clear goes first and the same cycle's event still counts
  always_comb begin
    counter_inc = '0;
    counter_inc[PCTR_FWD_BAGS] = ctr_fwd_bag_i;
    counter_inc[PCTR_BWD_BAGS] = ctr_bwd_bag_i;
    counter_inc[PCTR_ROWS] = ctr_row_i;
    counter_inc[PCTR_UPDATES] = ctr_update_i;
    counter_inc[PCTR_ERR_BAGS] = ctr_err_bag_i;
    counter_inc[PCTR_STALLS] = ctr_stall_i;
    for (int counter = 0; counter < int'(PoolNumCounters); counter++) begin
      counter_d[counter] = (write_fire && counter_sel[counter]) ?
          CounterW'(counter_inc[counter]) : counter_q[counter] + CounterW'(counter_inc[counter]);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      tenant_q <= '0;
      format_q <= '0;
      irq_status_q <= 1'b0;
      irq_enable_q <= 1'b0;
      irq_q <= 1'b0;
      err_log_q <= '0;
      err_overflow_q <= 1'b0;
      err_count_q <= '0;
      counter_q <= '0;
    end else begin
      enable_q <= enable_d;
      tenant_q <= tenant_d;
      format_q <= format_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= irq_d;
      err_log_q <= err_log_d;
      err_overflow_q <= err_overflow_d;
      err_count_q <= err_count_d;
      counter_q <= counter_d;
    end
  end

  assign irq_o = irq_q;
  assign enable_o = enable_q;
  assign format_o = format_q;
  assign tenant_o = tenant_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(TenantsInRange, (NumTenants > 0) && (NumTenants <= MaxTenants))
  `BZT_ASSERT_INIT(SlotsInRange, (NumSlots >= 4) && (NumSlots <= MaxSlots))
  `BZT_ASSERT_INIT(SlotsPowerOfTwo, (NumSlots & (NumSlots - 1)) == 0)
  `BZT_ASSERT_INIT(ReqCreditsInRange, (ReqCredits > 0) && (ReqCredits <= 255))
  `BZT_ASSERT_INIT(PayCreditsInRange, PayCredits <= 15)
  `BZT_ASSERT_INIT(FormatRegsFit, FormatRegs * ApbDataW == NumTables)

  // Check the error links: one event a link, each with its own codes
  `BZT_ASSERT(
      CmdErrCodes,
      cmd_err_i.valid |-> cmd_err_i.code inside {POOL_ERR_FORMAT, POOL_ERR_DIRECTION, POOL_ERR_BACKWARD})
  `BZT_ASSERT(
      RspErrCodes,
      rsp_err_i.valid |-> rsp_err_i.code inside {POOL_ERR_RSP_TAG, POOL_ERR_RSP_LENGTH, POOL_ERR_RSP_OPCODE})
  `BZT_ASSERT(RowErrCodes,
              row_err_i.valid |-> row_err_i.code inside {POOL_ERR_ROW_POISON, POOL_ERR_ROW_DECERR})
  `BZT_ASSERT(CreditErrCodes, credit_err_i.valid |-> credit_err_i.code == POOL_ERR_CREDIT_SURPLUS)

  `BZT_ASSERT_ONEHOT0(OneRegSelected, {sel, counter_sel})
  `BZT_ASSERT(TenantExists, 32'(tenant_o) < NumTenants)
  `BZT_ASSERT(TenantOnlyWhenIdle, $changed(tenant_o) |-> $past(status_i.idle))
  `BZT_ASSERT(ErrLogKeptUntilClear, err_log_q.valid && !err_clear |=> $stable(err_log_q))
  `BZT_ASSERT(ErrCountSaturates, err_count_q == '1 && !err_clear |=> err_count_q == '1)
  `BZT_ASSERT(IrqFollowsRegisters, irq_o == (irq_status_q && irq_enable_q))

  `BZT_ASSERT_KNOWN(KnownReady, pready_o)
  `BZT_ASSERT_KNOWN(KnownIrq, irq_o)
  `BZT_ASSERT_KNOWN(KnownHold, tenant_hold_o)
  `BZT_ASSERT_KNOWN(KnownEnable, enable_o)

endmodule
