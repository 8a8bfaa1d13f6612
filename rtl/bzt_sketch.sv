// Count-min sketch admission

module bzt_sketch
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  tenant_cfg_t [NumTenants-1:0] tenant_cfg_i,
    input  key_info_t                    key_info_i,
    input  admit_req_t                   admit_req_i,
    input  victim_idx_t                  victim_idx_i,
    output admit_t                       admit_o,
    output logic        [NumTenants-1:0] ctr_admit_o,
    output logic        [NumTenants-1:0] ctr_reject_o
);

  `include "bzt_assert.svh"

  localparam int unsigned TenantIdxW = (NumTenants > 1) ? $clog2(NumTenants) : 1;
  localparam int unsigned SweepCountW = SketchWordIdxW + 1;
  localparam int unsigned SelW = SketchIdxW - SketchWordIdxW;
  localparam sketch_count_t CountMax = '1;

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [SelW-1:0] sel_t;

  // Read one counter, halved if its word is from an older epoch
  function automatic sketch_count_t counter_of(input sketch_word_t word, input sel_t sel,
                                               input logic epoch);
    sketch_count_t count;
    count = word.count[sel];
    if (word.epoch != epoch) count = count >> 1;
    return count;
  endfunction

  function automatic sketch_count_t min4(input sketch_count_t [SketchRows-1:0] count);
    sketch_count_t low01;
    sketch_count_t low23;
    low01 = (count[1] < count[0]) ? count[1] : count[0];
    low23 = (count[3] < count[2]) ? count[3] : count[2];
    return (low23 < low01) ? low23 : low01;
  endfunction

  logic             [NumTenants-1:0] epoch_q;
  logic             [SketchRows-1:0] key_data_valid;
  logic             [SketchRows-1:0] vic_data_valid;
  sketch_word_t     [SketchRows-1:0] rd_word;
  logic             [SketchRows-1:0] sweep_busy;
  logic             [SketchRows-1:0] clear_busy;
  logic             [SketchRows-1:0] sweep_cancel;

  // -------------------------------------------------------------------------
  // Key lookup: read at S+2, conservative update at S+3, write from S+4
  // -------------------------------------------------------------------------

  logic                              key_take;
  logic                              key_valid_q;
  tenant_idx_t                       key_tenant_q;
  logic                              key_lookup_q;
  sketch_word_idx_t [SketchRows-1:0] key_word_q;
  sel_t             [SketchRows-1:0] key_sel_q;
  logic                              key_epoch;
  sketch_count_t    [SketchRows-1:0] key_count;
  sketch_count_t                     key_min;
  sketch_word_t     [SketchRows-1:0] key_new_word;
  logic                              key_write;
  sketch_count_t                     key_estimate;

  logic                              unused_key_info;

  assign unused_key_info = ^{key_info_i.slot.valid, key_info_i.slot.maint_valid,
                             key_info_i.slot.issue.key, key_info_i.slot.issue.tag,
                             key_info_i.slot.issue.rid, key_info_i.slot.issue.epoch,
                             key_info_i.set, key_info_i.addr, key_info_i.format};

  assign key_take = key_info_i.valid && key_info_i.slot.req_valid && (key_info_i.check == KH_OK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
      key_tenant_q <= '0;
      key_lookup_q <= 1'b0;
      key_word_q <= '0;
      key_sel_q <= '0;
    end else begin
      key_valid_q <= key_take;
      if (key_take) begin
        key_tenant_q <= tenant_idx_t'(key_info_i.slot.issue.tenant);
        key_lookup_q <= (key_info_i.slot.issue.opcode == OP_LOOKUP);
        for (int row = 0; row < SketchRows; row++) begin
          key_word_q[row] <= key_info_i.sketch_idx[row][SketchIdxW-1:SelW];
          key_sel_q[row]  <= key_info_i.sketch_idx[row][SelW-1:0];
        end
      end
    end
  end

  // Increment only the counters at the minimum
  always_comb begin
    key_epoch = epoch_q[key_tenant_q];
    for (int row = 0; row < SketchRows; row++) begin
      key_count[row] = counter_of(rd_word[row], key_sel_q[row], key_epoch);
    end
    key_min = min4(key_count);
    for (int row = 0; row < SketchRows; row++) begin
      key_new_word[row] = rd_word[row];
      key_new_word[row].epoch = key_epoch;
      if (rd_word[row].epoch != key_epoch) begin
        for (int counter = 0; counter < SketchCountersPerWord; counter++) begin
          key_new_word[row].count[counter] = rd_word[row].count[counter] >> 1;
        end
      end
      if ((key_count[row] == key_min) && (key_min != CountMax)) begin
        key_new_word[row].count[key_sel_q[row]] = key_min + 1'b1;
      end
    end
    key_write = key_valid_q && key_lookup_q;
    key_estimate = (key_lookup_q && (key_min != CountMax)) ? key_min + 1'b1 : key_min;
  end

  // -------------------------------------------------------------------------
  // Aging: count lookups, flip the epoch, queue a sweep
  // -------------------------------------------------------------------------

  logic [NumTenants-1:0][AgingWindowW-1:0] age_count_d, age_count_q;
  logic [NumTenants-1:0] age_due_d, age_due_q;
  logic [NumTenants-1:0] epoch_d;
  logic [NumTenants-1:0] sweep_wait_d, sweep_wait_q;
  logic             [ NumTenants-1:0] tenant_sweeping;
  logic                               sweep_active_q;
  tenant_idx_t                        sweep_tenant_q;
  logic                               sweep_start;
  tenant_idx_t                        sweep_pick;
  sketch_word_idx_t                   sweep_base;
  logic             [SweepCountW-1:0] sweep_words;
  logic                               banks_idle;

  assign banks_idle = (sweep_busy == '0) && (clear_busy == '0);

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      tenant_sweeping[tenant] = sweep_wait_q[tenant] ||
                                (sweep_active_q && (sweep_tenant_q == tenant_idx_t'(tenant)));
    end
  end

  // A tenant that reaches its window while its last sweep runs ages when
  // the sweep has finished
  always_comb begin
    age_count_d = age_count_q;
    age_due_d = age_due_q;
    epoch_d = epoch_q;
    sweep_wait_d = sweep_wait_q;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      logic [AgingWindowW-1:0] window;
      logic                    counted;
      logic                    flip;
      window = tenant_cfg_i[tenant].aging_window;
      counted = key_write && (key_tenant_q == tenant_idx_t'(tenant)) && (window != '0);
      flip = 1'b0;
      if (counted) begin
        if (age_count_q[tenant] + 1'b1 >= window) begin
          if (tenant_sweeping[tenant]) begin
            age_due_d[tenant] = 1'b1;
          end else begin
            flip = 1'b1;
          end
        end else begin
          age_count_d[tenant] = age_count_q[tenant] + 1'b1;
        end
      end else if (age_due_q[tenant] && !tenant_sweeping[tenant]) begin
        flip = 1'b1;
      end
      if (flip) begin
        epoch_d[tenant] = !epoch_q[tenant];
        sweep_wait_d[tenant] = 1'b1;
        age_due_d[tenant] = 1'b0;
        age_count_d[tenant] = '0;
      end
      if (sweep_start && (sweep_pick == tenant_idx_t'(tenant))) begin
        sweep_wait_d[tenant] = 1'b0;
      end
    end
  end

  // Start the lowest waiting tenant's sweep once the banks are idle
  always_comb begin
    logic [SketchLog2W-1:0] log2_words;
    sweep_pick = '0;
    for (int tenant = NumTenants - 1; tenant >= 0; tenant--) begin
      if (sweep_wait_q[tenant]) sweep_pick = tenant_idx_t'(tenant);
    end
    sweep_start = !sweep_active_q && banks_idle && (sweep_wait_q != '0);
    sweep_base  = tenant_cfg_i[sweep_pick].sketch_base;
    log2_words  = tenant_cfg_i[sweep_pick].sketch_log2_words;
    if (32'(log2_words) > SketchWordIdxW) log2_words = SketchLog2W'(SketchWordIdxW);
    sweep_words = SweepCountW'(1) << log2_words;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= '0;
      age_due_q <= '0;
      epoch_q <= '0;
      sweep_wait_q <= '0;
      sweep_active_q <= 1'b0;
      sweep_tenant_q <= '0;
    end else begin
      age_count_q <= age_count_d;
      age_due_q <= age_due_d;
      epoch_q <= epoch_d;
      sweep_wait_q <= sweep_wait_d;
      if (sweep_start) begin
        sweep_active_q <= 1'b1;
        sweep_tenant_q <= sweep_pick;
      end else if (sweep_active_q && (sweep_busy == '0)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Admission: free way, no victim, or compare with the victim estimate
  // -------------------------------------------------------------------------

  logic                           adm_valid_q;
  mshr_id_t                       adm_mshr_q;
  tenant_idx_t                    adm_tenant_q;
  logic                           adm_free_q;
  logic                           adm_victim_q;
  sketch_count_t                  key_estimate_q;
  logic                           key_estimate_epoch_q;
  logic                           key_estimate_valid_q;
  logic                           wait_valid_q;
  mshr_id_t                       wait_mshr_q;
  tenant_idx_t                    wait_tenant_q;
  sketch_count_t                  wait_estimate_q;
  logic                           wait_epoch_q;
  sketch_count_t                  wait_scaled;
  logic                           wait_flipped;
  logic                           vic_take;
  logic                           vic_valid_q;
  tenant_idx_t                    vic_owner_q;
  sel_t          [SketchRows-1:0] vic_sel_q;
  logic                           vic_done;
  sketch_count_t [SketchRows-1:0] vic_count;
  sketch_count_t                  vic_estimate;
  logic                           answer_now;
  admit_t admit_d, admit_q;
  logic [NumTenants-1:0] ctr_admit_d, ctr_admit_q;
  logic [NumTenants-1:0] ctr_reject_d, ctr_reject_q;

  assign answer_now = adm_valid_q && (adm_free_q || !adm_victim_q);
  assign vic_take   = victim_idx_i.valid && wait_valid_q && (victim_idx_i.mshr_id == wait_mshr_q);
  assign vic_done   = vic_valid_q && (vic_data_valid == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_valid_q <= 1'b0;
      adm_mshr_q <= '0;
      adm_tenant_q <= '0;
      adm_free_q <= 1'b0;
      adm_victim_q <= 1'b0;
      key_estimate_q <= '0;
      key_estimate_epoch_q <= 1'b0;
      key_estimate_valid_q <= 1'b0;
    end else begin
      adm_valid_q <= admit_req_i.valid;
      if (admit_req_i.valid) begin
        adm_mshr_q   <= admit_req_i.mshr_id;
        adm_tenant_q <= tenant_idx_t'(admit_req_i.tenant);
        adm_free_q   <= admit_req_i.free_way;
        adm_victim_q <= admit_req_i.has_victim;
      end
      key_estimate_valid_q <= key_valid_q;
      if (key_valid_q) begin
        key_estimate_q <= key_estimate;
        key_estimate_epoch_q <= key_epoch;
      end
    end
  end

  // Hold the miss until its victim estimate is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
      wait_mshr_q <= '0;
      wait_tenant_q <= '0;
      wait_estimate_q <= '0;
      wait_epoch_q <= 1'b0;
      vic_valid_q <= 1'b0;
      vic_owner_q <= '0;
      vic_sel_q <= '0;
    end else begin
      if (adm_valid_q && !answer_now) begin
        wait_valid_q <= 1'b1;
        wait_mshr_q <= adm_mshr_q;
        wait_tenant_q <= adm_tenant_q;
        wait_estimate_q <= key_estimate_q;
        wait_epoch_q <= key_estimate_epoch_q;
      end else if (vic_done) begin
        wait_valid_q <= 1'b0;
      end
      if (vic_take) begin
        vic_valid_q <= 1'b1;
        vic_owner_q <= tenant_idx_t'(victim_idx_i.owner);
        for (int row = 0; row < SketchRows; row++) begin
          vic_sel_q[row] <= victim_idx_i.sketch_idx[row][SelW-1:0];
        end
      end else if (vic_done) begin
        vic_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int row = 0; row < SketchRows; row++) begin
      vic_count[row] = counter_of(rd_word[row], vic_sel_q[row], epoch_q[vic_owner_q]);
    end
    vic_estimate = min4(vic_count);
  end

  // Halve the miss's own estimate when its tenant aged after its lookup, so
  // both sides of the compare are on one scale. The victim is read before
  // the next slot's lookup, so the epoch can have flipped at most once.
  assign wait_flipped = (epoch_q[wait_tenant_q] != wait_epoch_q);
  assign wait_scaled  = wait_flipped ? (wait_estimate_q >> 1) : wait_estimate_q;

  // Answer a miss with the result and its counter pulse
  always_comb begin
    admit_d = '0;
    ctr_admit_d = '0;
    ctr_reject_d = '0;
    if (answer_now) begin
      admit_d.valid = 1'b1;
      admit_d.mshr_id = adm_mshr_q;
      admit_d.admit = adm_free_q;
      ctr_admit_d[adm_tenant_q] = adm_free_q;
      ctr_reject_d[adm_tenant_q] = !adm_free_q;
    end else if (vic_done) begin
      admit_d.valid = 1'b1;
      admit_d.mshr_id = wait_mshr_q;
      admit_d.admit = (wait_scaled > vic_estimate);
      ctr_admit_d[wait_tenant_q] = admit_d.admit;
      ctr_reject_d[wait_tenant_q] = !admit_d.admit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q <= '0;
      ctr_admit_q <= '0;
      ctr_reject_q <= '0;
    end else begin
      admit_q <= admit_d;
      ctr_admit_q <= ctr_admit_d;
      ctr_reject_q <= ctr_reject_d;
    end
  end

  assign admit_o = admit_q;
  assign ctr_admit_o = ctr_admit_q;
  assign ctr_reject_o = ctr_reject_q;

  // -------------------------------------------------------------------------
  // Banks, one per hash row
  // -------------------------------------------------------------------------

  for (genvar row = 0; row < SketchRows; row++) begin : g_bank
    bzt_sketch_bank #(
        .NumTenants(NumTenants)
    ) u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .key_rd_i        (key_take),
        .key_rd_idx_i    (key_info_i.sketch_idx[row][SketchIdxW-1:SelW]),
        .key_wr_i        (key_write),
        .key_wr_idx_i    (key_word_q[row]),
        .key_wr_tenant_i (key_tenant_q),
        .key_wr_word_i   (key_new_word[row]),
        .vic_rd_i        (vic_take),
        .vic_rd_idx_i    (victim_idx_i.sketch_idx[row][SketchIdxW-1:SelW]),
        .epoch_i         (epoch_q),
        .sweep_start_i   (sweep_start),
        .sweep_base_i    (sweep_base),
        .sweep_words_i   (sweep_words),
        .sweep_epoch_i   (epoch_q[sweep_pick]),
        .sweep_busy_o    (sweep_busy[row]),
        .clear_busy_o    (clear_busy[row]),
        .sweep_cancel_o  (sweep_cancel[row]),
        .key_data_valid_o(key_data_valid[row]),
        .vic_data_valid_o(vic_data_valid[row]),
        .rd_word_o       (rd_word[row])
    );
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  `BZT_ASSERT(KeyTenantInRange, key_take |-> (32'(key_info_i.slot.issue.tenant) < NumTenants))
  `BZT_ASSERT(AdmitTenantInRange, admit_req_i.valid |-> (32'(admit_req_i.tenant) < NumTenants))
  `BZT_ASSERT(VictimOwnerInRange, victim_idx_i.valid |-> (32'(victim_idx_i.owner) < NumTenants))
  `BZT_ASSERT(KeyDataOnTime, key_valid_q |-> (key_data_valid == '1))
  `BZT_ASSERT(VictimDataTogether, (vic_data_valid == '0) || (vic_data_valid == '1))
  `BZT_ASSERT(AdmitHasKey, adm_valid_q |-> key_estimate_valid_q)
  `BZT_ASSERT(OneMissWaiting, adm_valid_q && !answer_now |-> !wait_valid_q || vic_done)
  `BZT_ASSERT(VictimForWaitingMiss, vic_take |-> !vic_valid_q)
  `BZT_ASSERT(OneAnswer, !(answer_now && vic_done))
  `BZT_ASSERT(OneFlipWhileWaiting,
              wait_valid_q && $past(wait_valid_q) && !$past(vic_done) && $past(wait_flipped) |->
              wait_flipped)
  `BZT_COVER(SweepWriteDropped, sweep_cancel != '0)
  `BZT_ASSERT(SweepOneTenant, sweep_start |-> (sweep_busy == '0))

endmodule
