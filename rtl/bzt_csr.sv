// Register file

module bzt_csr
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned NumRespRows = MaxRespRows,
    parameter bit Training = 1'b1,
    parameter int unsigned NumErrSources = 6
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

    // Configuration
    output descriptor_t [ NumTables-1:0] desc_o,
    output tenant_cfg_t [NumTenants-1:0] tenant_cfg_o,

    // Maintenance
    output maint_cmd_t                      maint_cmd_o,
    input  logic          [MaintPlaces-1:0] maint_busy_i,
    input  logic                            maint_walk_i,
    input  logic          [MaintPlaces-1:0] maint_done_i,
    output poison_clear_t                   poison_mark_o,
    output poison_clear_t                   poison_clear_o,

    // Events
    input logic     [  NumCounters-1:0][NumTenants-1:0] ctr_inc_i,
    input err_evt_t [NumErrSources-1:0]                 err_i,
    input logic     [    EccCountW-1:0]                 ecc_corrected_i,

    output logic irq_o
);

  `include "bzt_assert.svh"

  localparam int unsigned RefusedW = 8;
  localparam int unsigned TableRegW = $clog2(TableStride);

  // Register layouts
  typedef struct packed {
    logic [7:0] rsp_rows;
    logic [7:0] mshrs;
    logic [7:0] log2_sets;
    logic [3:0] tenants;
    logic [2:0] reserved;
    logic       training;
  } config_reg_t;

  typedef struct packed {
    logic [12:0]  reserved2;
    tenant_t      tenant;
    logic [1:0]   reserved1;
    table_t       table_id;
    logic [3:0]   reserved0;
    maint_scope_e scope;
    maint_op_e    op;
  } maint_cmd_reg_t;

  typedef struct packed {
    logic [7:0]             reserved1;
    logic [RefusedW-1:0]    refused;
    logic [5:0]             reserved0;
    logic                   walk;
    logic [MaintPlaces-1:0] busy;
  } maint_status_reg_t;

  typedef struct packed {
    logic [22:0] reserved1;
    logic        all;
    logic [1:0]  reserved0;
    table_t      table_id;
  } poison_clear_reg_t;

  typedef struct packed {
    logic [24:0] reserved1;
    tenant_t     owner;
    logic [1:0]  reserved0;
    format_e     format;
    logic        enable;
  } table_ctrl_reg_t;

  typedef struct packed {
    logic [23:0] base;
    logic [7:0]  reserved;
  } table_base_lo_reg_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic [7:0]  base;
  } table_base_hi_reg_t;

  typedef struct packed {
    logic [2:0] reserved;
    row_count_t row_count;
  } table_rows_reg_t;

  // Places implemented in this build
  function automatic logic [MaintPlaces-1:0] place_mask();
    logic [MaintPlaces-1:0] mask;
    mask = '0;
    for (int place = 0; place < int'(MaxTenants); place++) begin
      mask[place] = place < int'(NumTenants);
    end
    mask[MaintPlaceAll] = 1'b1;
    return mask;
  endfunction

  localparam logic [MaintPlaces-1:0] PlaceMask = place_mask();

  // ---------------------------------------------------------------------------
  // APB front end
  // ---------------------------------------------------------------------------

  logic                check;
  logic                write;
  logic [ApbAddrW-1:0] addr;
  logic [ApbDataW-1:0] wdata;
  logic                bad_strobe;
  logic                accept;
  logic [ApbDataW-1:0] read_data;
  logic                refuse_access;

  // Check the transfer in the first access cycle, answer in the second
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
      .check_o         (check),
      .write_o         (write),
      .addr_o          (addr),
      .wdata_o         (wdata),
      .partial_strobe_o(bad_strobe),
      .accept_o        (accept),
      .rdata_i         (read_data),
      .refuse_i        (refuse_access)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  logic                  in_global;
  logic                  in_table;
  logic   [ApbAddrW-1:0] table_rel;
  table_t                table_sel;
  logic   [ApbAddrW-1:0] table_reg;

  assign table_rel = addr - RegTableBase;

  assign in_global = addr < RegTenantBase;
  assign in_table  = (addr >= RegTableBase) && (table_rel < ApbAddrW'(NumTables * TableStride));

  assign table_sel = table_rel[TableRegW+:TableW];
  assign table_reg = ApbAddrW'(table_rel[TableRegW-1:0]);

  // Select one register, for the read in the check cycle and the write in
  // the answer cycle
  typedef struct packed {
    logic id;
    logic block_config;
    logic maint_cmd;
    logic maint_status;
    logic err_status;
    logic err_row;
    logic err_count;
    logic poison_clear;
  } global_sel_t;

  typedef struct packed {
    logic ctrl;
    logic base_lo;
    logic base_hi;
    logic rows;
  } table_field_t;

  global_sel_t                  global_sel;
  table_field_t                 table_field;
  logic         [NumTables-1:0] table_onehot;

  always_comb begin
    global_sel.id           = in_global && (addr == RegId);
    global_sel.block_config = in_global && (addr == RegConfig);
    global_sel.maint_cmd    = in_global && (addr == RegMaintCmd);
    global_sel.maint_status = in_global && (addr == RegMaintStatus);
    global_sel.err_status   = in_global && (addr == RegErrStatus);
    global_sel.err_row      = in_global && (addr == RegErrKey);
    global_sel.err_count    = in_global && (addr == RegErrCount);
    global_sel.poison_clear = in_global && (addr == RegPoisonClear);

    table_field.ctrl        = table_reg == RegTableCtrl;
    table_field.base_lo     = table_reg == RegTableBaseLo;
    table_field.base_hi     = table_reg == RegTableBaseHi;
    table_field.rows        = table_reg == RegTableRows;

    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      table_onehot[table_index] = in_table && (table_sel == table_t'(table_index));
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  descriptor_t    [  NumTables-1:0]                  desc_q;
  descriptor_t    [  NumTables-1:0]                  desc_d;
  logic           [   RefusedW-1:0]                  refused_q;
  logic           [   RefusedW-1:0]                  refused_d;
  logic           [            1:0][MaintPlaces-1:0] claim_q;
  logic           [            1:0][MaintPlaces-1:0] claim_d;
  maint_cmd_t                                        maint_cmd_q;
  maint_cmd_t                                        maint_cmd_d;
  poison_clear_t                                     poison_mark_q;
  poison_clear_t                                     poison_mark_d;
  poison_clear_t                                     poison_clear_q;
  poison_clear_t                                     poison_clear_d;
  logic                                              accepted_q;
  logic                                              accepted_d;
  logic                                              refuse_q;
  logic                                              refuse_d;
  logic           [MaintPlaces-1:0]                  clear_pending_q;
  logic           [MaintPlaces-1:0]                  clear_pending_d;
  table_t         [ MaxTenants-1:0]                  clear_table_q;
  table_t         [ MaxTenants-1:0]                  clear_table_d;
  logic           [MaintPlaces-1:0]                  lift_q;
  logic           [MaintPlaces-1:0]                  lift_d;

  // ---------------------------------------------------------------------------
  // Maintenance command check
  // ---------------------------------------------------------------------------

  maint_cmd_reg_t                                    cmd_reg;
  logic                                              cmd_legal;
  logic           [MaintPlaces-1:0]                  cmd_place;
  tenant_t                                           cmd_tenant;
  logic           [MaintPlaces-1:0]                  place_busy;
  logic                                              cmd_refused;

  assign cmd_reg = maint_cmd_reg_t'(wdata);

  // Find the place: the table's current owner, the tenant, or all
  always_comb begin
    cmd_place  = '0;
    cmd_tenant = '0;
    cmd_legal  = (cmd_reg.op == MAINT_FLUSH) || (cmd_reg.op == MAINT_INVALIDATE);
    unique case (cmd_reg.scope)
      SCOPE_TABLE: begin
        cmd_tenant = desc_q[cmd_reg.table_id].owner;
        cmd_legal &= 32'(cmd_tenant) < NumTenants;
        cmd_place = MaintPlaces'(1) << cmd_tenant;
      end
      SCOPE_TENANT: begin
        cmd_tenant = cmd_reg.tenant;
        cmd_legal &= 32'(cmd_tenant) < NumTenants;
        cmd_place = MaintPlaces'(1) << cmd_tenant;
      end
      SCOPE_ALL: cmd_place[MaintPlaceAll] = 1'b1;
      default:   cmd_legal = 1'b0;
    endcase
  end

  // Count a place as busy for two cycles after its command left, until
  // maint shows it on maint_busy_i, and while a finished clear waits to be
  // lifted, so the table it holds is not overwritten
  assign place_busy  = (maint_busy_i | claim_q[0] | claim_q[1] | lift_d) & PlaceMask;
  assign cmd_refused = !cmd_legal || |(cmd_place & place_busy);

  // ---------------------------------------------------------------------------
  // Poison clear: an invalidate, then the lift at its done
  // ---------------------------------------------------------------------------

  poison_clear_reg_t                   poison_reg;
  logic              [MaintPlaces-1:0] clear_place;
  tenant_t                             clear_tenant;
  logic                                clear_legal;
  logic                                clear_refused;
  logic              [MaintPlaces-1:0] lift_ready;
  logic              [MaintPlaces-1:0] lift_pick;

  assign poison_reg = poison_clear_reg_t'(wdata);

  // Find the place: the table's current owner, or all
  always_comb begin
    clear_place  = '0;
    clear_tenant = '0;
    clear_legal  = 1'b1;
    if (poison_reg.all) begin
      clear_place[MaintPlaceAll] = 1'b1;
    end else begin
      clear_tenant = desc_q[poison_reg.table_id].owner;
      clear_legal  = 32'(clear_tenant) < NumTenants;
      clear_place  = MaintPlaces'(1) << clear_tenant;
    end
  end

  assign clear_refused = !clear_legal || |(clear_place & place_busy);

  // Lift one finished clear a cycle, lowest place first. Several places can
  // finish on the same write completion.
  assign lift_ready = lift_q | (maint_done_i & clear_pending_q);

  always_comb begin
    lift_pick = '0;
    for (int place = MaintPlaces - 1; place >= 0; place--) begin
      if (lift_ready[place]) lift_pick = MaintPlaces'(1) << place;
    end
  end

  assign lift_d = lift_ready & ~lift_pick;

  // ---------------------------------------------------------------------------
  // Check cycle: read data and errors
  // ---------------------------------------------------------------------------

  logic                             write_to_ro;
  logic                             maint_write;
  logic                             clear_write;
  logic                             place_refused;
  logic              [ApbDataW-1:0] read_global;
  logic              [ApbDataW-1:0] read_table;
  logic              [ApbDataW-1:0] tenants_rdata;
  logic              [ApbDataW-1:0] events_rdata;
  descriptor_t                      desc_view;
  config_reg_t                      config_value;
  maint_status_reg_t                maint_status_value;

  always_comb begin
    config_value = '0;
    config_value.training = Training;
    config_value.tenants = 4'(NumTenants);
    config_value.log2_sets = 8'($clog2(NumSets));
    config_value.mshrs = 8'(NumMshrs);
    config_value.rsp_rows = 8'(NumRespRows);

    maint_status_value = '0;
    maint_status_value.busy = maint_busy_i & PlaceMask;
    maint_status_value.walk = maint_walk_i;
    maint_status_value.refused = refused_q;
  end

  // Read global registers
  always_comb begin
    read_global = '0;
    if (global_sel.id) read_global = BlockIdValue;
    if (global_sel.block_config) read_global = config_value;
    if (global_sel.maint_status) read_global = maint_status_value;
  end

  // Read table descriptors
  always_comb begin
    desc_view  = desc_q[table_sel];
    read_table = '0;
    if (table_field.ctrl) begin
      read_table = table_ctrl_reg_t'{
          reserved1: '0,
          owner: desc_view.owner,
          reserved0: '0,
          format: desc_view.format,
          enable: desc_view.enable
      };
    end
    if (table_field.base_lo) begin
      read_table = table_base_lo_reg_t'{base: desc_view.base[23:0], reserved: '0};
    end
    if (table_field.base_hi) begin
      read_table = table_base_hi_reg_t'{reserved: '0, base: desc_view.base[31:24]};
    end
    if (table_field.rows) begin
      read_table = table_rows_reg_t'{reserved: '0, row_count: desc_view.row_count};
    end
  end

  // Select the region, merged with the tenant and event registers, which read
  // zero elsewhere
  always_comb begin
    read_data = tenants_rdata | events_rdata;
    if (in_global) read_data |= read_global;
    else if (in_table) read_data |= read_table;
  end

  // Refuse writes to read-only registers, partial strobes and busy places
  assign write_to_ro = global_sel.id || global_sel.block_config || global_sel.maint_status ||
      global_sel.err_status || global_sel.err_row || global_sel.err_count;
  assign maint_write = global_sel.maint_cmd;
  assign clear_write = global_sel.poison_clear;

  assign place_refused = (maint_write && cmd_refused) || (clear_write && clear_refused);
  assign refuse_access = write_to_ro || place_refused;
  assign refuse_d = check && write && !bad_strobe && place_refused;
  assign accepted_d = accept;

  // ---------------------------------------------------------------------------
  // Answer cycle: writes and hardware updates
  // ---------------------------------------------------------------------------

  logic               write_fire;
  table_ctrl_reg_t    write_table_ctrl;
  table_base_lo_reg_t write_table_base_lo;
  table_base_hi_reg_t write_table_base_hi;
  table_rows_reg_t    write_table_rows;

  assign write_fire = accepted_q;

  // View the write data in each layout
  assign write_table_ctrl = wdata;
  assign write_table_base_lo = wdata;
  assign write_table_base_hi = wdata;
  assign write_table_rows = wdata;

  // Reserved bits of written values are dropped
  logic unused_reserved;
  assign unused_reserved = ^{cmd_reg.reserved2, cmd_reg.reserved1, cmd_reg.reserved0,
      poison_reg.reserved1, poison_reg.reserved0, write_table_ctrl.reserved1,
      write_table_ctrl.reserved0, write_table_base_lo.reserved, write_table_base_hi.reserved,
      write_table_rows.reserved};

  // Tenant configuration
  bzt_csr_tenants #(
      .NumTenants (NumTenants),
      .NumMshrs   (NumMshrs),
      .NumRespRows(NumRespRows)
  ) u_tenants (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr),
      .write_i     (write_fire),
      .wdata_i     (wdata),
      .rdata_o     (tenants_rdata),
      .tenant_cfg_o(tenant_cfg_o)
  );

  // Counters, error log and interrupt
  bzt_csr_events #(
      .NumTenants   (NumTenants),
      .NumErrSources(NumErrSources),
      .Training     (Training)
  ) u_events (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .addr_i         (addr),
      .write_i        (write_fire),
      .wdata_i        (wdata),
      .rdata_o        (events_rdata),
      .ctr_inc_i      (ctr_inc_i),
      .err_i          (err_i),
      .ecc_corrected_i(ecc_corrected_i),
      .maint_done_i   (maint_done_i & PlaceMask),
      .irq_o          (irq_o)
  );

  // Write table descriptors
  always_comb begin
    desc_d = desc_q;
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      if (write_fire && table_onehot[table_index]) begin
        if (table_field.ctrl) begin
          desc_d[table_index].enable = write_table_ctrl.enable;
          desc_d[table_index].format = write_table_ctrl.format;
          desc_d[table_index].owner  = write_table_ctrl.owner;
        end
        if (table_field.base_lo) desc_d[table_index].base[23:0] = write_table_base_lo.base;
        if (table_field.base_hi) desc_d[table_index].base[31:24] = write_table_base_hi.base;
        if (table_field.rows) desc_d[table_index].row_count = write_table_rows.row_count;
      end
    end
  end

  // Issue maintenance and poison clear commands
  always_comb begin
    maint_cmd_d = '0;
    claim_d = {claim_q[0], {MaintPlaces{1'b0}}};
    refused_d = refused_q;
    if (write_fire && global_sel.maint_cmd) begin
      maint_cmd_d.valid = 1'b1;
      maint_cmd_d.op = cmd_reg.op;
      maint_cmd_d.scope = cmd_reg.scope;
      maint_cmd_d.table_id = (cmd_reg.scope == SCOPE_TABLE) ? cmd_reg.table_id : '0;
      maint_cmd_d.tenant = cmd_tenant;
      claim_d[0] = cmd_place;
    end
    if (refuse_q && (refused_q != '1)) begin
      refused_d = refused_q + RefusedW'(1);
    end

    // Start a clear as an invalidate of its table, or of everything, and
    // mark the poison it will lift
    clear_pending_d = clear_pending_q & ~maint_done_i;
    clear_table_d   = clear_table_q;
    poison_mark_d   = '0;
    if (write_fire && global_sel.poison_clear) begin
      maint_cmd_d.valid = 1'b1;
      maint_cmd_d.op = MAINT_INVALIDATE;
      maint_cmd_d.scope = poison_reg.all ? SCOPE_ALL : SCOPE_TABLE;
      maint_cmd_d.table_id = poison_reg.all ? '0 : poison_reg.table_id;
      maint_cmd_d.tenant = clear_tenant;
      claim_d[0] = clear_place;
      clear_pending_d |= clear_place;
      if (!poison_reg.all) clear_table_d[clear_tenant] = poison_reg.table_id;
      poison_mark_d = '{
          valid: 1'b1,
          all: poison_reg.all,
          tenant: clear_tenant,
          table_id: poison_reg.all ? '0 : poison_reg.table_id
      };
    end

    // Lift the poison of the picked place
    poison_clear_d = '0;
    if (lift_pick[MaintPlaceAll]) begin
      poison_clear_d.valid = 1'b1;
      poison_clear_d.all   = 1'b1;
    end
    for (int place = 0; place < int'(MaxTenants); place++) begin
      if (lift_pick[place]) begin
        poison_clear_d.valid = 1'b1;
        poison_clear_d.tenant = tenant_t'(place);
        poison_clear_d.table_id = clear_table_q[place];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      refuse_q <= 1'b0;
      for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
        desc_q[table_index] <= '0;
      end
      refused_q <= '0;
      claim_q <= '0;
      maint_cmd_q <= '0;
      poison_mark_q <= '0;
      poison_clear_q <= '0;
      clear_pending_q <= '0;
      clear_table_q <= '0;
      lift_q <= '0;
    end else begin
      accepted_q <= accepted_d;
      refuse_q <= refuse_d;
      desc_q <= desc_d;
      refused_q <= refused_d;
      claim_q <= claim_d;
      maint_cmd_q <= maint_cmd_d;
      poison_mark_q <= poison_mark_d;
      poison_clear_q <= poison_clear_d;
      clear_pending_q <= clear_pending_d;
      clear_table_q <= clear_table_d;
      lift_q <= lift_d;
    end
  end

  assign desc_o = desc_q;
  assign maint_cmd_o = maint_cmd_q;
  assign poison_mark_o = poison_mark_q;
  assign poison_clear_o = poison_clear_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(TenantsInRange, (NumTenants > 0) && (NumTenants <= MaxTenants))
  `BZT_ASSERT_INIT(SetsInRange, (NumSets > 1) && (NumSets <= MaxSets))
  `BZT_ASSERT_INIT(ErrSourcesInRange, NumErrSources > 0)

  // Let one register bank drive the read data at a time
  `BZT_ASSERT_ONEHOT0(OneReadSource, {|tenants_rdata, |events_rdata, in_global && |read_global,
                                      in_table && |read_table})

  `BZT_ASSERT(MaintCmdPulse, maint_cmd_o.valid |=> !maint_cmd_o.valid)
  `BZT_ASSERT(
      MaintCmdLegal,
      maint_cmd_o.valid |-> (maint_cmd_o.op inside {MAINT_FLUSH, MAINT_INVALIDATE}) && (maint_cmd_o.scope inside {SCOPE_TABLE, SCOPE_TENANT, SCOPE_ALL}))
  `BZT_ASSERT(PoisonClearAtDone, poison_clear_o.valid |-> $past(lift_ready != '0))
  `BZT_ASSERT(PoisonMarkPulse, poison_mark_o.valid |=> !poison_mark_o.valid)
  `BZT_ASSERT_ONEHOT0(OneLift, lift_pick)
  `BZT_ASSERT_KNOWN(KnownReady, pready_o)
  `BZT_ASSERT_KNOWN(KnownIrq, irq_o)
  `BZT_ASSERT_KNOWN(KnownMaintCmd, maint_cmd_o.valid)

endmodule
