// Counters, error log and interrupt

module bzt_csr_events
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumErrSources = 6,
    parameter bit Training = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access from the csr front end
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic                write_i,
    input  logic [ApbDataW-1:0] wdata_i,
    output logic [ApbDataW-1:0] rdata_o,

    // Events
    input logic     [  NumCounters-1:0][NumTenants-1:0] ctr_inc_i,
    input err_evt_t [NumErrSources-1:0]                 err_i,
    input logic     [    EccCountW-1:0]                 ecc_corrected_i,
    input logic     [  MaintPlaces-1:0]                 maint_done_i,

    output logic irq_o
);

  `include "bzt_assert.svh"

  localparam int unsigned CounterW = 32;
  localparam int unsigned CounterRegW = $clog2(CounterStride);
  localparam logic [CounterW-1:0] WbRowBytes = CounterW'(BeatsPerRow * DataW / 8);
  localparam int unsigned ErrCountW = $clog2(NumErrSources + 1);

  // Register layouts
  typedef struct packed {
    logic [29:0] reserved;
    logic        maint_done;
    logic        error;
  } irq_reg_t;

  typedef struct packed {
    logic [22:0]            reserved;
    logic [MaintPlaces-1:0] done;
  } maint_done_reg_t;

  typedef struct packed {
    logic [9:0] reserved2;
    table_t     table_id;
    logic [4:0] reserved1;
    tenant_t    tenant;
    err_code_e  code;
    logic [1:0] reserved0;
    logic       overflow;
    logic       valid;
  } err_status_reg_t;

  typedef struct packed {
    logic [3:0] reserved;
    row_t       row;
  } err_row_reg_t;

  function automatic logic [CounterW-1:0] saturating_add(logic [CounterW-1:0] value,
                                                         logic [CounterW-1:0] increment);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  logic                                      sel_irq_status;
  logic                                      sel_irq_enable;
  logic                                      sel_maint_done;
  logic                                      sel_err_status;
  logic                                      sel_err_row;
  logic                                      sel_err_count;
  logic                                      sel_err_clear;
  logic                                      sel_ecc_corrected;
  logic                                      in_counter;
  logic                                      counter_hit;
  logic    [  ApbAddrW-1:0]                  counter_rel;
  logic    [  ApbAddrW-1:0]                  counter_reg;
  tenant_t                                   counter_tenant;
  logic    [NumTenants-1:0][NumCounters-1:0] counter_onehot;

  assign sel_irq_status = addr_i == RegIrqStatus;
  assign sel_irq_enable = addr_i == RegIrqEnable;
  assign sel_maint_done = addr_i == RegMaintDone;
  assign sel_err_status = addr_i == RegErrStatus;
  assign sel_err_row = addr_i == RegErrKey;
  assign sel_err_count = addr_i == RegErrCount;
  assign sel_err_clear = addr_i == RegErrClear;
  assign sel_ecc_corrected = addr_i == RegEccCorrected;

  assign counter_rel = addr_i - RegCounterBase;
  assign in_counter = (addr_i >= RegCounterBase) &&
      (counter_rel < ApbAddrW'(MaxTenants * CounterStride));
  assign counter_tenant = counter_rel[CounterRegW+:TenantW];
  assign counter_reg = ApbAddrW'(counter_rel[CounterRegW-1:0]);
  assign counter_hit = in_counter && (32'(counter_tenant) < NumTenants) &&
      (counter_reg < ApbAddrW'(NumCounters * 4));

  always_comb begin
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      for (int counter = 0; counter < int'(NumCounters); counter++) begin
        counter_onehot[tenant][counter] = counter_hit && (counter_tenant == tenant_t'(tenant)) &&
            (counter_reg == ApbAddrW'(counter * 4));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic            [ NumTenants-1:0][NumCounters-1:0][CounterW-1:0] counter_q;
  logic            [ NumTenants-1:0][NumCounters-1:0][CounterW-1:0] counter_d;
  logic            [            1:0]                                irq_status_q;
  logic            [            1:0]                                irq_status_d;
  logic            [            1:0]                                irq_enable_q;
  logic            [            1:0]                                irq_enable_d;
  logic            [MaintPlaces-1:0]                                maint_done_q;
  logic            [MaintPlaces-1:0]                                maint_done_d;
  err_evt_t                                                         err_log_q;
  err_evt_t                                                         err_log_d;
  logic                                                             err_overflow_q;
  logic                                                             err_overflow_d;
  logic            [   CounterW-1:0]                                err_count_q;
  logic            [   CounterW-1:0]                                err_count_d;
  logic            [   CounterW-1:0]                                ecc_count_q;
  logic            [   CounterW-1:0]                                ecc_count_d;
  logic                                                             irq_q;
  logic                                                             irq_d;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  err_status_reg_t                                                  err_status_value;
  err_row_reg_t                                                     err_row_value;

  always_comb begin
    err_status_value = '0;
    err_status_value.valid = err_log_q.valid;
    err_status_value.overflow = err_overflow_q;
    err_status_value.code = err_log_q.code;
    err_status_value.tenant = err_log_q.tenant;
    err_status_value.table_id = err_log_q.key.table_id;

    err_row_value = '0;
    err_row_value.row = err_log_q.key.row;
  end

  // Give zero outside these registers, so csr can merge the value with its own
  always_comb begin
    rdata_o = '0;
    if (sel_irq_status) rdata_o = ApbDataW'(irq_status_q);
    if (sel_irq_enable) rdata_o = ApbDataW'(irq_enable_q);
    if (sel_maint_done) rdata_o = ApbDataW'(maint_done_q);
    if (sel_err_status) rdata_o = err_status_value;
    if (sel_err_row) rdata_o = err_row_value;
    if (sel_err_count) rdata_o = err_count_q;
    if (sel_ecc_corrected) rdata_o = ecc_count_q;
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      for (int counter = 0; counter < int'(NumCounters); counter++) begin
        if (counter_onehot[tenant][counter]) rdata_o = counter_q[tenant][counter];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writes and events
  // ---------------------------------------------------------------------------

  logic                                              err_clear;
  logic            [NumTenants-1:0][NumCounters-1:0] counter_clear;
  logic            [           1:0]                  irq_set;
  logic            [ ErrCountW-1:0]                  err_events;
  irq_reg_t                                          irq_reg;
  maint_done_reg_t                                   write_maint_done;

  assign err_clear = write_i && sel_err_clear;
  assign counter_clear = write_i ? counter_onehot : '0;

  // View the write data in each layout
  assign irq_reg = irq_reg_t'(wdata_i);
  assign write_maint_done = maint_done_reg_t'(wdata_i);

  // Reserved bits of written values are dropped
  logic unused_reserved;
  assign unused_reserved = ^{irq_reg.reserved, write_maint_done.reserved};

  // Count events; a write clears and the same cycle's event still counts
  always_comb begin
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) begin
      for (int counter = 0; counter < int'(NumCounters); counter++) begin
        logic [CounterW-1:0] increment;
        increment = '0;
        if (ctr_inc_i[counter][tenant]) begin
          increment = (counter == int'(CTR_WB_ROW)) ? WbRowBytes : CounterW'(1);
        end
        counter_d[tenant][counter] = counter_clear[tenant][counter] ?
            increment : counter_q[tenant][counter] + increment;
      end
    end
  end

  // Log the first error after a clear, lowest source first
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
      if (err_i[source].valid) begin
        err_events += ErrCountW'(1);
        if (err_log_d.valid) err_overflow_d = 1'b1;
        else err_log_d = err_i[source];
      end
    end
    err_count_d = saturating_add(err_count_d, CounterW'(err_events));
  end

  // Count corrected words
  always_comb begin
    ecc_count_d = ecc_count_q;
    if (write_i && sel_ecc_corrected) ecc_count_d = '0;
    ecc_count_d = saturating_add(ecc_count_d, CounterW'(ecc_corrected_i));
  end

  // Update interrupt and maintenance status
  always_comb begin
    irq_set = '0;
    irq_set[1] = |maint_done_i;
    for (int source = 0; source < int'(NumErrSources); source++) begin
      irq_set[0] |= err_i[source].valid;
    end
  end

  always_comb begin
    irq_enable_d = irq_enable_q;
    irq_status_d = irq_status_q;
    maint_done_d = maint_done_q;
    if (write_i && sel_irq_enable) irq_enable_d = {irq_reg.maint_done, irq_reg.error};
    if (write_i && sel_irq_status) irq_status_d &= ~{irq_reg.maint_done, irq_reg.error};
    if (write_i && sel_maint_done) maint_done_d &= ~write_maint_done.done;
    irq_status_d |= irq_set;
    maint_done_d |= maint_done_i;
    irq_d = |(irq_status_d & irq_enable_d);
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      maint_done_q <= '0;
      err_log_q <= '0;
      err_overflow_q <= 1'b0;
      err_count_q <= '0;
      ecc_count_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      maint_done_q <= maint_done_d;
      err_log_q <= err_log_d;
      err_overflow_q <= err_overflow_d;
      err_count_q <= err_count_d;
      ecc_count_q <= ecc_count_d;
      irq_q <= irq_d;
    end
  end

  assign irq_o = irq_q;

  // Count write-back bytes only where rows are written back
  if (Training) begin : g_counters
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q <= '0;
      end else begin
        counter_q <= counter_d;
      end
    end
  end else begin : g_lookup_counters
    for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : g_tenant
      for (genvar counter = 0; counter < NumCounters; counter++) begin : g_counter
        if (counter == int'(CTR_WB_ROW)) begin : g_wb_bytes
          logic unused_count;

          assign counter_q[tenant][counter] = '0;
          assign unused_count = ^counter_d[tenant][counter];
        end else begin : g_count
          logic [CounterW-1:0] count_q;

          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              count_q <= '0;
            end else begin
              count_q <= counter_d[tenant][counter];
            end
          end

          assign counter_q[tenant][counter] = count_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(TenantsInRange, (NumTenants > 0) && (NumTenants <= MaxTenants))
  `BZT_ASSERT_INIT(ErrSourcesInRange, NumErrSources > 0)
  `BZT_ASSERT_INIT(CounterRegsFit, NumCounters * 4 <= CounterStride)

  `BZT_ASSERT_ONEHOT0(OneCounterSelected, counter_onehot)
  `BZT_ASSERT(ErrLogKeptUntilClear, err_log_q.valid && !err_clear |=> $stable(err_log_q))
  `BZT_ASSERT(ErrCountSaturates, err_count_q == '1 && !err_clear |=> err_count_q == '1)

endmodule
