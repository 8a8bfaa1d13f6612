// Key hash test

module tb_keyhash #(
    parameter int unsigned NumTenants = bzt_pkg::MaxTenants,
    parameter int unsigned NumSets = bzt_pkg::MaxSets,
    parameter string Name = "tb_keyhash"
);
  import bzt_pkg::*;

  localparam int unsigned Slots = 20000;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic [SketchRows-1:0][SketchIdxW-1:0] indices_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  slot_t                        slot = '0;
  descriptor_t [ NumTables-1:0] desc;
  tenant_cfg_t [NumTenants-1:0] tenant_cfg;
  set_sel_t                     set_sel;
  key_info_t                    key_info;
  victim_key_t                  victim_key = '0;
  victim_idx_t                  victim_idx;

  bzt_keyhash #(
      .NumTenants(NumTenants),
      .NumSets   (NumSets)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slot_i      (slot),
      .desc_i      (desc),
      .tenant_cfg_i(tenant_cfg),
      .set_o       (set_sel),
      .key_info_o  (key_info),
      .victim_key_i(victim_key),
      .victim_idx_o(victim_idx)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  task automatic check_equal(string what, logic [127:0] actual, logic [127:0] expected);
    checks++;
    if (actual !== expected) begin
      $error("%s: cycle %0d: %s is 0x%0h, expected 0x%0h", Name, cycle, what, actual, expected);
      errors++;
    end
  endtask

  // Stop a hung run
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "%s: watchdog expired after %0d cycles", Name, cycle);
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // H3 as one parity per output bit over the matrix column
  function automatic bit [SketchIdxW-1:0] model_h3(bit [KeyW-1:0] key,
                                                   logic [KeyW-1:0][SketchIdxW-1:0] matrix);
    bit [SketchIdxW-1:0] hash;
    for (int out_bit = 0; out_bit < int'(SketchIdxW); out_bit++) begin
      bit parity = 1'b0;
      for (int key_bit = 0; key_bit < int'(KeyW); key_bit++) begin
        parity ^= key[key_bit] & matrix[key_bit][out_bit];
      end
      hash[out_bit] = parity;
    end
    return hash;
  endfunction

  function automatic bit [SetW-1:0] model_set_hash(bit [KeyW-1:0] key);
    bit [SetW-1:0] hash;
    for (int out_bit = 0; out_bit < int'(SetW); out_bit++) begin
      bit parity = 1'b0;
      for (int key_bit = 0; key_bit < int'(KeyW); key_bit++) begin
        parity ^= key[key_bit] & H3_SET[key_bit][out_bit];
      end
      hash[out_bit] = parity;
    end
    return hash;
  endfunction

  function automatic int unsigned model_set(bit [KeyW-1:0] key);
    return model_set_hash(key) % NumSets;
  endfunction

  // Region of 2^log2 words from the base word; sizes past 1,024 words take the whole row
  function automatic indices_t model_indices(bit [KeyW-1:0] key, tenant_cfg_t cfg);
    indices_t indices;
    int unsigned size;
    int unsigned hashes[SketchRows];
    hashes[0] = model_h3(key, H3_SKETCH0);
    hashes[1] = model_h3(key, H3_SKETCH1);
    hashes[2] = model_h3(key, H3_SKETCH2);
    hashes[3] = model_h3(key, H3_SKETCH3);
    size = 16 * (1 << ((cfg.sketch_log2_words > 10) ? 10 : cfg.sketch_log2_words));
    for (int row = 0; row < int'(SketchRows); row++) begin
      indices[row] = SketchIdxW'((cfg.sketch_base * 16 + hashes[row] % size) % 16384);
    end
    return indices;
  endfunction

  function automatic tenant_cfg_t cfg_of(int unsigned tenant);
    return (tenant < NumTenants) ? tenant_cfg[tenant] : '0;
  endfunction

  function automatic key_info_t model_key_info(slot_t slot_in,
                                               descriptor_t [NumTables-1:0] table_desc);
    key_info_t info;
    descriptor_t entry;
    bit [KeyW-1:0] key;
    key = slot_in.issue.key;
    entry = table_desc[slot_in.issue.key.table_id];
    info = '0;
    info.valid = slot_in.valid && slot_in.req_valid;
    info.slot = slot_in;
    info.set = set_t'(model_set(key));
    info.addr = addr_t'((longint'(entry.base) + longint'(slot_in.issue.key.row)) % (64'(1) << 32)) << 8;
    info.format = entry.format;
    if (!entry.enable) info.check = KH_DISABLED;
    else if (entry.owner != slot_in.issue.tenant) info.check = KH_WRONG_OWNER;
    else if (slot_in.issue.key.row >= entry.row_count) info.check = KH_ROW_RANGE;
    else info.check = KH_OK;
    info.sketch_idx = model_indices(key, cfg_of(slot_in.issue.tenant));
    return info;
  endfunction

  // Delay lines
  set_sel_t    exp_set;
  key_info_t   exp_info_1;
  key_info_t   exp_info_2;
  victim_key_t exp_victim_key;
  tenant_t     exp_victim_owner;
  victim_idx_t exp_victim;

  // Statistics
  int          stat_requests = 0;
  int          stat_maint = 0;
  int          stat_empty = 0;
  int          stat_victims = 0;
  int          stat_check           [4];
  int          stat_row_edge = 0;
  int          stat_big_region = 0;
  int          stat_region_wrap = 0;

  initial foreach (stat_check[index]) stat_check[index] = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_set = '0;
      exp_info_1 = '0;
      exp_info_2 = '0;
      exp_victim_key = '0;
      exp_victim_owner = '0;
      exp_victim = '0;
    end else begin
      // Victim: owner at V, the owner's region at V+1
      exp_victim = '0;
      exp_victim.valid = exp_victim_key.valid;
      exp_victim.mshr_id = exp_victim_key.mshr_id;
      exp_victim.owner = exp_victim_owner;
      exp_victim.sketch_idx = model_indices(exp_victim_key.key, cfg_of(exp_victim_owner));
      exp_victim_key = victim_key;
      exp_victim_owner = desc[victim_key.key.table_id].owner;

      exp_info_2 = exp_info_1;
      exp_info_1 = model_key_info(slot, desc);
      exp_set.valid = slot.valid && slot.req_valid;
      exp_set.set = set_t'(model_set(slot.issue.key));
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      check_equal("set valid in reset", set_sel.valid, 0);
      check_equal("key_info valid in reset", key_info.valid, 0);
      check_equal("slot valid in reset", key_info.slot.valid, 0);
      check_equal("victim valid in reset", victim_idx.valid, 0);
    end else begin
      check_equal("set_o.valid", set_sel.valid, exp_set.valid);
      if (exp_set.valid) check_equal("set_o.set", set_sel.set, exp_set.set);
      check_equal("key_info_o.valid", key_info.valid, exp_info_2.valid);
      check_equal("key_info_o.slot", key_info.slot, exp_info_2.slot);
      if (exp_info_2.valid) begin
        check_equal("key_info_o.set", key_info.set, exp_info_2.set);
        check_equal("key_info_o.addr", key_info.addr, exp_info_2.addr);
        check_equal("key_info_o.format", key_info.format, exp_info_2.format);
        check_equal("key_info_o.check", key_info.check, exp_info_2.check);
        check_equal("key_info_o.sketch_idx", key_info.sketch_idx, exp_info_2.sketch_idx);
        stat_check[exp_info_2.check]++;
      end
      check_equal("victim_idx_o.valid", victim_idx.valid, exp_victim.valid);
      if (exp_victim.valid) begin
        check_equal("victim_idx_o.mshr_id", victim_idx.mshr_id, exp_victim.mshr_id);
        check_equal("victim_idx_o.owner", victim_idx.owner, exp_victim.owner);
        check_equal("victim_idx_o.sketch_idx", victim_idx.sketch_idx, exp_victim.sketch_idx);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic descriptor_t random_desc();
    descriptor_t entry;
    entry.enable = $urandom_range(9) != 0;
    entry.format = format_e'($urandom_range(1));
    entry.owner  = tenant_t'($urandom_range(NumTenants - 1));
    entry.base   = $urandom;
    // Mix small, large and near-full row counts
    case ($urandom_range(
        3
    ))
      0: entry.row_count = row_count_t'($urandom_range(64));
      1: entry.row_count = row_count_t'($urandom);
      2: entry.row_count = row_count_t'(1) << RowW;
      default: entry.row_count = '0;
    endcase
    return entry;
  endfunction

  function automatic tenant_cfg_t random_cfg();
    tenant_cfg_t cfg;
    cfg = tenant_cfg_t'({$urandom, $urandom, $urandom, $urandom});
    cfg.sketch_base = sketch_word_idx_t'($urandom);
    cfg.sketch_log2_words = ($urandom_range(7) == 0) ? 4'($urandom_range(15, 11)) :
        4'($urandom_range(10));
    return cfg;
  endfunction

  function automatic slot_t random_slot(bit with_request);
    slot_t slot_value;
    descriptor_t entry;
    slot_value = slot_t'({$urandom, $urandom, $urandom});
    slot_value.valid = 1'b1;
    slot_value.req_valid = with_request;
    slot_value.maint_valid = !with_request && $urandom_range(1);
    slot_value.issue.key.table_id = table_t'($urandom);
    entry = desc[slot_value.issue.key.table_id];
    slot_value.issue.tenant = ($urandom_range(9) != 0) ? entry.owner :
        tenant_t'($urandom_range(NumTenants - 1));
    case ($urandom_range(
        4
    ))
      0: slot_value.issue.key.row = row_t'(entry.row_count);
      1: slot_value.issue.key.row = row_t'(entry.row_count - 1);
      2: slot_value.issue.key.row = row_t'($urandom_range(64));
      default: slot_value.issue.key.row = row_t'($urandom);
    endcase
    if (with_request && entry.enable && entry.owner == slot_value.issue.tenant &&
        entry.row_count != 0 && ({1'b0, slot_value.issue.key.row} == entry.row_count ||
        {1'b0, slot_value.issue.key.row} == entry.row_count - 1)) begin
      stat_row_edge++;
    end
    return slot_value;
  endfunction

  int victim_wait = 0;

  // Drive one cycle: maybe a slot, maybe a victim, maybe a configuration change
  task automatic drive_cycle(ref int slot_wait);
    tenant_cfg_t cfg;
    @(negedge clk);
    slot = slot_t'({$urandom, $urandom, $urandom});
    slot.valid = 1'b0;
    slot.req_valid = 1'b0;
    victim_key = victim_key_t'({$urandom, $urandom});
    victim_key.valid = 1'b0;

    if (slot_wait == 0 && $urandom_range(99) < 80) begin
      case ($urandom_range(
          9
      ))
        0: begin
          slot = random_slot(1'b0);
          if (slot.maint_valid) stat_maint++;
          else stat_empty++;
        end
        default: begin
          slot = random_slot(1'b1);
          stat_requests++;
          cfg = cfg_of(slot.issue.tenant);
          if (cfg.sketch_log2_words >= 10) stat_big_region++;
          if (32'(cfg.sketch_base) + (32'(1) << ((cfg.sketch_log2_words > 10) ? 10 :
              cfg.sketch_log2_words)) > SketchWords) begin
            stat_region_wrap++;
          end
        end
      endcase
      slot_wait = SlotCycles - 1;
    end else if (slot_wait > 0) begin
      slot_wait--;
    end

    if (victim_wait == 0 && $urandom_range(99) < 30) begin
      victim_key.valid = 1'b1;
      stat_victims++;
      victim_wait = SlotCycles - 1;
    end else if (victim_wait > 0) begin
      victim_wait--;
    end

    // Rewrite one descriptor or tenant now and then, as software may
    if ($urandom_range(99) < 20) desc[$urandom_range(NumTables-1)] = random_desc();
    if ($urandom_range(99) < 5) tenant_cfg[$urandom_range(NumTenants-1)] = random_cfg();
  endtask

  // Fixed keys against hand-computed addresses and checks
  task automatic directed();
    int slot_wait = 0;
    $display("%s: directed cases", Name);
    @(negedge clk);
    desc[7] = '0;
    desc[7].enable = 1'b1;
    desc[7].owner = tenant_t'(NumTenants - 1);
    desc[7].base = 32'hFFFF_FFFF;
    desc[7].row_count = 29'd100;
    desc[7].format = FMT_BF16;
    tenant_cfg[NumTenants-1].sketch_base = 10'd1023;
    tenant_cfg[NumTenants-1].sketch_log2_words = 4'd2;
    slot = '0;
    slot.valid = 1'b1;
    slot.req_valid = 1'b1;
    slot.issue.tenant = tenant_t'(NumTenants - 1);
    slot.issue.key.table_id = 6'd7;
    slot.issue.key.row = 28'd99;
    @(negedge clk);
    slot = '0;
    @(negedge clk);
    check_equal("directed address wrap", key_info.addr, 40'h00_0000_6200);
    check_equal("directed check", key_info.check, KH_OK);
    check_equal("directed format", key_info.format, FMT_BF16);
    for (int row = 0; row < int'(SketchRows); row++) begin
      check_equal("directed region",
                  key_info.sketch_idx[row] >> 4 >= 14'h3FF || key_info.sketch_idx[row] >> 4 < 14'h3,
                  1);
    end
    repeat (2) @(negedge clk);

    // Row equal to the count, then a disabled table that also has the wrong owner
    slot.valid = 1'b1;
    slot.req_valid = 1'b1;
    slot.issue.tenant = tenant_t'(NumTenants - 1);
    slot.issue.key.table_id = 6'd7;
    slot.issue.key.row = 28'd100;
    @(negedge clk);
    slot = '0;
    @(negedge clk);
    check_equal("directed row range", key_info.check, KH_ROW_RANGE);
    repeat (2) @(negedge clk);
    desc[7].enable = 1'b0;
    slot.valid = 1'b1;
    slot.req_valid = 1'b1;
    slot.issue.tenant = '0;
    slot.issue.key.table_id = 6'd7;
    @(negedge clk);
    slot = '0;
    @(negedge clk);
    check_equal("directed disabled first", key_info.check, KH_DISABLED);
    repeat (2) @(negedge clk);
  endtask

  task automatic random_traffic(int slots);
    int slot_wait = 0;
    int started = stat_requests + stat_maint + stat_empty;
    $display("%s: %0d random slots", Name, slots);
    while (stat_requests + stat_maint + stat_empty - started < slots) begin
      drive_cycle(slot_wait);
      if ((stat_requests + stat_maint + stat_empty - started) % 5000 == 0 && slot_wait ==
          SlotCycles - 1) begin
        $display("%s: %0d slots, %0d checks", Name,
                 stat_requests + stat_maint + stat_empty - started, checks);
      end
    end
    @(negedge clk);
    slot = '0;
    victim_key = '0;
    repeat (4) @(negedge clk);
  endtask

  // Reset with slots in flight, then a slot in the first cycle after it
  task automatic reset_mid_traffic();
    int slot_wait = 0;
    $display("%s: reset in mid-traffic", Name);
    repeat (50) drive_cycle(slot_wait);
    @(negedge clk);
    slot = random_slot(1'b1);
    victim_key.valid = 1'b1;
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    slot = '0;
    victim_key = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    slot = random_slot(1'b1);
    victim_key = victim_key_t'({$urandom, $urandom});
    victim_key.valid = 1'b1;
    @(negedge clk);
    slot = '0;
    victim_key = '0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    for (int table_index = 0; table_index < int'(NumTables); table_index++) begin
      desc[table_index] = random_desc();
    end
    for (int tenant = 0; tenant < int'(NumTenants); tenant++) tenant_cfg[tenant] = random_cfg();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    directed();
    random_traffic(Slots);
    reset_mid_traffic();
    random_traffic(Slots / 4);

    $display("%s: %0d requests, %0d maintenance, %0d empty slots, %0d victims", Name,
             stat_requests, stat_maint, stat_empty, stat_victims);
    $display("%s: checks OK %0d, disabled %0d, wrong owner %0d, row range %0d", Name,
             stat_check[KH_OK], stat_check[KH_DISABLED], stat_check[KH_WRONG_OWNER],
             stat_check[KH_ROW_RANGE]);
    $display("%s: %0d rows at the count edge, %0d whole-row regions, %0d wrapping regions", Name,
             stat_row_edge, stat_big_region, stat_region_wrap);
    $display("%s: %0d checks", Name, checks);

    if (stat_requests < 15000 || stat_victims < 10000 || stat_maint < 500 || stat_empty < 500 ||
        stat_check[KH_OK] < 2000 || stat_check[KH_DISABLED] < 1000 ||
        stat_check[KH_WRONG_OWNER] < 500 || stat_check[KH_ROW_RANGE] < 2000 ||
        stat_row_edge < 500 || stat_big_region < 1000 || stat_region_wrap < 1000) begin
      $error("%s: too little traffic was exercised", Name);
      errors++;
    end
    if (errors == 0) $display("%s: PASS", Name);
    else $fatal(1, "%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule
