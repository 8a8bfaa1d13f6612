// Adagrad intake unit test

module tb_ada_intake;

  import bzt_pkg::*;
  import bzt_fp_pkg::*;
  import bzt_ada_pkg::*;

  localparam string Name = "tb_ada_intake";
  localparam int unsigned NumTenants = MaxTenants;
  localparam int unsigned UsedTables = 6;
  localparam int unsigned TrafficRounds = 12;
  localparam int unsigned RoundCycles = 20_000;
  localparam int unsigned ResetsPerRound = 2;
  localparam longint WatchdogCycles = 400_000;
  localparam int unsigned ProgressLimit = 6_000;
  localparam int unsigned DrainLimit = 20_000;
  localparam int unsigned MaxErrorsShown = 40;
  localparam int unsigned LastBeat = BeatsPerRow - 1;
  // Scale takes a row no earlier than after norm's last read of it
  localparam int unsigned MinScaleDelay = AdmitToNormBeat + BeatsPerRow;
  localparam logic [NumTenants-1:0] NoCredit = '0;

  typedef data_t [BeatsPerRow-1:0] row_data_t;

  typedef struct packed {
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    opcode_e opcode;
  } req_fields_t;

  // Where a request or beat comes from: the engine's host within its
  // credits, the same host beyond them, or a host of another tenant
  typedef enum logic [1:0] {
    SRC_HOST,
    SRC_EXTRA,
    SRC_OTHER,
    SRC_JUNK
  } source_e;

  typedef struct packed {
    beat_t   beat;
    format_e format;
    data_t   data;
  } norm_expect_t;

  typedef struct packed {
    buf_row_t  buf_row;
    ada_kind_e kind;
    logic      answered;
    longint    ready_at;
    row_data_t data;
  } scale_entry_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            host_req_valid = 1'b0;
  logic                            host_req_ready;
  tenant_t                         host_req_tenant = '0;
  table_t                          host_req_table = '0;
  row_t                            host_req_row = '0;
  tag_t                            host_req_tag = '0;
  opcode_e                         host_req_opcode = OP_LOOKUP;
  logic           [NumTenants-1:0] host_req_credit;
  logic                            host_pay_tvalid = 1'b0;
  logic                            host_pay_tready;
  data_t                           host_pay_tdata = '0;
  tenant_t                         host_pay_tid = '0;
  logic                            host_pay_tlast = 1'b0;
  logic           [NumTenants-1:0] host_pay_credit;
  logic                            enable = 1'b1;
  tenant_t                         tenant = '0;
  ada_table_cfg_t [ NumTables-1:0] table_cfg = '0;
  fp32_t                           lr = 32'h3C23_D70A;
  fp32_t                           eps = 32'h3089_705F;
  logic                            fence = 1'b0;
  ada_flight_t                     flight;
  logic                            flight_pop = 1'b0;
  ada_admit_t                      admit;
  ada_norm_beat_t                  norm_beat;
  data_t                           norm_data;
  frame_phase_t                    phase;
  ada_grad_rd_t                    grad_rd = '0;
  data_t                           grad_data;
  logic                            release_row = 1'b0;
  ada_err_evt_t                    req_err;
  ada_err_evt_t                    pay_err;
  ada_err_evt_t                    admit_err;
  logic                            ctr_stall;
  logic                            intake_idle;

  bzt_ada_intake #(
      .NumTenants(NumTenants)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .host_req_valid_i (host_req_valid),
      .host_req_ready_o (host_req_ready),
      .host_req_tenant_i(host_req_tenant),
      .host_req_table_i (host_req_table),
      .host_req_row_i   (host_req_row),
      .host_req_tag_i   (host_req_tag),
      .host_req_opcode_i(host_req_opcode),
      .host_req_credit_o(host_req_credit),
      .host_pay_tvalid_i(host_pay_tvalid),
      .host_pay_tready_o(host_pay_tready),
      .host_pay_tdata_i (host_pay_tdata),
      .host_pay_tid_i   (host_pay_tid),
      .host_pay_tlast_i (host_pay_tlast),
      .host_pay_credit_o(host_pay_credit),
      .enable_i         (enable),
      .tenant_i         (tenant),
      .table_cfg_i      (table_cfg),
      .lr_i             (lr),
      .eps_i            (eps),
      .fence_i          (fence),
      .flight_o         (flight),
      .flight_pop_i     (flight_pop),
      .admit_o          (admit),
      .norm_beat_o      (norm_beat),
      .norm_data_o      (norm_data),
      .phase_o          (phase),
      .grad_rd_i        (grad_rd),
      .grad_data_o      (grad_data),
      .release_i        (release_row),
      .req_err_o        (req_err),
      .pay_err_o        (pay_err),
      .admit_err_o      (admit_err),
      .ctr_stall_o      (ctr_stall),
      .intake_idle_o    (intake_idle)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------

  longint cycle = 0;
  int     errors = 0;
  bit     trace = 1'b0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxErrorsShown) $error("%s: cycle %0d: %s", Name, cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic settings, changed by the test sequence
  // ---------------------------------------------------------------------------

  int           p_request = 60;
  int           p_update = 50;
  int           p_other_request = 3;
  int           p_extra_request = 4;
  int           p_beat = 70;
  int           p_other_beat = 3;
  int           p_extra_row = 4;
  int           p_pop = 70;
  int           p_scale_go = 50;
  int           p_answered = 10;
  int           p_setting = 2;
  int           row_lead = 2;
  bit           host_paused = 1'b0;
  bit           pops_held = 1'b0;
  bit           scale_held = 1'b0;
  bit           fence_next = 1'b0;
  bit           enable_next = 1'b1;
  tenant_t      tenant_next = '0;
  int           reset_left = 3;
  bit           in_reset = 1'b1;
  bit           force_lookup = 1'b0;
  longint       forced_at = 0;
  int           lookup_latency = -1;

  // ---------------------------------------------------------------------------
  // Model state, written from the unit's interface rules
  // ---------------------------------------------------------------------------

  longint       first_cycle;
  req_fields_t  m_queue                       [$];
  bit           reg_req_valid;
  bit           reg_req_early;
  tenant_t      reg_req_tenant;
  req_fields_t  reg_req;
  source_e      reg_req_source;
  bit           reg_beat_valid;
  tenant_t      reg_beat_tid;
  data_t        reg_beat_data;
  source_e      reg_beat_source;
  int           m_flight_free;
  int           m_places;
  int           m_pending;
  int           m_beat;
  bit           m_drop;
  bit           m_row_extra;
  row_data_t    m_partial;
  row_data_t    m_rows                        [$];
  longint       m_row_whole_at                [$];
  longint       m_kept;
  longint       m_taken;
  bit           bank3_read                    [longint];
  norm_expect_t norm_expect                   [longint];
  data_t        grad_expect                   [longint];

  // Outputs expected in the next cycle
  bit           nx_flight_valid;
  ada_flight_t  nx_flight;
  bit           nx_admit_valid;
  ada_admit_t   nx_admit;
  bit           nx_range_valid;
  bit           nx_req_credit;
  bit           nx_pay_credit;
  bit           nx_req_err_valid;
  ada_err_evt_t nx_req_err;
  bit           nx_pay_err_valid;
  ada_err_e     nx_pay_err_code;
  bit           nx_stall;
  bit           nx_idle;
  tenant_t      nx_credit_tenant;

  // ---------------------------------------------------------------------------
  // Host, scale and issue stand-ins
  // ---------------------------------------------------------------------------

  int           host_req_credits;
  int           host_pay_credits;
  longint       updates_sent;
  longint       rows_sent;
  bit           pay_active;
  int           pay_next_beat;
  row_data_t    pay_row;
  source_e      pay_source;
  source_e      beat_source;
  source_e      reg_req_source_next;
  int           flight_held;
  scale_entry_t scale_list                    [$];
  int           scale_beat;
  bit           scale_reading;
  int           scale_wait;
  bit           release_next;

  // Statistics
  int           stat_admitted                 [int];
  int           stat_req_err                  [int];
  int           stat_pay_err                  [int];
  int           stat_extra_taken = 0;
  int           stat_extra_rows_kept = 0;
  int           stat_first_cycle_requests = 0;
  int           stat_first_cycle_beats = 0;
  int           stat_first_cycle_taken = 0;
  int           stat_first_cycle_updates = 0;
  int           stat_resets = 0;
  int           stat_tenant_changes = 0;
  int           stat_stalls = 0;
  int           stat_flight_full = 0;
  int           stat_places_out = 0;
  int           stat_buffer_full = 0;
  int           stat_fence_holds = 0;
  int           stat_norm_beats = 0;
  int           stat_grad_reads = 0;
  int           stat_releases = 0;
  int           stat_back_to_back = 0;
  int           stat_setting_changes = 0;
  longint       last_admit_cycle = 0;

  // ---------------------------------------------------------------------------
  // Random values
  // ---------------------------------------------------------------------------

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic tenant_t other_tenant();
    tenant_t value;
    do value = tenant_t'($urandom_range(MaxTenants - 1)); while (value == tenant);
    return value;
  endfunction

  function automatic ada_table_cfg_t random_table_cfg();
    ada_table_cfg_t cfg;
    cfg.adagrad = chance(70);
    cfg.format = chance(50) ? FMT_BF16 : FMT_FP32;
    cfg.state_rows = state_count_t'($urandom_range(48));
    cfg.state_base = chance(20) ? state_addr_t'(MaxStateRows - 32'(cfg.state_rows)) :
        state_addr_t'($urandom_range(MaxStateRows - 1 - 32'(cfg.state_rows)));
    return cfg;
  endfunction

  function automatic req_fields_t random_request(input bit update);
    req_fields_t request;
    request.table_id = table_t'($urandom_range(UsedTables - 1));
    if (chance(5)) request.table_id = table_t'($urandom_range(NumTables - 1));
    if (chance(90))
      request.row = row_t'($urandom_range(32'(table_cfg[request.table_id].state_rows) + 3));
    else request.row = row_t'($urandom);
    request.tag = tag_t'($urandom);
    request.opcode = update ? OP_UPDATE : OP_LOOKUP;
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // Model reset
  // ---------------------------------------------------------------------------

  function automatic void reset_model();
    m_queue.delete();
    reg_req_valid = 1'b0;
    reg_beat_valid = 1'b0;
    m_flight_free = AdaFlightDepth;
    m_places = AdaAdmittedRows;
    m_pending = 0;
    m_beat = 0;
    m_drop = 1'b0;
    m_row_extra = 1'b0;
    m_rows.delete();
    m_row_whole_at.delete();
    m_kept  = 0;
    m_taken = 0;
    bank3_read.delete();
    norm_expect.delete();
    grad_expect.delete();
    nx_flight_valid = 1'b0;
    nx_admit_valid = 1'b0;
    nx_range_valid = 1'b0;
    nx_req_credit = 1'b0;
    nx_pay_credit = 1'b0;
    nx_req_err_valid = 1'b0;
    nx_pay_err_valid = 1'b0;
    nx_stall = 1'b0;
    nx_idle = 1'b1;
    host_req_credits = AdaIntakeDepth;
    host_pay_credits = AdaPendingRows;
    updates_sent = 0;
    rows_sent = 0;
    pay_active = 1'b0;
    flight_held = 0;
    scale_list.delete();
    scale_reading = 1'b0;
    scale_wait = 0;
    release_next = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks against the expectations of the cycle before
  // ---------------------------------------------------------------------------

  function automatic logic [NumTenants-1:0] credit_bit(input bit pulse, input tenant_t owner);
    return pulse ? (NumTenants'(1) << owner) : '0;
  endfunction

  function automatic void check_outputs();
    if (flight.valid !== nx_flight_valid) begin
      fail($sformatf("flight_o.valid %b, expected %b", flight.valid, nx_flight_valid));
    end else if (nx_flight_valid && (flight !== nx_flight)) begin
      fail($sformatf(
           "flight_o kind %s tag %0d table %0d row %0d, expected %s tag %0d table %0d row %0d",
           flight.kind.name(),
           flight.tag,
           flight.table_id,
           flight.row,
           nx_flight.kind.name(),
           nx_flight.tag,
           nx_flight.table_id,
           nx_flight.row
           ));
    end

    if (admit.valid !== nx_admit_valid) begin
      fail($sformatf("admit_o.valid %b, expected %b", admit.valid, nx_admit_valid));
    end else if (nx_admit_valid) begin
      if ((admit.kind !== nx_admit.kind) || (admit.format !== nx_admit.format) ||
          (admit.buf_row !== nx_admit.buf_row) || (admit.lr !== nx_admit.lr) ||
          (admit.eps !== nx_admit.eps) || (admit.tag !== nx_admit.tag) ||
          (admit.table_id !== nx_admit.table_id) || (admit.row !== nx_admit.row) ||
          ((nx_admit.kind == ADA_KIND_STEP) && (admit.addr !== nx_admit.addr))) begin
        fail($sformatf(
             {
               "admit_o kind %s format %0d row %0d addr 0x%0h lr 0x%0h eps 0x%0h tag %0d, ",
               "expected %s format %0d row %0d addr 0x%0h lr 0x%0h eps 0x%0h tag %0d"
             },
             admit.kind.name(),
             admit.format,
             admit.buf_row,
             admit.addr,
             admit.lr,
             admit.eps,
             admit.tag,
             nx_admit.kind.name(),
             nx_admit.format,
             nx_admit.buf_row,
             nx_admit.addr,
             nx_admit.lr,
             nx_admit.eps,
             nx_admit.tag
             ));
      end
    end

    if (admit_err.valid !== nx_range_valid) begin
      fail($sformatf("admit_err_o.valid %b, expected %b", admit_err.valid, nx_range_valid));
    end else if (nx_range_valid &&
                 ((admit_err.code !== ADA_ERR_STATE_RANGE) || (admit_err.tag !== nx_admit.tag) ||
                  (admit_err.table_id !== nx_admit.table_id) || (admit_err.row !== nx_admit.row))) begin
      fail($sformatf(
           "admit_err_o code %s tag %0d table %0d row %0d",
           admit_err.code.name(),
           admit_err.tag,
           admit_err.table_id,
           admit_err.row
           ));
    end

    if (host_req_credit !== credit_bit(nx_req_credit, nx_credit_tenant)) begin
      fail($sformatf(
           "host_req_credit_o 0x%0h, expected 0x%0h",
           host_req_credit,
           credit_bit(
               nx_req_credit, nx_credit_tenant
           )
           ));
    end
    if (host_pay_credit !== credit_bit(nx_pay_credit, nx_credit_tenant)) begin
      fail($sformatf(
           "host_pay_credit_o 0x%0h, expected 0x%0h",
           host_pay_credit,
           credit_bit(
               nx_pay_credit, nx_credit_tenant
           )
           ));
    end

    if (req_err.valid !== nx_req_err_valid) begin
      fail($sformatf("req_err_o.valid %b, expected %b", req_err.valid, nx_req_err_valid));
    end else if (nx_req_err_valid && (req_err !== nx_req_err)) begin
      fail($sformatf(
           "req_err_o code %s tag %0d table %0d row %0d, expected %s tag %0d table %0d row %0d",
           req_err.code.name(),
           req_err.tag,
           req_err.table_id,
           req_err.row,
           nx_req_err.code.name(),
           nx_req_err.tag,
           nx_req_err.table_id,
           nx_req_err.row
           ));
    end

    if (pay_err.valid !== nx_pay_err_valid) begin
      fail($sformatf("pay_err_o.valid %b, expected %b", pay_err.valid, nx_pay_err_valid));
    end else if (nx_pay_err_valid &&
                 ((pay_err.code !== nx_pay_err_code) || (pay_err.tag !== '0) ||
                  (pay_err.table_id !== '0) || (pay_err.row !== '0))) begin
      fail($sformatf(
           "pay_err_o code %s, expected %s, with fields zero",
           pay_err.code.name(),
           nx_pay_err_code.name()
           ));
    end

    if (ctr_stall !== nx_stall) fail($sformatf("ctr_stall_o %b, expected %b", ctr_stall, nx_stall));
    if (intake_idle !== nx_idle) begin
      fail($sformatf("intake_idle_o %b, expected %b", intake_idle, nx_idle));
    end

    if (phase !== frame_phase_t'(cycle - first_cycle)) begin
      fail($sformatf("phase_o %0d, expected %0d", phase, frame_phase_t'(cycle - first_cycle)));
    end
    if (host_pay_tready !== (cycle != first_cycle)) begin
      fail($sformatf(
           "host_pay_tready_o %b in the cycle %0d after reset", host_pay_tready, cycle - first_cycle
           ));
    end

    // Norm beats of stepped updates, with data straight from the banks
    if (norm_expect.exists(cycle)) begin
      if (norm_beat.valid !== 1'b1 || norm_beat.beat !== norm_expect[cycle].beat ||
          norm_beat.format !== norm_expect[cycle].format) begin
        fail($sformatf(
             "norm_beat_o valid %b beat %0d format %0d, expected beat %0d format %0d",
             norm_beat.valid,
             norm_beat.beat,
             norm_beat.format,
             norm_expect[cycle].beat,
             norm_expect[cycle].format
             ));
      end else if (norm_data !== norm_expect[cycle].data) begin
        fail($sformatf("norm_data_o of beat %0d differs from the paired row", norm_beat.beat));
      end
      stat_norm_beats++;
      norm_expect.delete(cycle);
    end else if (norm_beat.valid !== 1'b0) begin
      fail($sformatf("norm_beat_o.valid %b with no stepped row being read", norm_beat.valid));
    end

    // Scale's reads, one cycle after the request
    if (grad_expect.exists(cycle)) begin
      if (grad_data !== grad_expect[cycle]) fail("grad_data_o differs from the admitted row");
      stat_grad_reads++;
      grad_expect.delete(cycle);
    end
  endfunction

  // Outputs during reset
  function automatic void check_reset_outputs();
    if (host_req_ready !== 1'b0 || host_pay_tready !== 1'b0) fail("ready output high in reset");
    if (host_req_credit !== NoCredit || host_pay_credit !== NoCredit) fail("credit pulse in reset");
    if (flight.valid !== 1'b0 || admit.valid !== 1'b0 || norm_beat.valid !== 1'b0) begin
      fail("valid output high in reset");
    end
    if (req_err.valid !== 1'b0 || pay_err.valid !== 1'b0 || admit_err.valid !== 1'b0) begin
      fail("error event in reset");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stand-ins: drive the inputs of this cycle
  // ---------------------------------------------------------------------------

  // Host requests, mostly within credits, some beyond them or of other tenants
  function automatic void drive_requests();
    req_fields_t request;
    bit          update;
    host_req_valid = 1'b0;
    reg_req_source_next = SRC_HOST;
    if (force_lookup && host_req_credits > 0) begin
      force_lookup = 1'b0;
      forced_at = cycle;
      present_request(tenant, random_request(1'b0));
      host_req_credits--;
      return;
    end
    if (host_paused) begin
      // Pair rows that arrived beyond credits and were kept
      if (rows_sent > updates_sent && host_req_credits > 0) begin
        request = random_request(1'b1);
        present_request(tenant, request);
        host_req_credits--;
        updates_sent++;
      end
      return;
    end
    if (host_req_credits > 0 && chance(p_request)) begin
      update  = chance(p_update);
      request = random_request(update);
      present_request(tenant, request);
      host_req_credits--;
      if (update) updates_sent++;
    end else if (chance(p_other_request)) begin
      present_request(other_tenant(), random_request(chance(50)));
      reg_req_source_next = SRC_OTHER;
    end else if (host_req_credits <= 0 && chance(p_extra_request)) begin
      // Count a request beyond credits as taken until it is refused
      present_request(tenant, random_request(1'b0));
      reg_req_source_next = SRC_EXTRA;
      host_req_credits--;
    end
  endfunction

  function automatic void present_request(input tenant_t owner, input req_fields_t request);
    host_req_valid  = 1'b1;
    host_req_tenant = owner;
    host_req_table  = request.table_id;
    host_req_row    = request.row;
    host_req_tag    = request.tag;
    host_req_opcode = request.opcode;
  endfunction

  // Host payload beats. A beat stays on the port until it is taken.
  function automatic void drive_payload();
    // Hold a beat that met the ready output low in the first cycle after reset
    if (host_pay_tvalid && (cycle == first_cycle + 1)) return;
    host_pay_tvalid = 1'b0;
    beat_source = SRC_HOST;
    if (!host_paused && chance(p_other_beat)) begin
      host_pay_tvalid = 1'b1;
      host_pay_tdata  = random_data();
      host_pay_tid    = other_tenant();
      host_pay_tlast  = chance(25);
      beat_source     = SRC_OTHER;
      return;
    end
    if (!pay_active) begin
      if (!host_paused && host_pay_credits > 0 && rows_sent < updates_sent + longint'(row_lead)) begin
        pay_active = 1'b1;
        pay_source = SRC_HOST;
        host_pay_credits--;
        rows_sent++;
      end else if (!host_paused && host_pay_credits <= 0 && chance(p_extra_row)) begin
        // Count a row beyond credits as kept until it is dropped
        pay_active = 1'b1;
        pay_source = SRC_EXTRA;
        host_pay_credits--;
        rows_sent++;
      end else if (host_paused && rows_sent < updates_sent && host_pay_credits > 0) begin
        pay_active = 1'b1;
        pay_source = SRC_HOST;
        host_pay_credits--;
        rows_sent++;
      end
      if (pay_active) begin
        pay_next_beat = 0;
        for (int beat = 0; beat < BeatsPerRow; beat++) pay_row[beat] = random_data();
      end
    end
    if (pay_active && chance(p_beat)) begin
      host_pay_tvalid = 1'b1;
      host_pay_tdata  = pay_row[pay_next_beat];
      host_pay_tid    = tenant;
      host_pay_tlast  = (pay_next_beat == LastBeat);
      beat_source     = pay_source;
      pay_next_beat++;
      if (pay_next_beat == BeatsPerRow) pay_active = 1'b0;
    end
  endfunction

  // Issue: pop flight entries at random
  function automatic void drive_issue();
    flight_pop = 1'b0;
    if (flight_held > 0 && !pops_held && chance(p_pop)) begin
      flight_pop = 1'b1;
      flight_held--;
    end
  endfunction

  // Scale: read each admitted row in phases 3, 0, 1 and 2 and release it in
  // the next cycle, or release an answered one without reading it
  function automatic void drive_scale();
    frame_phase_t now;
    now = frame_phase_t'(cycle - first_cycle);
    grad_rd = '0;
    release_row = release_next;
    release_next = 1'b0;
    if (release_row) begin
      void'(scale_list.pop_front());
      stat_releases++;
    end
    if (scale_reading) begin
      grad_rd = '{valid: 1'b1, buf_row: scale_list[0].buf_row, beat: beat_t'(scale_beat)};
      grad_expect[cycle+1] = scale_list[0].data[scale_beat];
      if (scale_beat == LastBeat) begin
        bank3_read[cycle] = 1'b1;
        scale_reading = 1'b0;
        release_next = 1'b1;
      end
      scale_beat++;
      return;
    end
    if (scale_list.size() == 0 || scale_list[0].ready_at > cycle) return;
    if (scale_wait > 0) begin
      scale_wait--;
      return;
    end
    if (scale_held || !chance(p_scale_go)) return;
    if (scale_list[0].kind == ADA_KIND_RANGE || scale_list[0].answered) begin
      release_next = 1'b1;
      scale_wait   = $urandom_range(3);
    end else if (now == frame_phase_t'(ScaleReadPhase)) begin
      grad_rd = '{valid: 1'b1, buf_row: scale_list[0].buf_row, beat: '0};
      grad_expect[cycle+1] = scale_list[0].data[0];
      scale_reading = 1'b1;
      scale_beat = 1;
      scale_wait = chance(70) ? 0 : $urandom_range(12);
    end
  endfunction

  // Csr: change lr, eps and the table settings under traffic
  function automatic void drive_settings();
    if (chance(p_setting)) begin
      lr = $urandom;
      stat_setting_changes++;
    end
    if (chance(p_setting)) eps = $urandom;
    if (chance(p_setting)) begin
      table_cfg[$urandom_range(UsedTables-1)] = random_table_cfg();
      stat_setting_changes++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model step: the decisions of this cycle from the state at its start
  // ---------------------------------------------------------------------------

  function automatic void step_model();
    frame_phase_t   now;
    bit             head_valid;
    req_fields_t    head;
    ada_table_cfg_t cfg;
    bit             head_update;
    bit             flight_room;
    bit             row_whole;
    bit             place_free;
    bit             fence_block;
    bit             admit_now;
    bit             take_now;
    ada_kind_e      kind;
    bit             own;
    bit             accept;
    bit             first_beat;
    bit             keep;
    longint         written_at;

    now = frame_phase_t'(cycle - first_cycle);

    // Admission of the head
    head_valid = (m_queue.size() != 0);
    head = head_valid ? m_queue[0] : '0;
    cfg = table_cfg[head.table_id];
    head_update = head_valid && (head.opcode == OP_UPDATE);
    flight_room = (m_flight_free != 0);
    row_whole = (m_rows.size() != 0) && (m_row_whole_at[0] <= cycle);
    place_free = (m_places != 0);
    fence_block = fence && cfg.adagrad;
    admit_now = head_valid && enable && flight_room &&
        (!head_update || ((now == '0) && row_whole && place_free && !fence_block));
    take_now = admit_now && head_update;

    if (!head_update) kind = ADA_KIND_LOOKUP;
    else if (!cfg.adagrad) kind = ADA_KIND_RAW;
    else if (head.row >= row_t'(cfg.state_rows)) kind = ADA_KIND_RANGE;
    else kind = ADA_KIND_STEP;

    nx_stall = head_valid && enable &&
        (!flight_room || (head_update && (!row_whole || !place_free || fence_block)));
    if (nx_stall) stat_stalls++;
    if (head_valid && enable && !flight_room) stat_flight_full++;
    if (head_update && enable && !place_free) stat_places_out++;
    if (head_update && enable && fence_block) stat_fence_holds++;
    if (m_pending == AdaPendingRows && m_places == 0) stat_buffer_full++;

    nx_flight_valid = admit_now;
    nx_admit_valid = take_now;
    nx_range_valid = take_now && (kind == ADA_KIND_RANGE);
    nx_req_credit = admit_now;
    nx_pay_credit = take_now;
    nx_credit_tenant = tenant;
    nx_idle = !reg_req_valid && (m_queue.size() == 0) && !reg_beat_valid && (m_beat == 0) &&
        (m_pending == 0) && (m_places == AdaAdmittedRows);

    if (trace) begin
      $display(
          "%0d: phase %0d queue %0d head %s admit %b take %b flight %0d places %0d pending %0d rows %0d credits %0d/%0d reg %b",
          cycle, now, m_queue.size(), head.opcode.name(), admit_now, take_now, m_flight_free,
          m_places, m_pending, m_rows.size(), host_req_credits, host_pay_credits, reg_req_valid);
    end
    if (admit_now) begin
      if (cycle - last_admit_cycle == 1) stat_back_to_back++;
      last_admit_cycle = cycle;
      stat_admitted[kind]++;
      void'(m_queue.pop_front());
      m_flight_free--;
      nx_flight = '{
          valid: 1'b1,
          kind: kind,
          tag: head.tag,
          table_id: head.table_id,
          row: head.row
      };
    end

    if (take_now) begin
      nx_admit = '{
          valid: 1'b1,
          kind: kind,
          format: cfg.format,
          buf_row: buf_row_t'(m_taken % AdaBufferRows),
          addr: cfg.state_base + state_addr_t'(head.row),
          lr: lr,
          eps: eps,
          tag: head.tag,
          table_id: head.table_id,
          row: head.row
      };
      if (kind == ADA_KIND_STEP) begin
        for (int beat = 0; beat < BeatsPerRow; beat++) begin
          norm_expect[cycle+2+beat] = '{
              beat: beat_t'(beat),
              format: cfg.format,
              data: m_rows[0][beat]
          };
        end
        bank3_read[cycle+1+LastBeat] = 1'b1;
      end
      scale_list.push_back('{buf_row: buf_row_t'(m_taken % AdaBufferRows), kind: kind,
                           answered: (kind == ADA_KIND_STEP) && chance(p_answered),
                           ready_at: cycle + MinScaleDelay + $urandom_range(2), data: m_rows[0]});
      void'(m_rows.pop_front());
      void'(m_row_whole_at.pop_front());
      m_taken++;
      m_pending--;
      m_places--;
    end

    // Request in its input register
    nx_req_err_valid = 1'b0;
    if (reg_req_valid) begin
      own = (reg_req_tenant == tenant);
      accept = own && (m_queue.size() + 32'(admit_now) < AdaIntakeDepth);
      if (accept) begin
        m_queue.push_back(reg_req);
        if (reg_req_source == SRC_EXTRA) stat_extra_taken++;
        if (reg_req_early) begin
          stat_first_cycle_taken++;
          if (reg_req.opcode == OP_UPDATE) stat_first_cycle_updates++;
        end
      end else begin
        nx_req_err_valid = 1'b1;
        nx_req_err = '{
            valid: 1'b1,
            code: own ? ADA_ERR_NO_CREDIT : ADA_ERR_REQ_TENANT,
            tag: reg_req.tag,
            table_id: reg_req.table_id,
            row: reg_req.row
        };
        stat_req_err[nx_req_err.code]++;
        if (reg_req_source == SRC_HOST) fail("a request within the host's credits was refused");
        if (reg_req_source == SRC_EXTRA) host_req_credits++;
      end
    end

    // Payload beat in its input register
    nx_pay_err_valid = 1'b0;
    if (reg_beat_valid) begin
      own = (reg_beat_tid == tenant);
      if (!own) begin
        nx_pay_err_valid = 1'b1;
        nx_pay_err_code  = ADA_ERR_PAY_TENANT;
        stat_pay_err[ADA_ERR_PAY_TENANT]++;
        if (reg_beat_source != SRC_OTHER && reg_beat_source != SRC_JUNK) begin
          fail("a beat of the engine's tenant was taken for another tenant's");
        end
      end else begin
        first_beat = (m_beat == 0);
        if (first_beat) begin
          m_drop = (m_pending + 32'(take_now) >= AdaPendingRows);
          m_row_extra = (reg_beat_source == SRC_EXTRA);
          if (m_drop) begin
            nx_pay_err_valid = 1'b1;
            nx_pay_err_code  = ADA_ERR_NO_PAY_CREDIT;
            stat_pay_err[ADA_ERR_NO_PAY_CREDIT]++;
            if (reg_beat_source == SRC_HOST) fail("a row within the host's credits was dropped");
            if (m_row_extra) begin
              host_pay_credits++;
              rows_sent--;
            end
          end else begin
            m_pending++;
            if (m_row_extra) stat_extra_rows_kept++;
          end
        end
        keep = !m_drop;
        if (keep) m_partial[m_beat] = reg_beat_data;
        if (keep && m_beat == LastBeat) begin
          written_at = bank3_read.exists(cycle) ? cycle + 1 : cycle;
          m_rows.push_back(m_partial);
          m_row_whole_at.push_back(written_at + 1);
          m_kept++;
        end
        m_beat = (m_beat + 1) % BeatsPerRow;
      end
    end
    bank3_read.delete(cycle);

    // Free entries and places returned in this cycle
    if (flight_pop) m_flight_free++;
    if (release_row) m_places++;
    if (m_flight_free > AdaFlightDepth) fail("flight_pop_i beyond the entries admitted");

    // Capture the port inputs of this cycle
    reg_req_valid = host_req_valid;
    reg_req_early = (cycle == first_cycle);
    reg_req_tenant = host_req_tenant;
    reg_req = '{
        table_id: host_req_table,
        row: host_req_row,
        tag: host_req_tag,
        opcode: host_req_opcode
    };
    reg_req_source = reg_req_source_next;
    if (host_req_valid && reg_req_early) stat_first_cycle_requests++;
    reg_beat_valid = host_pay_tvalid && (cycle != first_cycle);
    reg_beat_tid = host_pay_tid;
    reg_beat_data = host_pay_tdata;
    reg_beat_source = beat_source;
    if (host_pay_tvalid && cycle == first_cycle) stat_first_cycle_beats++;
  endfunction

  // Host credits come back with the admissions
  function automatic void take_credits();
    if (host_req_credit[tenant]) begin
      host_req_credits++;
      if (forced_at != 0) begin
        lookup_latency = int'(cycle - forced_at);
        forced_at = 0;
      end
    end
    if (host_pay_credit[tenant]) host_pay_credits++;
    if (host_req_credits > int'(AdaIntakeDepth)) fail("more request credits returned than taken");
    if (host_pay_credits > int'(AdaPendingRows)) begin
      fail("more payload credits returned than rows kept");
    end
    if (flight.valid) flight_held++;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    cycle++;
    if (reset_left > 0) begin
      // Assert reset asynchronously, and check the outputs from the next cycle
      if (!in_reset) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        reset_model();
        stat_resets++;
      end else begin
        check_reset_outputs();
      end
      reset_left--;
      // Inputs are ignored in reset, so drive junk on the ports
      host_req_valid = chance(50);
      host_req_tenant = tenant_t'($urandom);
      host_pay_tvalid = chance(50);
      host_pay_tid = tenant;
      host_pay_tdata = random_data();
      beat_source = SRC_JUNK;
      flight_pop = 1'b0;
      release_row = 1'b0;
      grad_rd = '0;
    end else begin
      // Release reset at a falling edge, so this is the first cycle after it
      if (in_reset) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
        first_cycle = cycle;
      end
      check_outputs();
      take_credits();
      fence  = fence_next;
      enable = enable_next;
      tenant = tenant_next;
      if (cycle == first_cycle) begin
        // Access the ports in the first cycle after reset. The request port
        // takes a request of the host's own, update or lookup, within its
        // credits.
        host_req_valid = 1'b0;
        host_pay_tvalid = 1'b0;
        reg_req_source_next = SRC_JUNK;
        if (chance(70)) drive_requests();
        drive_payload();
        flight_pop = 1'b0;
        release_row = 1'b0;
        grad_rd = '0;
      end else begin
        drive_requests();
        drive_payload();
        drive_issue();
        drive_scale();
        drive_settings();
      end
      step_model();
    end
  end

  initial begin
    #1 rst_n = 1'b0;
  end

  // The request ready follows the reset, so check it at the clock edge, where
  // the first cycle after reset has settled
  always @(posedge clk) begin
    if (rst_n && !in_reset && host_req_ready !== 1'b1) begin
      fail($sformatf("host_req_ready_o %b in the cycle %0d after reset", host_req_ready,
                     cycle - first_cycle));
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  // Ask the cycle loop for a reset of this many cycles and wait for its end
  task automatic apply_reset(input int cycles);
    reset_left = cycles;
    while (reset_left > 0 || in_reset) @(negedge clk);
  endtask

  function automatic bit all_drained();
    return (m_queue.size() == 0) && !reg_req_valid && !reg_beat_valid && (m_beat == 0) &&
        (m_pending == 0) && (m_places == AdaAdmittedRows) && (flight_held == 0) &&
        (scale_list.size() == 0) && !pay_active && !host_pay_tvalid;
  endfunction

  // Stop the host and let every admitted request and row leave
  task automatic drain(input string what);
    int waited;
    host_paused = 1'b1;
    pops_held = 1'b0;
    scale_held = 1'b0;
    enable_next = 1'b1;
    fence_next = 1'b0;
    waited = 0;
    while (!all_drained() || rows_sent != updates_sent) begin
      @(negedge clk);
      if (++waited > DrainLimit) begin
        fail($sformatf(
             "%s: not drained after %0d cycles: queue %0d, pending %0d, places %0d",
             what,
             DrainLimit,
             m_queue.size(),
             m_pending,
             m_places
             ));
        break;
      end
    end
    repeat (4) @(negedge clk);
    if (intake_idle !== 1'b1) fail($sformatf("%s: intake_idle_o low when drained", what));
    if (host_req_credits != AdaIntakeDepth || host_pay_credits != AdaPendingRows) begin
      fail($sformatf(
           "%s: host holds %0d request and %0d payload credits after the drain",
           what,
           host_req_credits,
           host_pay_credits
           ));
    end
    host_paused = 1'b0;
  endtask

  // Random traffic with windows of held pops, held scale, fences and enable off
  task automatic run_round(input int round);
    int span;
    int reset_at[ResetsPerRound];
    p_request = 20 + $urandom_range(80);
    p_update = $urandom_range(100);
    p_beat = 40 + $urandom_range(60);
    p_pop = 20 + $urandom_range(80);
    p_scale_go = 10 + $urandom_range(90);
    row_lead = $urandom_range(3);
    $display("%s: round %0d, requests %0d%%, updates %0d%%, beats %0d%%, pops %0d%%, scale %0d%%",
             Name, round, p_request, p_update, p_beat, p_pop, p_scale_go);
    for (int index = 0; index < ResetsPerRound; index++) begin
      reset_at[index] = $urandom_range(RoundCycles - 1);
    end
    for (int step = 0; step < RoundCycles; step += span) begin
      span = 1 + $urandom_range(400);
      for (int index = 0; index < ResetsPerRound; index++) begin
        if (reset_at[index] >= step && reset_at[index] < step + span) begin
          @(negedge clk);
          apply_reset(1 + $urandom_range(4));
        end
      end
      case ($urandom_range(
          9
      ))
        0: pops_held = 1'b1;
        1: scale_held = 1'b1;
        2: fence_next = 1'b1;
        3: enable_next = 1'b0;
        default: begin
          pops_held   = 1'b0;
          scale_held  = 1'b0;
          fence_next  = chance(10);
          enable_next = 1'b1;
        end
      endcase
      repeat (span) @(negedge clk);
      if (cycle - last_admit_cycle > ProgressLimit && !all_drained()) begin
        fail($sformatf("no admission for %0d cycles with work held", cycle - last_admit_cycle));
      end
    end
    pops_held   = 1'b0;
    scale_held  = 1'b0;
    fence_next  = 1'b0;
    enable_next = 1'b1;
  endtask

  // A lookup presented to an empty intake is admitted two cycles later, so
  // its credit returns three cycles after it is presented
  task automatic check_lookup_latency();
    drain("lookup latency");
    host_paused = 1'b1;
    repeat (8) @(negedge clk);
    lookup_latency = -1;
    force_lookup   = 1'b1;
    repeat (12) @(negedge clk);
    $display("%s: lookup credit %0d cycles after the request", Name, lookup_latency);
    if (lookup_latency != 3) fail($sformatf("lookup credit after %0d cycles", lookup_latency));
    host_paused = 1'b0;
  endtask

  // Change the tenant while the intake is idle
  task automatic change_tenant();
    drain("tenant change");
    tenant_next = tenant_t'($urandom_range(NumTenants - 1));
    repeat (2) @(negedge clk);
    stat_tenant_changes++;
    $display("%s: tenant %0d", Name, tenant);
  endtask

  initial begin
    trace = $test$plusargs("trace");
    $display("%s: %0d tenants, %0d tables in use, %0d rounds of %0d cycles", Name, NumTenants,
             UsedTables, TrafficRounds, RoundCycles);
    for (int index = 0; index < UsedTables; index++) table_cfg[index] = random_table_cfg();
    tenant_next = tenant_t'($urandom_range(NumTenants - 1));
    tenant = tenant_next;
    reset_model();
    while (reset_left > 0 || in_reset) @(negedge clk);
    repeat (20) @(negedge clk);
    check_lookup_latency();

    for (int round = 0; round < TrafficRounds; round++) begin
      run_round(round);
      drain($sformatf("round %0d", round));
      check_lookup_latency();
      if (round % 3 == 1) change_tenant();
    end

    report();
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(WatchdogCycles * 10);
    $error("%s: watchdog after %0d cycles", Name, WatchdogCycles);
    report();
    $finish;
  end

  function automatic int count_of(input int counts[int], input int key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  // A case that the random traffic never reached fails the test
  function automatic void check_reached(input string what, input int count);
    if (count == 0) fail($sformatf("no %s in the run", what));
  endfunction

  function automatic void report();
    $display("%s: %0d cycles, %0d resets, %0d tenant changes", Name, cycle, stat_resets,
             stat_tenant_changes);
    $display("%s: admitted %0d lookups, %0d stepped, %0d raw and %0d range updates", Name,
             stat_admitted[ADA_KIND_LOOKUP], stat_admitted[ADA_KIND_STEP], count_of(
             stat_admitted, ADA_KIND_RAW), count_of(stat_admitted, ADA_KIND_RANGE));
    $display("%s: refused %0d requests for no credit and %0d of other tenants", Name, count_of(
             stat_req_err, ADA_ERR_NO_CREDIT), count_of(stat_req_err, ADA_ERR_REQ_TENANT));
    $display("%s: dropped %0d rows for no credit and %0d beats of other tenants", Name, count_of(
             stat_pay_err, ADA_ERR_NO_PAY_CREDIT), count_of(stat_pay_err, ADA_ERR_PAY_TENANT));
    $display("%s: %0d requests and %0d rows beyond credits taken", Name, stat_extra_taken,
             stat_extra_rows_kept);
    $display("%s: %0d requests and %0d beats in the first cycle after reset", Name,
             stat_first_cycle_requests, stat_first_cycle_beats);
    $display("%s: %0d requests taken in the first cycle after reset, %0d of them updates", Name,
             stat_first_cycle_taken, stat_first_cycle_updates);
    $display("%s: %0d stall cycles, %0d with the flight queue full, %0d without a place", Name,
             stat_stalls, stat_flight_full, stat_places_out);
    $display("%s: %0d cycles with the buffer full, %0d updates held by a fence", Name,
             stat_buffer_full, stat_fence_holds);
    $display("%s: %0d norm beats, %0d scale reads, %0d releases, %0d admissions back to back",
             Name, stat_norm_beats, stat_grad_reads, stat_releases, stat_back_to_back);
    check_reached("stepped updates", count_of(stat_admitted, ADA_KIND_STEP));
    check_reached("raw updates", count_of(stat_admitted, ADA_KIND_RAW));
    check_reached("range updates", count_of(stat_admitted, ADA_KIND_RANGE));
    check_reached("requests refused for no credit", count_of(stat_req_err, ADA_ERR_NO_CREDIT));
    check_reached("requests of other tenants", count_of(stat_req_err, ADA_ERR_REQ_TENANT));
    check_reached("rows dropped for no credit", count_of(stat_pay_err, ADA_ERR_NO_PAY_CREDIT));
    check_reached("beats of other tenants", count_of(stat_pay_err, ADA_ERR_PAY_TENANT));
    check_reached("requests beyond credits taken", stat_extra_taken);
    check_reached("rows beyond credits kept", stat_extra_rows_kept);
    check_reached("requests in the first cycle after reset", stat_first_cycle_requests);
    check_reached("beats in the first cycle after reset", stat_first_cycle_beats);
    check_reached("requests taken in the first cycle after reset", stat_first_cycle_taken);
    check_reached("updates taken in the first cycle after reset", stat_first_cycle_updates);
    check_reached("resets in traffic", stat_resets);
    check_reached("tenant changes", stat_tenant_changes);
    check_reached("full flight queue", stat_flight_full);
    check_reached("all places taken", stat_places_out);
    check_reached("full buffer", stat_buffer_full);
    check_reached("fence holds", stat_fence_holds);
    check_reached("admissions back to back", stat_back_to_back);
    if (errors == 0) $display("%s: PASS", Name);
    else $display("%s: FAIL, %0d errors", Name, errors);
  endfunction

endmodule
