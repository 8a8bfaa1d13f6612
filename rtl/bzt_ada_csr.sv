// Adagrad engine register file

module bzt_ada_csr
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned ReqCredits = AdaDefaultReqCredits,
    parameter int unsigned PayCredits = AdaDefaultPayCredits,
    parameter int unsigned StateRows  = MaxStateRows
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

    // Settings
    output logic                           enable_o,
    output tenant_t                        tenant_o,
    output ada_table_cfg_t [NumTables-1:0] table_cfg_o,
    output fp32_t                          lr_o,
    output fp32_t                          eps_o,

    // State commands
    output logic            fence_o,
    output ada_state_cmd_t  cmd_o,
    input  ada_state_done_t done_i,

    // Engine status
    input logic              intake_idle_i,
    input logic              rsp_idle_i,
    input ada_issue_status_t issue_status_i,

    // Error events
    input ada_err_evt_t req_err_i,
    input ada_err_evt_t pay_err_i,
    input ada_err_evt_t admit_err_i,
    input ada_err_evt_t state_err_i,
    input ada_err_evt_t rsp_err_i,
    input ada_err_evt_t issue_err_i,

    // Counter events
    input logic ctr_lookup_i,
    input logic ctr_update_i,
    input logic ctr_raw_i,
    input logic ctr_own_i,
    input logic ctr_row_error_i,
    input logic ctr_stall_i,
    input logic ctr_corrected_i
);

  `include "bzt_assert.svh"

  localparam int unsigned CounterW = 32;
  localparam int unsigned NumErrSources = 7;
  localparam int unsigned ErrCountW = $clog2(NumErrSources + 1);
  localparam int unsigned TableRegW = $clog2(AdaTableStride);
  localparam int unsigned TableSpanW = TableRegW + TableW;
  localparam int unsigned RegionW = StateCountW + 1;
  localparam int unsigned Log2StateRows = $clog2(StateRows);

  // Register layouts
  typedef struct packed {
    logic [2:0] reserved2;
    logic [4:0] log2_state_rows;
    logic [3:0] reserved1;
    logic [3:0] pay_credits;
    logic [7:0] req_credits;
    logic [3:0] tenants;
    logic [3:0] reserved0;
  } config_reg_t;

  typedef struct packed {
    logic [7:0] rsp_credits;
    logic [3:0] reserved2;
    logic [3:0] pay_credits;
    logic [7:0] req_credits;
    logic [5:0] reserved0;
    logic       fence;
    logic       idle;
  } status_reg_t;

  typedef struct packed {
    logic [9:0] reserved2;
    table_t     table_id;
    logic       reserved1;
    tag_t       tag;
    ada_err_e   code;
    logic [1:0] reserved0;
    logic       overflow;
    logic       valid;
  } err_status_reg_t;

  typedef struct packed {
    logic [3:0] reserved;
    row_t       row;
  } err_row_reg_t;

  typedef struct packed {
    logic [17:0] reserved1;
    table_t      table_id;
    logic [5:0]  reserved0;
    state_op_e   op;
  } state_cmd_reg_t;

  typedef struct packed {
    logic [28:0] reserved;
    logic        uncorrectable;
    logic        corrected;
    logic        busy;
  } state_status_reg_t;

  typedef struct packed {
    logic [29:0] reserved;
    format_e     format;
    logic        adagrad;
  } table_ctrl_reg_t;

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
  function automatic ada_err_evt_t err_fields(ada_err_evt_t event_in);
    ada_err_evt_t event_out;
    event_out = event_in;
    unique case (event_in.code)
      ADA_ERR_STATE_POISON, ADA_ERR_STATE_RANGE, ADA_ERR_NO_CREDIT, ADA_ERR_REQ_TENANT: ;
      ADA_ERR_ROW_POISON, ADA_ERR_ROW_DECERR, ADA_ERR_RSP_STRAY: begin
        event_out.table_id = '0;
        event_out.row = '0;
      end
      default: begin
        event_out.tag = '0;
        event_out.table_id = '0;
        event_out.row = '0;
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
    logic lr;
    logic eps;
    logic err_status;
    logic err_row;
    logic err_count;
    logic err_clear;
    logic state_cmd;
    logic state_addr;
    logic state_wdata;
    logic state_rdata;
    logic state_status;
    logic state_init;
    logic ecc_corrected;
  } reg_sel_t;

  typedef struct packed {
    logic ctrl;
    logic state_base;
    logic state_rows;
  } table_sel_t;

  reg_sel_t                        sel;
  logic       [AdaNumCounters-1:0] counter_sel;
  logic                            in_table;
  table_t                          table_index;
  table_sel_t                      table_sel;

  always_comb begin
    sel.id            = addr == AdaRegId;
    sel.block_config  = addr == AdaRegConfig;
    sel.irq_status    = addr == AdaRegIrqStatus;
    sel.irq_enable    = addr == AdaRegIrqEnable;
    sel.ctrl          = addr == AdaRegCtrl;
    sel.tenant        = addr == AdaRegTenant;
    sel.status        = addr == AdaRegStatus;
    sel.lr            = addr == AdaRegLr;
    sel.eps           = addr == AdaRegEps;
    sel.err_status    = addr == AdaRegErrStatus;
    sel.err_row       = addr == AdaRegErrRow;
    sel.err_count     = addr == AdaRegErrCount;
    sel.err_clear     = addr == AdaRegErrClear;
    sel.state_cmd     = addr == AdaRegStateCmd;
    sel.state_addr    = addr == AdaRegStateAddr;
    sel.state_wdata   = addr == AdaRegStateWdata;
    sel.state_rdata   = addr == AdaRegStateRdata;
    sel.state_status  = addr == AdaRegStateStatus;
    sel.state_init    = addr == AdaRegStateInit;
    sel.ecc_corrected = addr == AdaRegEccCorrected;
    for (int counter = 0; counter < int'(AdaNumCounters); counter++) begin
      counter_sel[counter] = addr == AdaRegCounterBase + ApbAddrW'(counter * AdaCounterStride);
    end
  end

  // Table n's registers fill one aligned window above the table base
  assign in_table = (addr[ApbAddrW-1:TableSpanW] == AdaRegTableBase[ApbAddrW-1:TableSpanW]);
  assign table_index = addr[TableRegW+:TableW];

  always_comb begin
    table_sel.ctrl = in_table && (addr[TableRegW-1:0] == AdaRegTableCtrl[TableRegW-1:0]);
    table_sel.state_base = in_table && (addr[TableRegW-1:0] == AdaRegTableStateBase[TableRegW-1:0]);
    table_sel.state_rows = in_table && (addr[TableRegW-1:0] == AdaRegTableStateRows[TableRegW-1:0]);
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                                 enable_q;
  logic                                                 enable_d;
  tenant_t                                              tenant_q;
  tenant_t                                              tenant_d;
  fp32_t                                                lr_q;
  fp32_t                                                lr_d;
  fp32_t                                                eps_q;
  fp32_t                                                eps_d;
  ada_table_cfg_t    [     NumTables-1:0]               table_cfg_q;
  ada_table_cfg_t    [     NumTables-1:0]               table_cfg_d;
  logic              [    AdaIrqBits-1:0]               irq_status_q;
  logic              [    AdaIrqBits-1:0]               irq_status_d;
  logic              [    AdaIrqBits-1:0]               irq_enable_q;
  logic              [    AdaIrqBits-1:0]               irq_enable_d;
  logic                                                 irq_q;
  logic                                                 irq_d;
  ada_err_evt_t                                         err_log_q;
  ada_err_evt_t                                         err_log_d;
  logic                                                 err_overflow_q;
  logic                                                 err_overflow_d;
  logic              [      CounterW-1:0]               err_count_q;
  logic              [      CounterW-1:0]               err_count_d;
  logic              [AdaNumCounters-1:0][CounterW-1:0] counter_q;
  logic              [AdaNumCounters-1:0][CounterW-1:0] counter_d;
  logic              [      CounterW-1:0]               ecc_count_q;
  logic              [      CounterW-1:0]               ecc_count_d;
  state_addr_t                                          state_addr_q;
  state_addr_t                                          state_addr_d;
  state_data_t                                          state_wdata_q;
  state_data_t                                          state_wdata_d;
  state_data_t                                          state_init_q;
  state_data_t                                          state_init_d;
  ada_state_done_t                                      state_read_q;
  ada_state_done_t                                      state_read_d;
  logic                                                 busy_q;
  logic                                                 busy_d;
  logic                                                 read_busy_q;
  logic                                                 read_busy_d;
  logic                                                 fence_q;
  logic                                                 fence_d;
  ada_state_cmd_t                                       cmd_q;
  ada_state_cmd_t                                       cmd_d;

  // ---------------------------------------------------------------------------
  // Wait cycle: read data and the write checks
  // ---------------------------------------------------------------------------

  config_reg_t                                          config_value;
  status_reg_t                                          status_value;
  err_status_reg_t                                      err_status_value;
  state_status_reg_t                                    state_status_value;
  ada_table_cfg_t                                       table_value;
  logic                                                 idle;

  assign idle = intake_idle_i && rsp_idle_i && issue_status_i.idle;

  always_comb begin
    config_value = '0;
    config_value.tenants = 4'(NumTenants);
    config_value.req_credits = 8'(ReqCredits);
    config_value.pay_credits = 4'(PayCredits);
    config_value.log2_state_rows = 5'(Log2StateRows);

    status_value = '0;
    status_value.idle = idle;
    status_value.fence = fence_q;
    status_value.req_credits = issue_status_i.req_credits;
    status_value.pay_credits = 4'(issue_status_i.pay_credits);
    status_value.rsp_credits = issue_status_i.rsp_credits;

    err_status_value = '0;
    err_status_value.valid = err_log_q.valid;
    err_status_value.overflow = err_overflow_q;
    err_status_value.code = err_log_q.code;
    err_status_value.tag = err_log_q.tag;
    err_status_value.table_id = err_log_q.table_id;

    state_status_value = '0;
    state_status_value.busy = busy_q;
    state_status_value.corrected = state_read_q.corrected;
    state_status_value.uncorrectable = state_read_q.uncorrectable;
  end

  assign table_value = table_cfg_q[table_index];

  // Read one register; unlisted and write-only offsets read zero
  always_comb begin
    read_data = '0;
    if (sel.id) read_data = AdaIdValue;
    if (sel.block_config) read_data = config_value;
    if (sel.irq_status) read_data = ApbDataW'(irq_status_q);
    if (sel.irq_enable) read_data = ApbDataW'(irq_enable_q);
    if (sel.ctrl) read_data = ApbDataW'(enable_q);
    if (sel.tenant) read_data = ApbDataW'(tenant_q);
    if (sel.status) read_data = status_value;
    if (sel.lr) read_data = lr_q;
    if (sel.eps) read_data = eps_q;
    if (sel.err_status) read_data = err_status_value;
    if (sel.err_row) read_data = err_row_reg_t'{reserved: '0, row: err_log_q.row};
    if (sel.err_count) read_data = err_count_q;
    if (sel.state_addr) read_data = ApbDataW'(state_addr_q);
    if (sel.state_wdata) read_data = state_wdata_q;
    if (sel.state_rdata) read_data = state_read_q.rdata;
    if (sel.state_status) read_data = state_status_value;
    if (sel.state_init) read_data = state_init_q;
    if (sel.ecc_corrected) read_data = ecc_count_q;
    for (int counter = 0; counter < int'(AdaNumCounters); counter++) begin
      if (counter_sel[counter]) read_data = counter_q[counter];
    end
    if (table_sel.ctrl) begin
      read_data = table_ctrl_reg_t'{
          reserved: '0,
          format: table_value.format,
          adagrad: table_value.adagrad
      };
    end
    if (table_sel.state_base) read_data = ApbDataW'(table_value.state_base);
    if (table_sel.state_rows) read_data = ApbDataW'(table_value.state_rows);
  end

  tenant_reg_t                   write_tenant;
  state_cmd_reg_t                write_cmd;
  table_ctrl_reg_t               write_table_ctrl;
  state_addr_t                   write_base;
  state_count_t                  write_rows;
  logic            [RegionW-1:0] region_end;
  logic                          region_refused;
  logic                          cmd_refused;
  logic                          cmd_fence;
  logic                          tenant_refused;
  logic                          write_to_ro;
  logic                          access_write;

  assign write_tenant = tenant_reg_t'(pwdata_q);
  assign write_cmd = state_cmd_reg_t'(pwdata_q);
  assign write_table_ctrl = table_ctrl_reg_t'(pwdata_q);
  assign write_base = pwdata_q[StateAddrW-1:0];
  assign write_rows = pwdata_q[StateCountW-1:0];

  // End of the region after the write, with the other register as it is
  always_comb begin
    region_end = RegionW'(table_value.state_base) + RegionW'(table_value.state_rows);
    if (table_sel.state_base) region_end = RegionW'(write_base) + RegionW'(table_value.state_rows);
    if (table_sel.state_rows) region_end = RegionW'(table_value.state_base) + RegionW'(write_rows);
  end

  assign region_refused = (table_sel.state_base || table_sel.state_rows) &&
      (32'(region_end) > StateRows);

  // A command is refused while one is busy, without an op, or for a word
  // outside the store
  assign cmd_refused = sel.state_cmd && (busy_q || (write_cmd.op == STATE_OP_NONE) ||
      ((write_cmd.op != STATE_OP_INIT) && (32'(state_addr_q) >= StateRows)));
  assign cmd_fence = (write_cmd.op == STATE_OP_INIT) || (write_cmd.op == STATE_OP_WRITE);

  assign tenant_refused = sel.tenant && (!idle || (32'(write_tenant.tenant) >= NumTenants));

  // Refuse partial strobes at any address, read-only registers, and the
  // checks above
  assign access_write = wait_cycle && pwrite_q;
  assign write_to_ro = sel.id || sel.block_config || sel.status || sel.err_status ||
      sel.err_row || sel.err_count || sel.state_rdata || sel.state_status;

  assign refuse_access = write_to_ro || tenant_refused || region_refused || cmd_refused;

  // Reserved bits of written values are dropped
  logic unused_reserved;
  assign unused_reserved = ^{write_tenant.reserved, write_cmd.reserved1, write_cmd.reserved0,
                             write_table_ctrl.reserved};

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  always_comb begin
    enable_d = enable_q;
    tenant_d = tenant_q;
    lr_d = lr_q;
    eps_d = eps_q;
    irq_enable_d = irq_enable_q;
    state_addr_d = state_addr_q;
    state_wdata_d = state_wdata_q;
    state_init_d = state_init_q;
    if (write_fire && sel.ctrl) enable_d = pwdata_q[0];
    if (write_fire && sel.tenant) tenant_d = write_tenant.tenant;
    if (write_fire && sel.lr) lr_d = pwdata_q;
    if (write_fire && sel.eps) eps_d = pwdata_q;
    if (write_fire && sel.irq_enable) irq_enable_d = pwdata_q[AdaIrqBits-1:0];
    if (write_fire && sel.state_addr) state_addr_d = pwdata_q[StateAddrW-1:0];
    if (write_fire && sel.state_wdata) state_wdata_d = pwdata_q;
    if (write_fire && sel.state_init) state_init_d = pwdata_q;
  end

  // Write the addressed table's fields
  always_comb begin
    table_cfg_d = table_cfg_q;
    if (write_fire && table_sel.ctrl) begin
      table_cfg_d[table_index].adagrad = write_table_ctrl.adagrad;
      table_cfg_d[table_index].format  = write_table_ctrl.format;
    end
    if (write_fire && table_sel.state_base) table_cfg_d[table_index].state_base = write_base;
    if (write_fire && table_sel.state_rows) table_cfg_d[table_index].state_rows = write_rows;
  end

  // ---------------------------------------------------------------------------
  // State commands
  // ---------------------------------------------------------------------------

  state_addr_t  cmd_base;
  state_count_t cmd_rows;
  logic         cmd_fire;

  assign cmd_base = table_cfg_q[write_cmd.table_id].state_base;
  assign cmd_rows = table_cfg_q[write_cmd.table_id].state_rows;
  assign cmd_fire = write_fire && sel.state_cmd;

  // Resolve an INIT's table into its region; READ and WRITE take one word
  always_comb begin
    cmd_d = '0;
    cmd_d.valid = cmd_fire;
    cmd_d.op = write_cmd.op;
    cmd_d.addr = state_addr_q;
    cmd_d.count = state_count_t'(1);
    cmd_d.data = state_wdata_q;
    if (write_cmd.op == STATE_OP_INIT) begin
      cmd_d.addr  = cmd_base;
      cmd_d.count = cmd_rows;
      cmd_d.data  = state_init_q;
    end
  end

  // Hold busy from the access cycle until done, and the fence of a writing
  // command with it
  always_comb begin
    busy_d = busy_q;
    read_busy_d = read_busy_q;
    fence_d = fence_q;
    state_read_d = state_read_q;
    if (done_i.valid) begin
      busy_d = 1'b0;
      read_busy_d = 1'b0;
      fence_d = 1'b0;
      if (read_busy_q) begin
        state_read_d = done_i;
      end
    end
    if (cmd_fire) begin
      busy_d = 1'b1;
      read_busy_d = (write_cmd.op == STATE_OP_READ);
      fence_d = cmd_fence;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  ada_err_evt_t [ NumErrSources-1:0] err_source;
  ada_err_evt_t                      tenant_err;
  logic         [     ErrCountW-1:0] err_events;
  logic                              err_clear;
  logic         [AdaNumCounters-1:0] counter_inc;

  // Refused tenant writes with all strobes are logged, other refused writes
  // are not
  always_comb begin
    tenant_err = '0;
    tenant_err.valid = access_write && !bad_strobe && tenant_refused;
    tenant_err.code = ADA_ERR_TENANT;
  end

  // Sources in priority order, highest first
  assign err_source = {
    issue_err_i, tenant_err, rsp_err_i, state_err_i, admit_err_i, pay_err_i, req_err_i
  };
  assign err_clear  = write_fire && sel.err_clear;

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

  // Raise the interrupt bits; an event wins over a clear of the same cycle
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_fire && sel.irq_status) irq_status_d &= ~pwdata_q[AdaIrqBits-1:0];
    if (err_events != '0) irq_status_d[AdaIrqError] = 1'b1;
    if (done_i.valid) irq_status_d[AdaIrqStateDone] = 1'b1;
    irq_d = |(irq_status_d & irq_enable_d);
  end

  // Count events; a clear goes first and the same cycle's event still counts
  always_comb begin
    counter_inc = '0;
    counter_inc[ACTR_LOOKUPS] = ctr_lookup_i;
    counter_inc[ACTR_UPDATES] = ctr_update_i;
    counter_inc[ACTR_RAW_UPDATES] = ctr_raw_i;
    counter_inc[ACTR_OWN_RSPS] = ctr_own_i;
    counter_inc[ACTR_ROW_ERRORS] = ctr_row_error_i;
    counter_inc[ACTR_STALLS] = ctr_stall_i;
    for (int counter = 0; counter < int'(AdaNumCounters); counter++) begin
      counter_d[counter] = (write_fire && counter_sel[counter]) ?
          CounterW'(counter_inc[counter]) : counter_q[counter] + CounterW'(counter_inc[counter]);
    end
  end

  // Count corrected words, saturating
  always_comb begin
    ecc_count_d = (write_fire && sel.ecc_corrected) ? '0 : ecc_count_q;
    ecc_count_d = saturating_add(ecc_count_d, ErrCountW'(ctr_corrected_i));
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      tenant_q <= '0;
      lr_q <= '0;
      eps_q <= '0;
      table_cfg_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      err_log_q <= '0;
      err_overflow_q <= 1'b0;
      err_count_q <= '0;
      counter_q <= '0;
      ecc_count_q <= '0;
      state_addr_q <= '0;
      state_wdata_q <= '0;
      state_init_q <= '0;
      state_read_q <= '0;
      busy_q <= 1'b0;
      read_busy_q <= 1'b0;
      fence_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      enable_q <= enable_d;
      tenant_q <= tenant_d;
      lr_q <= lr_d;
      eps_q <= eps_d;
      table_cfg_q <= table_cfg_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= irq_d;
      err_log_q <= err_log_d;
      err_overflow_q <= err_overflow_d;
      err_count_q <= err_count_d;
      counter_q <= counter_d;
      ecc_count_q <= ecc_count_d;
      state_addr_q <= state_addr_d;
      state_wdata_q <= state_wdata_d;
      state_init_q <= state_init_d;
      state_read_q <= state_read_d;
      busy_q <= busy_d;
      read_busy_q <= read_busy_d;
      fence_q <= fence_d;
      cmd_q <= cmd_d;
    end
  end

  assign irq_o = irq_q;
  assign enable_o = enable_q;
  assign tenant_o = tenant_q;
  assign table_cfg_o = table_cfg_q;
  assign lr_o = lr_q;
  assign eps_o = eps_q;
  assign fence_o = fence_q;
  assign cmd_o = cmd_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(TenantsInRange, (NumTenants > 0) && (NumTenants <= MaxTenants))
  `BZT_ASSERT_INIT(ReqCreditsInRange, (ReqCredits > 0) && (ReqCredits <= 255))
  `BZT_ASSERT_INIT(PayCreditsInRange, (PayCredits > 0) && (PayCredits <= 15))
  `BZT_ASSERT_INIT(StateRowsInRange, (StateRows > 1) && (StateRows <= MaxStateRows))
  `BZT_ASSERT_INIT(StateRowsPowerOfTwo, (StateRows & (StateRows - 1)) == 0)
  `BZT_ASSERT_INIT(TableWindowAligned, (32'(AdaRegTableBase) % (NumTables * AdaTableStride)) == 0)

  // Check the error links: one event a link, each with its own codes
  `BZT_ASSERT(ReqErrCodes,
              req_err_i.valid |-> req_err_i.code inside {ADA_ERR_NO_CREDIT, ADA_ERR_REQ_TENANT})
  `BZT_ASSERT(PayErrCodes,
              pay_err_i.valid |-> pay_err_i.code inside {ADA_ERR_NO_PAY_CREDIT, ADA_ERR_PAY_TENANT})
  `BZT_ASSERT(AdmitErrCodes, admit_err_i.valid |-> admit_err_i.code == ADA_ERR_STATE_RANGE)
  `BZT_ASSERT(StateErrCodes, state_err_i.valid |-> state_err_i.code == ADA_ERR_STATE_POISON)
  `BZT_ASSERT(
      RspErrCodes,
      rsp_err_i.valid |-> rsp_err_i.code inside {ADA_ERR_ROW_POISON, ADA_ERR_ROW_DECERR, ADA_ERR_RSP_STRAY})
  `BZT_ASSERT(IssueErrCodes, issue_err_i.valid |-> issue_err_i.code == ADA_ERR_CREDIT_SURPLUS)

  // Check the PSLVERR rules against the state the access was decided on
  `BZT_ASSERT(TenantExists, 32'(tenant_o) < NumTenants)
  `BZT_ASSERT(TenantOnlyWhenIdle, $changed(tenant_o) |-> $past(idle))
  `BZT_ASSERT(CmdOnlyWhenFree, cmd_o.valid |-> !$past(busy_q))
  `BZT_ASSERT(CmdAddrInStore,
              cmd_o.valid && (cmd_o.op != STATE_OP_INIT) |-> (32'(cmd_o.addr) < StateRows))
  `BZT_ASSERT(CmdHasOp, cmd_o.valid |-> cmd_o.op != STATE_OP_NONE)

  // Hold the fence from the command to its done, and only for a writing one
  `BZT_ASSERT(BusyFromCommand, cmd_o.valid |-> busy_q)
  `BZT_ASSERT(FenceWithWrite,
              cmd_o.valid |-> fence_o == (cmd_o.op inside {STATE_OP_INIT, STATE_OP_WRITE}))
  `BZT_ASSERT(FenceRisesWithCommand, $rose(fence_o) |-> cmd_o.valid)
  `BZT_ASSERT(FenceHeldUntilDone, fence_o && !done_i.valid |=> fence_o)
  `BZT_ASSERT(FenceDropsAfterDone, done_i.valid |=> !fence_o && !busy_q)
  `BZT_ASSERT(FenceOnlyWhenBusy, fence_o |-> busy_q)
  `BZT_ASSERT(DoneWhenBusy, done_i.valid |-> busy_q && !cmd_o.valid)

  // Keep every table's region inside the store
  for (genvar table_id = 0; table_id < NumTables; table_id++) begin : g_region_checks
    `BZT_ASSERT(
        RegionInStore,
        32'(table_cfg_q[table_id].state_base) + 32'(table_cfg_q[table_id].state_rows) <= StateRows)
  end

  `BZT_ASSERT_ONEHOT0(OneRegSelected, {sel, counter_sel, table_sel})
  `BZT_ASSERT(ErrLogKeptUntilClear, err_log_q.valid && !err_clear |=> $stable(err_log_q))
  `BZT_ASSERT(ErrCountSaturates, err_count_q == '1 && !err_clear |=> err_count_q == '1)
  `BZT_ASSERT(IrqFollowsRegisters, irq_o == |(irq_status_q & irq_enable_q))

  `BZT_ASSERT_KNOWN(KnownReady, pready_o)
  `BZT_ASSERT_KNOWN(KnownIrq, irq_o)
  `BZT_ASSERT_KNOWN(KnownEnable, enable_o)
  `BZT_ASSERT_KNOWN(KnownFence, fence_o)
  `BZT_ASSERT_KNOWN(KnownCmd, cmd_o.valid)
  `BZT_ASSERT_KNOWN(KnownDone, done_i.valid)
  `BZT_ASSERT_KNOWN(KnownIdle, idle)

  `BZT_COVER(TenantRefusedBusy, tenant_err.valid && !idle)
  `BZT_COVER(RegionRefused, access_write && region_refused)
  `BZT_COVER(CmdRefusedBusy, access_write && sel.state_cmd && busy_q)
  `BZT_COVER(ErrorsInOneCycle, err_events > ErrCountW'(1))

endmodule
