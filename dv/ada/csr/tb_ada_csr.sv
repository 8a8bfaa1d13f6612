// Adagrad engine register file test

module tb_ada_csr #(
    parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
    parameter int unsigned ReqCredits = bzt_ada_pkg::AdaDefaultReqCredits,
    parameter int unsigned PayCredits = bzt_ada_pkg::AdaDefaultPayCredits,
    parameter int unsigned StateRows = bzt_ada_pkg::MaxStateRows,
    parameter string Name = "tb_ada_csr"
);
  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;

  localparam int unsigned RandomAccesses = 20000;
  localparam int unsigned WatchdogCycles = 800000;
  localparam int unsigned Counters = 6;
  localparam int unsigned Tables = 64;
  localparam int unsigned Log2StateRows = $clog2(StateRows);

  // Register header over DPI
  import "DPI-C" function int ada_regs_find(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned ada_regs_table_ctrl(input int unsigned table_index);
  import "DPI-C" function int unsigned ada_regs_table_state_base(input int unsigned table_index);
  import "DPI-C" function int unsigned ada_regs_table_state_rows(input int unsigned table_index);
  import "DPI-C" function int unsigned ada_regs_state_cmd(
    input int unsigned op,
    input int unsigned table_index
  );
  import "DPI-C" function int unsigned ada_regs_get_err_code(input int unsigned value);
  import "DPI-C" function int unsigned ada_regs_prep_tenant(input int unsigned value);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic                              psel = 1'b0;
  logic                              penable = 1'b0;
  logic                              pwrite = 1'b0;
  logic              [ ApbAddrW-1:0] paddr = '0;
  logic              [         31:0] pwdata = '0;
  logic              [          3:0] pstrb = '0;
  logic              [          2:0] pprot = '0;
  logic                              pready;
  logic              [         31:0] prdata;
  logic                              pslverr;
  logic                              irq;
  logic                              enable;
  tenant_t                           tenant;
  ada_table_cfg_t    [NumTables-1:0] table_cfg;
  fp32_t                             lr;
  fp32_t                             eps;
  logic                              fence;
  ada_state_cmd_t                    cmd;
  ada_state_done_t                   done = '0;
  logic                              intake_idle = 1'b1;
  logic                              rsp_idle = 1'b1;
  ada_issue_status_t                 issue_status = '0;
  ada_err_evt_t                      req_err = '0;
  ada_err_evt_t                      pay_err = '0;
  ada_err_evt_t                      admit_err = '0;
  ada_err_evt_t                      state_err = '0;
  ada_err_evt_t                      rsp_err = '0;
  ada_err_evt_t                      issue_err = '0;
  logic              [ Counters-1:0] ctr = '0;
  logic                              ctr_corrected = 1'b0;

  bzt_ada_csr #(
      .NumTenants(NumTenants),
      .ReqCredits(ReqCredits),
      .PayCredits(PayCredits),
      .StateRows (StateRows)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .enable_o       (enable),
      .tenant_o       (tenant),
      .table_cfg_o    (table_cfg),
      .lr_o           (lr),
      .eps_o          (eps),
      .fence_o        (fence),
      .cmd_o          (cmd),
      .done_i         (done),
      .intake_idle_i  (intake_idle),
      .rsp_idle_i     (rsp_idle),
      .issue_status_i (issue_status),
      .req_err_i      (req_err),
      .pay_err_i      (pay_err),
      .admit_err_i    (admit_err),
      .state_err_i    (state_err),
      .rsp_err_i      (rsp_err),
      .issue_err_i    (issue_err),
      .ctr_lookup_i   (ctr[ACTR_LOOKUPS]),
      .ctr_update_i   (ctr[ACTR_UPDATES]),
      .ctr_raw_i      (ctr[ACTR_RAW_UPDATES]),
      .ctr_own_i      (ctr[ACTR_OWN_RSPS]),
      .ctr_row_error_i(ctr[ACTR_ROW_ERRORS]),
      .ctr_stall_i    (ctr[ACTR_STALLS]),
      .ctr_corrected_i(ctr_corrected)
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
    ACC_COUNTER,
    ACC_COMMAND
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
    add_reg("LR", 12'h020, ACC_RW);
    add_reg("EPS", 12'h024, ACC_RW);
    add_reg("ERR_STATUS", 12'h030, ACC_RO);
    add_reg("ERR_ROW", 12'h034, ACC_RO);
    add_reg("ERR_COUNT", 12'h038, ACC_RO);
    add_reg("ERR_CLEAR", 12'h03C, ACC_WO);
    add_reg("STATE_CMD", 12'h040, ACC_COMMAND);
    add_reg("STATE_ADDR", 12'h044, ACC_RW);
    add_reg("STATE_WDATA", 12'h048, ACC_RW);
    add_reg("STATE_RDATA", 12'h04C, ACC_RO);
    add_reg("STATE_STATUS", 12'h050, ACC_RO);
    add_reg("STATE_INIT", 12'h054, ACC_RW);
    add_reg("ECC_CORRECTED", 12'h058, ACC_COUNTER);
    add_reg("LOOKUPS", 12'h080, ACC_COUNTER);
    add_reg("UPDATES", 12'h084, ACC_COUNTER);
    add_reg("RAW_UPDATES", 12'h088, ACC_COUNTER);
    add_reg("OWN_RSPS", 12'h08C, ACC_COUNTER);
    add_reg("ROW_ERRORS", 12'h090, ACC_COUNTER);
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
    add_field("CONFIG_TENANTS", 4, 4);
    add_field("CONFIG_REQ_CREDITS", 8, 8);
    add_field("CONFIG_PAY_CREDITS", 16, 4);
    add_field("CONFIG_LOG2_STATE_ROWS", 24, 5);
    add_field("IRQ_ERROR", 0, 1);
    add_field("IRQ_STATE_DONE", 1, 1);
    add_field("CTRL_ENABLE", 0, 1);
    add_field("TENANT_TENANT", 0, 3);
    add_field("STATUS_IDLE", 0, 1);
    add_field("STATUS_FENCE", 1, 1);
    add_field("STATUS_REQ_CREDITS", 8, 8);
    add_field("STATUS_PAY_CREDITS", 16, 4);
    add_field("STATUS_RSP_CREDITS", 24, 8);
    add_field("ERR_STATUS_VALID", 0, 1);
    add_field("ERR_STATUS_OVERFLOW", 1, 1);
    add_field("ERR_STATUS_CODE", 4, 4);
    add_field("ERR_STATUS_TAG", 8, 7);
    add_field("ERR_STATUS_TABLE", 16, 6);
    add_field("ERR_ROW_ROW", 0, 28);
    add_field("STATE_CMD_OP", 0, 2);
    add_field("STATE_CMD_TABLE", 8, 6);
    add_field("STATE_ADDR_WORD", 0, 18);
    add_field("STATE_STATUS_BUSY", 0, 1);
    add_field("STATE_STATUS_CORRECTED", 1, 1);
    add_field("STATE_STATUS_UNCORRECTABLE", 2, 1);
    add_field("TABLE_CTRL_ADAGRAD", 0, 1);
    add_field("TABLE_CTRL_FORMAT", 1, 1);
    add_field("TABLE_STATE_BASE_WORD", 0, 18);
    add_field("TABLE_STATE_ROWS_ROWS", 0, 19);
  endfunction

  function automatic int unsigned hdr(string name);
    int unsigned value;
    if (ada_regs_find(name, value) == 0) fail($sformatf("the register header has no %s", name));
    return value;
  endfunction

  function automatic bit [11:0] reg_addr(string name);
    foreach (regs[index]) if (regs[index].name == name) return regs[index].offset;
    fail($sformatf("no register %s", name));
    return '0;
  endfunction

  function automatic bit [11:0] table_addr(int table_index, int field);
    return 12'h400 + 12'(16 * table_index) + 12'(4 * field);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, stepped on the bus and event inputs
  // ---------------------------------------------------------------------------

  bit                    m_enable;
  bit             [ 2:0] m_tenant;
  bit             [31:0] m_lr;
  bit             [31:0] m_eps;
  bit             [ 1:0] m_irq_status;
  bit             [ 1:0] m_irq_enable;
  bit                    m_err_valid;
  bit                    m_err_overflow;
  ada_err_evt_t          m_err;
  bit             [31:0] m_err_count;
  bit             [31:0] m_counter                 [Counters];
  bit             [31:0] m_ecc;
  bit             [17:0] m_state_addr;
  bit             [31:0] m_state_wdata;
  bit             [31:0] m_state_init;
  bit             [31:0] m_rdata;
  bit                    m_corrected;
  bit                    m_uncorrectable;
  bit                    m_busy;
  bit                    m_read_busy;
  bit                    m_fence;
  ada_state_cmd_t        m_cmd;
  bit                    m_adagrad                 [  Tables];
  bit                    m_format                  [  Tables];
  bit             [17:0] m_base                    [  Tables];
  bit             [18:0] m_rows                    [  Tables];
  bit                    m_setup_prev;
  bit                    m_access;
  bit             [31:0] m_exp_rdata;
  bit                    m_exp_err;

  // Statistics
  int                    stat_reads = 0;
  int                    stat_writes = 0;
  int                    stat_slverr = 0;
  int                    stat_tenant_refused = 0;
  int                    stat_tenant_taken = 0;
  int                    stat_region_refused = 0;
  int                    stat_region_taken = 0;
  int                    stat_cmd_taken            [       4] = '{0, 0, 0, 0};
  int                    stat_cmd_refused = 0;
  int                    stat_logged = 0;
  int                    stat_overflow = 0;
  int                    stat_events = 0;
  int                    stat_clear_with_event = 0;

  function automatic void model_reset();
    m_enable = 1'b0;
    m_tenant = '0;
    m_lr = '0;
    m_eps = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_err_valid = 1'b0;
    m_err_overflow = 1'b0;
    m_err = '0;
    m_err_count = '0;
    foreach (m_counter[index]) m_counter[index] = '0;
    m_ecc = '0;
    m_state_addr = '0;
    m_state_wdata = '0;
    m_state_init = '0;
    m_rdata = '0;
    m_corrected = 1'b0;
    m_uncorrectable = 1'b0;
    m_busy = 1'b0;
    m_read_busy = 1'b0;
    m_fence = 1'b0;
    m_cmd = '0;
    foreach (m_adagrad[index]) begin
      m_adagrad[index] = 1'b0;
      m_format[index] = 1'b0;
      m_base[index] = '0;
      m_rows[index] = '0;
    end
    m_setup_prev = 1'b0;
    m_access = 1'b0;
    m_exp_rdata = '0;
    m_exp_err = 1'b0;
  endfunction

  function automatic bit [31:0] config_value();
    return (NumTenants << 4) | (ReqCredits << 8) | (PayCredits << 16) | (Log2StateRows << 24);
  endfunction

  function automatic bit idle_now();
    return intake_idle && rsp_idle && issue_status.idle;
  endfunction

  function automatic bit [31:0] status_value();
    return 32'(idle_now()) | (32'(m_fence) << 1) | (32'(issue_status.req_credits) << 8) |
        ((32'(issue_status.pay_credits) & 32'hF) << 16) | (32'(issue_status.rsp_credits) << 24);
  endfunction

  // Fields that the specification names for each code
  function automatic ada_err_evt_t named_fields(ada_err_evt_t event_in);
    ada_err_evt_t event_out = '0;
    event_out.valid = 1'b1;
    event_out.code  = event_in.code;
    case (event_in.code)
      ADA_ERR_STATE_POISON, ADA_ERR_STATE_RANGE, ADA_ERR_NO_CREDIT, ADA_ERR_REQ_TENANT: begin
        event_out.tag = event_in.tag;
        event_out.table_id = event_in.table_id;
        event_out.row = event_in.row;
      end
      ADA_ERR_ROW_POISON, ADA_ERR_ROW_DECERR, ADA_ERR_RSP_STRAY: event_out.tag = event_in.tag;
      default: ;
    endcase
    return event_out;
  endfunction

  function automatic bit in_table_window(bit [11:0] address);
    return address >= 12'h400 && address < 12'h800;
  endfunction

  function automatic bit [31:0] model_read(bit [11:0] address);
    address[1:0] = 2'b00;
    if (in_table_window(address)) begin
      int table_index = (address - 12'h400) / 16;
      case (address[3:0])
        4'h0: return 32'(m_adagrad[table_index]) | (32'(m_format[table_index]) << 1);
        4'h4: return 32'(m_base[table_index]);
        4'h8: return 32'(m_rows[table_index]);
        default: return '0;
      endcase
    end
    case (address)
      12'h000: return 32'h425A_4144;
      12'h004: return config_value();
      12'h008: return 32'(m_irq_status);
      12'h00C: return 32'(m_irq_enable);
      12'h010: return 32'(m_enable);
      12'h014: return 32'(m_tenant);
      12'h018: return status_value();
      12'h020: return m_lr;
      12'h024: return m_eps;
      12'h030: begin
        return 32'(m_err_valid) | (32'(m_err_overflow) << 1) | (32'(m_err.code) << 4) |
            (32'(m_err.tag) << 8) | (32'(m_err.table_id) << 16);
      end
      12'h034: return 32'(m_err.row);
      12'h038: return m_err_count;
      12'h044: return 32'(m_state_addr);
      12'h048: return m_state_wdata;
      12'h04C: return m_rdata;
      12'h050: return 32'(m_busy) | (32'(m_corrected) << 1) | (32'(m_uncorrectable) << 2);
      12'h054: return m_state_init;
      12'h058: return m_ecc;
      12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094: return m_counter[(address-12'h080)/4];
      default: return '0;
    endcase
  endfunction

  function automatic bit is_read_only(bit [11:0] address);
    address[1:0] = 2'b00;
    return address inside {12'h000, 12'h004, 12'h018, 12'h030, 12'h034, 12'h038, 12'h04C, 12'h050};
  endfunction

  function automatic bit is_tenant(bit [11:0] address);
    return {address[11:2], 2'b00} == 12'h014;
  endfunction

  // Expected table outputs, packed as the package's struct array
  function automatic logic [$bits(table_cfg)-1:0] model_tables();
    ada_table_cfg_t [NumTables-1:0] value;
    for (int index = 0; index < int'(Tables); index++) begin
      value[index].adagrad = m_adagrad[index];
      value[index].format = format_e'(m_format[index]);
      value[index].state_base = m_base[index];
      value[index].state_rows = m_rows[index];
    end
    return value;
  endfunction

  // Compare the outputs of the cycle that ends with the model
  function automatic void model_check();
    check_equal("pready", pready, m_access);
    check_equal("prdata", prdata, m_access ? m_exp_rdata : 32'h0);
    check_equal("pslverr", pslverr, m_access ? m_exp_err : 1'b0);
    check_equal("irq_o", irq, |(m_irq_status & m_irq_enable));
    check_equal("enable_o", enable, m_enable);
    check_equal("tenant_o", tenant, m_tenant);
    check_equal("lr_o", lr, m_lr);
    check_equal("eps_o", eps, m_eps);
    check_equal("fence_o", fence, m_fence);
    check_equal("cmd_o.valid", cmd.valid, m_cmd.valid);
    if (m_cmd.valid) begin
      check_equal("cmd_o.op", cmd.op, m_cmd.op);
      check_equal("cmd_o.addr", cmd.addr, m_cmd.addr);
      if (m_cmd.op == STATE_OP_INIT) check_equal("cmd_o.count", cmd.count, m_cmd.count);
      if (m_cmd.op != STATE_OP_READ) check_equal("cmd_o.data", cmd.data, m_cmd.data);
    end
    checks++;
    if (table_cfg !== model_tables()) fail("table_cfg_o differs from the table registers");
  endfunction

  // Advance the model by the cycle that ends: the access decided in a wait
  // cycle, then its write, then the events of the cycle
  function automatic void model_step();
    ada_err_evt_t          sources                        [7];
    bit                    tenant_event = 1'b0;
    bit                    clear_log = 1'b0;
    bit             [ 1:0] irq_clear = '0;
    int                    counter_clear = -1;
    bit                    ecc_clear = 1'b0;
    int                    events = 0;
    bit             [11:0] address = {paddr[11:2], 2'b00};
    ada_state_cmd_t        next_cmd = '0;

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
          if (!idle_now() || (32'(pwdata[2:0]) >= NumTenants)) begin
            m_exp_err = 1'b1;
            tenant_event = 1'b1;
            stat_tenant_refused++;
          end else begin
            m_tenant = pwdata[2:0];
            stat_tenant_taken++;
          end
        end else if (in_table_window(address)) begin
          int table_index = (address - 12'h400) / 16;
          case (address[3:0])
            4'h0: begin
              m_adagrad[table_index] = pwdata[0];
              m_format[table_index]  = pwdata[1];
            end
            4'h4: begin
              if (32'(pwdata[17:0]) + 32'(m_rows[table_index]) > StateRows) begin
                m_exp_err = 1'b1;
                stat_region_refused++;
              end else begin
                m_base[table_index] = pwdata[17:0];
                stat_region_taken++;
              end
            end
            4'h8: begin
              if (32'(m_base[table_index]) + 32'(pwdata[18:0]) > StateRows) begin
                m_exp_err = 1'b1;
                stat_region_refused++;
              end else begin
                m_rows[table_index] = pwdata[18:0];
                stat_region_taken++;
              end
            end
            default: ;
          endcase
        end else if (address == 12'h040) begin
          state_op_e op = state_op_e'(pwdata[1:0]);
          int table_index = int'(pwdata[13:8]);
          if (m_busy || op == STATE_OP_NONE ||
              (op != STATE_OP_INIT && 32'(m_state_addr) >= StateRows)) begin
            m_exp_err = 1'b1;
            stat_cmd_refused++;
          end else begin
            next_cmd.valid = 1'b1;
            next_cmd.op = op;
            next_cmd.addr = (op == STATE_OP_INIT) ? m_base[table_index] : m_state_addr;
            next_cmd.count = (op == STATE_OP_INIT) ? m_rows[table_index] : 19'd1;
            next_cmd.data = (op == STATE_OP_INIT) ? m_state_init : m_state_wdata;
            stat_cmd_taken[op]++;
          end
        end else begin
          case (address)
            12'h008: irq_clear = pwdata[1:0];
            12'h00C: m_irq_enable = pwdata[1:0];
            12'h010: m_enable = pwdata[0];
            12'h020: m_lr = pwdata;
            12'h024: m_eps = pwdata;
            12'h03C: clear_log = 1'b1;
            12'h044: m_state_addr = pwdata[17:0];
            12'h048: m_state_wdata = pwdata;
            12'h054: m_state_init = pwdata;
            12'h058: ecc_clear = 1'b1;
            12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094:
            counter_clear = (address - 12'h080) / 4;
            default: ;
          endcase
        end
        if (m_exp_err) stat_slverr++;
      end
    end

    // State commands: the end of the busy one, then a new one
    if (done.valid) begin
      if (!m_busy) fail("done without a busy command");
      if (m_read_busy) begin
        m_rdata = done.rdata;
        m_corrected = done.corrected;
        m_uncorrectable = done.uncorrectable;
      end
      m_busy = 1'b0;
      m_read_busy = 1'b0;
      m_fence = 1'b0;
    end
    m_cmd = next_cmd;
    if (next_cmd.valid) begin
      m_busy = 1'b1;
      m_read_busy = next_cmd.op == STATE_OP_READ;
      m_fence = next_cmd.op inside {STATE_OP_INIT, STATE_OP_WRITE};
    end

    // Counters: the clear first, then the event of the same cycle
    for (int index = 0; index < int'(Counters); index++) begin
      if (counter_clear == index) m_counter[index] = '0;
      m_counter[index] += 32'(ctr[index]);
    end
    if (ecc_clear) m_ecc = '0;
    if (ctr_corrected && m_ecc != '1) m_ecc++;

    // Error log in priority order, after a clear of the same cycle
    sources[0] = req_err;
    sources[1] = pay_err;
    sources[2] = admit_err;
    sources[3] = state_err;
    sources[4] = rsp_err;
    sources[5] = '0;
    sources[5].valid = tenant_event;
    sources[5].code = ADA_ERR_TENANT;
    sources[6] = issue_err;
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
    m_irq_status &= ~irq_clear;
    if (events != 0) m_irq_status[0] = 1'b1;
    if (done.valid) m_irq_status[1] = 1'b1;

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
      check_equal("prdata in reset", prdata, 32'h0);
      check_equal("irq_o in reset", irq, 1'b0);
      check_equal("enable_o in reset", enable, 1'b0);
      check_equal("fence_o in reset", fence, 1'b0);
      check_equal("cmd_o.valid in reset", cmd.valid, 1'b0);
    end
  end

  // ---------------------------------------------------------------------------
  // State unit stand-in
  // ---------------------------------------------------------------------------

  // End each command after a random wait, with random read data and flags;
  // the register file must keep them for a READ only
  int done_max = 40;
  int done_wait = 0;
  bit done_hold = 1'b0;

  always @(negedge clk) begin
    done = '0;
    if (!rst_n) begin
      done_wait = 0;
    end else begin
      if (done_wait > 0 && !done_hold) begin
        done_wait--;
        if (done_wait == 0) begin
          done.valid = 1'b1;
          done.rdata = $urandom;
          done.corrected = 1'($urandom);
          done.uncorrectable = 1'($urandom);
        end
      end
      if (cmd.valid) done_wait = $urandom_range(1, done_max);
    end
  end

  // Drop a pending end at once, whatever the order of the reset and the edge
  always @(negedge rst_n) begin
    done_wait = 0;
    done = '0;
  end

  task automatic wait_not_busy();
    while (m_busy || done_wait != 0) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  // Events driven in the wait cycle of the next access
  bit                 hook_on = 1'b0;
  ada_err_evt_t       hook_req = '0;
  ada_err_evt_t       hook_rsp = '0;
  bit           [5:0] hook_ctr = '0;
  bit                 hook_corrected = 1'b0;
  bit                 hook_idle_set = 1'b0;
  bit                 hook_idle = 1'b0;
  bit                 back_to_back = 1'b0;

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
      req_err = hook_req;
      rsp_err = hook_rsp;
      ctr = hook_ctr;
      ctr_corrected = hook_corrected;
      if (hook_idle_set) set_idle(hook_idle);
    end
    @(posedge clk);
    if (pready) fail($sformatf("pready in the wait cycle of an access to 0x%03h", address));
    @(negedge clk);
    if (hook_on) begin
      req_err = '0;
      rsp_err = '0;
      ctr = '0;
      ctr_corrected = 1'b0;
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
  // Event and status drivers
  // ---------------------------------------------------------------------------

  int p_ctr = 0;
  int p_err = 0;
  int p_status = 0;
  bit events_on = 1'b0;

  // Links: 0 request, 1 payload, 2 admission, 3 state, 4 response
  function automatic ada_err_evt_t random_event(int link);
    ada_err_evt_t event_value;
    event_value = '{
        valid: 1'b1,
        code: ADA_ERR_NONE,
        tag: tag_t'($urandom),
        table_id: table_t'($urandom),
        row: row_t'($urandom)
    };
    case (link)
      0: event_value.code = $urandom_range(1) ? ADA_ERR_NO_CREDIT : ADA_ERR_REQ_TENANT;
      1: event_value.code = $urandom_range(1) ? ADA_ERR_NO_PAY_CREDIT : ADA_ERR_PAY_TENANT;
      2: event_value.code = ADA_ERR_STATE_RANGE;
      3: event_value.code = ADA_ERR_STATE_POISON;
      4: event_value.code = ada_err_e'(ADA_ERR_ROW_POISON + $urandom_range(2));
      default: event_value.code = ADA_ERR_CREDIT_SURPLUS;
    endcase
    return event_value;
  endfunction

  function automatic void set_idle(bit idle);
    intake_idle = idle || $urandom_range(1);
    rsp_idle = idle || $urandom_range(1);
    issue_status.idle = idle || (!(intake_idle && rsp_idle) && $urandom_range(1));
  endfunction

  function automatic void random_status();
    set_idle($urandom_range(2) != 0);
    issue_status.req_credits = 8'($urandom_range(ReqCredits));
    issue_status.pay_credits = 8'($urandom_range(PayCredits));
    issue_status.rsp_credits = 8'($urandom);
  endfunction

  function automatic void status_idle();
    intake_idle = 1'b1;
    rsp_idle = 1'b1;
    issue_status.idle = 1'b1;
    issue_status.req_credits = 8'(ReqCredits);
    issue_status.pay_credits = 8'(PayCredits);
    issue_status.rsp_credits = '0;
  endfunction

  function automatic void drive_event(int link, ada_err_evt_t event_value);
    case (link)
      0: req_err = event_value;
      1: pay_err = event_value;
      2: admit_err = event_value;
      3: state_err = event_value;
      4: rsp_err = event_value;
      default: issue_err = event_value;
    endcase
  endfunction

  function automatic void clear_events();
    req_err = '0;
    pay_err = '0;
    admit_err = '0;
    state_err = '0;
    rsp_err = '0;
    issue_err = '0;
    ctr = '0;
    ctr_corrected = 1'b0;
  endfunction

  always @(negedge clk) begin
    if (events_on && rst_n) begin
      for (int index = 0; index < int'(Counters); index++) ctr[index] = $urandom_range(99) < p_ctr;
      ctr_corrected = $urandom_range(99) < p_ctr;
      for (int link = 0; link < 6; link++) begin
        drive_event(link, ($urandom_range(99) < p_err) ? random_event(link) : '0);
      end
      if ($urandom_range(99) < p_status) random_status();
    end
  end

  task automatic events_off();
    events_on = 1'b0;
    @(negedge clk);
    clear_events();
  endtask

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
    string codes[10] = '{
        "STATE_POISON",
        "STATE_RANGE",
        "ROW_POISON",
        "ROW_DECERR",
        "RSP_STRAY",
        "NO_CREDIT",
        "NO_PAY_CREDIT",
        "REQ_TENANT",
        "PAY_TENANT",
        "TENANT"
    };
    $display("%s: header against the register map", Name);
    foreach (regs[index]) begin
      check_equal({"header offset of ", regs[index].name}, hdr({"BZT_ADA_", regs[index].name}),
                  regs[index].offset);
    end
    foreach (fields[index]) begin
      bit [31:0] mask = ((64'(1) << fields[index].width) - 1) << fields[index].lsb;
      check_equal({"header shift of ", fields[index].name}, hdr(
                  {"BZT_ADA_", fields[index].name, "_SHIFT"}), fields[index].lsb);
      check_equal({"header mask of ", fields[index].name}, hdr(
                  {"BZT_ADA_", fields[index].name, "_MASK"}), mask);
    end
    check_equal("header ID value", hdr("BZT_ADA_ID_VALUE"), 32'h425A_4144);
    foreach (codes[index]) begin
      check_equal({"header code of ", codes[index]}, hdr({"BZT_ADA_ERR_", codes[index]}),
                  index + 1);
    end
    check_equal("header INIT", hdr("BZT_ADA_STATE_OP_INIT"), 1);
    check_equal("header READ", hdr("BZT_ADA_STATE_OP_READ"), 2);
    check_equal("header WRITE", hdr("BZT_ADA_STATE_OP_WRITE"), 3);
    check_equal("header FP32", hdr("BZT_ADA_FORMAT_FP32"), 0);
    check_equal("header BF16", hdr("BZT_ADA_FORMAT_BF16"), 1);
    check_equal("header OKAY", hdr("BZT_ADA_RSP_OKAY"), 0);
    check_equal("header POISON", hdr("BZT_ADA_RSP_POISON"), 1);
    check_equal("header DECERR", hdr("BZT_ADA_RSP_DECERR"), 2);
    check_equal("header table count", hdr("BZT_ADA_NUM_TABLES"), Tables);
    check_equal("header table base", hdr("BZT_ADA_TABLE_BASE"), 12'h400);
    check_equal("header table stride", hdr("BZT_ADA_TABLE_STRIDE"), 16);
    for (int table_index = 0; table_index < int'(Tables); table_index++) begin
      check_equal($sformatf("TABLE_CTRL(%0d)", table_index), ada_regs_table_ctrl(table_index),
                  table_addr(table_index, 0));
      check_equal($sformatf("TABLE_STATE_BASE(%0d)", table_index), ada_regs_table_state_base(
                  table_index), table_addr(table_index, 1));
      check_equal($sformatf("TABLE_STATE_ROWS(%0d)", table_index), ada_regs_table_state_rows(
                  table_index), table_addr(table_index, 2));
    end
    check_equal("state command packing", ada_regs_state_cmd(3, 45), 32'h0000_2D03);
  endtask

  // Every register at its reset value, and the build values
  task automatic test_reset_values();
    $display("%s: reset values", Name);
    status_idle();
    read_expect(hdr("BZT_ADA_ID"), hdr("BZT_ADA_ID_VALUE"));
    read_expect(hdr("BZT_ADA_CONFIG"), config_value());
    if (NumTenants == MaxTenants && StateRows == MaxStateRows &&
        ReqCredits == 16 && PayCredits == 8) begin
      read_expect(hdr("BZT_ADA_CONFIG"), 32'h1208_1080);
    end
    if (NumTenants == LayoutTenants && StateRows == LayoutStateRows &&
        ReqCredits == 16 && PayCredits == 8) begin
      read_expect(hdr("BZT_ADA_CONFIG"), 32'h0A08_1040);
    end
    if (ReqCredits == 16 && PayCredits == 8) read_expect(hdr("BZT_ADA_STATUS"), 32'h0008_1001);
    read_expect(hdr("BZT_ADA_STATUS"), status_value());
    foreach (regs[index]) begin
      if (!(regs[index].name inside {"ID", "CONFIG", "STATUS"}))
        read_expect(regs[index].offset, '0);
    end
    for (int table_index = 0; table_index < int'(Tables); table_index++) begin
      for (int field = 0; field < 4; field++) read_expect(table_addr(table_index, field), '0);
    end
    check_equal("table_cfg_o after reset", table_cfg, '0);
  endtask

  // Writable bits read back, others read zero; address bits 1:0 are ignored
  task automatic test_read_write();
    $display("%s: read and write", Name);
    write_expect(reg_addr("CTRL") | 12'(3), 32'hFFFF_FFFF, 1'b0);
    read_expect(reg_addr("CTRL"), 32'h1);
    check_equal("enable_o", enable, 1'b1);
    write_expect(reg_addr("CTRL"), 32'hFFFF_FFFE, 1'b0);
    read_expect(reg_addr("CTRL") | 12'(1), 32'h0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'hFFFF_FFFF, 1'b0);
    read_expect(reg_addr("IRQ_ENABLE") | 12'(2), 32'h3);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h0, 1'b0);
    write_expect(reg_addr("LR"), 32'h3C23_D70A, 1'b0);
    write_expect(reg_addr("EPS"), 32'h3089_705F, 1'b0);
    read_expect(reg_addr("LR"), 32'h3C23_D70A);
    read_expect(reg_addr("EPS"), 32'h3089_705F);
    check_equal("lr_o", lr, 32'h3C23_D70A);
    check_equal("eps_o", eps, 32'h3089_705F);
    write_expect(reg_addr("STATE_ADDR"), 32'hFFFF_FFFF, 1'b0);
    read_expect(reg_addr("STATE_ADDR"), 32'h0003_FFFF);
    write_expect(reg_addr("STATE_WDATA"), 32'hDEAD_BEEF, 1'b0);
    read_expect(reg_addr("STATE_WDATA"), 32'hDEAD_BEEF);
    write_expect(reg_addr("STATE_INIT"), 32'h7F80_0001, 1'b0);
    read_expect(reg_addr("STATE_INIT"), 32'h7F80_0001);
    status_idle();
    write_expect(reg_addr("TENANT"), 32'hFFFF_FFF8 | (NumTenants - 1), 1'b0);
    read_expect(reg_addr("TENANT"), NumTenants - 1);
    write_expect(reg_addr("TENANT"), ada_regs_prep_tenant(0), 1'b0);
    read_expect(reg_addr("TENANT"), 0);

    // Every table's fields, reserved bits dropped
    for (int table_index = 0; table_index < int'(Tables); table_index++) begin
      bit [31:0] ctrl_value = $urandom;
      bit [17:0] base = 18'($urandom_range(StateRows - 1));
      bit [18:0] rows = 19'($urandom_range(StateRows - base));
      write_expect(table_addr(table_index, 0), ctrl_value, 1'b0);
      write_expect(table_addr(table_index, 1), {14'($urandom), base}, 1'b0);
      write_expect(table_addr(table_index, 2), {13'($urandom), rows}, 1'b0);
      read_expect(table_addr(table_index, 0), ctrl_value & 32'h3);
      read_expect(table_addr(table_index, 1), base);
      read_expect(table_addr(table_index, 2), rows);
      write_expect(table_addr(table_index, 3), $urandom, 1'b0);
      read_expect(table_addr(table_index, 3), '0);
      check_equal($sformatf("table_cfg_o[%0d].adagrad", table_index),
                  table_cfg[table_index].adagrad, ctrl_value[0]);
      check_equal($sformatf("table_cfg_o[%0d].format", table_index), table_cfg[table_index].format,
                  ctrl_value[1]);
      check_equal($sformatf("table_cfg_o[%0d].state_base", table_index),
                  table_cfg[table_index].state_base, base);
      check_equal($sformatf("table_cfg_o[%0d].state_rows", table_index),
                  table_cfg[table_index].state_rows, rows);
    end

    // Bits above the base field are ignored
    write_expect(table_addr(5, 2), 0, 1'b0);
    write_expect(table_addr(5, 1), 32'hFFFC_0000 | 32'(StateRows - 1), 1'b0);
    read_expect(table_addr(5, 1), StateRows - 1);

    // Write-only registers and unlisted offsets read zero and ignore writes
    foreach (regs[index]) begin
      if (regs[index].access inside {ACC_WO, ACC_COMMAND}) read_expect(regs[index].offset, '0);
    end
    for (int unlisted = 0; unlisted < 64; unlisted++) begin
      bit [11:0] address;
      do address = 12'($urandom) & 12'hFFC; while (is_listed(address));
      write_expect(address, $urandom, 1'b0);
      read_expect(address, '0);
    end
  endtask

  function automatic bit is_listed(bit [11:0] address);
    if (in_table_window(address)) return address[3:0] != 4'hC;
    foreach (regs[index]) if (regs[index].offset == address) return 1'b1;
    return 1'b0;
  endfunction

  // Partial strobes at any address and read-only registers give PSLVERR
  // without effect, counters take a full write; reads never do
  task automatic test_slverr();
    bit [31:0] unused;
    bit        slave_error;
    $display("%s: PSLVERR", Name);
    status_idle();
    wait_not_busy();
    done_hold = 1'b1;
    foreach (regs[index]) begin
      bit [3:0] strobe;
      do strobe = 4'($urandom); while (strobe == 4'hF);
      apb(1'b1, regs[index].offset, 32'hFFFF_FFFF, strobe, unused, slave_error);
      check_equal({"PSLVERR of a partial write to ", regs[index].name}, slave_error, 1'b1);
      check_equal({"command of a partial write to ", regs[index].name}, m_busy, 1'b0);
      read_expect(regs[index].offset, model_read(regs[index].offset));
      if (regs[index].access == ACC_RO) begin
        write_expect(regs[index].offset, 32'hFFFF_FFFF, 1'b1);
        read_expect(regs[index].offset, model_read(regs[index].offset));
      end
      // Counters, ECC_CORRECTED among them, take a full write and clear
      if (regs[index].access == ACC_COUNTER) begin
        write_expect(regs[index].offset, 32'hFFFF_FFFF, 1'b0);
        read_expect(regs[index].offset, model_read(regs[index].offset));
      end
    end
    for (int table_index = 0; table_index < int'(Tables); table_index += 9) begin
      for (int field = 0; field < 4; field++) begin
        apb(1'b1, table_addr(table_index, field), 32'h1, 4'h7, unused, slave_error);
        check_equal("PSLVERR of a partial table write", slave_error, 1'b1);
      end
    end
    apb(1'b1, 12'h07C, 32'h1, 4'h3, unused, slave_error);
    check_equal("PSLVERR of a partial write to an unlisted offset", slave_error, 1'b1);
    done_hold = 1'b0;
    write_expect(reg_addr("ERR_CLEAR"), 32'h0, 1'b0);
    write_expect(reg_addr("IRQ_STATUS"), 32'h3, 1'b0);
    check_equal("err count after partial writes", m_err_count, 0);
  endtask

  // Regions past the store are refused, whichever register is written
  task automatic test_region();
    $display("%s: region check", Name);
    for (int table_index = 0; table_index < int'(Tables); table_index += 7) begin
      write_expect(table_addr(table_index, 2), 0, 1'b0);
      write_expect(table_addr(table_index, 1), 0, 1'b0);

      // The whole store fits, one word more does not
      write_expect(table_addr(table_index, 2), StateRows, 1'b0);
      write_expect(table_addr(table_index, 2), StateRows + 1, 1'b1);
      read_expect(table_addr(table_index, 2), StateRows);
      write_expect(table_addr(table_index, 1), 1, 1'b1);
      read_expect(table_addr(table_index, 1), 0);

      // Moving a region: its count to zero first
      write_expect(table_addr(table_index, 2), 16, 1'b0);
      write_expect(table_addr(table_index, 1), StateRows - 16, 1'b0);
      write_expect(table_addr(table_index, 1), StateRows - 15, 1'b1);
      write_expect(table_addr(table_index, 2), 17, 1'b1);
      write_expect(table_addr(table_index, 2), 0, 1'b0);
      write_expect(table_addr(table_index, 1), StateRows - 1, 1'b0);
      write_expect(table_addr(table_index, 2), 2, 1'b1);
      write_expect(table_addr(table_index, 2), 1, 1'b0);
      read_expect(table_addr(table_index, 1), StateRows - 1);
      read_expect(table_addr(table_index, 2), 1);
      write_expect(table_addr(table_index, 2), 0, 1'b0);

      // The largest field values are past the store at every size
      write_expect(table_addr(table_index, 1), 0, 1'b0);
      write_expect(table_addr(table_index, 2), 32'h0007_FFFF, 1'b1);
      write_expect(table_addr(table_index, 2), 32'hFFF8_0000 | 32'(StateRows / 2), 1'b0);
      read_expect(table_addr(table_index, 2), StateRows / 2);
      write_expect(table_addr(table_index, 1), 32'h0003_FFFF, 1'b1);
      write_expect(table_addr(table_index, 1), StateRows / 2, 1'b0);
      write_expect(table_addr(table_index, 1), StateRows / 2 + 1, 1'b1);

      // Random pairs against the rule
      repeat (8) begin
        bit [31:0] value = $urandom_range(1) ? $urandom_range(StateRows + 2) : $urandom;
        int field = $urandom_range(1, 2);
        bit refused = (field == 1) ?
            (32'(value[17:0]) + 32'(m_rows[table_index]) > StateRows) :
            (32'(m_base[table_index]) + 32'(value[18:0]) > StateRows);
        write_expect(table_addr(table_index, field), value, refused);
      end
    end
    check_equal("no error logged by refused region writes", m_err_count, 0);
  endtask

  // Tenant writes against the idle inputs in the wait cycle
  task automatic test_tenant();
    bit [31:0] data;
    $display("%s: tenant check", Name);
    status_idle();
    write_expect(reg_addr("TENANT"), 32'h0, 1'b0);
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h1, 1'b0);
    write_expect(reg_addr("IRQ_STATUS"), 32'h3, 1'b0);

    // Each idle input alone: refused, logged, counted, interrupt
    for (int part = 0; part < 3; part++) begin
      status_idle();
      case (part)
        0: intake_idle = 1'b0;
        1: rsp_idle = 1'b0;
        default: issue_status.idle = 1'b0;
      endcase
      read_expect(reg_addr("STATUS"), status_value());
      write_expect(reg_addr("TENANT"), 32'h1, 1'b1);
      read_expect(reg_addr("TENANT"), 32'h0);
    end
    read_reg(reg_addr("ERR_STATUS"), data);
    check_equal("code of a refused tenant write", ada_regs_get_err_code(data), 10);
    check_equal("ERR_STATUS of refused tenant writes", data, 32'hA3);
    read_expect(reg_addr("ERR_ROW"), 32'h0);
    read_expect(reg_addr("ERR_COUNT"), 32'h3);
    read_expect(reg_addr("IRQ_STATUS"), 32'h1);
    check_equal("irq_o after a refused tenant write", irq, 1'b1);

    // Idle in the setup cycle, busy in the wait cycle: refused
    status_idle();
    hook_on = 1'b1;
    hook_idle_set = 1'b1;
    hook_idle = 1'b0;
    write_expect(reg_addr("TENANT"), 32'h1, 1'b1);
    read_expect(reg_addr("TENANT"), 32'h0);

    // Busy in the setup cycle, idle in the wait cycle: taken
    intake_idle = 1'b0;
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
    intake_idle = 1'b0;
    begin
      bit [31:0] unused;
      bit        slave_error;
      apb(1'b1, reg_addr("TENANT"), 32'h1, 4'h1, unused, slave_error);
      check_equal("PSLVERR of a partial tenant write", slave_error, 1'b1);
    end
    read_expect(reg_addr("ERR_STATUS"), 32'h0);
    status_idle();
    write_expect(reg_addr("IRQ_STATUS"), 32'h3, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h0, 1'b0);
  endtask

  // State commands: region resolution, busy, the fence, read results
  task automatic test_state_cmd();
    bit [31:0] data;
    bit [31:0] unused;
    bit        slave_error;
    int        fence_cycles;
    $display("%s: state commands", Name);
    wait_not_busy();
    write_expect(reg_addr("IRQ_STATUS"), 32'h3, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h2, 1'b0);

    // INIT takes the table's region and STATE_INIT; the fence and busy rise
    // in the access cycle and stay until the cycle after done
    write_expect(table_addr(9, 2), 0, 1'b0);
    write_expect(table_addr(9, 1), StateRows / 4, 1'b0);
    write_expect(table_addr(9, 2), StateRows / 8, 1'b0);
    write_expect(reg_addr("STATE_INIT"), 32'h3DCC_CCCD, 1'b0);
    data = m_rdata;
    write_expect(reg_addr("STATE_ADDR"), 32'h0003_FFFF, 1'b0);
    done_hold = 1'b1;
    write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(1, 9), 1'b0);
    check_equal("fence after INIT", fence, 1'b1);
    read_expect(reg_addr("STATE_STATUS"), 32'h1);
    read_expect(reg_addr("STATUS"), status_value());
    check_equal("STATUS.fence", model_read(reg_addr("STATUS")) & 32'h2, 32'h2);

    // Every command while busy is refused and leaves no mark
    for (int op = 0; op < 4; op++) begin
      write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(op, 9), 1'b1);
    end
    check_equal("irq_o before done", irq, 1'b0);
    done_hold = 1'b0;
    fence_cycles = 0;
    while (fence) begin
      @(negedge clk);
      fence_cycles++;
    end
    read_expect(reg_addr("STATE_RDATA"), data);
    read_expect(reg_addr("STATE_STATUS"), 32'h0);
    read_expect(reg_addr("IRQ_STATUS"), 32'h2);
    check_equal("irq_o after done", irq, 1'b1);
    write_expect(reg_addr("IRQ_STATUS"), 32'h2, 1'b0);
    check_equal("irq_o after clear", irq, 1'b0);

    // READ and WRITE check STATE_ADDR against the store; INIT does not.
    // At full size every STATE_ADDR value is a word of the store.
    if (StateRows < (1 << 18)) begin
      write_expect(reg_addr("STATE_ADDR"), StateRows, 1'b0);
      write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(2, 0), 1'b1);
      write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(3, 0), 1'b1);
      write_expect(reg_addr("STATE_ADDR"), 32'h0003_FFFF, 1'b0);
      write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(2, 0), 1'b1);
    end
    write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(0, 0), 1'b1);
    write_expect(reg_addr("STATE_CMD"), 32'hFFFF_FF00, 1'b1);
    write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(1, 63), 1'b0);
    wait_not_busy();

    // READ keeps the data and flags; no fence
    write_expect(reg_addr("STATE_ADDR"), StateRows - 1, 1'b0);
    write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(2, 0), 1'b0);
    check_equal("fence after READ", fence, 1'b0);
    wait_not_busy();
    read_expect(reg_addr("STATE_RDATA"), m_rdata);
    read_expect(reg_addr("STATE_STATUS"), model_read(reg_addr("STATE_STATUS")));

    // WRITE fences and leaves the read result
    data = m_rdata;
    write_expect(reg_addr("STATE_WDATA"), 32'h4000_0000, 1'b0);
    write_expect(reg_addr("STATE_ADDR"), 0, 1'b0);
    write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(3, 17), 1'b0);
    check_equal("fence after WRITE", fence, 1'b1);
    wait_not_busy();
    read_expect(reg_addr("STATE_RDATA"), data);

    // A command that follows a quick done is taken
    done_max = 1;
    write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(2, 0), 1'b0);
    write_expect(reg_addr("STATE_CMD"), ada_regs_state_cmd(1, 9), 1'b0);
    done_max = 40;
    wait_not_busy();
    write_expect(reg_addr("IRQ_STATUS"), 32'h3, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h0, 1'b0);
    apb(1'b0, reg_addr("ERR_COUNT"), 0, 4'hF, unused, slave_error);
    check_equal("no error logged by refused commands", m_err_count, 0);
  endtask

  // Counters count, wrap at 32 bits and clear with an event of the same cycle
  task automatic test_counters();
    bit [11:0] addresses[Counters+1];
    $display("%s: counters", Name);
    for (int index = 0; index < int'(Counters); index++)
      addresses[index] = 12'h080 + 12'(4 * index);
    addresses[Counters] = reg_addr("ECC_CORRECTED");
    foreach (addresses[index]) begin
      write_expect(addresses[index], $urandom, 1'b0);
      read_expect(addresses[index], 32'h0);
    end
    foreach (addresses[index]) begin
      int pulses = $urandom_range(1, 9);
      repeat (pulses) begin
        @(negedge clk);
        if (index < Counters) ctr[index] = 1'b1;
        else ctr_corrected = 1'b1;
        @(negedge clk);
        clear_events();
      end
      read_expect(addresses[index], pulses);
    end

    // Clear in the wait cycle of an event on the same counter
    foreach (addresses[index]) begin
      hook_on = 1'b1;
      hook_ctr = (index < Counters) ? 6'(1) << index : '0;
      hook_corrected = index == Counters;
      write_expect(addresses[index], 32'hFFFF_FFFF, 1'b0);
      read_expect(addresses[index], 32'h1);
    end
    hook_ctr = '0;
    hook_corrected = 1'b0;
  endtask

  // Error log: the first event, overflow, priority in one cycle, fields
  task automatic test_error_log();
    ada_err_evt_t event_value;
    ada_err_evt_t pair[6];
    $display("%s: error log", Name);
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    write_expect(reg_addr("IRQ_ENABLE"), 32'h1, 1'b0);
    write_expect(reg_addr("IRQ_STATUS"), 32'h3, 1'b0);
    check_equal("irq_o after clear", irq, 1'b0);

    // Each link and code, fields it does not name read zero
    for (int link = 0; link < 6; link++) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        event_value = random_event(link);
        write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
        @(negedge clk);
        drive_event(link, event_value);
        @(negedge clk);
        clear_events();
        event_value = named_fields(event_value);
        read_expect(reg_addr("ERR_STATUS"),
                    32'h1 | (32'(event_value.code) << 4) |
                    (32'(event_value.tag) << 8) | (32'(event_value.table_id) << 16));
        read_expect(reg_addr("ERR_ROW"), 32'(event_value.row));
        read_expect(reg_addr("ERR_COUNT"), 32'h1);
      end
    end

    // Every pair of links in one cycle: the higher priority is logged, the
    // other sets overflow, both count
    for (int high = 0; high < 6; high++) begin
      for (int low = high + 1; low < 6; low++) begin
        write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
        @(negedge clk);
        pair[high] = random_event(high);
        pair[low]  = random_event(low);
        drive_event(high, pair[high]);
        drive_event(low, pair[low]);
        event_value = named_fields(pair[high]);
        @(negedge clk);
        clear_events();
        read_expect(reg_addr("ERR_STATUS"),
                    32'h3 | (32'(event_value.code) << 4) |
                    (32'(event_value.tag) << 8) | (32'(event_value.table_id) << 16));
        read_expect(reg_addr("ERR_ROW"), 32'(event_value.row));
        read_expect(reg_addr("ERR_COUNT"), 32'h2);
      end
    end

    // All six links at once, then an event that finds the log full
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    @(negedge clk);
    for (int link = 0; link < 6; link++) drive_event(link, random_event(link));
    event_value = named_fields(req_err);
    @(negedge clk);
    clear_events();
    drive_event(4, random_event(4));
    @(negedge clk);
    clear_events();
    read_expect(reg_addr("ERR_STATUS"),
                32'h3 | (32'(event_value.code) << 4) |
                (32'(event_value.tag) << 8) | (32'(event_value.table_id) << 16));
    read_expect(reg_addr("ERR_COUNT"), 32'h7);

    // A refused tenant write with a response error in its wait cycle: the
    // response error wins, both count
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    intake_idle = 1'b0;
    hook_on = 1'b1;
    hook_rsp = random_event(4);
    event_value = named_fields(hook_rsp);
    write_expect(reg_addr("TENANT"), 32'h1, 1'b1);
    hook_rsp = '0;
    status_idle();
    read_expect(reg_addr("ERR_STATUS"),
                32'h3 | (32'(event_value.code) << 4) | (32'(event_value.tag) << 8));
    read_expect(reg_addr("ERR_COUNT"), 32'h2);

    // A clear in the cycle of an event: the event is logged and counted
    hook_on = 1'b1;
    hook_req = random_event(0);
    event_value = named_fields(hook_req);
    write_expect(reg_addr("ERR_CLEAR"), '0, 1'b0);
    hook_req = '0;
    read_expect(reg_addr("ERR_STATUS"),
                32'h1 | (32'(event_value.code) << 4) |
                (32'(event_value.tag) << 8) | (32'(event_value.table_id) << 16));
    read_expect(reg_addr("ERR_ROW"), 32'(event_value.row));
    read_expect(reg_addr("ERR_COUNT"), 32'h1);

    // An interrupt clear in the cycle of an event: the bit stays set
    hook_on  = 1'b1;
    hook_rsp = random_event(4);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    hook_rsp = '0;
    read_expect(reg_addr("IRQ_STATUS"), 32'h1);
    check_equal("irq_o after a clear that met an event", irq, 1'b1);
    write_expect(reg_addr("IRQ_STATUS"), 32'h1, 1'b0);
    read_expect(reg_addr("IRQ_STATUS"), 32'h0);
    check_equal("irq_o after clear", irq, 1'b0);

    // The enable masks the level, not the status
    write_expect(reg_addr("IRQ_ENABLE"), 32'h2, 1'b0);
    @(negedge clk);
    state_err = random_event(3);
    @(negedge clk);
    state_err = '0;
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
      if (pick < 60) address = regs[$urandom_range(regs.size()-1)].offset;
      else if (pick < 90) address = table_addr($urandom_range(Tables - 1), $urandom_range(3));
      else address = 12'($urandom);
      if ($urandom_range(3) == 0) address[1:0] = 2'($urandom);
      write  = $urandom_range(1);
      strobe = ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
      data   = $urandom;
      // Keep region and command values near the store's size
      if (in_table_window(address) && $urandom_range(3) != 0) data = $urandom_range(StateRows + 1);
      if (address[11:2] == 10'h011 && $urandom_range(3) != 0) data = $urandom_range(StateRows);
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
            bit [31:0] data = $urandom;
            if (address == 12'h040) data = ada_regs_state_cmd($urandom_range(1, 3), $urandom);
            if (address == 12'h044) data = $urandom_range(StateRows - 1);
            apb(1'($urandom), address, data, 4'hF, unused, slave_error);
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
      clear_events();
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
      read_expect(reg_addr("STATE_STATUS"), 32'h0);
      read_expect(reg_addr("LOOKUPS"), 32'h0);
      check_equal("fence after reset", fence, 1'b0);
    end
  endtask

  initial begin
    define_regs();
    define_fields();
    status_idle();
    $display("%s: %0d tenants, %0d state words, credits %0d and %0d", Name, NumTenants, StateRows,
             ReqCredits, PayCredits);
    reset_dut(4);
    test_header();
    test_reset_values();
    test_read_write();
    test_slverr();
    test_region();
    test_tenant();
    test_state_cmd();
    test_counters();
    test_error_log();
    test_random(RandomAccesses);
    test_reset_traffic(20);
    test_random(2000);
    repeat (4) @(negedge clk);
    $display("%s: %0d checks, %0d reads, %0d writes, %0d PSLVERR, tenant %0d taken %0d refused",
             Name, checks, stat_reads, stat_writes, stat_slverr, stat_tenant_taken,
             stat_tenant_refused);
    $display("%s: regions %0d taken %0d refused, commands INIT %0d READ %0d WRITE %0d refused %0d",
             Name, stat_region_taken, stat_region_refused, stat_cmd_taken[1], stat_cmd_taken[2],
             stat_cmd_taken[3], stat_cmd_refused);
    $display("%s: %0d error events, %0d logged, %0d overflow, %0d met a clear", Name, stat_events,
             stat_logged, stat_overflow, stat_clear_with_event);
    if (stat_tenant_refused == 0 || stat_tenant_taken == 0 || stat_overflow == 0 ||
        stat_region_refused == 0 || stat_cmd_refused == 0 || stat_cmd_taken[1] == 0 ||
        stat_cmd_taken[2] == 0 || stat_cmd_taken[3] == 0 || stat_clear_with_event == 0) begin
      fail("random traffic missed a case");
    end
    if (errors == 0) $display("%s: PASS", Name);
    else $display("%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule
