// Pooling engine register file test

module tb_pool_csr #(
    parameter bit Training = 1'b1,
    parameter int unsigned NumSlots = bzt_pool_pkg::MaxSlots,
    parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
    parameter int unsigned ReqCredits = bzt_pool_pkg::DefaultReqCredits,
    parameter int unsigned PayCredits = bzt_pool_pkg::DefaultPayCredits,
    parameter string Name = "tb_pool_csr"
);
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  localparam int unsigned RandomAccesses = 20000;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned Counters = 6;

  // Register header over DPI
  import "DPI-C" function int pool_regs_find(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned pool_regs_format_reg(input int unsigned table_index);
  import "DPI-C" function int unsigned pool_regs_format_bit(input int unsigned table_index);
  import "DPI-C" function int unsigned pool_regs_get_err_code(input int unsigned value);
  import "DPI-C" function int unsigned pool_regs_prep_tenant(input int unsigned value);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic                              psel = 1'b0;
  logic                              penable = 1'b0;
  logic                              pwrite = 1'b0;
  logic          [     ApbAddrW-1:0] paddr = '0;
  logic          [             31:0] pwdata = '0;
  logic          [              3:0] pstrb = '0;
  logic          [              2:0] pprot = '0;
  logic                              pready;
  logic          [             31:0] prdata;
  logic                              pslverr;
  logic                              irq;
  logic                              enable;
  logic          [    NumTables-1:0] format;
  tenant_t                           tenant;
  logic                              tenant_hold;
  pool_status_t                      status = '0;
  logic          [GradRowCountW-1:0] grad_rows = '0;
  pool_err_evt_t                     cmd_err = '0;
  pool_err_evt_t                     rsp_err = '0;
  pool_err_evt_t                     row_err = '0;
  pool_err_evt_t                     credit_err = '0;
  logic          [     Counters-1:0] ctr = '0;

  bzt_pool_csr #(
      .Training  (Training),
      .NumSlots  (NumSlots),
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .irq_o        (irq),
      .enable_o     (enable),
      .format_o     (format),
      .tenant_o     (tenant),
      .tenant_hold_o(tenant_hold),
      .status_i     (status),
      .grad_rows_i  (grad_rows),
      .cmd_err_i    (cmd_err),
      .rsp_err_i    (rsp_err),
      .row_err_i    (row_err),
      .credit_err_i (credit_err),
      .ctr_row_i    (ctr[PCTR_ROWS]),
      .ctr_update_i (ctr[PCTR_UPDATES]),
      .ctr_stall_i  (ctr[PCTR_STALLS]),
      .ctr_fwd_bag_i(ctr[PCTR_FWD_BAGS]),
      .ctr_bwd_bag_i(ctr[PCTR_BWD_BAGS]),
      .ctr_err_bag_i(ctr[PCTR_ERR_BAGS])
  );

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  function automatic void fail(string message);
    $error("%s: %s", Name, message);
    errors++;
  endfunction

  function automatic void check_equal(string what, longint unsigned actual,
                                      longint unsigned expected);
    checks++;
    if (actual !== expected) begin
      $error("%s: %s is 0x%0h, expected 0x%0h", Name, what, actual, expected);
      errors++;
    end
  endfunction

  // Stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "%s: watchdog expired after %0d cycles", Name, cycle);
  end

  // ---------------------------------------------------------------------------
  // Register map as the interface specification gives it
  // ---------------------------------------------------------------------------

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO,
    ACC_TENANT,
    ACC_COUNTER
  } access_e;

  typedef struct {
    string           name;
    bit [11:0]       offset;
    access_e access;
  } reg_spec_t;

  reg_spec_t regs[$];

  function automatic void add_reg(string name, bit [11:0] offset, access_e access);
    reg_spec_t spec;
    spec.name   = name;
    spec.offset = offset;
    spec.access = access;
    regs.push_back(spec);
  endfunction

  function automatic void define_regs();
    add_reg("ID", 12'h000, ACC_RO);
    add_reg("CONFIG", 12'h004, ACC_RO);
    add_reg("IRQ_STATUS", 12'h008, ACC_W1C);
    add_reg("IRQ_ENABLE", 12'h00C, ACC_RW);
    add_reg("CTRL", 12'h010, ACC_RW);
    add_reg("TENANT", 12'h014, ACC_TENANT);
    add_reg("STATUS", 12'h018, ACC_RO);
    add_reg("FORMAT_LO", 12'h020, ACC_RW);
    add_reg("FORMAT_HI", 12'h024, ACC_RW);
    add_reg("ERR_STATUS", 12'h030, ACC_RO);
    add_reg("ERR_ROW", 12'h034, ACC_RO);
    add_reg("ERR_BAG", 12'h038, ACC_RO);
    add_reg("ERR_COUNT", 12'h03C, ACC_RO);
    add_reg("ERR_CLEAR", 12'h040, ACC_WO);
    add_reg("FWD_BAGS", 12'h080, ACC_COUNTER);
    add_reg("BWD_BAGS", 12'h084, ACC_COUNTER);
    add_reg("ROWS", 12'h088, ACC_COUNTER);
    add_reg("UPDATES", 12'h08C, ACC_COUNTER);
    add_reg("ERR_BAGS", 12'h090, ACC_COUNTER);
    add_reg("STALLS", 12'h094, ACC_COUNTER);
  endfunction

  // Field positions as the specification gives them: name, lsb, width
  typedef struct {
    string name;
    int    lsb;
    int    width;
  } field_spec_t;

  field_spec_t fields[$];

  function automatic void add_field(string name, int lsb, int width);
    field_spec_t field;
    field.name  = name;
    field.lsb   = lsb;
    field.width = width;
    fields.push_back(field);
  endfunction

  function automatic void define_fields();
    add_field("CONFIG_TRAINING", 0, 1);
    add_field("CONFIG_TENANTS", 4, 4);
    add_field("CONFIG_SLOTS", 8, 8);
    add_field("CONFIG_REQ_CREDITS", 16, 8);
    add_field("CONFIG_PAY_CREDITS", 24, 4);
    add_field("CONFIG_GRAD_ROWS", 28, 4);
    add_field("IRQ_ERROR", 0, 1);
    add_field("CTRL_ENABLE", 0, 1);
    add_field("TENANT_TENANT", 0, 3);
    add_field("STATUS_IDLE", 0, 1);
    add_field("STATUS_SLOTS", 8, 8);
    add_field("STATUS_REQ_CREDITS", 16, 8);
    add_field("STATUS_PAY_CREDITS", 24, 4);
    add_field("STATUS_GRAD_ROWS", 28, 3);
    add_field("ERR_STATUS_VALID", 0, 1);
    add_field("ERR_STATUS_OVERFLOW", 1, 1);
    add_field("ERR_STATUS_CODE", 4, 4);
    add_field("ERR_STATUS_TAG", 8, 7);
    add_field("ERR_STATUS_TABLE", 16, 6);
    add_field("ERR_ROW_ROW", 0, 28);
    add_field("ERR_BAG_BAG", 0, 16);
  endfunction

  function automatic int unsigned hdr(string name);
    int unsigned value;
    if (pool_regs_find(name, value) == 0) fail($sformatf("the register header has no %s", name));
    return value;
  endfunction

  function automatic bit [11:0] reg_addr(string name);
    foreach (regs[index]) if (regs[index].name == name) return regs[index].offset;
    fail($sformatf("no register %s", name));
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, stepped on the bus and event inputs
  // ---------------------------------------------------------------------------

  bit            [31:0] m_format                  [       2];
  bit            [31:0] m_counter                 [Counters];
  bit                   m_enable;
  bit            [ 2:0] m_tenant;
  bit                   m_irq_status;
  bit                   m_irq_enable;
  bit                   m_err_valid;
  bit                   m_err_overflow;
  pool_err_evt_t        m_err;
  bit            [31:0] m_err_count;
  bit                   m_setup_prev;
  bit                   m_access;
  bit            [31:0] m_exp_rdata;
  bit                   m_exp_err;

  // Statistics
  int                   stat_reads = 0;
  int                   stat_writes = 0;
  int                   stat_slverr = 0;
  int                   stat_tenant_refused = 0;
  int                   stat_tenant_taken = 0;
  int                   stat_logged = 0;
  int                   stat_overflow = 0;
  int                   stat_events = 0;
  int                   stat_clear_with_event = 0;

  function automatic void model_reset();
    foreach (m_format[index]) m_format[index] = '0;
    foreach (m_counter[index]) m_counter[index] = '0;
    m_enable = 1'b0;
    m_tenant = '0;
    m_irq_status = 1'b0;
    m_irq_enable = 1'b0;
    m_err_valid = 1'b0;
    m_err_overflow = 1'b0;
    m_err = '0;
    m_err_count = '0;
    m_setup_prev = 1'b0;
    m_access = 1'b0;
    m_exp_rdata = '0;
    m_exp_err = 1'b0;
  endfunction

  function automatic bit [31:0] config_value();
    return 32'(Training) | (NumTenants << 4) | (NumSlots << 8) | (ReqCredits << 16) |
        ((Training ? PayCredits : 0) << 24) | ((Training ? GradRows : 0) << 28);
  endfunction

  function automatic bit [31:0] status_value();
    return 32'(status.idle) | (32'(status.slots) << 8) | (32'(status.req_credits) << 16) |
        ((32'(status.pay_credits) & 32'hF) << 24) | ((32'(grad_rows) & 32'h7) << 28);
  endfunction

  // Fields that the specification names for each code
  function automatic pool_err_evt_t named_fields(pool_err_evt_t event_in);
    pool_err_evt_t event_out = '0;
    event_out.valid = 1'b1;
    event_out.code  = event_in.code;
    case (event_in.code)
      POOL_ERR_ROW_POISON, POOL_ERR_ROW_DECERR: begin
        event_out.tag = event_in.tag;
        event_out.table_id = event_in.table_id;
        event_out.row = event_in.row;
        event_out.bag_id = event_in.bag_id;
      end
      POOL_ERR_FORMAT, POOL_ERR_DIRECTION, POOL_ERR_BACKWARD: begin
        event_out.table_id = event_in.table_id;
        event_out.row = event_in.row;
        event_out.bag_id = event_in.bag_id;
      end
      POOL_ERR_RSP_TAG, POOL_ERR_RSP_LENGTH, POOL_ERR_RSP_OPCODE: event_out.tag = event_in.tag;
      default: ;
    endcase
    return event_out;
  endfunction

  function automatic bit [31:0] model_read(bit [11:0] address);
    address[1:0] = 2'b00;
    case (address)
      12'h000: return 32'h425A_504C;
      12'h004: return config_value();
      12'h008: return 32'(m_irq_status);
      12'h00C: return 32'(m_irq_enable);
      12'h010: return 32'(m_enable);
      12'h014: return 32'(m_tenant);
      12'h018: return status_value();
      12'h020: return m_format[0];
      12'h024: return m_format[1];
      12'h030: begin
        return 32'(m_err_valid) | (32'(m_err_overflow) << 1) | (32'(m_err.code) << 4) |
            (32'(m_err.tag) << 8) | (32'(m_err.table_id) << 16);
      end
      12'h034: return 32'(m_err.row);
      12'h038: return 32'(m_err.bag_id);
      12'h03C: return m_err_count;
      12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094: return m_counter[(address-12'h080)/4];
      default: return '0;
    endcase
  endfunction

  function automatic bit is_read_only(bit [11:0] address);
    address[1:0] = 2'b00;
    return address inside {12'h000, 12'h004, 12'h018, 12'h030, 12'h034, 12'h038, 12'h03C};
  endfunction

  function automatic bit is_tenant(bit [11:0] address);
    return {address[11:2], 2'b00} == 12'h014;
  endfunction

  // Compare the outputs of the cycle that ends with the model
  function automatic void model_check();
    check_equal("pready", pready, m_access);
    check_equal("prdata", prdata, m_access ? m_exp_rdata : 32'h0);
    check_equal("pslverr", pslverr, m_access ? m_exp_err : 1'b0);
    check_equal("irq_o", irq, m_irq_status && m_irq_enable);
    check_equal("enable_o", enable, m_enable);
    check_equal("format_o", format, {m_format[1], m_format[0]});
    check_equal("tenant_o", tenant, m_tenant);
    check_equal("tenant_hold_o", tenant_hold, m_setup_prev && pwrite && is_tenant(paddr));
  endfunction

  // Advance the model by the cycle that ends: the access decided in a wait
  // cycle, then its write, then the events of the cycle
  function automatic void model_step();
    pool_err_evt_t        sources                        [5];
    bit                   tenant_event = 1'b0;
    bit                   clear_log = 1'b0;
    bit                   irq_clear = 1'b0;
    int                   counter_clear = -1;
    int                   events = 0;
    bit            [11:0] address = {paddr[11:2], 2'b00};

    m_access = m_setup_prev;
    m_exp_rdata = '0;
    m_exp_err = 1'b0;
    if (m_setup_prev) begin
      if (!pwrite) begin
        m_exp_rdata = model_read(address);
        stat_reads++;
      end else begin
        stat_writes++;
        if (pstrb != 4'hF || is_read_only(address)) begin
          m_exp_err = 1'b1;
        end else if (is_tenant(address)) begin
          if (!status.idle || (32'(pwdata[2:0]) >= NumTenants)) begin
            m_exp_err = 1'b1;
            tenant_event = 1'b1;
            stat_tenant_refused++;
          end else begin
            m_tenant = pwdata[2:0];
            stat_tenant_taken++;
          end
        end else begin
          case (address)
            12'h008: irq_clear = pwdata[0];
            12'h00C: m_irq_enable = pwdata[0];
            12'h010: m_enable = pwdata[0];
            12'h020: m_format[0] = pwdata;
            12'h024: m_format[1] = pwdata;
            12'h040: clear_log = 1'b1;
            12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094:
            counter_clear = (address - 12'h080) / 4;
            default: ;
          endcase
        end
        if (m_exp_err) stat_slverr++;
      end
    end

    // Counters: the clear first, then the event of the same cycle
    for (int index = 0; index < int'(Counters); index++) begin
      if (counter_clear == index) m_counter[index] = '0;
      m_counter[index] += 32'(ctr[index]);
    end

    // Error log in priority order, after a clear of the same cycle
    sources[0] = rsp_err;
    sources[1] = row_err;
    sources[2] = cmd_err;
    sources[3] = '0;
    sources[3].valid = tenant_event;
    sources[3].code = POOL_ERR_TENANT;
    sources[4] = credit_err;
    if (clear_log) begin
      m_err_valid = 1'b0;
      m_err_overflow = 1'b0;
      m_err = '0;
      m_err_count = '0;
    end
    foreach (sources[index]) begin
      if (sources[index].valid) begin
        events++;
        if (clear_log) stat_clear_with_event++;
        if (m_err_valid) begin
          m_err_overflow = 1'b1;
          stat_overflow++;
        end else begin
          m_err_valid = 1'b1;
          m_err = named_fields(sources[index]);
          stat_logged++;
        end
        if (m_err_count != '1) m_err_count++;
      end
    end
    stat_events += events;

    // Interrupt: an event wins over the clear of the same cycle
    if (irq_clear) m_irq_status = 1'b0;
    if (events != 0) m_irq_status = 1'b1;

    m_setup_prev = psel && !penable;
  endfunction

  // Check every output while in reset, and the model out of it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_check();
      model_step();
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_equal("pready in reset", pready, 1'b0);
      check_equal("pslverr in reset", pslverr, 1'b0);
      check_equal("irq_o in reset", irq, 1'b0);
      check_equal("enable_o in reset", enable, 1'b0);
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  // Events driven in the wait cycle of the next access
  bit                  hook_on = 1'b0;
  pool_err_evt_t       hook_rsp = '0;
  pool_err_evt_t       hook_row = '0;
  pool_err_evt_t       hook_cmd = '0;
  pool_err_evt_t       hook_credit = '0;
  bit            [5:0] hook_ctr = '0;
  bit                  hook_idle_set = 1'b0;
  bit                  hook_idle = 1'b0;
  bit                  back_to_back = 1'b0;

  task automatic apb(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                     output bit [31:0] read_data, output bit slave_error);
    int wait_cycles;
    if (!back_to_back || !psel) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = strobe;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    if (hook_on) begin
      rsp_err = hook_rsp;
      row_err = hook_row;
      cmd_err = hook_cmd;
      credit_err = hook_credit;
      ctr = hook_ctr;
      if (hook_idle_set) status.idle = hook_idle;
    end
    @(posedge clk);
    if (pready) fail($sformatf("pready in the wait cycle of an access to 0x%03h", address));
    @(negedge clk);
    if (hook_on) begin
      rsp_err = '0;
      row_err = '0;
      cmd_err = '0;
      credit_err = '0;
      ctr = '0;
      hook_on = 1'b0;
    end
    wait_cycles = 1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!pready && wait_cycles < 4);
    if (wait_cycles != 2)
      fail($sformatf("access to 0x%03h took %0d cycles", address, wait_cycles + 1));
    read_data   = prdata;
    slave_error = pslverr;
    @(negedge clk);
    if (back_to_back && $urandom_range(1) == 0) return;
    psel = 1'b0;
    penable = 1'b0;
    if ($urandom_range(3) == 0) begin
      pwrite = 1'($urandom);
      paddr  = 12'($urandom);
      pwdata = $urandom;
      pstrb  = 4'($urandom);
    end
  endtask

  // Drop the bus at once, since an access can end with it still held for a
  // following setup, and stay idle for one cycle
  task automatic apb_idle();
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
  endtask

  task automatic write_expect(bit [11:0] address, bit [31:0] data, bit expect_error);
    bit [31:0] unused;
    bit        slave_error;
    apb(1'b1, address, data, 4'hF, unused, slave_error);
    check_equal($sformatf("PSLVERR of write to 0x%03h", address), slave_error, expect_error);
  endtask

  task automatic read_expect(bit [11:0] address, bit [31:0] expected);
    bit [31:0] data;
    bit        slave_error;
    apb(1'b0, address, '0, 4'($urandom), data, slave_error);
    check_equal($sformatf("read of 0x%03h", address), data, expected);
    check_equal($sformatf("PSLVERR of read of 0x%03h", address), slave_error, 1'b0);
  endtask

  task automatic read_reg(bit [11:0] address, output bit [31:0] data);
    bit slave_error;
    apb(1'b0, address, '0, 4'hF, data, slave_error);
  endtask

  // ---------------------------------------------------------------------------
  // Event drivers
  // ---------------------------------------------------------------------------

  int p_ctr = 0;
  int p_err = 0;
  int p_status = 0;
  bit events_on = 1'b0;

  function automatic pool_err_evt_t random_event(int link);
    pool_err_evt_t event_value;
    event_value = '{
        valid: 1'b1,
        code: POOL_ERR_NONE,
        tag: slot_id_t'($urandom),
        table_id: table_t'($urandom),
        row: row_t'($urandom),
        bag_id: bag_id_t'($urandom)
    };
    case (link)
      0: event_value.code = pool_err_e'(POOL_ERR_RSP_TAG + $urandom_range(2));
      1: event_value.code = pool_err_e'(POOL_ERR_ROW_POISON + $urandom_range(1));
      2: event_value.code = pool_err_e'(POOL_ERR_FORMAT + $urandom_range(2));
      default: event_value.code = POOL_ERR_CREDIT_SURPLUS;
    endcase
    return event_value;
  endfunction

  function automatic void random_status();
    status.idle = 1'($urandom_range(2) != 0);
    status.slots = status.idle ? '0 : SlotCountW'($urandom_range(NumSlots));
    status.req_credits = status.idle ? CreditCountW'(ReqCredits) :
        CreditCountW'($urandom_range(ReqCredits));
    status.pay_credits = !Training ? '0 : status.idle ? CreditCountW'(PayCredits) :
        CreditCountW'($urandom_range(PayCredits));
    grad_rows = Training ? GradRowCountW'($urandom_range(GradRows)) : '0;
  endfunction

  always @(negedge clk) begin
    if (events_on && rst_n) begin
      for (int index = 0; index < int'(Counters); index++) ctr[index] = $urandom_range(99) < p_ctr;
      rsp_err = ($urandom_range(99) < p_err) ? random_event(0) : '0;
      row_err = ($urandom_range(99) < p_err) ? random_event(1) : '0;
      cmd_err = ($urandom_range(99) < p_err) ? random_event(2) : '0;
      credit_err = ($urandom_range(99) < p_err) ? random_event(3) : '0;
      if ($urandom_range(99) < p_status) random_status();
    end
  end

  task automatic events_off();
    events_on = 1'b0;
    @(negedge clk);
    ctr = '0;
    rsp_err = '0;
    row_err = '0;
    cmd_err = '0;
    credit_err = '0;
  endtask

  function automatic void status_idle();
    status.idle = 1'b1;
    status.slots = '0;
    status.req_credits = CreditCountW'(ReqCredits);
    status.pay_credits = Training ? CreditCountW'(PayCredits) : '0;
    grad_rows = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic reset_dut(int cycles);
    #1 rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The header names every register and field at its specified place
  task automatic test_header();
    $display("%s: header against the register map", Name);
    foreach (regs[index]) begin
      check_equal({"header offset of ", regs[index].name}, hdr({"BZT_POOL_", regs[index].name}),
                  regs[index].offset);
    end
    foreach (fields[index]) begin
      bit [31:0] mask = ((64'(1) << fields[index].width) - 1) << fields[index].lsb;
      check_equal({"header shift of ", fields[index].name}, hdr(
                  {"BZT_POOL_", fields[index].name, "_SHIFT"}), fields[index].lsb);
      check_equal({"header mask of ", fields[index].name}, hdr(
                  {"BZT_POOL_", fields[index].name, "_MASK"}), mask);
    end
    check_equal("header ID value", hdr("BZT_POOL_ID_VALUE"), 32'h425A_504C);
    for (int code = 1; code <= 10; code++) begin
      string names[10] = '{
          "ROW_POISON",
          "ROW_DECERR",
          "FORMAT",
          "DIRECTION",
          "BACKWARD",
          "RSP_TAG",
          "RSP_LENGTH",
          "RSP_OPCODE",
          "TENANT",
          "CREDIT_SURPLUS"
      };
      check_equal({"header code of ", names[code-1]}, hdr({"BZT_POOL_ERR_", names[code-1]}), code);
    end
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      check_equal($sformatf("format register of table %0d", table_index), pool_regs_format_reg(
                  table_index), (table_index < 32) ? 12'h020 : 12'h024);
      check_equal($sformatf("format bit of table %0d", table_index), pool_regs_format_bit(
                  table_index), 32'(1) << (table_index % 32));
    end
  endtask

  // Every register at its reset value, and the build values
  task automatic test_reset_values();
    bit [31:0] expected_status;
    $display("%s: reset values", Name);
    status_idle();
    expected_status = Training ? 32'h0810_0001 : 32'h0010_0001;
    if (ReqCredits != DefaultReqCredits || PayCredits != DefaultPayCredits) begin
      expected_status = status_value();
    end
    read_expect(hdr("BZT_POOL_ID"), hdr("BZT_POOL_ID_VALUE"));
    read_expect(hdr("BZT_POOL_CONFIG"), config_value());
    read_expect(hdr("BZT_POOL_STATUS"), expected_status);
    foreach (regs[index]) begin
      if (!(regs[index].name inside {"ID", "CONFIG", "STATUS"}))
        read_expect(regs[index].offset, '0);
    end
  endtask

  // Writable bits read back, others read zero; address bits 1:0 are ignored
  task automatic test_read_write();
    $display("%s: read and write", Name);
    write_expect(reg_addr("CTRL") | 12'(3), 32'hFFFF_FFFF, 1'b0);
    read_expect(reg_addr("CTRL"), 32'h1);
    write_expect(reg_addr("IRQ_ENABLE"), 32'hFFFF_FFFE, 1'b0);
    read_expect(reg_addr("IRQ_ENABLE") | 12'(2), 32'h0);
    write_expect(reg_addr("FORMAT_LO"), 32'hA5A5_0F0F, 1'b0);
    write_expect(reg_addr("FORMAT_HI"), 32'h1234_5678, 1'b0);
    read_expect(reg_addr("FORMAT_LO"), 32'hA5A5_0F0F);
    read_expect(reg_addr("FORMAT_HI"), 32'h1234_5678);
    check_equal("format_o", format, 64'h1234_5678_A5A5_0F0F);
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      bit [31:0] data;
      read_reg(12'(pool_regs_format_reg(table_index)), data);
      check_equal($sformatf("format of table %0d", table_index), (data & pool_regs_format_bit(
                  table_index)) != 0, format[table_index]);
    end
    status_idle();
    write_expect(reg_addr("TENANT"), 32'hFFFF_FFF8 | (NumTenants - 1), 1'b0);
    read_expect(reg_addr("TENANT"), NumTenants - 1);
    write_expect(reg_addr("TENANT"), pool_regs_prep_tenant(0), 1'b0);
    read_expect(reg_addr("TENANT"), 0);

    // Unlisted offsets read zero and ignore writes
    foreach (regs[index]) begin
      if (regs[index].access == ACC_WO) read_expect(regs[index].offset, '0);
    end
    for (int unlisted = 0; unlisted < 64; unlisted++) begin
      bit [11:0] address;
      do address = 12'($urandom) & 12'hFFC; while (is_listed(address));
      write_expect(address, $urandom, 1'b0);
      read_expect(address, '0);
    end
  endtask

  function automatic bit is_listed(bit [11:0] address);
    foreach (regs[index]) if (regs[index].offset == address) return 1'b1;
    return 1'b0;
  endfunction

  // Partial strobes at any address and read-only registers give PSLVERR
  // without effect; reads never do
  task automatic test_slverr();
    bit [31:0] unused;
    bit        slave_error;
    $display("%s: PSLVERR", Name);
    status_idle();
    foreach (regs[index]) begin
      bit [3:0] strobe;
      do strobe = 4'($urandom); while (strobe == 4'hF);
      apb(1'b1, regs[index].offset, 32'hFFFF_FFFF, strobe, unused, slave_error);
      check_equal({"PSLVERR of a partial write to ", regs[index].name}, slave_error, 1'b1);
      write_expect(regs[index].offset, 32'hFFFF_FFFF,
                   (regs[index].access == ACC_RO) ||
                   ((regs[index].access == ACC_TENANT) && (NumTenants < MaxTenants)));
      read_expect(regs[index].offset, model_read(regs[index].offset));
    end
    apb(1'b1, 12'h07C, 32'h1, 4'h3, unused, slave_error);
    check_equal("PSLVERR of a partial write to an unlisted offset", slave_error, 1'b1);
    write_expect(reg_addr("ERR_CLEAR"), 32'h0, 1'b0);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    check_equal("err count after partial writes", m_err_count, 0);
  endtask

  // Tenant writes against STATUS.idle in the wait cycle
  task automatic test_tenant();
    bit [31:0] data;
    $display("%s: tenant check", Name);
    status_idle();
    write_expect(reg_addr("TENANT"), 32'h0, 1'b0);
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h1, 1'b0);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);

    // Not idle: refused, logged, counted, interrupt
    status.idle  = 1'b0;
    status.slots = SlotCountW'(3);
    write_expect(reg_addr("TENANT"), 32'h1, 1'b1);
    read_expect(reg_addr("TENANT"), 32'h0);
    read_reg(reg_addr("ERR_STATUS"), data);
    check_equal("code of a refused tenant write", pool_regs_get_err_code(data), 9);
    check_equal("ERR_STATUS of a refused tenant write", data, 32'h91);
    read_expect(reg_addr("ERR_COUNT"), 32'h1);
    read_expect(reg_addr("IRQ_STATUS"), 32'h1);
    check_equal("irq_o after a refused tenant write", irq, 1'b1);

    // Idle in the setup cycle, busy in the wait cycle: refused
    status_idle();
    hook_on = 1'b1;
    hook_idle_set = 1'b1;
    hook_idle = 1'b0;
    write_expect(reg_addr("TENANT"), 32'h1, 1'b1);
    read_expect(reg_addr("TENANT"), 32'h0);
    read_expect(reg_addr("ERR_COUNT"), 32'h2);
    read_reg(reg_addr("ERR_STATUS"), data);
    check_equal("overflow after a second refusal", data[1], 1'b1);

    // Busy in the setup cycle, idle in the wait cycle: taken
    status.idle = 1'b0;
    hook_on = 1'b1;
    hook_idle_set = 1'b1;
    hook_idle = 1'b1;
    write_expect(reg_addr("TENANT"), 32'h1, 1'b0);
    hook_idle_set = 1'b0;
    read_expect(reg_addr("TENANT"), 32'h1);
    check_equal("tenant_o", tenant, 3'd1);

    // A tenant beyond the build is refused even when idle
    status_idle();
    if (NumTenants < MaxTenants) begin
      write_expect(reg_addr("TENANT"), NumTenants, 1'b1);
      read_expect(reg_addr("TENANT"), 32'h1);
    end
    write_expect(reg_addr("TENANT"), 32'h0, 1'b0);

    // A partial tenant write is refused but not logged
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    status.idle = 1'b0;
    begin
      bit [31:0] unused;
      bit        slave_error;
      apb(1'b1, reg_addr("TENANT"), 32'h1, 4'h1, unused, slave_error);
      check_equal("PSLVERR of a partial tenant write", slave_error, 1'b1);
    end
    read_expect(reg_addr("ERR_STATUS"), 32'h0);
    status_idle();
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h0, 1'b0);
  endtask

  // Counters count, wrap at 32 bits and clear with an event of the same cycle
  task automatic test_counters();
    $display("%s: counters", Name);
    for (int index = 0; index < int'(Counters); index++) begin
      write_expect(12'h080 + 12'(4 * index), $urandom, 1'b0);
      read_expect(12'h080 + 12'(4 * index), 32'h0);
    end
    for (int index = 0; index < int'(Counters); index++) begin
      int pulses = $urandom_range(1, 9);
      repeat (pulses) begin
        @(negedge clk);
        ctr[index] = 1'b1;
        @(negedge clk);
        ctr[index] = 1'b0;
      end
      read_expect(12'h080 + 12'(4 * index), pulses);
    end

    // Clear in the wait cycle of an event on the same counter
    for (int index = 0; index < int'(Counters); index++) begin
      hook_on  = 1'b1;
      hook_ctr = 6'(1) << index;
      write_expect(12'h080 + 12'(4 * index), 32'hFFFF_FFFF, 1'b0);
      read_expect(12'h080 + 12'(4 * index), 32'h1);
    end
    hook_ctr = '0;
  endtask

  // Error log: the first event, overflow, priority in one cycle, fields
  task automatic test_error_log();
    bit            [31:0] data;
    pool_err_evt_t        event_value;
    $display("%s: error log", Name);
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h1, 1'b0);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    check_equal("irq_o after clear", irq, 1'b0);

    // One event of each code, fields it does not name read zero
    for (int link = 0; link < 4; link++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        event_value = random_event(link);
        write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
        @(negedge clk);
        case (link)
          0: rsp_err = event_value;
          1: row_err = event_value;
          2: cmd_err = event_value;
          default: credit_err = event_value;
        endcase
        @(negedge clk);
        rsp_err = '0;
        row_err = '0;
        cmd_err = '0;
        credit_err = '0;
        event_value = named_fields(event_value);
        read_expect(reg_addr("ERR_STATUS"),
                    32'h1 | (32'(event_value.code) << 4) |
                    (32'(event_value.tag) << 8) | (32'(event_value.table_id) << 16));
        read_expect(reg_addr("ERR_ROW"), 32'(event_value.row));
        read_expect(reg_addr("ERR_BAG"), 32'(event_value.bag_id));
        read_expect(reg_addr("ERR_COUNT"), 32'h1);
      end
    end

    // Three links in one cycle: the response error is logged, the others
    // set overflow, and all three count
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    @(negedge clk);
    rsp_err = random_event(0);
    row_err = random_event(1);
    cmd_err = random_event(2);
    event_value = named_fields(rsp_err);
    @(negedge clk);
    rsp_err = '0;
    row_err = '0;
    cmd_err = '0;
    credit_err = '0;
    read_expect(reg_addr("ERR_STATUS"),
                32'h3 | (32'(event_value.code) << 4) | (32'(event_value.tag) << 8));
    read_expect(reg_addr("ERR_COUNT"), 32'h3);

    // Row and command errors: the row error wins
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    @(negedge clk);
    row_err = random_event(1);
    cmd_err = random_event(2);
    event_value = named_fields(row_err);
    @(negedge clk);
    row_err = '0;
    cmd_err = '0;
    credit_err = '0;
    read_expect(reg_addr("ERR_STATUS"),
                32'h3 | (32'(event_value.code) << 4) |
                (32'(event_value.tag) << 8) | (32'(event_value.table_id) << 16));
    read_expect(reg_addr("ERR_ROW"), 32'(event_value.row));

    // A refused tenant write with a command error in its wait cycle: the
    // command error wins, both count
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    status.idle = 1'b0;
    hook_on = 1'b1;
    hook_cmd = random_event(2);
    event_value = named_fields(hook_cmd);
    write_expect(reg_addr("TENANT"), 32'h1, 1'b1);
    hook_cmd = '0;
    status_idle();
    read_expect(reg_addr("ERR_STATUS"),
                32'h3 | (32'(event_value.code) << 4) | (32'(event_value.table_id) << 16));
    read_expect(reg_addr("ERR_COUNT"), 32'h2);

    // A refused tenant write with a credit surplus in its wait cycle: the
    // tenant refusal wins, both count
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    status.idle = 1'b0;
    hook_on = 1'b1;
    hook_credit = random_event(3);
    write_expect(reg_addr("TENANT"), 32'h1, 1'b1);
    hook_credit = '0;
    status_idle();
    read_expect(reg_addr("ERR_STATUS"), 32'h3 | (32'(POOL_ERR_TENANT) << 4));
    read_expect(reg_addr("ERR_COUNT"), 32'h2);

    // A credit surplus alone: no fields, whatever the link carries
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    @(negedge clk);
    credit_err = random_event(3);
    @(negedge clk);
    credit_err = '0;
    read_expect(reg_addr("ERR_STATUS"), 32'h1 | (32'(POOL_ERR_CREDIT_SURPLUS) << 4));
    read_expect(reg_addr("ERR_ROW"), 32'h0);
    read_expect(reg_addr("ERR_BAG"), 32'h0);
    read_expect(reg_addr("ERR_COUNT"), 32'h1);

    // A clear in the cycle of an event: the event is logged and counted
    hook_on = 1'b1;
    hook_row = random_event(1);
    event_value = named_fields(hook_row);
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    hook_row = '0;
    read_expect(reg_addr("ERR_STATUS"),
                32'h1 | (32'(event_value.code) << 4) |
                (32'(event_value.tag) << 8) | (32'(event_value.table_id) << 16));
    read_expect(reg_addr("ERR_COUNT"), 32'h1);

    // An interrupt clear in the cycle of an event: the bit stays set
    hook_on  = 1'b1;
    hook_rsp = random_event(0);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    hook_rsp = '0;
    read_expect(reg_addr("IRQ_STATUS"), 32'h1);
    check_equal("irq_o after a clear that met an event", irq, 1'b1);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    read_expect(reg_addr("IRQ_STATUS"), 32'h0);
    check_equal("irq_o after clear", irq, 1'b0);

    // The enable masks the level, not the status
    write_expect(reg_addr("IRQ_ENABLE"), 32'h0, 1'b0);
    @(negedge clk);
    cmd_err = random_event(2);
    @(negedge clk);
    cmd_err = '0;
    credit_err = '0;
    read_expect(reg_addr("IRQ_STATUS"), 32'h1);
    check_equal("irq_o while disabled", irq, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h1, 1'b0);
    check_equal("irq_o once enabled", irq, 1'b1);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h0, 1'b0);
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
  endtask

  // Random accesses under random events, all checked by the model
  task automatic test_random(int accesses);
    bit [31:0] unused;
    bit        slave_error;
    $display("%s: %0d random accesses under events", Name, accesses);
    events_on = 1'b1;
    p_ctr = 30;
    p_err = 3;
    p_status = 10;
    back_to_back = 1'b1;
    for (int access = 0; access < accesses; access ++) begin
      bit [11:0] address;
      bit [31:0] data;
      bit [ 3:0] strobe;
      bit        write;
      int        pick = $urandom_range(99);
      if (pick < 85) address = regs[$urandom_range(regs.size()-1)].offset;
      else address = 12'($urandom);
      if ($urandom_range(3) == 0) address[1:0] = 2'($urandom);
      write  = $urandom_range(1);
      strobe = ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
      data   = $urandom;
      // Keep the interrupt and error log busy but not stuck
      if (is_tenant(address) && $urandom_range(1) == 0)
        data[2:0] = 3'($urandom_range(NumTenants - 1));
      apb(write, address, data, strobe, unused, slave_error);
      if (!back_to_back || $urandom_range(7) == 0) repeat ($urandom_range(3)) apb_idle();
      if (access % 5000 == 4999) $display("%s: %0d accesses", Name, access + 1);
    end
    back_to_back = 1'b0;
    apb_idle();
    events_off();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_traffic(int rounds);
    bit [31:0] unused;
    bit        slave_error;
    $display("%s: reset in mid-traffic, %0d rounds", Name, rounds);
    for (int round = 0; round < rounds; round++) begin
      events_on = 1'b1;
      p_ctr = 30;
      p_err = 5;
      p_status = 10;
      fork
        begin
          forever begin
            bit [11:0] address = regs[$urandom_range(regs.size()-1)].offset;
            apb(1'($urandom), address, $urandom, 4'hF, unused, slave_error);
          end
        end
        begin
          repeat ($urandom_range(5, 60)) @(posedge clk);
          #($urandom_range(1, 9));
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      events_on = 1'b0;
      ctr = '0;
      rsp_err = '0;
      row_err = '0;
      cmd_err = '0;
      credit_err = '0;
      psel = 1'b0;
      penable = 1'b0;
      @(posedge clk);
      repeat ($urandom_range(1, 3)) @(negedge clk);

      // Release with a setup cycle in the first cycle after reset
      rst_n = 1'b1;
      status_idle();
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = reg_addr("ERR_COUNT");
      pstrb = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      check_equal("pready in the wait cycle after reset", pready, 1'b0);
      @(posedge clk);
      check_equal("pready in the access cycle after reset", pready, 1'b1);
      check_equal("ERR_COUNT after reset", prdata, 32'h0);
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      read_expect(reg_addr("CTRL"), 32'h0);
      read_expect(reg_addr("TENANT"), 32'h0);
      read_expect(reg_addr("FWD_BAGS"), 32'h0);
    end
  endtask

  initial begin
    define_regs();
    define_fields();
    status_idle();
    $display("%s: Training %0d, %0d slots, %0d tenants", Name, Training, NumSlots, NumTenants);
    reset_dut(4);
    test_header();
    test_reset_values();
    test_read_write();
    test_slverr();
    test_tenant();
    test_counters();
    test_error_log();
    test_random(RandomAccesses);
    test_reset_traffic(20);
    test_random(2000);
    repeat (4) @(negedge clk);
    $display("%s: %0d checks, %0d reads, %0d writes, %0d PSLVERR, tenant %0d taken %0d refused",
             Name, checks, stat_reads, stat_writes, stat_slverr, stat_tenant_taken,
             stat_tenant_refused);
    $display("%s: %0d error events, %0d logged, %0d overflow, %0d met a clear", Name, stat_events,
             stat_logged, stat_overflow, stat_clear_with_event);
    if (stat_tenant_refused == 0 || stat_tenant_taken == 0 || stat_overflow == 0) begin
      fail("random traffic missed a case");
    end
    if (errors == 0) $display("%s: PASS", Name);
    else $display("%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule
