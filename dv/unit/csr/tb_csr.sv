// Register file test

module tb_csr #(
    parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
    parameter int unsigned NumSets = bzt_pkg::MaxSets,
    parameter int unsigned NumMshrs = bzt_pkg::MaxMshrs,
    parameter int unsigned NumRespRows = bzt_pkg::MaxRespRows,
    parameter bit Training = 1'b1,
    parameter string Name = "tb_csr"
);
  import bzt_pkg::*;

  localparam int unsigned NumErrSources = 6;
  localparam int unsigned RandomAccesses = 20000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned Places = MaxTenants + 1;
  localparam int unsigned TenantRegs = 7;
  localparam int unsigned TableRegs = 4;

  // Register header over DPI
  import "DPI-C" function int bzt_regs_count();
  import "DPI-C" function string bzt_regs_name(input int index);
  import "DPI-C" function int unsigned bzt_regs_value(input int index);
  import "DPI-C" function int bzt_regs_find(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned bzt_regs_tenant_reg(
    input int unsigned tenant,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned bzt_regs_counter_reg(
    input int unsigned tenant,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned bzt_regs_table_reg(
    input int unsigned table_index,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned bzt_regs_prep_sketch_log2(input int unsigned value);
  import "DPI-C" function int unsigned bzt_regs_get_sketch_log2(input int unsigned value);
  import "DPI-C" function int unsigned bzt_regs_prep_rsp_rows(input int unsigned value);
  import "DPI-C" function int unsigned bzt_regs_get_rsp_rows(input int unsigned value);

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                                              clk = 1'b0;
  logic                                              rst_n = 1'b0;
  logic                                              psel = 1'b0;
  logic                                              penable = 1'b0;
  logic                                              pwrite = 1'b0;
  logic          [     ApbAddrW-1:0]                 paddr = '0;
  logic          [             31:0]                 pwdata = '0;
  logic          [              3:0]                 pstrb = '0;
  logic          [              2:0]                 pprot = '0;
  logic                                              pready;
  logic          [             31:0]                 prdata;
  logic                                              pslverr;
  descriptor_t   [    NumTables-1:0]                 desc;
  tenant_cfg_t   [   NumTenants-1:0]                 tenant_cfg;
  maint_cmd_t                                        maint_cmd;
  logic          [       Places-1:0]                 maint_busy = '0;
  logic                                              maint_walk = 1'b0;
  logic          [       Places-1:0]                 maint_done = '0;
  poison_clear_t                                     poison_mark;
  poison_clear_t                                     poison_clear;
  logic          [  NumCounters-1:0][NumTenants-1:0] ctr_inc = '0;
  err_evt_t      [NumErrSources-1:0]                 err = '0;
  logic          [    EccCountW-1:0]                 ecc_corrected = '0;
  logic                                              irq;

  bzt_csr #(
      .NumTenants   (NumTenants),
      .NumSets      (NumSets),
      .NumMshrs     (NumMshrs),
      .NumRespRows  (NumRespRows),
      .Training     (Training),
      .NumErrSources(NumErrSources)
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
      .desc_o         (desc),
      .tenant_cfg_o   (tenant_cfg),
      .maint_cmd_o    (maint_cmd),
      .maint_busy_i   (maint_busy),
      .maint_walk_i   (maint_walk),
      .maint_done_i   (maint_done),
      .poison_mark_o  (poison_mark),
      .poison_clear_o (poison_clear),
      .ctr_inc_i      (ctr_inc),
      .err_i          (err),
      .ecc_corrected_i(ecc_corrected),
      .irq_o          (irq)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic fail(string message);
    $error("%s: %s", Name, message);
    errors++;
  endtask

  task automatic check_equal(string what, longint unsigned actual, longint unsigned expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endtask

  // Stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "%s: watchdog expired after %0d cycles", Name, cycle);
  end

  // ---------------------------------------------------------------------------
  // Specification of the register map
  // ---------------------------------------------------------------------------

  // Field positions as the interface specification gives them
  typedef struct {
    string macro;
    int    lsb;
    int    width;
  } field_t;

  field_t fields[$];

  function automatic void add_field(string macro, int lsb, int width);
    field_t field;
    field.macro = macro;
    field.lsb   = lsb;
    field.width = width;
    fields.push_back(field);
  endfunction

  function automatic void define_fields();
    add_field("BZT_CONFIG_TRAINING", 0, 1);
    add_field("BZT_CONFIG_TENANTS", 4, 4);
    add_field("BZT_CONFIG_LOG2_SETS", 8, 8);
    add_field("BZT_CONFIG_MSHRS", 16, 8);
    add_field("BZT_CONFIG_RSP_ROWS", 24, 8);
    add_field("BZT_IRQ_ERROR", 0, 1);
    add_field("BZT_IRQ_MAINT_DONE", 1, 1);
    add_field("BZT_MAINT_CMD_OP", 0, 2);
    add_field("BZT_MAINT_CMD_SCOPE", 2, 2);
    add_field("BZT_MAINT_CMD_TABLE", 8, 6);
    add_field("BZT_MAINT_CMD_TENANT", 16, 3);
    add_field("BZT_MAINT_STATUS_BUSY", 0, 8);
    add_field("BZT_MAINT_STATUS_ALL_BUSY", 8, 1);
    add_field("BZT_MAINT_STATUS_WALK", 9, 1);
    add_field("BZT_MAINT_STATUS_REFUSED", 16, 8);
    add_field("BZT_MAINT_DONE_TENANT", 0, 8);
    add_field("BZT_MAINT_DONE_ALL", 8, 1);
    add_field("BZT_ERR_STATUS_VALID", 0, 1);
    add_field("BZT_ERR_STATUS_OVERFLOW", 1, 1);
    add_field("BZT_ERR_STATUS_CODE", 4, 4);
    add_field("BZT_ERR_STATUS_TENANT", 8, 3);
    add_field("BZT_ERR_STATUS_TABLE", 16, 6);
    add_field("BZT_ERR_ROW_ROW", 0, 28);
    add_field("BZT_POISON_CLEAR_TABLE", 0, 6);
    add_field("BZT_POISON_CLEAR_ALL", 8, 1);
    add_field("BZT_TENANT_WAY_MASK_MASK", 0, 16);
    add_field("BZT_TENANT_WEIGHT_WEIGHT", 0, 4);
    add_field("BZT_QUOTA_MIN", 0, 8);
    add_field("BZT_QUOTA_CAP", 8, 8);
    add_field("BZT_TENANT_SKETCH_BASE", 0, 10);
    add_field("BZT_TENANT_SKETCH_LOG2", 16, 4);
    add_field("BZT_TENANT_AGING_WINDOW", 0, 24);
    add_field("BZT_TABLE_CTRL_ENABLE", 0, 1);
    add_field("BZT_TABLE_CTRL_FORMAT", 1, 1);
    add_field("BZT_TABLE_CTRL_OWNER", 4, 3);
    add_field("BZT_TABLE_BASE_LO_ADDR", 8, 24);
    add_field("BZT_TABLE_BASE_HI_ADDR", 0, 8);
    add_field("BZT_TABLE_ROWS_COUNT", 0, 29);
  endfunction

  function automatic int field_width(string macro);
    foreach (fields[index]) if (fields[index].macro == macro) return fields[index].width;
    return -1;
  endfunction

  // Writable bits of the tenant and table registers, by register index
  function automatic bit [31:0] tenant_writable(int index);
    case (index)
      0: return 32'h0000_FFFF;
      1: return 32'h0000_000F;
      2, 3, 4: return 32'h0000_FFFF;
      5: return 32'h000F_03FF;
      6: return 32'h00FF_FFFF;
      default: return '0;
    endcase
  endfunction

  function automatic bit [31:0] table_writable(int index);
    case (index)
      0: return 32'h0000_0073;
      1: return 32'hFFFF_FF00;
      2: return 32'h0000_00FF;
      3: return 32'h1FFF_FFFF;
      default: return '0;
    endcase
  endfunction

  function automatic bit [31:0] tenant_reset_value(int tenant, int index);
    int region = 1024 / NumTenants;
    case (index)
      0: return 32'h0000_FFFF;
      1: return 32'h1;
      2: return (NumMshrs << 8) | (NumMshrs / (2 * NumTenants));
      3: return (NumRespRows << 8) | (NumRespRows / (2 * NumTenants));
      4: return (16 << 8) | 1;
      5: return ($clog2(region) << 16) | (tenant * region);
      default: return '0;
    endcase
  endfunction

  function automatic bit [Places-1:0] place_mask();
    bit [Places-1:0] mask = '0;
    for (int place = 0; place < int'(NumTenants); place++) mask[place] = 1'b1;
    mask[Places-1] = 1'b1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Header access
  // ---------------------------------------------------------------------------

  bit header_used[string];

  function automatic int unsigned hdr(string name);
    int unsigned value;
    if (bzt_regs_find(name, value) == 0) begin
      $error("%s: the register header has no %s", Name, name);
      errors++;
    end
    header_used[name] = 1'b1;
    return value;
  endfunction

  function automatic int unsigned hdr_mask(string field);
    return hdr({field, "_MASK"});
  endfunction

  function automatic int unsigned hdr_shift(string field);
    return hdr({field, "_SHIFT"});
  endfunction

  function automatic bit [31:0] field_prep(string field, bit [31:0] value);
    return (value << hdr_shift(field)) & hdr_mask(field);
  endfunction

  function automatic bit [31:0] field_get(string field, bit [31:0] value);
    return (value & hdr_mask(field)) >> hdr_shift(field);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  bit            [      31:0] m_tenant                [MaxTenants] [ TenantRegs];
  bit            [      31:0] m_table                 [ NumTables] [  TableRegs];
  bit            [      31:0] m_counter               [MaxTenants] [NumCounters];
  bit            [       1:0] m_irq_status;
  bit            [       1:0] m_irq_enable;
  bit            [Places-1:0] m_maint_done;
  bit            [       7:0] m_refused;
  bit            [Places-1:0] m_claim0;
  bit            [Places-1:0] m_claim1;
  bit                         m_err_valid;
  bit                         m_err_overflow;
  err_evt_t                   m_err_evt;
  bit            [      31:0] m_err_count;
  bit            [      31:0] m_ecc_count;
  bit                         m_check;
  bit                         m_ready;
  bit            [      11:0] m_addr;
  bit            [      31:0] m_wdata;
  bit            [       3:0] m_strb;
  bit            [      31:0] m_exp_rdata;
  bit                         m_exp_err;
  bit                         m_exp_refuse;
  bit                         m_exp_write;
  maint_cmd_t                 m_exp_cmd;
  poison_clear_t              m_exp_mark;
  poison_clear_t              m_exp_poison;
  bit            [Places-1:0] m_clear_pending;
  bit            [       5:0] m_clear_table           [MaxTenants];
  bit            [Places-1:0] m_lift;

  // Traffic statistics
  int                         stat_reads = 0;
  int                         stat_writes = 0;
  int                         stat_slverr = 0;
  int                         stat_refused = 0;
  int                         stat_refused_busy       [    Places];
  int                         stat_cmds = 0;
  int                         stat_clears = 0;
  int                         stat_lifts = 0;
  int                         stat_lifts_waited = 0;
  int                         stat_err_logged = 0;
  int                         stat_err_overflow = 0;
  int                         stat_counter_clears = 0;
  int                         stat_irq_rises = 0;

  function automatic void model_reset();
    for (int tenant = 0; tenant < int'(MaxTenants); tenant++) begin
      for (int index = 0; index < int'(TenantRegs); index++) begin
        m_tenant[tenant][index] = (tenant < int'(NumTenants)) ? tenant_reset_value(tenant, index) :
            '0;
      end
      for (int counter = 0; counter < int'(NumCounters); counter++) m_counter[tenant][counter] = '0;
    end
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      for (int index = 0; index < int'(TableRegs); index++) m_table[table_index][index] = '0;
    end
    m_irq_status = '0;
    m_irq_enable = '0;
    m_maint_done = '0;
    m_refused = '0;
    m_claim0 = '0;
    m_claim1 = '0;
    m_err_valid = 1'b0;
    m_err_overflow = 1'b0;
    m_err_evt = '0;
    m_err_count = '0;
    m_ecc_count = '0;
    m_check = 1'b0;
    m_ready = 1'b0;
    m_addr = '0;
    m_wdata = '0;
    m_strb = '0;
    m_exp_rdata = '0;
    m_exp_err = 1'b0;
    m_exp_refuse = 1'b0;
    m_exp_write = 1'b0;
    m_exp_cmd = '0;
    m_exp_mark = '0;
    m_exp_poison = '0;
    m_clear_pending = '0;
    m_lift = '0;
    foreach (m_clear_table[place]) m_clear_table[place] = '0;
  endfunction

  function automatic bit [31:0] config_value();
    return (NumRespRows << 24) | (NumMshrs << 16) | ($clog2(NumSets) << 8) | (NumTenants << 4) |
        32'(Training);
  endfunction

  // Read value of a word address from the model state
  function automatic bit [31:0] model_read(bit [11:0] address);
    int offset;
    int tenant;
    address[1:0] = 2'b00;
    if (address < 12'h100) begin
      case (address)
        12'h000: return 32'h425A_4552;
        12'h004: return config_value();
        12'h008: return 32'(m_irq_status);
        12'h00C: return 32'(m_irq_enable);
        12'h014: return (m_refused << 16) | (32'(maint_walk) << 9) | 32'(maint_busy & place_mask());
        12'h018: return 32'(m_maint_done);
        12'h020: begin
          return (m_err_evt.key.table_id << 16) | (m_err_evt.tenant << 8) | (m_err_evt.code << 4) |
              (32'(m_err_overflow) << 1) | 32'(m_err_valid);
        end
        12'h024: return 32'(m_err_evt.key.row);
        12'h028: return m_err_count;
        12'h034: return m_ecc_count;
        default: return '0;
      endcase
    end
    if (address < 12'h200) begin
      tenant = (address - 12'h100) / 32;
      offset = (address - 12'h100) % 32;
      if (tenant < int'(NumTenants) && offset / 4 < int'(TenantRegs))
        return m_tenant[tenant][offset/4];
      return '0;
    end
    if (address < 12'h300) begin
      tenant = (address - 12'h200) / 32;
      offset = (address - 12'h200) % 32;
      if (tenant < int'(NumTenants) && offset / 4 < int'(NumCounters))
        return m_counter[tenant][offset/4];
      return '0;
    end
    if (address >= 12'h400 && address < 12'h800) begin
      return m_table[(address-12'h400)/16][((address-12'h400)%16)/4];
    end
    return '0;
  endfunction

  function automatic bit is_read_only(bit [11:0] address);
    address[1:0] = 2'b00;
    return address inside {12'h000, 12'h004, 12'h014, 12'h020, 12'h024, 12'h028};
  endfunction

  // Place of a maintenance command, or -1 if the command is not legal
  function automatic int command_place(bit [31:0] data);
    int op = data[1:0];
    int scope = data[3:2];
    int owner;
    if (op != 1 && op != 2) return -1;
    case (scope)
      0: begin
        owner = m_table[data[13:8]][0][6:4];
        return (owner < int'(NumTenants)) ? owner : -1;
      end
      1: return (data[18:16] < NumTenants) ? int'(data[18:16]) : -1;
      2: return Places - 1;
      default: return -1;
    endcase
  endfunction

  // Place of a poison clear, or -1 if its table's owner is out of range
  function automatic int clear_place(bit [31:0] data);
    int owner;
    if (data[8]) return Places - 1;
    owner = m_table[data[5:0]][0][6:4];
    return (owner < int'(NumTenants)) ? owner : -1;
  endfunction

  function automatic void model_write(bit [11:0] address, bit [31:0] data);
    int tenant;
    int index;
    int place;
    address[1:0] = 2'b00;
    if (address < 12'h100) begin
      case (address)
        12'h008: m_irq_status &= ~data[1:0];
        12'h00C: m_irq_enable = data[1:0];
        12'h010: begin
          place = command_place(data);
          m_exp_cmd.valid = 1'b1;
          m_exp_cmd.op = maint_op_e'(data[1:0]);
          m_exp_cmd.scope = maint_scope_e'(data[3:2]);
          m_exp_cmd.table_id = (data[3:2] == 0) ? table_t'(data[13:8]) : '0;
          m_exp_cmd.tenant = (place < int'(MaxTenants)) ? tenant_t'(place) : '0;
          m_claim0[place] = 1'b1;
          stat_cmds++;
        end
        12'h018: m_maint_done &= ~data[Places-1:0];
        12'h02C: begin
          m_err_valid = 1'b0;
          m_err_overflow = 1'b0;
          m_err_evt = '0;
          m_err_count = '0;
        end
        12'h030: begin
          place = clear_place(data);
          m_exp_cmd.valid = 1'b1;
          m_exp_cmd.op = MAINT_INVALIDATE;
          m_exp_cmd.scope = data[8] ? SCOPE_ALL : SCOPE_TABLE;
          m_exp_cmd.table_id = data[8] ? '0 : table_t'(data[5:0]);
          m_exp_cmd.tenant = (place < int'(MaxTenants)) ? tenant_t'(place) : '0;
          m_claim0[place] = 1'b1;
          m_clear_pending[place] = 1'b1;
          if (place < int'(MaxTenants)) m_clear_table[place] = data[5:0];
          m_exp_mark.valid = 1'b1;
          m_exp_mark.all = data[8];
          m_exp_mark.tenant = (place < int'(MaxTenants)) ? tenant_t'(place) : '0;
          m_exp_mark.table_id = data[8] ? '0 : table_t'(data[5:0]);
          stat_clears++;
        end
        12'h034: m_ecc_count = '0;
        default: ;
      endcase
    end else if (address < 12'h200) begin
      tenant = (address - 12'h100) / 32;
      index  = ((address - 12'h100) % 32) / 4;
      if (tenant < int'(NumTenants) && index < int'(TenantRegs)) begin
        m_tenant[tenant][index] = data & tenant_writable(index);
        if (index == 1 && m_tenant[tenant][index] == 0) m_tenant[tenant][index] = 1;
      end
    end else if (address < 12'h300) begin
      tenant = (address - 12'h200) / 32;
      index  = ((address - 12'h200) % 32) / 4;
      if (tenant < int'(NumTenants) && index < int'(NumCounters)) begin
        m_counter[tenant][index] = '0;
        stat_counter_clears++;
      end
    end else if (address >= 12'h400 && address < 12'h800) begin
      index = ((address - 12'h400) % 16) / 4;
      m_table[(address-12'h400)/16][index] = data & table_writable(index);
    end
  endfunction

  function automatic bit [31:0] saturate_add(bit [31:0] value, int unsigned increment);
    bit [32:0] sum = {1'b0, value} + 33'(increment);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // One clock edge of the model
  task automatic model_step();
    bit              setup;
    bit              fire;
    int              place;
    bit [      31:0] address;
    bit [Places-1:0] busy;
    bit              any_error;
    bit [Places-1:0] claimed;
    bit [Places-1:0] lift_ready;
    int              lift_place;

    // A check sees the claims of the two cycles before this edge
    claimed = m_claim0 | m_claim1;
    m_claim1 = m_claim0;
    m_claim0 = '0;
    m_exp_cmd = '0;
    m_exp_mark = '0;
    m_exp_poison = '0;

    // Lift the lowest finished clear; the others wait and hold their places
    lift_ready = m_lift | (maint_done & m_clear_pending);
    m_clear_pending &= ~maint_done;
    lift_place = -1;
    for (int place = Places - 1; place >= 0; place--) if (lift_ready[place]) lift_place = place;
    m_lift = lift_ready;
    if (lift_place >= 0) begin
      m_lift[lift_place] = 1'b0;
      m_exp_poison.valid = 1'b1;
      m_exp_poison.all = lift_place == int'(Places) - 1;
      m_exp_poison.tenant = m_exp_poison.all ? '0 : tenant_t'(lift_place);
      m_exp_poison.table_id = m_exp_poison.all ? '0 : m_clear_table[lift_place];
    end
    if (m_lift != '0) stat_lifts_waited++;

    // Answer cycle: the write or refusal decided in the check cycle
    fire = m_ready && m_exp_write && !m_exp_err;
    if (m_ready && m_exp_refuse && m_refused != 8'hFF) m_refused++;
    if (fire) model_write(m_addr, m_wdata);

    // Check cycle: read data and the write decision from the held transfer
    if (m_check) begin
      address = m_addr;
      address[1:0] = 2'b00;
      m_exp_rdata = m_exp_write ? '0 : model_read(m_addr);
      m_exp_refuse = 1'b0;
      m_exp_err = 1'b0;
      if (m_exp_write) begin
        if (m_strb != 4'hF || is_read_only(m_addr)) m_exp_err = 1'b1;
        else if (address == 12'h010 || address == 12'h030) begin
          place = (address == 12'h010) ? command_place(m_wdata) : clear_place(m_wdata);
          busy  = (maint_busy | claimed | m_lift) & place_mask();
          if (place < 0 || busy[place]) begin
            m_exp_refuse = 1'b1;
            m_exp_err = 1'b1;
            stat_refused++;
            if (place >= 0) stat_refused_busy[place]++;
          end
        end
      end
    end

    // Setup cycle: take the transfer
    setup = psel && !m_check && !m_ready;
    if (setup) begin
      m_addr = paddr;
      m_wdata = pwdata;
      m_strb = pstrb;
      m_exp_write = pwrite;
    end
    m_ready = m_check;
    m_check = setup;

    // Hardware events, after any clear in the same cycle. The inference
    // build writes nothing back and has no WB_BYTES counter, which reads zero.
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      for (int counter = 0; counter < int'(NumCounters); counter++) begin
        if (ctr_inc[counter][tenant] && (Training || (counter != int'(CTR_WB_ROW)))) begin
          m_counter[tenant][counter] += (counter == int'(CTR_WB_ROW)) ? 256 : 1;
        end
      end
    end
    any_error = 1'b0;
    for (int source = 0; source < int'(NumErrSources); source++) begin
      if (err[source].valid) begin
        any_error   = 1'b1;
        m_err_count = saturate_add(m_err_count, 1);
        if (m_err_valid) begin
          m_err_overflow = 1'b1;
          stat_err_overflow++;
        end else begin
          m_err_valid = 1'b1;
          m_err_evt   = err[source];
          stat_err_logged++;
        end
      end
    end
    m_ecc_count = saturate_add(m_ecc_count, ecc_corrected);
    m_maint_done |= maint_done & place_mask();
    if (|(maint_done & place_mask())) m_irq_status[1] = 1'b1;
    if (any_error) m_irq_status[0] = 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // ---------------------------------------------------------------------------
  // Output checks, every cycle
  // ---------------------------------------------------------------------------

  function automatic descriptor_t expected_desc(int table_index);
    descriptor_t value;
    value.enable = m_table[table_index][0][0];
    value.format = format_e'(m_table[table_index][0][1]);
    value.owner = m_table[table_index][0][6:4];
    value.base = {m_table[table_index][2][7:0], m_table[table_index][1][31:8]};
    value.row_count = m_table[table_index][3][28:0];
    return value;
  endfunction

  function automatic tenant_cfg_t expected_cfg(int tenant);
    tenant_cfg_t value;
    value.way_mask = m_tenant[tenant][0][15:0];
    value.weight = m_tenant[tenant][1][3:0];
    value.mshr_quota.min = m_tenant[tenant][2][7:0];
    value.mshr_quota.cap = m_tenant[tenant][2][15:8];
    value.rsp_quota.min = m_tenant[tenant][3][7:0];
    value.rsp_quota.cap = m_tenant[tenant][3][15:8];
    value.wb_quota.min = m_tenant[tenant][4][7:0];
    value.wb_quota.cap = m_tenant[tenant][4][15:8];
    value.sketch_base = m_tenant[tenant][5][9:0];
    value.sketch_log2_words = m_tenant[tenant][5][19:16];
    value.aging_window = m_tenant[tenant][6][23:0];
    return value;
  endfunction

  bit irq_last = 1'b0;

  // Commands and lifts seen on the outputs, for the directed phases
  maint_cmd_t seen_cmds[$];
  poison_clear_t seen_lifts[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      // Keep every output low in reset
      check_equal("pready in reset", pready, 0);
      check_equal("irq in reset", irq, 0);
      check_equal("maint_cmd valid in reset", maint_cmd.valid, 0);
      check_equal("poison_mark valid in reset", poison_mark.valid, 0);
      check_equal("poison_clear valid in reset", poison_clear.valid, 0);
    end else begin
      check_equal("pready", pready, m_ready);
      if (m_ready) begin
        check_equal("pslverr", pslverr, m_exp_err);
        if (!m_exp_write) check_equal($sformatf("prdata at 0x%03h", m_addr), prdata, m_exp_rdata);
      end
      check_equal("irq", irq, |(m_irq_status & m_irq_enable));
      if (irq && !irq_last) stat_irq_rises++;
      irq_last = irq;
      check_equal("maint_cmd", maint_cmd, m_exp_cmd);
      check_equal("poison_mark", poison_mark, m_exp_mark);
      check_equal("poison_clear", poison_clear, m_exp_poison);
      if (maint_cmd.valid) seen_cmds.push_back(maint_cmd);
      if (poison_clear.valid) begin
        seen_lifts.push_back(poison_clear);
        stat_lifts++;
      end
      for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
        if (desc[table_index] !== expected_desc(table_index)) begin
          check_equal($sformatf("desc_o[%0d]", table_index), desc[table_index], expected_desc(
                      table_index));
        end
      end
      for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
        if (tenant_cfg[tenant] !== expected_cfg(tenant)) begin
          check_equal($sformatf("tenant_cfg_o[%0d]", tenant), tenant_cfg[tenant], expected_cfg(
                      tenant));
        end
      end
      checks++;
    end
  end

  // ---------------------------------------------------------------------------
  // APB manager
  // ---------------------------------------------------------------------------

  // Set to run the next transfer straight after this one, with no idle cycle
  bit apb_chain = 1'b0;

  // One transfer: setup, then access until pready, with pready checked by the monitor
  task automatic apb(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                     output bit [31:0] read_data, output bit slave_error);
    int wait_cycles;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = strobe;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!pready && wait_cycles < 8);
    if (!pready) fail($sformatf("no pready at 0x%03h", address));
    read_data   = prdata;
    slave_error = pslverr;
    if (write) stat_writes++;
    else stat_reads++;
    if (pslverr) stat_slverr++;
    if (apb_chain) return;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if ($urandom_range(3) == 0) begin
      pwrite = 1'($urandom);
      paddr  = 12'($urandom);
      pwdata = $urandom;
    end
  endtask

  task automatic apb_write(bit [11:0] address, bit [31:0] data, output bit slave_error);
    bit [31:0] unused;
    apb(1'b1, address, data, 4'hF, unused, slave_error);
  endtask

  task automatic apb_read(bit [11:0] address, output bit [31:0] data);
    bit slave_error;
    apb(1'b0, address, '0, 4'h0, data, slave_error);
    if (slave_error) fail($sformatf("read of 0x%03h gave PSLVERR", address));
  endtask

  // Write expecting an outcome
  task automatic write_expect(bit [11:0] address, bit [31:0] data, bit expect_error);
    bit slave_error;
    apb_write(address, data, slave_error);
    check_equal($sformatf("PSLVERR of write to 0x%03h", address), slave_error, expect_error);
  endtask

  task automatic read_expect(bit [11:0] address, bit [31:0] expected);
    bit [31:0] data;
    apb_read(address, data);
    check_equal($sformatf("read of 0x%03h", address), data, expected);
  endtask

  // Return the APB signals to a clean idle, one cycle later
  task automatic apb_idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Event drivers
  // ---------------------------------------------------------------------------

  // Percent chances per cycle, set by the phases
  int p_ctr = 0;
  int p_err = 0;
  int p_ecc = 0;
  int p_done = 0;
  int p_busy = 0;
  bit events_on = 1'b0;
  bit maint_model_on = 1'b0;

  // Maintenance model: a command sets its place busy after 0 to 2 cycles,
  // holds it, then clears it and pulses done. A poison clear arrives as an
  // invalidate like any other command. Places that wait for the same write
  // finish together, so a finishing place sometimes takes the other busy
  // places with it.
  int place_delay[Places];
  int place_hold[Places];
  bit [Places-1:0] noise_busy = '0;
  bit [Places-1:0] model_busy = '0;

  initial begin
    foreach (place_delay[place]) begin
      place_delay[place] = -1;
      place_hold[place] = 0;
      stat_refused_busy[place] = 0;
    end
  end

  function automatic int maint_place(maint_cmd_t command);
    if (command.scope == SCOPE_ALL) return Places - 1;
    return command.tenant;
  endfunction

  always @(negedge clk) begin
    bit [Places-1:0] done_now;
    done_now = '0;

    if (!rst_n) begin
      model_busy = '0;
      foreach (place_delay[place]) begin
        place_delay[place] = -1;
        place_hold[place]  = 0;
      end
    end else if (maint_model_on) begin
      if (maint_cmd.valid) begin
        place_delay[maint_place(maint_cmd)] = $urandom_range(2);
        place_hold[maint_place(maint_cmd)]  = $urandom_range(60, 5);
      end
      for (int place = 0; place < int'(Places); place++) begin
        if (place_delay[place] == 0) begin
          model_busy[place]  = 1'b1;
          place_delay[place] = -1;
        end else if (place_delay[place] > 0) begin
          place_delay[place]--;
        end else if (model_busy[place]) begin
          if (place_hold[place] == 0) begin
            model_busy[place] = 1'b0;
            done_now[place]   = 1'b1;
          end else begin
            place_hold[place]--;
          end
        end
      end
      if (done_now != '0 && $urandom_range(3) == 0) begin
        for (int place = 0; place < int'(Places); place++) begin
          if (model_busy[place] && place_delay[place] < 0) begin
            model_busy[place] = 1'b0;
            done_now[place]   = 1'b1;
          end
        end
      end
    end

    // Random busy places, walk and done
    if (events_on) begin
      if ($urandom_range(99) < p_busy) begin
        noise_busy = Places'($urandom);
        maint_walk = 1'($urandom);
      end
      if (p_busy == 0) noise_busy = '0;
      for (int place = 0; place < int'(Places); place++) begin
        if ($urandom_range(999) < p_done * 10) done_now[place] = 1'b1;
      end
    end
    if (maint_model_on || events_on) begin
      maint_busy = model_busy | noise_busy;
      maint_done = done_now;
    end

    if (events_on) drive_events();
  end

  // Counter, error and correction events
  task automatic drive_events();
    for (int counter = 0; counter < int'(NumCounters); counter++) begin
      for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
        ctr_inc[counter][tenant] = $urandom_range(99) < p_ctr;
      end
    end

    for (int source = 0; source < int'(NumErrSources); source++) begin
      err[source] = '0;
      if ($urandom_range(99) < p_err) begin
        err[source].valid = 1'b1;
        err[source].code = err_code_e'($urandom_range(7, 1));
        err[source].tenant = tenant_t'($urandom);
        err[source].key = key_t'({$urandom, $urandom});
      end
    end

    ecc_corrected = ($urandom_range(99) < p_ecc) ? EccCountW'($urandom_range(32)) : '0;
  endtask

  // Stop the random events and hand every event input to the phase
  task automatic quiet();
    events_on = 1'b0;
    maint_model_on = 1'b0;
    p_ctr = 0;
    p_err = 0;
    p_ecc = 0;
    p_done = 0;
    p_busy = 0;
    @(negedge clk);
    noise_busy = '0;
    model_busy = '0;
    maint_busy = '0;
    maint_done = '0;
    maint_walk = 1'b0;
    ctr_inc = '0;
    err = '0;
    ecc_corrected = '0;
    @(negedge clk);
  endtask

  task automatic start_events(int counters, int errors_percent, int corrections, int done,
                              int busy);
    p_ctr = counters;
    p_err = errors_percent;
    p_ecc = corrections;
    p_done = done;
    p_busy = busy;
    events_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  // Every header value against the package and the specification
  task automatic check_header();
    int unsigned value;
    int width;
    $display("%s: checking the register header", Name);
    define_fields();

    check_equal("BZT_ID", hdr("BZT_ID"), RegId);
    check_equal("BZT_CONFIG", hdr("BZT_CONFIG"), RegConfig);
    check_equal("BZT_IRQ_STATUS", hdr("BZT_IRQ_STATUS"), RegIrqStatus);
    check_equal("BZT_IRQ_ENABLE", hdr("BZT_IRQ_ENABLE"), RegIrqEnable);
    check_equal("BZT_MAINT_CMD", hdr("BZT_MAINT_CMD"), RegMaintCmd);
    check_equal("BZT_MAINT_STATUS", hdr("BZT_MAINT_STATUS"), RegMaintStatus);
    check_equal("BZT_MAINT_DONE", hdr("BZT_MAINT_DONE"), RegMaintDone);
    check_equal("BZT_ERR_STATUS", hdr("BZT_ERR_STATUS"), RegErrStatus);
    check_equal("BZT_ERR_ROW", hdr("BZT_ERR_ROW"), RegErrKey);
    check_equal("BZT_ERR_COUNT", hdr("BZT_ERR_COUNT"), RegErrCount);
    check_equal("BZT_ERR_CLEAR", hdr("BZT_ERR_CLEAR"), RegErrClear);
    check_equal("BZT_POISON_CLEAR", hdr("BZT_POISON_CLEAR"), RegPoisonClear);
    check_equal("BZT_ECC_CORRECTED", hdr("BZT_ECC_CORRECTED"), RegEccCorrected);

    check_equal("BZT_TENANT_BASE", hdr("BZT_TENANT_BASE"), RegTenantBase);
    check_equal("BZT_TENANT_STRIDE", hdr("BZT_TENANT_STRIDE"), TenantStride);
    check_equal("BZT_TENANT_WAY_MASK", hdr("BZT_TENANT_WAY_MASK"), RegTenantWayMask);
    check_equal("BZT_TENANT_WEIGHT", hdr("BZT_TENANT_WEIGHT"), RegTenantWeight);
    check_equal("BZT_TENANT_MSHR_QUOTA", hdr("BZT_TENANT_MSHR_QUOTA"), RegTenantMshrQuota);
    check_equal("BZT_TENANT_RSP_QUOTA", hdr("BZT_TENANT_RSP_QUOTA"), RegTenantRspQuota);
    check_equal("BZT_TENANT_WB_QUOTA", hdr("BZT_TENANT_WB_QUOTA"), RegTenantWbQuota);
    check_equal("BZT_TENANT_SKETCH", hdr("BZT_TENANT_SKETCH"), RegTenantSketch);
    check_equal("BZT_TENANT_AGING", hdr("BZT_TENANT_AGING"), RegTenantAging);

    check_equal("BZT_COUNTER_BASE", hdr("BZT_COUNTER_BASE"), RegCounterBase);
    check_equal("BZT_COUNTER_STRIDE", hdr("BZT_COUNTER_STRIDE"), CounterStride);
    check_equal("BZT_CTR_HITS", hdr("BZT_CTR_HITS"), 4 * CTR_HIT);
    check_equal("BZT_CTR_MISSES", hdr("BZT_CTR_MISSES"), 4 * CTR_MISS);
    check_equal("BZT_CTR_ADMITS", hdr("BZT_CTR_ADMITS"), 4 * CTR_ADMIT);
    check_equal("BZT_CTR_REJECTS", hdr("BZT_CTR_REJECTS"), 4 * CTR_REJECT);
    check_equal("BZT_CTR_WB_BYTES", hdr("BZT_CTR_WB_BYTES"), 4 * CTR_WB_ROW);
    check_equal("BZT_CTR_STALLS", hdr("BZT_CTR_STALLS"), 4 * CTR_STALL);
    check_equal("BZT_CTR_DECERRS", hdr("BZT_CTR_DECERRS"), 4 * CTR_DECERR);

    check_equal("BZT_TABLE_BASE", hdr("BZT_TABLE_BASE"), RegTableBase);
    check_equal("BZT_TABLE_STRIDE", hdr("BZT_TABLE_STRIDE"), TableStride);
    check_equal("BZT_TABLE_CTRL", hdr("BZT_TABLE_CTRL"), RegTableCtrl);
    check_equal("BZT_TABLE_BASE_LO", hdr("BZT_TABLE_BASE_LO"), RegTableBaseLo);
    check_equal("BZT_TABLE_BASE_HI", hdr("BZT_TABLE_BASE_HI"), RegTableBaseHi);
    check_equal("BZT_TABLE_ROWS", hdr("BZT_TABLE_ROWS"), RegTableRows);

    // Codes against the package enums
    check_equal("BZT_ID_VALUE", hdr("BZT_ID_VALUE"), BlockIdValue);
    check_equal("BZT_MAINT_OP_FLUSH", hdr("BZT_MAINT_OP_FLUSH"), MAINT_FLUSH);
    check_equal("BZT_MAINT_OP_INVALIDATE", hdr("BZT_MAINT_OP_INVALIDATE"), MAINT_INVALIDATE);
    check_equal("BZT_MAINT_SCOPE_TABLE", hdr("BZT_MAINT_SCOPE_TABLE"), SCOPE_TABLE);
    check_equal("BZT_MAINT_SCOPE_TENANT", hdr("BZT_MAINT_SCOPE_TENANT"), SCOPE_TENANT);
    check_equal("BZT_MAINT_SCOPE_ALL", hdr("BZT_MAINT_SCOPE_ALL"), SCOPE_ALL);
    check_equal("BZT_ERR_ECC_UNCORRECTABLE", hdr("BZT_ERR_ECC_UNCORRECTABLE"), ERR_ECC_UNCORR);
    check_equal("BZT_ERR_FILL", hdr("BZT_ERR_FILL"), ERR_FILL);
    check_equal("BZT_ERR_WRITE", hdr("BZT_ERR_WRITE"), ERR_WRITE);
    check_equal("BZT_ERR_WRITE_SUPPRESSED", hdr("BZT_ERR_WRITE_SUPPRESSED"), ERR_WRITE_SUPPR);
    check_equal("BZT_ERR_NO_CREDIT", hdr("BZT_ERR_NO_CREDIT"), ERR_NO_CREDIT);
    check_equal("BZT_ERR_NO_PAY_CREDIT", hdr("BZT_ERR_NO_PAY_CREDIT"), ERR_NO_PAY_CREDIT);
    check_equal("BZT_ERR_POISON_FULL", hdr("BZT_ERR_POISON_FULL"), ERR_POISON_FULL);
    check_equal("BZT_FORMAT_FP32", hdr("BZT_FORMAT_FP32"), FMT_FP32);
    check_equal("BZT_FORMAT_BF16", hdr("BZT_FORMAT_BF16"), FMT_BF16);

    // Reset values that do not depend on the build
    check_equal("BZT_TENANT_WAY_MASK_RESET", hdr("BZT_TENANT_WAY_MASK_RESET"), {NumWays{1'b1}});
    check_equal("BZT_TENANT_WEIGHT_RESET", hdr("BZT_TENANT_WEIGHT_RESET"), 1);
    check_equal("BZT_TENANT_WB_QUOTA_RESET", hdr("BZT_TENANT_WB_QUOTA_RESET"),
                (NumWbEntries << 8) | 1);

    // Field positions against the specification
    foreach (fields[index]) begin
      check_equal({fields[index].macro, "_SHIFT"}, hdr_shift(fields[index].macro),
                  fields[index].lsb);
      check_equal({fields[index].macro, "_MASK"}, hdr_mask(fields[index].macro),
                  ((64'(1) << fields[index].width) - 1) << fields[index].lsb);
    end

    // Field widths against the package types
    check_equal("MAINT_CMD_OP width", field_width("BZT_MAINT_CMD_OP"), $bits(maint_op_e));
    check_equal("MAINT_CMD_SCOPE width", field_width("BZT_MAINT_CMD_SCOPE"), $bits(maint_scope_e));
    check_equal("MAINT_CMD_TABLE width", field_width("BZT_MAINT_CMD_TABLE"), TableW);
    check_equal("MAINT_CMD_TENANT width", field_width("BZT_MAINT_CMD_TENANT"), TenantW);
    check_equal("MAINT_STATUS_BUSY width", field_width("BZT_MAINT_STATUS_BUSY"), MaxTenants);
    check_equal("MAINT_DONE_TENANT width", field_width("BZT_MAINT_DONE_TENANT"), MaxTenants);
    check_equal("ERR_STATUS_CODE width", field_width("BZT_ERR_STATUS_CODE"), $bits(err_code_e));
    check_equal("ERR_STATUS_TENANT width", field_width("BZT_ERR_STATUS_TENANT"), TenantW);
    check_equal("ERR_STATUS_TABLE width", field_width("BZT_ERR_STATUS_TABLE"), TableW);
    check_equal("ERR_ROW_ROW width", field_width("BZT_ERR_ROW_ROW"), RowW);
    check_equal("POISON_CLEAR_TABLE width", field_width("BZT_POISON_CLEAR_TABLE"), TableW);
    check_equal("WAY_MASK width", field_width("BZT_TENANT_WAY_MASK_MASK"), NumWays);
    check_equal("WEIGHT width", field_width("BZT_TENANT_WEIGHT_WEIGHT"), WeightW);
    check_equal("QUOTA_MIN width", field_width("BZT_QUOTA_MIN"), QuotaW);
    check_equal("QUOTA_CAP width", field_width("BZT_QUOTA_CAP"), QuotaW);
    check_equal("SKETCH_BASE width", field_width("BZT_TENANT_SKETCH_BASE"), SketchWordIdxW);
    check_equal("SKETCH_LOG2 width", field_width("BZT_TENANT_SKETCH_LOG2"), SketchLog2W);
    check_equal("AGING width", field_width("BZT_TENANT_AGING_WINDOW"), AgingWindowW);
    check_equal("TABLE_CTRL_OWNER width", field_width("BZT_TABLE_CTRL_OWNER"), TenantW);
    check_equal("TABLE_ROWS_COUNT width", field_width("BZT_TABLE_ROWS_COUNT"), RowCountW);
    check_equal("TABLE_BASE width", field_width("BZT_TABLE_BASE_LO_ADDR") + field_width(
                "BZT_TABLE_BASE_HI_ADDR"), RowAddrW);

    // Address and field macros
    for (int tenant = 0; tenant < int'(MaxTenants); tenant++) begin
      check_equal("BZT_TENANT_REG", bzt_regs_tenant_reg(tenant, RegTenantSketch),
                  RegTenantBase + tenant * TenantStride + RegTenantSketch);
      check_equal("BZT_COUNTER_REG", bzt_regs_counter_reg(tenant, 4 * CTR_STALL),
                  RegCounterBase + tenant * CounterStride + 4 * CTR_STALL);
    end
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      check_equal("BZT_TABLE_REG", bzt_regs_table_reg(table_index, RegTableRows),
                  RegTableBase + table_index * TableStride + RegTableRows);
    end
    for (int unsigned value = 0; value < 16; value++) begin
      check_equal("BZT_FIELD_PREP", bzt_regs_prep_sketch_log2(value), value << 16);
      check_equal("BZT_FIELD_GET", bzt_regs_get_sketch_log2(32'hFFF0_FFFF ^ (value << 16)), value);
    end
    check_equal("BZT_FIELD_PREP of the top field", bzt_regs_prep_rsp_rows(32'h1FF), 32'hFF00_0000);
    check_equal("BZT_FIELD_GET of the top field", bzt_regs_get_rsp_rows(32'hA5FF_FFFF), 32'hA5);
  endtask

  // Every word of the map against the model, with a look at the header
  task automatic check_all_words(string what);
    bit [31:0] data;
    $display("%s: reading every word (%s)", Name, what);
    for (int address = 0; address < 4096; address += 4) begin
      apb_read(12'(address), data);
    end
  endtask

  task automatic check_reset_values();
    bit [31:0] data;
    $display("%s: checking reset values", Name);
    check_all_words("reset");

    // Decode the build fields through the header
    apb_read(12'(hdr("BZT_CONFIG")), data);
    check_equal("CONFIG.TRAINING", field_get("BZT_CONFIG_TRAINING", data), Training);
    check_equal("CONFIG.TENANTS", field_get("BZT_CONFIG_TENANTS", data), NumTenants);
    check_equal("CONFIG.LOG2_SETS", field_get("BZT_CONFIG_LOG2_SETS", data), $clog2(NumSets));
    check_equal("CONFIG.MSHRS", field_get("BZT_CONFIG_MSHRS", data), NumMshrs);
    check_equal("CONFIG.RSP_ROWS", field_get("BZT_CONFIG_RSP_ROWS", data), NumRespRows);
    apb_read(12'(hdr("BZT_ID")), data);
    check_equal("ID", data, hdr("BZT_ID_VALUE"));
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      apb_read(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_WAY_MASK"))), data);
      check_equal("TENANT_WAY_MASK reset", data, hdr("BZT_TENANT_WAY_MASK_RESET"));
      apb_read(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_WEIGHT"))), data);
      check_equal("TENANT_WEIGHT reset", data, hdr("BZT_TENANT_WEIGHT_RESET"));
      apb_read(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_WB_QUOTA"))), data);
      check_equal("TENANT_WB_QUOTA reset", data, hdr("BZT_TENANT_WB_QUOTA_RESET"));
      apb_read(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_MSHR_QUOTA"))), data);
      check_equal("MSHR quota minimum", field_get("BZT_QUOTA_MIN", data),
                  NumMshrs / (2 * NumTenants));
      check_equal("MSHR quota cap", field_get("BZT_QUOTA_CAP", data), NumMshrs);
      apb_read(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_RSP_QUOTA"))), data);
      check_equal("response quota minimum", field_get("BZT_QUOTA_MIN", data),
                  NumRespRows / (2 * NumTenants));
      check_equal("response quota cap", field_get("BZT_QUOTA_CAP", data), NumRespRows);
      apb_read(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_SKETCH"))), data);
      check_equal("sketch base", field_get("BZT_TENANT_SKETCH_BASE", data),
                  tenant * 1024 / NumTenants);
      check_equal("sketch size", field_get("BZT_TENANT_SKETCH_LOG2", data), $clog2(1024 / NumTenants
                  ));
    end
  endtask

  // Write one field through the header and follow it to the exports
  task automatic field_roundtrip(bit [11:0] address, string field, int tenant, int table_index,
                                 bit [31:0] value);
    bit [31:0] data;
    bit [31:0] expected;
    bit slave_error;
    int unsigned exported;
    apb_read(address, data);
    data = (data & ~hdr_mask(field)) | field_prep(field, value);
    apb_write(address, data, slave_error);
    check_equal({field, " write error"}, slave_error, 0);
    apb_read(address, data);
    expected = value;
    if (field == "BZT_TENANT_WEIGHT_WEIGHT" && value == 0) expected = 1;
    check_equal({field, " read back"}, field_get(field, data), expected);

    case (field)
      "BZT_TENANT_WAY_MASK_MASK": exported = tenant_cfg[tenant].way_mask;
      "BZT_TENANT_WEIGHT_WEIGHT": exported = tenant_cfg[tenant].weight;
      "BZT_TENANT_SKETCH_BASE": exported = tenant_cfg[tenant].sketch_base;
      "BZT_TENANT_SKETCH_LOG2": exported = tenant_cfg[tenant].sketch_log2_words;
      "BZT_TENANT_AGING_WINDOW": exported = tenant_cfg[tenant].aging_window;
      "BZT_TABLE_CTRL_ENABLE": exported = desc[table_index].enable;
      "BZT_TABLE_CTRL_FORMAT": exported = desc[table_index].format;
      "BZT_TABLE_CTRL_OWNER": exported = desc[table_index].owner;
      "BZT_TABLE_BASE_LO_ADDR": exported = desc[table_index].base[23:0];
      "BZT_TABLE_BASE_HI_ADDR": exported = desc[table_index].base[31:24];
      "BZT_TABLE_ROWS_COUNT": exported = desc[table_index].row_count;
      default: begin
        // Quotas share one field pair; find the register from the address
        case ((int'(address) - RegTenantBase) % TenantStride)
          RegTenantMshrQuota: begin
            exported = (field == "BZT_QUOTA_MIN") ? tenant_cfg[tenant].mshr_quota.min :
                tenant_cfg[tenant].mshr_quota.cap;
          end
          RegTenantRspQuota: begin
            exported = (field == "BZT_QUOTA_MIN") ? tenant_cfg[tenant].rsp_quota.min :
                tenant_cfg[tenant].rsp_quota.cap;
          end
          default: begin
            exported = (field == "BZT_QUOTA_MIN") ? tenant_cfg[tenant].wb_quota.min :
                tenant_cfg[tenant].wb_quota.cap;
          end
        endcase
      end
    endcase
    check_equal({field, " exported"}, exported, expected);
  endtask

  function automatic bit [31:0] random_field(string field);
    int width = field_width(field);
    bit [31:0] value = $urandom;
    return (width >= 32) ? value : value & ((32'(1) << width) - 1);
  endfunction

  task automatic check_fields();
    string tenant_fields[$];
    bit [11:0] tenant_regs[$];
    string table_fields[$];
    bit [11:0] table_regs[$];
    $display("%s: writing every field through the header", Name);
    tenant_fields = '{
        "BZT_TENANT_WAY_MASK_MASK",
        "BZT_TENANT_WEIGHT_WEIGHT",
        "BZT_QUOTA_MIN",
        "BZT_QUOTA_CAP",
        "BZT_QUOTA_MIN",
        "BZT_QUOTA_CAP",
        "BZT_QUOTA_MIN",
        "BZT_QUOTA_CAP",
        "BZT_TENANT_SKETCH_BASE",
        "BZT_TENANT_SKETCH_LOG2",
        "BZT_TENANT_AGING_WINDOW"
    };
    tenant_regs = '{
        hdr("BZT_TENANT_WAY_MASK"),
        hdr("BZT_TENANT_WEIGHT"),
        hdr("BZT_TENANT_MSHR_QUOTA"),
        hdr("BZT_TENANT_MSHR_QUOTA"),
        hdr("BZT_TENANT_RSP_QUOTA"),
        hdr("BZT_TENANT_RSP_QUOTA"),
        hdr("BZT_TENANT_WB_QUOTA"),
        hdr("BZT_TENANT_WB_QUOTA"),
        hdr("BZT_TENANT_SKETCH"),
        hdr("BZT_TENANT_SKETCH"),
        hdr("BZT_TENANT_AGING")
    };
    table_fields = '{
        "BZT_TABLE_CTRL_ENABLE",
        "BZT_TABLE_CTRL_FORMAT",
        "BZT_TABLE_CTRL_OWNER",
        "BZT_TABLE_BASE_LO_ADDR",
        "BZT_TABLE_BASE_HI_ADDR",
        "BZT_TABLE_ROWS_COUNT"
    };
    table_regs = '{
        hdr("BZT_TABLE_CTRL"),
        hdr("BZT_TABLE_CTRL"),
        hdr("BZT_TABLE_CTRL"),
        hdr("BZT_TABLE_BASE_LO"),
        hdr("BZT_TABLE_BASE_HI"),
        hdr("BZT_TABLE_ROWS")
    };

    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      foreach (tenant_fields[index]) begin
        field_roundtrip(12'(bzt_regs_tenant_reg(tenant, tenant_regs[index])), tenant_fields[index],
                        tenant, 0, random_field(tenant_fields[index]));
      end
      // Weight 0 is stored as 1
      field_roundtrip(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_WEIGHT"))),
                      "BZT_TENANT_WEIGHT_WEIGHT", tenant, 0, 0);
    end
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      foreach (table_fields[index]) begin
        field_roundtrip(12'(bzt_regs_table_reg(table_index, table_regs[index])),
                        table_fields[index], 0, table_index, random_field(table_fields[index]));
      end
    end
    check_all_words("after field writes");
  endtask

  // Read-only, write-only and strobe rules
  task automatic check_access_rules();
    bit [11:0] read_only[$];
    bit [31:0] data;
    bit slave_error;
    $display("%s: checking access rules", Name);
    read_only = '{
        hdr("BZT_ID"),
        hdr("BZT_CONFIG"),
        hdr("BZT_MAINT_STATUS"),
        hdr("BZT_ERR_STATUS"),
        hdr("BZT_ERR_ROW"),
        hdr("BZT_ERR_COUNT")
    };
    foreach (read_only[index]) write_expect(read_only[index], $urandom, 1'b1);

    // Write-only registers read zero
    read_expect(12'(hdr("BZT_MAINT_CMD")), 0);
    read_expect(12'(hdr("BZT_ERR_CLEAR")), 0);
    read_expect(12'(hdr("BZT_POISON_CLEAR")), 0);

    // Partial strobes are refused without effect, on any register
    for (int strobe = 0; strobe < 15; strobe++) begin
      apb(1'b1, 12'(bzt_regs_tenant_reg(0, hdr("BZT_TENANT_AGING"))), $urandom, 4'(strobe), data,
          slave_error);
      check_equal("PSLVERR on partial strobe", slave_error, 1);
      apb(1'b1, 12'(bzt_regs_table_reg(strobe, hdr("BZT_TABLE_ROWS"))), $urandom, 4'(strobe), data,
          slave_error);
      check_equal("PSLVERR on partial strobe", slave_error, 1);
      apb(1'b1, 12'(hdr("BZT_MAINT_CMD")), 32'h0000_0009, 4'(strobe), data, slave_error);
      check_equal("PSLVERR on partial strobe", slave_error, 1);
      apb(1'b1, 12'h3F0, $urandom, 4'(strobe), data, slave_error);
      check_equal("PSLVERR on partial strobe", slave_error, 1);
    end

    // Unlisted offsets and absent tenants ignore writes
    write_expect(12'h01C, 32'hFFFF_FFFF, 1'b0);
    write_expect(12'h0FC, 32'hFFFF_FFFF, 1'b0);
    write_expect(12'h3F0, 32'hFFFF_FFFF, 1'b0);
    write_expect(12'hFFC, 32'hFFFF_FFFF, 1'b0);
    write_expect(12'(bzt_regs_tenant_reg(0, 12'h1C)), 32'hFFFF_FFFF, 1'b0);
    write_expect(12'(bzt_regs_counter_reg(0, 12'h1C)), 32'hFFFF_FFFF, 1'b0);
    for (int tenant = NumTenants; tenant < int'(MaxTenants); tenant++) begin
      write_expect(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_WAY_MASK"))), 32'h1234, 1'b0);
      read_expect(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_WAY_MASK"))), 0);
    end
    check_all_words("after access rules");
  endtask

  // Counters: increment, wrap and clear. The preset is static because a
  // force may not read an automatic variable.
  bit [NumTenants-1:0][NumCounters-1:0][31:0] preset;

  task automatic check_counters();
    bit [31:0] data;
    $display("%s: checking counters", Name);
    quiet();

    // Pulse every counter a known number of times
    for (int counter = 0; counter < int'(NumCounters); counter++) begin
      for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
        int pulses = (tenant + 1) * (counter + 2);
        for (int pulse = 0; pulse < pulses; pulse++) begin
          @(negedge clk);
          ctr_inc = '0;
          ctr_inc[counter][tenant] = 1'b1;
        end
        @(negedge clk);
        ctr_inc = '0;
      end
    end
    @(negedge clk);
    for (int counter = 0; counter < int'(NumCounters); counter++) begin
      for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
        apb_read(12'(bzt_regs_counter_reg(tenant, 4 * counter)), data);
        check_equal($sformatf("counter %0d of tenant %0d", counter, tenant), data,
                    (counter != int'(CTR_WB_ROW)) ? (tenant + 1) * (counter + 2) :
                    Training ? (tenant + 1) * (counter + 2) * 256 : 0);
      end
    end

    // Preset every counter near the top, then wrap it
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      for (int counter = 0; counter < int'(NumCounters); counter++) begin
        preset[tenant][counter] = (counter != int'(CTR_WB_ROW)) ? 32'hFFFF_FFFE :
                                  Training ? 32'hFFFF_FE00 : '0;
        m_counter[tenant][counter] = preset[tenant][counter];
      end
    end
    // Hold the preset over one clock edge, so that it reaches the counter
    // registers also where the inference build reads them through wires
    @(negedge clk);
    force u_dut.u_events.counter_q = preset;
    @(negedge clk);
    release u_dut.u_events.counter_q;
    for (int pulse = 0; pulse < 3; pulse++) begin
      @(negedge clk);
      ctr_inc = '1;
    end
    @(negedge clk);
    ctr_inc = '0;
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      read_expect(12'(bzt_regs_counter_reg(tenant, hdr("BZT_CTR_HITS"))), 32'h1);
      read_expect(12'(bzt_regs_counter_reg(tenant, hdr("BZT_CTR_WB_BYTES"))),
                  Training ? 32'h100 : '0);
    end

    // Clear by a write of any value, with an event in the same cycle
    start_events(50, 0, 0, 0, 0);
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      for (int counter = 0; counter < int'(NumCounters); counter++) begin
        write_expect(12'(bzt_regs_counter_reg(tenant, 4 * counter)), $urandom, 1'b0);
      end
    end
    quiet();
    check_all_words("after counter clears");
  endtask

  // Error log: first error, overflow, same-cycle priority and clear
  task automatic inject_errors(bit [NumErrSources-1:0] sources, err_code_e code_base);
    @(negedge clk);
    for (int source = 0; source < int'(NumErrSources); source++) begin
      err[source] = '0;
      if (sources[source]) begin
        err[source].valid = 1'b1;
        err[source].code = err_code_e'((int'(code_base) + source - 1) % 7 + 1);
        err[source].tenant = tenant_t'(source);
        err[source].key.table_id = table_t'(10 + source);
        err[source].key.row = row_t'(28'h0AB_CDE0 + source);
      end
    end
    @(negedge clk);
    err = '0;
  endtask

  task automatic check_error_log();
    bit [31:0] data;
    bit slave_error;
    $display("%s: checking the error log", Name);
    quiet();
    write_expect(12'(hdr("BZT_ERR_CLEAR")), 0, 1'b0);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), 32'h3, 1'b0);

    // Sources 2 and 4 in one cycle: source 2 is kept, overflow set
    inject_errors(6'b010100, ERR_FILL);
    apb_read(12'(hdr("BZT_ERR_STATUS")), data);
    check_equal("ERR_STATUS.VALID", field_get("BZT_ERR_STATUS_VALID", data), 1);
    check_equal("ERR_STATUS.OVERFLOW", field_get("BZT_ERR_STATUS_OVERFLOW", data), 1);
    check_equal("ERR_STATUS.CODE", field_get("BZT_ERR_STATUS_CODE", data), ERR_WRITE_SUPPR);
    check_equal("ERR_STATUS.TENANT", field_get("BZT_ERR_STATUS_TENANT", data), 2);
    check_equal("ERR_STATUS.TABLE", field_get("BZT_ERR_STATUS_TABLE", data), 12);
    apb_read(12'(hdr("BZT_ERR_ROW")), data);
    check_equal("ERR_ROW.ROW", field_get("BZT_ERR_ROW_ROW", data), 28'h0AB_CDE2);
    read_expect(12'(hdr("BZT_ERR_COUNT")), 2);
    apb_read(12'(hdr("BZT_IRQ_STATUS")), data);
    check_equal("IRQ_STATUS.ERROR", field_get("BZT_IRQ_ERROR", data), 1);

    // A later error keeps the first
    inject_errors(6'b000001, ERR_NO_CREDIT);
    apb_read(12'(hdr("BZT_ERR_STATUS")), data);
    check_equal("ERR_STATUS.TENANT kept", field_get("BZT_ERR_STATUS_TENANT", data), 2);
    read_expect(12'(hdr("BZT_ERR_COUNT")), 3);

    // Clear, then one error alone: no overflow
    write_expect(12'(hdr("BZT_ERR_CLEAR")), $urandom, 1'b0);
    read_expect(12'(hdr("BZT_ERR_STATUS")), 0);
    read_expect(12'(hdr("BZT_ERR_ROW")), 0);
    read_expect(12'(hdr("BZT_ERR_COUNT")), 0);
    inject_errors(6'b100000, ERR_ECC_UNCORR);
    apb_read(12'(hdr("BZT_ERR_STATUS")), data);
    check_equal("ERR_STATUS.OVERFLOW alone", field_get("BZT_ERR_STATUS_OVERFLOW", data), 0);
    check_equal("ERR_STATUS.TENANT alone", field_get("BZT_ERR_STATUS_TENANT", data), 5);

    // Every source alone, lowest first on all six
    for (int source = 0; source < int'(NumErrSources); source++) begin
      write_expect(12'(hdr("BZT_ERR_CLEAR")), 0, 1'b0);
      inject_errors(6'b111111 << source, ERR_ECC_UNCORR);
      apb_read(12'(hdr("BZT_ERR_STATUS")), data);
      check_equal("lowest source wins", field_get("BZT_ERR_STATUS_TENANT", data), source);
      check_equal("overflow with several", field_get("BZT_ERR_STATUS_OVERFLOW", data),
                  source < int'(NumErrSources) - 1);
      read_expect(12'(hdr("BZT_ERR_COUNT")), NumErrSources - source);
    end

    // Clear in the same cycle as an error: the error is logged after the clear
    write_expect(12'(hdr("BZT_ERR_CLEAR")), 0, 1'b0);
    inject_errors(6'b000011, ERR_FILL);
    fork
      apb_write(12'(hdr("BZT_ERR_CLEAR")), 0, slave_error);
      begin
        repeat (3) @(negedge clk);
        err[3].valid = 1'b1;
        err[3].code = ERR_POISON_FULL;
        err[3].tenant = 3'd6;
        err[3].key = '0;
        @(negedge clk);
        err = '0;
      end
    join
    apb_read(12'(hdr("BZT_ERR_STATUS")), data);
    check_equal("error beside a clear", field_get("BZT_ERR_STATUS_CODE", data), ERR_POISON_FULL);
    check_equal("overflow beside a clear", field_get("BZT_ERR_STATUS_OVERFLOW", data), 0);
    read_expect(12'(hdr("BZT_ERR_COUNT")), 1);

    // Saturate ERR_COUNT and ECC_CORRECTED
    @(negedge clk);
    force u_dut.u_events.err_count_q = 32'hFFFF_FFFD;
    release u_dut.u_events.err_count_q;
    force u_dut.u_events.ecc_count_q = 32'hFFFF_FFE0;
    release u_dut.u_events.ecc_count_q;
    m_err_count = 32'hFFFF_FFFD;
    m_ecc_count = 32'hFFFF_FFE0;
    inject_errors(6'b111111, ERR_FILL);
    @(negedge clk);
    ecc_corrected = 6'd32;
    @(negedge clk);
    ecc_corrected = 6'd1;
    @(negedge clk);
    ecc_corrected = '0;
    read_expect(12'(hdr("BZT_ERR_COUNT")), 32'hFFFF_FFFF);
    read_expect(12'(hdr("BZT_ECC_CORRECTED")), 32'hFFFF_FFFF);
    write_expect(12'(hdr("BZT_ECC_CORRECTED")), $urandom, 1'b0);
    read_expect(12'(hdr("BZT_ECC_CORRECTED")), 0);
    write_expect(12'(hdr("BZT_ERR_CLEAR")), 0, 1'b0);
    read_expect(12'(hdr("BZT_ERR_COUNT")), 0);
  endtask

  // Maintenance commands, refusal by place, done and its interrupt
  task automatic maint_command(int op, int scope, int table_index, int tenant, bit expect_refusal);
    bit [31:0] data;
    data = field_prep("BZT_MAINT_CMD_OP", op) | field_prep("BZT_MAINT_CMD_SCOPE", scope) |
        field_prep("BZT_MAINT_CMD_TABLE", table_index) | field_prep("BZT_MAINT_CMD_TENANT", tenant);
    write_expect(12'(hdr("BZT_MAINT_CMD")), data, expect_refusal);
  endtask

  task automatic check_maintenance();
    bit [31:0] data;
    bit [31:0] refused_before;
    int owner;
    $display("%s: checking maintenance commands", Name);
    quiet();
    maint_model_on = 1'b0;

    // Give each table an owner
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      write_expect(12'(bzt_regs_table_reg(table_index, hdr("BZT_TABLE_CTRL"))), field_prep(
                   "BZT_TABLE_CTRL_OWNER", table_index % NumTenants) | field_prep(
                   "BZT_TABLE_CTRL_ENABLE", 1), 1'b0);
    end

    // A command is passed on with its fields and the table's owner
    fork
      maint_command(hdr("BZT_MAINT_OP_INVALIDATE"), hdr("BZT_MAINT_SCOPE_TABLE"), 5, 0, 1'b0);
      begin
        @(posedge pready);
        @(negedge clk);
        @(negedge clk);
        check_equal("maint_cmd valid", maint_cmd.valid, 1);
        check_equal("maint_cmd op", maint_cmd.op, MAINT_INVALIDATE);
        check_equal("maint_cmd scope", maint_cmd.scope, SCOPE_TABLE);
        check_equal("maint_cmd table", maint_cmd.table_id, 5);
        check_equal("maint_cmd owner", maint_cmd.tenant, 5 % NumTenants);
      end
    join

    // Refuse by place: busy tenant places, then the all place
    for (int place = 0; place < int'(Places); place++) begin
      if (place < int'(NumTenants) || place == int'(Places) - 1) begin
        @(negedge clk);
        noise_busy = '0;
        noise_busy[place] = 1'b1;
        maint_busy = noise_busy;
        apb_read(12'(hdr("BZT_MAINT_STATUS")), data);
        if (place < int'(MaxTenants)) begin
          check_equal("MAINT_STATUS.BUSY", field_get("BZT_MAINT_STATUS_BUSY", data), 1 << place);
        end else begin
          check_equal("MAINT_STATUS.ALL_BUSY", field_get("BZT_MAINT_STATUS_ALL_BUSY", data), 1);
        end
        for (int other = 0; other < int'(Places); other++) begin
          if (other < int'(NumTenants)) begin
            // Table scope goes to the owner's place, tenant scope to the tenant's
            owner = other;
            maint_command(hdr("BZT_MAINT_OP_FLUSH"), hdr("BZT_MAINT_SCOPE_TABLE"), owner, 0,
                          other == place);
            apb_idle(3);
            maint_command(hdr("BZT_MAINT_OP_FLUSH"), hdr("BZT_MAINT_SCOPE_TENANT"), 0, other,
                          other == place);
            apb_idle(3);
          end else if (other == int'(Places) - 1) begin
            maint_command(hdr("BZT_MAINT_OP_INVALIDATE"), hdr("BZT_MAINT_SCOPE_ALL"), 0, 0,
                          other == place);
            apb_idle(3);
          end
        end
      end
    end
    @(negedge clk);
    noise_busy = '0;
    maint_busy = '0;

    // Illegal op, scope or tenant
    maint_command(0, 0, 0, 0, 1'b1);
    maint_command(3, 1, 0, 0, 1'b1);
    maint_command(1, 3, 0, 0, 1'b1);
    if (NumTenants < MaxTenants) maint_command(1, 1, 0, NumTenants, 1'b1);

    // Back-to-back commands to one place: the second is refused before
    // maint shows the place busy
    maint_model_on = 1'b1;
    for (int trial = 0; trial < 12; trial++) begin
      apb_idle(80);
      apb_chain = 1'b1;
      maint_command(1, 1, 0, trial % NumTenants, 1'b0);
      apb_chain = 1'b0;
      maint_command(2, 1, 0, trial % NumTenants, 1'b1);
      maint_command(2, 0, trial % NumTenants, 0, 1'b1);
    end
    apb_idle(80);
    quiet();

    // Saturate the refused count
    @(negedge clk);
    noise_busy = '1;
    maint_busy = noise_busy;
    for (int trial = 0; trial < 260; trial++) maint_command(1, 2, 0, 0, 1'b1);
    apb_read(12'(hdr("BZT_MAINT_STATUS")), data);
    check_equal("MAINT_STATUS.REFUSED saturates", field_get("BZT_MAINT_STATUS_REFUSED", data), 255);
    @(negedge clk);
    noise_busy = '0;
    maint_busy = '0;

    // Walk bit
    @(negedge clk);
    maint_walk = 1'b1;
    apb_read(12'(hdr("BZT_MAINT_STATUS")), data);
    check_equal("MAINT_STATUS.WALK", field_get("BZT_MAINT_STATUS_WALK", data), 1);
    @(negedge clk);
    maint_walk = 1'b0;

    // Done bits and interrupt
    write_expect(12'(hdr("BZT_MAINT_DONE")), '1, 1'b0);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), '1, 1'b0);
    write_expect(12'(hdr("BZT_IRQ_ENABLE")), field_prep("BZT_IRQ_MAINT_DONE", 1), 1'b0);
    check_equal("irq before done", irq, 0);
    @(negedge clk);
    maint_done = '0;
    maint_done[Places-1] = 1'b1;
    @(negedge clk);
    maint_done = '0;
    @(negedge clk);
    check_equal("irq after done", irq, 1);
    apb_read(12'(hdr("BZT_MAINT_DONE")), data);
    check_equal("MAINT_DONE.ALL", field_get("BZT_MAINT_DONE_ALL", data), 1);
    write_expect(12'(hdr("BZT_MAINT_DONE")), hdr("BZT_MAINT_DONE_ALL_MASK"), 1'b0);
    read_expect(12'(hdr("BZT_MAINT_DONE")), 0);
    check_equal("irq still set by status", irq, 1);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), field_prep("BZT_IRQ_MAINT_DONE", 1), 1'b0);
    check_equal("irq after clear", irq, 0);

    // Poison clear command through the header: an invalidate of everything
    // goes out, and the poison is lifted only at the all place's done
    fork
      write_expect(12'(hdr("BZT_POISON_CLEAR")), field_prep("BZT_POISON_CLEAR_TABLE", 37
                   ) | field_prep("BZT_POISON_CLEAR_ALL", 1), 1'b0);
      begin
        @(posedge pready);
        @(negedge clk);
        @(negedge clk);
        check_equal("poison_clear valid at the write", poison_clear.valid, 0);
        check_equal("clear maint_cmd valid", maint_cmd.valid, 1);
        check_equal("clear maint_cmd op", maint_cmd.op, MAINT_INVALIDATE);
        check_equal("clear maint_cmd scope", maint_cmd.scope, SCOPE_ALL);
        check_equal("clear maint_cmd table", maint_cmd.table_id, 0);
      end
    join
    apb_idle(10);
    maint_done[Places-1] = 1'b1;
    @(negedge clk);
    maint_done = '0;
    check_equal("poison_clear valid", poison_clear.valid, 1);
    check_equal("poison_clear all", poison_clear.all, 1);
    check_equal("poison_clear table", poison_clear.table_id, 0);
    check_all_words("after maintenance");
  endtask

  // Poison clear: its command, refusal, lift at done and places in flight
  task automatic poison_clear_write(int table_index, bit all, bit expect_refusal);
    write_expect(12'(hdr("BZT_POISON_CLEAR")), field_prep("BZT_POISON_CLEAR_TABLE", table_index
                 ) | field_prep("BZT_POISON_CLEAR_ALL", all), expect_refusal);
  endtask

  task automatic pulse_done(bit [Places-1:0] places);
    @(negedge clk);
    maint_done = places;
    @(negedge clk);
    maint_done = '0;
  endtask

  task automatic expect_lifts(string what, int count, int table_index, bit all);
    apb_idle(Places + 2);
    check_equal({what, ": lifts"}, seen_lifts.size(), count);
    if (count > 0 && seen_lifts.size() > 0) begin
      check_equal({what, ": lifted all"}, seen_lifts[0].all, all);
      check_equal({what, ": lifted table"}, seen_lifts[0].table_id, all ? 0 : table_index);
    end
    seen_lifts.delete();
  endtask

  task automatic expect_clear_cmd(string what, int table_index, bit all);
    apb_idle(2);
    check_equal({what, ": commands"}, seen_cmds.size(), 1);
    if (seen_cmds.size() > 0) begin
      check_equal({what, ": op"}, seen_cmds[0].op, MAINT_INVALIDATE);
      check_equal({what, ": scope"}, seen_cmds[0].scope, all ? SCOPE_ALL : SCOPE_TABLE);
      check_equal({what, ": table"}, seen_cmds[0].table_id, all ? 0 : table_index);
      check_equal({what, ": tenant"}, seen_cmds[0].tenant, all ? 0 : table_index % NumTenants);
    end
    seen_cmds.delete();
  endtask

  task automatic check_poison_clear();
    bit [31:0] data;
    bit [31:0] refused_before;
    bit slave_error;
    $display("%s: checking poison clears", Name);
    quiet();

    // Give each table an owner
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      write_expect(12'(bzt_regs_table_reg(table_index, hdr("BZT_TABLE_CTRL"))), field_prep(
                   "BZT_TABLE_CTRL_OWNER", table_index % NumTenants), 1'b0);
    end
    write_expect(12'(hdr("BZT_MAINT_DONE")), '1, 1'b0);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), '1, 1'b0);
    apb_idle(4);
    seen_cmds.delete();
    seen_lifts.delete();

    // A table clear goes to the owner's place and waits for its done
    poison_clear_write(13, 1'b0, 1'b0);
    expect_clear_cmd("table clear", 13, 1'b0);
    apb_idle(30);
    expect_lifts("table clear before done", 0, 0, 1'b0);
    pulse_done(Places'(1) << (13 % NumTenants));
    check_equal("lift in the cycle after done", poison_clear.valid, 1);
    check_equal("lifted table", poison_clear.table_id, 13);
    @(negedge clk);
    check_equal("lift is one pulse", poison_clear.valid, 0);
    expect_lifts("table clear at done", 1, 13, 1'b0);
    apb_read(12'(hdr("BZT_MAINT_DONE")), data);
    check_equal("MAINT_DONE of the clear", field_get("BZT_MAINT_DONE_TENANT", data),
                1 << (13 % NumTenants));
    apb_read(12'(hdr("BZT_IRQ_STATUS")), data);
    check_equal("IRQ_STATUS.MAINT_DONE of the clear", field_get("BZT_IRQ_MAINT_DONE", data), 1);

    // A clear of every table goes to the all place
    poison_clear_write(21, 1'b1, 1'b0);
    expect_clear_cmd("all clear", 0, 1'b1);
    pulse_done(Places'(1) << (21 % NumTenants));
    expect_lifts("all clear at a tenant's done", 0, 0, 1'b0);
    pulse_done(Places'(1) << (Places - 1));
    expect_lifts("all clear at done", 1, 0, 1'b1);

    // Refuse a clear whose place is busy, with nothing sent
    apb_read(12'(hdr("BZT_MAINT_STATUS")), data);
    refused_before = field_get("BZT_MAINT_STATUS_REFUSED", data);
    for (int place = 0; place < int'(NumTenants); place++) begin
      @(negedge clk);
      maint_busy = Places'(1) << place;
      poison_clear_write(8 + place, 1'b0, 1'b1);
      poison_clear_write(0, 1'b1, 1'b0);
      pulse_done(Places'(1) << (Places - 1));
      expect_lifts("all clear beside a busy tenant", 1, 0, 1'b1);
    end
    @(negedge clk);
    maint_busy = Places'(1) << (Places - 1);
    poison_clear_write(3, 1'b1, 1'b1);
    @(negedge clk);
    maint_busy = '0;
    seen_cmds.delete();
    apb_read(12'(hdr("BZT_MAINT_STATUS")), data);
    check_equal("refused clears counted", field_get("BZT_MAINT_STATUS_REFUSED", data),
                refused_before + NumTenants + 1);

    // Refuse a clear of a table whose owner is out of range
    if (NumTenants < MaxTenants) begin
      write_expect(12'(bzt_regs_table_reg(40, hdr("BZT_TABLE_CTRL"))), field_prep(
                   "BZT_TABLE_CTRL_OWNER", NumTenants), 1'b0);
      poison_clear_write(40, 1'b0, 1'b1);
      write_expect(12'(bzt_regs_table_reg(40, hdr("BZT_TABLE_CTRL"))), field_prep(
                   "BZT_TABLE_CTRL_OWNER", 40 % NumTenants), 1'b0);
      check_equal("no command for an absent owner", seen_cmds.size(), 0);
    end

    // Refuse a second clear to the place before maint shows it busy, then
    // a clear or a command while it is busy
    apb_chain = 1'b1;
    poison_clear_write(2, 1'b0, 1'b0);
    apb_chain = 1'b0;
    poison_clear_write(2 + NumTenants, 1'b0, 1'b1);
    @(negedge clk);
    maint_busy = Places'(1) << 2;
    maint_command(1, 1, 0, 2, 1'b1);
    poison_clear_write(2, 1'b0, 1'b1);
    @(negedge clk);
    maint_busy = '0;
    expect_clear_cmd("clear before a claim refusal", 2, 1'b0);
    pulse_done(Places'(1) << 2);
    expect_lifts("clear after a claim refusal", 1, 2, 1'b0);

    // A command's done on a place does not lift a clear nobody asked for
    maint_command(2, 0, 6, 0, 1'b0);
    pulse_done(Places'(1) << (6 % NumTenants));
    expect_lifts("command done", 0, 0, 1'b0);
    pulse_done(place_mask());
    expect_lifts("done with nothing asked", 0, 0, 1'b0);
    poison_clear_write(6, 1'b0, 1'b0);
    pulse_done(Places'(1) << (6 % NumTenants));
    maint_command(2, 0, 6, 0, 1'b0);
    pulse_done(Places'(1) << (6 % NumTenants));
    expect_lifts("clear then command on one place", 1, 6, 1'b0);
    seen_cmds.delete();

    // A clear and a command in flight on different places, either done first
    poison_clear_write(4 * NumTenants, 1'b0, 1'b0);
    maint_command(1, 1, 0, 1, 1'b0);
    pulse_done(Places'(1) << 1);
    expect_lifts("command done beside a clear", 0, 0, 1'b0);
    pulse_done(Places'(1));
    expect_lifts("clear done beside a command", 1, 4 * NumTenants, 1'b0);
    maint_command(1, 1, 0, 0, 1'b0);
    poison_clear_write(5 * NumTenants + 1, 1'b0, 1'b0);
    pulse_done(Places'(1));
    expect_lifts("command done first beside a clear", 0, 0, 1'b0);
    pulse_done(Places'(1) << 1);
    expect_lifts("clear done after a command", 1, 5 * NumTenants + 1, 1'b0);
    maint_command(2, 2, 0, 0, 1'b0);
    poison_clear_write(3 * NumTenants, 1'b0, 1'b0);
    pulse_done(Places'(1) << (Places - 1));
    expect_lifts("all command done beside a clear", 0, 0, 1'b0);
    pulse_done(Places'(1));
    expect_lifts("clear done beside an all command", 1, 3 * NumTenants, 1'b0);
    seen_cmds.delete();

    // Clears finishing together are lifted one a cycle, lowest place first,
    // and a waiting place refuses a new clear
    poison_clear_write(NumTenants, 1'b0, 1'b0);
    poison_clear_write(NumTenants + 1, 1'b0, 1'b0);
    poison_clear_write(0, 1'b1, 1'b0);
    apb_idle(4);
    fork
      pulse_done((Places'(1) << (Places - 1)) | (Places'(1) << 1) | Places'(1));
      begin
        @(negedge clk);
        @(negedge clk);
        check_equal("first lift", poison_clear.valid, 1);
        check_equal("first lift table", poison_clear.table_id, NumTenants);
        @(negedge clk);
        check_equal("second lift", poison_clear.valid, 1);
        check_equal("second lift table", poison_clear.table_id, NumTenants + 1);
        @(negedge clk);
        check_equal("third lift", poison_clear.valid, 1);
        check_equal("third lift all", poison_clear.all, 1);
        @(negedge clk);
        check_equal("lifts end", poison_clear.valid, 0);
      end
      begin
        // Set up the write in the done cycle, while the all place waits
        apb(1'b1, 12'(hdr("BZT_POISON_CLEAR")), field_prep("BZT_POISON_CLEAR_ALL", 1), 4'hF, data,
            slave_error);
        check_equal("clear refused while its place waits to lift", slave_error, 1);
      end
    join
    apb_idle(Places + 2);
    seen_lifts.delete();
    seen_cmds.delete();

    write_expect(12'(hdr("BZT_MAINT_DONE")), '1, 1'b0);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), '1, 1'b0);
    check_all_words("after poison clears");
  endtask

  // Interrupt: enable, W1C, set wins over clear
  task automatic check_irq();
    $display("%s: checking the interrupt", Name);
    quiet();
    write_expect(12'(hdr("BZT_IRQ_ENABLE")), field_prep("BZT_IRQ_ERROR", 1), 1'b0);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), '1, 1'b0);
    check_equal("irq idle", irq, 0);
    inject_errors(6'b001000, ERR_FILL);
    check_equal("irq on error", irq, 1);
    write_expect(12'(hdr("BZT_IRQ_ENABLE")), 0, 1'b0);
    check_equal("irq masked", irq, 0);
    write_expect(12'(hdr("BZT_IRQ_ENABLE")), '1, 1'b0);
    check_equal("irq unmasked", irq, 1);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), field_prep("BZT_IRQ_ERROR", 1), 1'b0);
    check_equal("irq cleared", irq, 0);

    // An error in the cycle of the clear keeps the status set
    fork
      write_expect(12'(hdr("BZT_IRQ_STATUS")), '1, 1'b0);
      begin
        repeat (3) @(negedge clk);
        err[0].valid = 1'b1;
        @(negedge clk);
        err = '0;
      end
    join
    check_equal("set wins over clear", irq, 1);
    write_expect(12'(hdr("BZT_IRQ_STATUS")), '1, 1'b0);
    write_expect(12'(hdr("BZT_ERR_CLEAR")), '1, 1'b0);
  endtask

  // No transfer without psel, whatever the other signals do
  task automatic check_idle_noise();
    $display("%s: driving the bus without psel", Name);
    for (int step = 0; step < 300; step++) begin
      @(negedge clk);
      psel = 1'b0;
      penable = 1'($urandom);
      pwrite = 1'($urandom);
      paddr = 12'($urandom);
      pwdata = $urandom;
      pstrb = 4'($urandom);
    end
    @(negedge clk);
    penable = 1'b0;
    check_all_words("after bus noise");
  endtask

  // Random accesses with every event source running
  function automatic bit [11:0] random_address();
    int pick = $urandom_range(99);
    if (pick < 25) return 12'($urandom_range(15) * 4);
    if (pick < 45)
      return 12'(RegTenantBase + $urandom_range(
          MaxTenants - 1
      ) * TenantStride + $urandom_range(
          7
      ) * 4);
    if (pick < 65)
      return 12'(RegCounterBase + $urandom_range(
          MaxTenants - 1
      ) * CounterStride + $urandom_range(
          7
      ) * 4);
    if (pick < 90)
      return 12'(RegTableBase + $urandom_range(
          NumTables - 1
      ) * TableStride + $urandom_range(
          3
      ) * 4);
    return 12'($urandom);
  endfunction

  task automatic random_traffic(int accesses);
    bit [31:0] data;
    bit [31:0] write_data;
    bit [11:0] address;
    bit slave_error;
    bit write;
    bit [3:0] strobe;
    $display("%s: %0d random accesses", Name, accesses);
    start_events(10, 3, 10, 1, 5);
    maint_model_on = 1'b1;
    for (int access = 0; access < accesses; access ++) begin
      address = random_address();
      write = $urandom_range(99) < 45;
      strobe = ($urandom_range(99) < 5) ? 4'($urandom) : 4'hF;
      write_data = $urandom;
      if (address[11:2] == RegMaintCmd[11:2]) begin
        write_data[1:0] = 2'($urandom_range(2, 1));
        if ($urandom_range(9) != 0) write_data[3:2] = 2'($urandom_range(2));
        if ($urandom_range(9) != 0) write_data[18:16] = 3'($urandom_range(NumTenants - 1));
      end
      apb_chain = (access + 1 < accesses) && ($urandom_range(3) == 0);
      apb(write, address, write_data, strobe, data, slave_error);
      if (!apb_chain && $urandom_range(3) == 0) apb_idle($urandom_range(3));
      if (access % 5000 == 4999) $display("%s: %0d accesses, %0d checks", Name, access + 1, checks);
    end
    quiet();
    maint_model_on = 1'b0;
    apb_idle(80);
    check_all_words("after random traffic");
  endtask

  // Random clears and commands on few places, so that clears finish together
  task automatic random_clears(int accesses);
    bit [31:0] data;
    bit [31:0] write_data;
    bit [11:0] address;
    bit slave_error;
    int pick;
    $display("%s: %0d random clears and commands", Name, accesses);
    start_events(0, 0, 0, 1, 0);
    maint_model_on = 1'b1;
    for (int access = 0; access < accesses; access ++) begin
      pick = $urandom_range(99);
      write_data = $urandom;
      if (pick < 50) begin
        address = 12'(hdr("BZT_POISON_CLEAR"));
        write_data[8] = $urandom_range(5) == 0;
      end else if (pick < 75) begin
        address = 12'(hdr("BZT_MAINT_CMD"));
        write_data[1:0] = 2'($urandom_range(2, 1));
        write_data[3:2] = 2'($urandom_range(2));
        write_data[18:16] = 3'($urandom_range(NumTenants - 1));
      end else if (pick < 85) begin
        address = 12'(hdr("BZT_MAINT_DONE"));
      end else begin
        address = 12'(hdr("BZT_MAINT_STATUS"));
      end
      apb_chain = (access + 1 < accesses) && ($urandom_range(3) == 0);
      apb(pick < 85, address, write_data, 4'hF, data, slave_error);
      if (!apb_chain && $urandom_range(1) == 0) apb_idle($urandom_range(6));
    end
    quiet();
    maint_model_on = 1'b0;
    apb_idle(80);
    check_all_words("after random clears");
  endtask

  // Reset in the middle of a transfer and of event traffic
  task automatic reset_mid_traffic();
    bit [31:0] data;
    $display("%s: reset in mid-traffic", Name);
    start_events(30, 10, 30, 5, 0);
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      write_expect(12'(bzt_regs_tenant_reg(tenant, hdr("BZT_TENANT_AGING"))), $urandom, 1'b0);
    end
    write_expect(12'(hdr("BZT_IRQ_ENABLE")), '1, 1'b0);
    apb_idle(20);

    // Drop reset in the access phase of a write
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'(bzt_regs_table_reg(3, hdr("BZT_TABLE_ROWS")));
    pwdata = $urandom;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    quiet();
    rst_n = 1'b1;

    // Access in the first cycle after reset
    apb_read(12'(hdr("BZT_ID")), data);
    check_equal("ID right after reset", data, BlockIdValue);
    check_reset_values();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    bit [31:0] data;
    int unchecked;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Access in the first cycle after reset
    apb_read(12'h000, data);
    check_equal("ID in the first cycle", data, BlockIdValue);

    check_header();
    check_reset_values();
    check_fields();
    check_access_rules();
    check_counters();
    check_error_log();
    check_poison_clear();
    check_maintenance();
    check_irq();
    check_idle_noise();
    random_traffic(RandomAccesses);
    random_clears(RandomAccesses / 4);
    reset_mid_traffic();
    random_traffic(RandomAccesses / 4);

    // Every header value must have been checked
    unchecked = 0;
    for (int index = 0; index < bzt_regs_count(); index++) begin
      if (!header_used.exists(bzt_regs_name(index))) begin
        fail($sformatf("header value %s was never checked", bzt_regs_name(index)));
        unchecked++;
      end
    end

    $display("%s: %0d reads, %0d writes, %0d PSLVERR, %0d commands, %0d refused", Name, stat_reads,
             stat_writes, stat_slverr, stat_cmds, stat_refused);
    $display("%s: %0d errors logged, %0d overflows, %0d counter clears, %0d irq rises", Name,
             stat_err_logged, stat_err_overflow, stat_counter_clears, stat_irq_rises);
    $display("%s: %0d poison clears, %0d lifts, %0d cycles with a lift waiting", Name, stat_clears,
             stat_lifts, stat_lifts_waited);
    $display("%s: %0d header values, %0d checks", Name, bzt_regs_count(), checks);

    if (stat_reads < 10000 || stat_writes < 8000 || stat_cmds < 100 || stat_refused < 300 ||
        stat_err_logged < 100 || stat_err_overflow < 100 || stat_counter_clears < 500 ||
        stat_irq_rises < 20 || bzt_regs_count() < 100 || stat_clears < 500 || stat_lifts < 500 ||
        stat_lifts_waited < 50) begin
      fail("too little traffic was exercised");
    end
    for (int place = 0; place < int'(Places); place++) begin
      if ((place < int'(NumTenants) || place == int'(Places) - 1) && stat_refused_busy[place] < 3)
      begin
        fail($sformatf("place %0d was refused only %0d times", place, stat_refused_busy[place]));
      end
    end

    if (errors == 0) $display("%s: PASS", Name);
    else $fatal(1, "%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule
