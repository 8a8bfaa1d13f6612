// Tag pipeline unit test

module tb_tagpipe #(
    parameter bit Training = 1'b1
);
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned NumSets = 8;
  localparam int unsigned TrafficSets = 3;
  localparam int unsigned KeysPerSet = 26;
  localparam int unsigned NumKeys = TrafficSets * KeysPerSet;
  localparam int unsigned MaxOpen = 10;
  localparam int unsigned NumTrackerKeys = 8;
  localparam int unsigned RandomSlots = 40000;
  localparam int unsigned WatchdogCycles = 1000000;
  localparam string Name = Training ? "tb_tagpipe" : "tb_tagpipe_infer";

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  slot_t                            slot;
  retire_t                          retire;
  maint_step_t                      maint_step;
  set_sel_t                         set_sel;
  mshr_match_t                      mshr_match;
  wb_match_t                        wb_match;
  key_info_t                        key_info;
  descriptor_t     [ NumTables-1:0] desc;
  tenant_cfg_t     [NumTenants-1:0] tenant_cfg;
  logic            [NumTenants-1:0] wb_free;
  wb_id_t                           wb_free_id;
  mshr_id_t                         mshr_free_id;
  retire_ack_t                      retire_ack;
  mshr_cmd_t                        mshr_cmd;
  da_op_t                           da_req;
  da_op_t          [           1:0] da_ret;
  da_op_t                           da_maint;
  wb_alloc_t                        wb_alloc;
  wb_forward_t                      wb_forward;
  admit_req_t                       admit_req;
  victim_key_t                      victim_key;
  rsp_done_t                        done;
  maint_step_ack_t                  maint_ack;
  effect_t                          effect;
  logic            [NumTenants-1:0] ctr_hit;
  logic            [NumTenants-1:0] ctr_miss;
  logic            [NumTenants-1:0] ctr_decerr;

  bzt_tagpipe #(
      .NumTenants(NumTenants),
      .NumSets   (NumSets),
      .Training  (Training)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .slot_i        (slot),
      .retire_i      (retire),
      .maint_step_i  (maint_step),
      .set_i         (set_sel),
      .mshr_match_i  (mshr_match),
      .wb_match_i    (wb_match),
      .key_info_i    (key_info),
      .desc_i        (desc),
      .tenant_cfg_i  (tenant_cfg),
      .wb_free_i     (wb_free),
      .wb_free_id_i  (wb_free_id),
      .mshr_free_id_i(mshr_free_id),
      .retire_ack_o  (retire_ack),
      .mshr_cmd_o    (mshr_cmd),
      .da_req_o      (da_req),
      .da_ret_o      (da_ret),
      .da_maint_o    (da_maint),
      .wb_alloc_o    (wb_alloc),
      .wb_forward_o  (wb_forward),
      .admit_req_o   (admit_req),
      .victim_key_o  (victim_key),
      .done_o        (done),
      .maint_ack_o   (maint_ack),
      .effect_o      (effect),
      .ctr_hit_o     (ctr_hit),
      .ctr_miss_o    (ctr_miss),
      .ctr_decerr_o  (ctr_decerr)
  );

  always #5 clk = ~clk;

  // Stop a hung run
  int unsigned cycle_count = 0;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WatchdogCycles) $fatal(1, "%s: watchdog after %0d cycles", Name, cycle_count);
  end

  // ---------------------------------------------------------------------------
  // Reference model of the tag rules
  // ---------------------------------------------------------------------------

  // Way state and keys
  bit   m_valid   [NumSets][NumWays];
  bit   m_dirty   [NumSets][NumWays];
  int   m_rrpv    [NumSets][NumWays];
  bit   m_reserved[NumSets][NumWays];
  key_t m_key     [NumSets][NumWays];

  // Open MSHRs, as mshr would hold them
  typedef struct {
    bit      open;
    tenant_t tenant;
    key_t    key;
    int      set;
    bit      has_way;
    int      way;
    bit      victim_valid;
    key_t    victim_key;
    bit      has_update;
    int      born;
  } tb_mshr_t;

  tb_mshr_t mshrs[MaxMshrs];

  // Write-back entries and outstanding writes, as wbuf would hold them
  typedef struct {
    bit      busy;
    key_t    key;
    bit      superseded;
    tenant_t tenant;
    trk_id_t trk;
    int      life;
  } tb_wb_t;

  typedef struct {
    bit      busy;
    key_t    key;
    trk_id_t trk;
    int      life;
  } tb_trk_t;

  tb_wb_t  wbs              [  NumWbEntries];
  tb_trk_t trackers         [NumTrackerKeys];
  bit      wb_ok            [    NumTenants];
  bit      wb_frozen = 1'b0;
  key_t    poison_keys      [             $];

  // Key to set map, as keyhash would give it
  int      key_set          [         key_t];
  key_t    pool             [       NumKeys];

  // One slot's stimulus
  typedef struct {
    bit          req;
    bit          maint;
    tenant_t     tenant;
    key_t        key;
    opcode_e     opcode;
    rid_t        rid;
    logic        epoch;
    tag_t        tag;
    kh_check_e   check;
    addr_t       addr;
    format_e     format;
    maint_step_t step;
    bit          retire;
    int          ret_id;
    bit          admit;
    bit          changed;
    bit          fill_error;
    mshr_id_t    free_id;
  } stim_t;

  // Expected outputs of the slot at S+3
  typedef struct {
    retire_ack_t           ret_ack;
    bit                    ret_has_wb;
    mshr_cmd_t             cmd;
    da_op_t                da_req;
    da_op_t                da_ret[2];
    da_op_t                da_maint;
    wb_alloc_t             wb_alloc;
    wb_forward_t           forward;
    admit_req_t            admit;
    victim_key_t           vkey;
    rsp_done_t             done;
    maint_step_ack_t       ack;
    effect_t               effect;
    logic [NumTenants-1:0] hit;
    logic [NumTenants-1:0] miss;
    logic [NumTenants-1:0] decerr;
    decision_e             decision;
  } expect_t;

  // Statistics
  int errors = 0;
  int checks = 0;
  int slot_count = 0;
  int stat_hit = 0;
  int stat_update_hit = 0;
  int stat_reserved_hit = 0;
  int stat_merge = 0;
  int stat_miss = 0;
  int stat_wb_hit = 0;
  int stat_wb_bypass = 0;
  int stat_decerr = 0;
  int stat_poison = 0;
  int stat_no_way = 0;
  int stat_aged = 0;
  int stat_free_way = 0;
  int stat_ret[4] = '{0, 0, 0, 0};
  int stat_ret_victim = 0;
  int stat_maint_alloc = 0;
  int stat_maint_drop = 0;
  int stat_revisit = 0;
  int stat_mask_change = 0;
  int stat_outside_mask_hit = 0;
  int stat_fill_hit = 0;

  function automatic bit key_poisoned(key_t key);
    foreach (poison_keys[index]) if (poison_keys[index] == key) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int open_mshrs();
    int count = 0;
    foreach (mshrs[id]) if (mshrs[id].open) count++;
    return count;
  endfunction

  // Probe of mshr at S, closed to the MSHR retiring in the slot
  function automatic mshr_match_t probe_mshr(key_t key, int retiring);
    mshr_match_t match = '0;
    foreach (mshrs[id]) begin
      if (mshrs[id].open && mshrs[id].key == key && id != retiring) begin
        match.hit = 1'b1;
        match.mshr_id = mshr_id_t'(id);
      end
    end
    return match;
  endfunction

  // Probe of wbuf at S, before the slot's own allocation
  function automatic wb_match_t probe_wb(key_t key);
    wb_match_t match = '0;
    foreach (wbs[id]) begin
      if (wbs[id].busy && wbs[id].key == key) begin
        if (!wbs[id].superseded) begin
          match.wb_hit = 1'b1;
          match.wb_id  = wb_id_t'(id);
        end
        match.write_pending = 1'b1;
        match.write_trk = wbs[id].trk;
      end
    end
    foreach (trackers[index]) begin
      if (trackers[index].busy && trackers[index].key == key && !match.write_pending) begin
        match.write_pending = 1'b1;
        match.write_trk = trackers[index].trk;
      end
    end
    match.poisoned = key_poisoned(key);
    return match;
  endfunction

  function automatic bit wb_entry_free();
    foreach (wbs[id]) if (!wbs[id].busy) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [NumTenants-1:0] wb_free_now();
    logic [NumTenants-1:0] free_bits;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      free_bits[tenant] = wb_ok[tenant] && wb_entry_free();
    end
    return free_bits;
  endfunction

  // Offer a random free entry, as any free entry may be offered
  function automatic wb_id_t pick_wb_id();
    int free_ids[$];
    foreach (wbs[id]) if (!wbs[id].busy) free_ids.push_back(id);
    if (free_ids.size() == 0) return wb_id_t'($urandom_range(NumWbEntries - 1));
    return wb_id_t'(free_ids[$urandom_range(free_ids.size()-1)]);
  endfunction

  function automatic mshr_id_t pick_mshr_id();
    int free_ids[$];
    foreach (mshrs[id]) if (!mshrs[id].open) free_ids.push_back(id);
    return mshr_id_t'(free_ids[$urandom_range(free_ids.size()-1)]);
  endfunction

  // Add an entry and supersede older entries of the key
  function automatic void wb_take(wb_id_t id, key_t key, tenant_t tenant);
    foreach (wbs[other]) begin
      if (wbs[other].busy && wbs[other].key == key) wbs[other].superseded = 1'b1;
    end
    if (wbs[id].busy) $fatal(1, "%s: model took busy write-back entry %0d", Name, id);
    wbs[id].busy = 1'b1;
    wbs[id].key = key;
    wbs[id].superseded = 1'b0;
    wbs[id].tenant = tenant;
    wbs[id].trk = trk_id_t'($urandom_range(MaxTrackers - 1));
    wbs[id].life = 3 + $urandom_range(25);
  endfunction

  // Age entries between slots: W sent, then B
  function automatic void wb_age();
    if (wb_frozen) return;
    foreach (wbs[id]) begin
      if (wbs[id].busy && --wbs[id].life <= 0) begin
        wbs[id].busy = 1'b0;
        foreach (trackers[index]) begin
          if (!trackers[index].busy) begin
            trackers[index].busy = 1'b1;
            trackers[index].key  = wbs[id].key;
            trackers[index].trk  = wbs[id].trk;
            trackers[index].life = 2 + $urandom_range(20);
            break;
          end
        end
      end
    end
    foreach (trackers[index]) begin
      if (trackers[index].busy && --trackers[index].life <= 0) trackers[index].busy = 1'b0;
    end
  endfunction

  // Victim choice: invalid candidates first, then SRRIP with ageing
  function automatic void choose_victim(int set, tenant_t tenant, output bit has_way,
                                        output int way, output bit free_way);
    way_mask_t mask = tenant_cfg[tenant].way_mask;
    int        max_rrpv = -1;
    has_way = 1'b0;
    free_way = 1'b0;
    way = 0;
    for (int index = 0; index < NumWays; index++) begin
      if (mask[index] && !m_reserved[set][index] && !m_valid[set][index]) begin
        has_way = 1'b1;
        free_way = 1'b1;
        way = index;
        return;
      end
    end
    for (int index = 0; index < NumWays; index++) begin
      if (mask[index] && !m_reserved[set][index] && m_rrpv[set][index] > max_rrpv) begin
        max_rrpv = m_rrpv[set][index];
      end
    end
    if (max_rrpv < 0) return;
    for (int index = NumWays - 1; index >= 0; index--) begin
      if (mask[index] && !m_reserved[set][index] && m_rrpv[set][index] == max_rrpv) way = index;
    end
    if (max_rrpv < 3) stat_aged++;
    for (int index = 0; index < NumWays; index++) begin
      if (mask[index] && !m_reserved[set][index]) m_rrpv[set][index] += 3 - max_rrpv;
    end
    has_way = 1'b1;
  endfunction

  function automatic int find_way(int set, key_t key);
    for (int index = 0; index < NumWays; index++) begin
      if (m_valid[set][index] && m_key[set][index] == key) return index;
    end
    return -1;
  endfunction

  // Check the model's own invariant: a key in at most one way of a set
  function automatic void check_model_sets();
    for (int set = 0; set < NumSets; set++) begin
      for (int first = 0; first < NumWays; first++) begin
        for (int second = first + 1; second < NumWays; second++) begin
          if (m_valid[set][first] && m_valid[set][second] &&
              m_key[set][first] == m_key[set][second]) begin
            $fatal(1, "%s: model holds a key twice in set %0d", Name, set);
          end
        end
      end
    end
  endfunction

  // Whether mshr would offer this retirement now: a changed row that needs a
  // write-back entry is held until one is free for its tenant.
  function automatic bit retire_allowed(int id, bit admit, bit changed, bit fill_error);
    bit install;
    bit victim_dirty;
    if (fill_error || !changed) return 1'b1;
    install = mshrs[id].has_way && (admit || !m_valid[mshrs[id].set][mshrs[id].way]);
    victim_dirty = install && m_valid[mshrs[id].set][mshrs[id].way] &&
                   m_dirty[mshrs[id].set][mshrs[id].way];
    if ((victim_dirty || !install) && !wb_free_now() [mshrs[id].tenant]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic da_op_t make_op(da_op_e op, int set, int way, tenant_t tenant, key_t key);
    da_op_t result = '0;
    result.valid = 1'b1;
    result.op = op;
    result.set = set_t'(set);
    result.way = way_t'(way);
    result.tenant = tenant;
    result.key = key;
    return result;
  endfunction

  // Apply one slot to the model and give the expected outputs and the probes
  function automatic void model_slot(input stim_t stim, output expect_t expected,
                                     output mshr_match_t mshr_probe, output wb_match_t wb_probe);
    logic   [NumTenants-1:0] free_bits;
    wb_id_t                  free_id;
    bit                      ret_took;
    key_t                    ret_wb_key;
    int                      ret_fill_set;
    int                      ret_fill_way;
    int                      set;
    int                      way;

    expected = '{default: '0};
    free_bits = wb_free_now();
    free_id = wb_free_id;
    ret_took = 1'b0;
    ret_wb_key = '0;
    ret_fill_set = -1;
    ret_fill_way = -1;

    // Probes at S see the state before the slot
    mshr_probe = probe_mshr(stim.key, stim.retire ? stim.ret_id : -1);
    wb_probe = probe_wb(stim.key);

    // Retirement first
    if (stim.retire) begin
      // A reserved way still invalid is filled whatever the sketch decided
      tb_mshr_t entry = mshrs[stim.ret_id];
      bit install = entry.has_way && (stim.admit || !m_valid[entry.set][entry.way]);
      bit victim_dirty;
      expected.ret_ack.valid   = 1'b1;
      expected.ret_ack.mshr_id = mshr_id_t'(stim.ret_id);
      if (entry.has_way && !m_reserved[entry.set][entry.way]) begin
        $fatal(1, "%s: model retires MSHR %0d whose way is not reserved", Name, stim.ret_id);
      end
      victim_dirty = entry.has_way && m_valid[entry.set][entry.way] &&
                     m_dirty[entry.set][entry.way];
      if (stim.fill_error) begin
        expected.ret_ack.outcome = RET_ERROR;
      end else if (install && victim_dirty && !free_bits[entry.tenant]) begin
        expected.ret_ack.outcome = RET_DROP;
      end else if (install) begin
        expected.ret_ack.outcome = RET_ALLOCATE;
        if (victim_dirty) begin
          if (m_key[entry.set][entry.way] != entry.victim_key) begin
            $fatal(1, "%s: model victim key changed while reserved", Name);
          end
          ret_took = 1'b1;
          ret_wb_key = entry.victim_key;
          expected.ret_has_wb = 1'b1;
          expected.ret_ack.wb_id = free_id;
          expected.wb_alloc = '{
              valid: 1'b1,
              src: WB_SRC_DATAARR,
              tenant: entry.tenant,
              key: entry.victim_key,
              mshr_id: '0,
              wb_id: free_id
          };
          expected.da_ret[0] =
              make_op(DA_VICTIM, entry.set, entry.way, entry.tenant, entry.victim_key);
          expected.da_ret[0].wb_id = free_id;
          wb_take(free_id, entry.victim_key, entry.tenant);
          stat_ret_victim++;
        end
        expected.da_ret[1] = make_op(DA_FILL, entry.set, entry.way, entry.tenant, entry.key);
        expected.da_ret[1].mshr_id = mshr_id_t'(stim.ret_id);
        m_key[entry.set][entry.way] = entry.key;
        m_valid[entry.set][entry.way] = 1'b1;
        m_dirty[entry.set][entry.way] = stim.changed;
        m_rrpv[entry.set][entry.way] = 2;
        ret_fill_set = entry.set;
        ret_fill_way = entry.way;
      end else if (stim.changed) begin
        expected.ret_ack.outcome = RET_WRITE;
        ret_took = 1'b1;
        ret_wb_key = entry.key;
        expected.ret_has_wb = 1'b1;
        expected.ret_ack.wb_id = free_id;
        expected.wb_alloc = '{
            valid: 1'b1,
            src: WB_SRC_MSHR,
            tenant: entry.tenant,
            key: entry.key,
            mshr_id: mshr_id_t'(stim.ret_id),
            wb_id: free_id
        };
        wb_take(free_id, entry.key, entry.tenant);
      end else begin
        expected.ret_ack.outcome = RET_DROP;
      end
      if (entry.has_way) m_reserved[entry.set][entry.way] = 1'b0;
      mshrs[stim.ret_id].open = 1'b0;
      stat_ret[expected.ret_ack.outcome]++;
    end

    // Request decision
    if (stim.req) begin
      set = key_set[stim.key];
      way = find_way(set, stim.key);

      // The slot's own write-back allocation is seen by its request
      if (ret_took && ret_wb_key == stim.key) begin
        wb_probe.wb_hit = 1'b1;
        wb_probe.wb_id  = free_id;
        if (!(stim.check != KH_OK || mshr_probe.hit || wb_probe.poisoned || way >= 0)) begin
          stat_wb_bypass++;
        end
        // Put the probe back as wbuf gave it, for driving
      end

      if (stim.check != KH_OK) begin
        expected.decision = DEC_DECERR;
        expected.done = '{valid: 1'b1, rid: stim.rid, status: ST_DECERR};
        expected.cmd.valid = 1'b1;
        expected.cmd.cmd = MSHR_CMD_RELEASE;
        expected.cmd.tenant = stim.tenant;
        expected.decerr[stim.tenant] = 1'b1;
        expected.effect = '{valid: 1'b1, tenant: stim.tenant, epoch: stim.epoch, count: 1};
        stat_decerr++;
      end else if (mshr_probe.hit) begin
        expected.decision = DEC_MERGE;
        expected.cmd.valid = 1'b1;
        expected.cmd.cmd = MSHR_CMD_MERGE;
        expected.cmd.mshr_id = mshr_probe.mshr_id;
        expected.cmd.tenant = stim.tenant;
        expected.cmd.key = stim.key;
        expected.cmd.rid = stim.rid;
        expected.cmd.opcode = stim.opcode;
        expected.cmd.epoch = stim.epoch;
        if (stim.opcode == OP_UPDATE) mshrs[mshr_probe.mshr_id].has_update = 1'b1;
        stat_merge++;
      end else if (wb_probe.poisoned) begin
        expected.decision = DEC_POISON;
        expected.done = '{valid: 1'b1, rid: stim.rid, status: ST_POISON};
        expected.cmd.valid = 1'b1;
        expected.cmd.cmd = MSHR_CMD_RELEASE;
        expected.cmd.tenant = stim.tenant;
        expected.effect = '{valid: 1'b1, tenant: stim.tenant, epoch: stim.epoch, count: 1};
        stat_poison++;
      end else if (way >= 0) begin
        expected.decision = DEC_HIT;
        expected.da_req = make_op(stim.opcode == OP_UPDATE ? DA_UPDATE : DA_LOOKUP, set, way,
                                  stim.tenant, stim.key);
        expected.da_req.format = stim.format;
        expected.da_req.rid = stim.rid;
        expected.da_req.epoch = stim.epoch;
        expected.cmd.valid = 1'b1;
        expected.cmd.cmd = MSHR_CMD_RELEASE;
        expected.cmd.tenant = stim.tenant;
        expected.hit[stim.tenant] = 1'b1;
        m_rrpv[set][way] = 0;
        if (stim.opcode == OP_UPDATE) begin
          m_dirty[set][way] = 1'b1;
          stat_update_hit++;
        end
        if (m_reserved[set][way]) stat_reserved_hit++;
        if (set == ret_fill_set && way == ret_fill_way) stat_fill_hit++;
        if (!tenant_cfg[stim.tenant].way_mask[way]) stat_outside_mask_hit++;
        stat_hit++;
      end else begin
        bit has_way;
        bit free_way;
        int victim;
        expected.decision = wb_probe.wb_hit ? DEC_WB_HIT : DEC_MISS;
        choose_victim(set, stim.tenant, has_way, victim, free_way);
        expected.cmd.valid = 1'b1;
        expected.cmd.cmd = MSHR_CMD_ALLOC;
        expected.cmd.mshr_id = stim.free_id;
        expected.cmd.tenant = stim.tenant;
        expected.cmd.key = stim.key;
        expected.cmd.addr = stim.addr;
        expected.cmd.format = stim.format;
        expected.cmd.set = set_t'(set);
        expected.cmd.has_way = has_way;
        expected.cmd.way = way_t'(victim);
        expected.cmd.victim_valid = has_way && m_valid[set][victim];
        expected.cmd.victim_key = m_key[set][victim];
        expected.cmd.from_wb = wb_probe.wb_hit;
        expected.cmd.wb_id = wb_probe.wb_id;
        expected.cmd.wait_write = wb_probe.write_pending;
        expected.cmd.wait_trk = wb_probe.write_trk;
        expected.cmd.rid = stim.rid;
        expected.cmd.opcode = stim.opcode;
        expected.cmd.epoch = stim.epoch;
        expected.miss[stim.tenant] = 1'b1;
        expected.admit = '{
            valid: 1'b1,
            mshr_id: stim.free_id,
            tenant: stim.tenant,
            free_way: free_way,
            has_victim: expected.cmd.victim_valid
        };
        expected.vkey = '{
            valid: expected.cmd.victim_valid,
            mshr_id: stim.free_id,
            key: m_key[set][victim]
        };
        if (wb_probe.wb_hit) begin
          expected.forward = '{valid: 1'b1, wb_id: wb_probe.wb_id, mshr_id: stim.free_id};
          stat_wb_hit++;
        end else begin
          stat_miss++;
        end
        if (has_way) m_reserved[set][victim] = 1'b1;
        else stat_no_way++;
        if (free_way) stat_free_way++;
        mshrs[stim.free_id] = '{
            open: 1'b1,
            tenant: stim.tenant,
            key: stim.key,
            set: set,
            has_way: has_way,
            way: victim,
            victim_valid: expected.cmd.victim_valid,
            victim_key: m_key[set][victim],
            has_update: stim.opcode == OP_UPDATE,
            born: slot_count
        };
      end
    end

    // Maintenance step
    if (stim.maint) begin
      bit      in_scope         [NumWays];
      int      dirty_count = 0;
      int      first_dirty = -1;
      bit      took = 1'b0;
      tenant_t owner;
      set = stim.step.set;
      for (int index = 0; index < NumWays; index++) begin
        table_t table_id = m_key[set][index].table_id;
        case (stim.step.scope)
          SCOPE_TABLE: in_scope[index] = table_id == stim.step.table_id;
          SCOPE_TENANT: in_scope[index] = desc[table_id].owner == stim.step.tenant;
          default: in_scope[index] = 1'b1;
        endcase
        in_scope[index] &= m_valid[set][index];
        if (in_scope[index] && m_dirty[set][index]) begin
          dirty_count++;
          if (first_dirty < 0) first_dirty = index;
        end
      end
      if (first_dirty >= 0) begin
        owner = desc[m_key[set][first_dirty].table_id].owner;
        if (free_bits[owner] && !ret_took) begin
          took = 1'b1;
          expected.wb_alloc = '{
              valid: 1'b1,
              src: WB_SRC_DATAARR,
              tenant: owner,
              key: m_key[set][first_dirty],
              mshr_id: '0,
              wb_id: free_id
          };
          expected.da_maint = make_op(DA_VICTIM, set, first_dirty, owner, m_key[set][first_dirty]);
          expected.da_maint.wb_id = free_id;
          wb_take(free_id, m_key[set][first_dirty], owner);
          m_dirty[set][first_dirty] = 1'b0;
          if (stim.step.op == MAINT_INVALIDATE) m_valid[set][first_dirty] = 1'b0;
          stat_maint_alloc++;
        end
      end
      if (stim.step.op == MAINT_INVALIDATE) begin
        for (int index = 0; index < NumWays; index++) begin
          if (in_scope[index] && !m_dirty[set][index] && m_valid[set][index]) begin
            m_valid[set][index] = 1'b0;
            stat_maint_drop++;
          end
        end
      end
      expected.ack = '{valid: 1'b1, revisit: (dirty_count - int'(took)) > 0};
      if (expected.ack.revisit) stat_revisit++;
    end

    check_model_sets();
  endfunction

  function automatic void model_reset();
    for (int set = 0; set < NumSets; set++) begin
      for (int index = 0; index < NumWays; index++) begin
        m_valid[set][index] = 1'b0;
        m_dirty[set][index] = 1'b0;
        m_reserved[set][index] = 1'b0;
        m_rrpv[set][index] = 0;
        m_key[set][index] = '0;
      end
    end
    foreach (mshrs[id]) mshrs[id].open = 1'b0;
    foreach (wbs[id]) wbs[id].busy = 1'b0;
    foreach (trackers[index]) trackers[index].busy = 1'b0;
    poison_keys.delete();
    for (int tenant = 0; tenant < NumTenants; tenant++) tenant_cfg[tenant].way_mask = 16'hFFFF;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  function automatic void fail(string what);
    errors++;
    $error("%s: slot %0d cycle %0d: %s", Name, slot_count, cycle_count, what);
  endfunction

  function automatic void check_op(string name, da_op_t got, da_op_t want);
    checks++;
    if (got.valid !== want.valid) begin
      fail($sformatf("%s valid %b expected %b", name, got.valid, want.valid));
      return;
    end
    if (!want.valid) return;
    if (got.op !== want.op || got.set !== want.set || got.way !== want.way ||
        got.tenant !== want.tenant || got.key !== want.key) begin
      fail($sformatf(
           "%s op %s set %0d way %0d tenant %0d key %h, expected %s %0d %0d %0d %h",
           name,
           got.op.name(),
           got.set,
           got.way,
           got.tenant,
           got.key,
           want.op.name(),
           want.set,
           want.way,
           want.tenant,
           want.key
           ));
    end
    case (want.op)
      DA_LOOKUP, DA_UPDATE: begin
        if (got.rid !== want.rid || got.format !== want.format || got.epoch !== want.epoch) begin
          fail($sformatf(
               "%s rid %0d format %0d epoch %0d, expected %0d %0d %0d",
               name,
               got.rid,
               got.format,
               got.epoch,
               want.rid,
               want.format,
               want.epoch
               ));
        end
      end
      DA_FILL:   if (got.mshr_id !== want.mshr_id) fail($sformatf("%s mshr_id", name));
      DA_VICTIM: if (got.wb_id !== want.wb_id) fail($sformatf("%s wb_id", name));
      default:   ;
    endcase
  endfunction

  function automatic void check_cmd(mshr_cmd_t got, mshr_cmd_t want);
    checks++;
    if (got.valid !== want.valid) begin
      fail($sformatf("mshr_cmd valid %b expected %b", got.valid, want.valid));
      return;
    end
    if (!want.valid) return;
    if (got.cmd !== want.cmd || got.tenant !== want.tenant) begin
      fail($sformatf(
           "mshr_cmd %s tenant %0d, expected %s %0d",
           got.cmd.name(),
           got.tenant,
           want.cmd.name(),
           want.tenant
           ));
      return;
    end
    if (want.cmd == MSHR_CMD_RELEASE) return;
    if (got.mshr_id !== want.mshr_id || got.key !== want.key || got.rid !== want.rid ||
        got.opcode !== want.opcode || got.epoch !== want.epoch) begin
      fail($sformatf(
           "mshr_cmd %s mshr %0d key %h rid %0d opcode %0d epoch %0d, expected %0d %h %0d %0d %0d",
           got.cmd.name(),
           got.mshr_id,
           got.key,
           got.rid,
           got.opcode,
           got.epoch,
           want.mshr_id,
           want.key,
           want.rid,
           want.opcode,
           want.epoch
           ));
    end
    if (want.cmd == MSHR_CMD_MERGE) return;
    if (got.addr !== want.addr || got.format !== want.format || got.set !== want.set) begin
      fail("mshr_cmd address, format or set");
    end
    if (got.has_way !== want.has_way || (want.has_way && got.way !== want.way)) begin
      fail($sformatf(
           "mshr_cmd has_way %b way %0d, expected %b %0d",
           got.has_way,
           got.way,
           want.has_way,
           want.way
           ));
    end
    if (got.victim_valid !== want.victim_valid ||
        (want.victim_valid && got.victim_key !== want.victim_key)) begin
      fail($sformatf(
           "mshr_cmd victim %b %h, expected %b %h",
           got.victim_valid,
           got.victim_key,
           want.victim_valid,
           want.victim_key
           ));
    end
    if (got.from_wb !== want.from_wb || (want.from_wb && got.wb_id !== want.wb_id)) begin
      fail($sformatf(
           "mshr_cmd from_wb %b wb_id %0d, expected %b %0d",
           got.from_wb,
           got.wb_id,
           want.from_wb,
           want.wb_id
           ));
    end
    if (got.wait_write !== want.wait_write ||
        (want.wait_write && got.wait_trk !== want.wait_trk)) begin
      fail("mshr_cmd write dependency");
    end
  endfunction

  function automatic void check_outputs(expect_t want);
    check_op("da_req", da_req, want.da_req);
    check_op("da_ret[0]", da_ret[0], want.da_ret[0]);
    check_op("da_ret[1]", da_ret[1], want.da_ret[1]);
    check_op("da_maint", da_maint, want.da_maint);
    check_cmd(mshr_cmd, want.cmd);

    checks++;
    if (retire_ack.valid !== want.ret_ack.valid ||
        (want.ret_ack.valid && (retire_ack.mshr_id !== want.ret_ack.mshr_id ||
                                retire_ack.outcome !== want.ret_ack.outcome ||
                                (want.ret_has_wb && retire_ack.wb_id !== want.ret_ack.wb_id)))) begin
      fail($sformatf(
           "retire_ack %b mshr %0d %s wb %0d, expected %b %0d %s %0d",
           retire_ack.valid,
           retire_ack.mshr_id,
           retire_ack.outcome.name(),
           retire_ack.wb_id,
           want.ret_ack.valid,
           want.ret_ack.mshr_id,
           want.ret_ack.outcome.name(),
           want.ret_ack.wb_id
           ));
    end

    checks++;
    if (wb_alloc.valid !== want.wb_alloc.valid ||
        (want.wb_alloc.valid && (wb_alloc.src !== want.wb_alloc.src ||
                                 wb_alloc.tenant !== want.wb_alloc.tenant ||
                                 wb_alloc.key !== want.wb_alloc.key ||
                                 wb_alloc.wb_id !== want.wb_alloc.wb_id ||
                                 (want.wb_alloc.src == WB_SRC_MSHR &&
                                  wb_alloc.mshr_id !== want.wb_alloc.mshr_id)))) begin
      fail($sformatf(
           "wb_alloc %b src %0d tenant %0d key %h id %0d, expected %b %0d %0d %h %0d",
           wb_alloc.valid,
           wb_alloc.src,
           wb_alloc.tenant,
           wb_alloc.key,
           wb_alloc.wb_id,
           want.wb_alloc.valid,
           want.wb_alloc.src,
           want.wb_alloc.tenant,
           want.wb_alloc.key,
           want.wb_alloc.wb_id
           ));
    end

    checks++;
    if (wb_forward.valid !== want.forward.valid ||
        (want.forward.valid && (wb_forward.wb_id !== want.forward.wb_id ||
                                wb_forward.mshr_id !== want.forward.mshr_id))) begin
      fail("wb_forward");
    end

    checks++;
    if (admit_req.valid !== want.admit.valid ||
        (want.admit.valid && admit_req !== want.admit)) begin
      fail($sformatf("admit_req %p expected %p", admit_req, want.admit));
    end

    checks++;
    if (victim_key.valid !== want.vkey.valid || (want.vkey.valid && victim_key !== want.vkey)) begin
      fail($sformatf("victim_key %p expected %p", victim_key, want.vkey));
    end

    checks++;
    if (done.valid !== want.done.valid || (want.done.valid && done !== want.done)) begin
      fail($sformatf("done %p expected %p", done, want.done));
    end

    checks++;
    if (maint_ack.valid !== want.ack.valid || (want.ack.valid && maint_ack !== want.ack)) begin
      fail($sformatf("maint_ack %p expected %p", maint_ack, want.ack));
    end

    checks++;
    if (effect.valid !== want.effect.valid || (want.effect.valid && effect !== want.effect)) begin
      fail($sformatf("effect %p expected %p", effect, want.effect));
    end

    checks++;
    if (ctr_hit !== want.hit || ctr_miss !== want.miss || ctr_decerr !== want.decerr) begin
      fail($sformatf(
           "counters hit %b miss %b decerr %b, expected %b %b %b",
           ctr_hit,
           ctr_miss,
           ctr_decerr,
           want.hit,
           want.miss,
           want.decerr
           ));
    end

    // Allocate only inside the mask, and only into a way not reserved
    if (mshr_cmd.valid === 1'b1 && mshr_cmd.cmd == MSHR_CMD_ALLOC && mshr_cmd.has_way === 1'b1 &&
        !tenant_cfg[mshr_cmd.tenant].way_mask[mshr_cmd.way]) begin
      fail($sformatf(
           "allocation into way %0d outside the mask of tenant %0d", mshr_cmd.way, mshr_cmd.tenant
           ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------

  expect_t   idle_expect;

  // Kept between model_slot and driving: the probe as wbuf gives it, and
  // the retiring MSHR as mshr holds it
  wb_match_t probe_wb_saved;
  tb_mshr_t  mshrs_saved;

  // Fill link inputs with noise outside their cycle
  function automatic void drive_noise();
    slot = '0;
    slot.issue = issue_t'({$urandom, $urandom});
    set_sel = '0;
    set_sel.set = set_t'($urandom);
    key_info = key_info_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    key_info.valid = 1'b0;
    mshr_match = mshr_match_t'($urandom);
    wb_match = wb_match_t'($urandom);
    retire = retire_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    maint_step = maint_step_t'($urandom);
    mshr_free_id = mshr_id_t'($urandom);
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // Run one slot with the given stimulus, then leave gap idle cycles
  task automatic run_slot(stim_t stim, int gap, output expect_t expected);
    mshr_match_t mshr_probe;
    wb_match_t   wb_probe;

    // Offer the write-back entries as they are before the slot
    wb_free = wb_free_now();
    wb_free_id = pick_wb_id();
    model_slot(stim, expected, mshr_probe, wb_probe);
    wb_probe = probe_wb_saved;

    // S: slot, retirement and walk step
    drive_noise();
    slot.valid = 1'b1;
    slot.req_valid = stim.req;
    slot.maint_valid = stim.maint;
    slot.issue = '{
        tenant: stim.tenant,
        key: stim.key,
        tag: stim.tag,
        opcode: stim.opcode,
        rid: stim.rid,
        epoch: stim.epoch
    };
    retire.valid = stim.retire;
    if (stim.retire) begin
      tb_mshr_t entry = mshrs_saved;
      retire.mshr_id = mshr_id_t'(stim.ret_id);
      retire.tenant = entry.tenant;
      retire.key = entry.key;
      retire.addr = addr_t'({entry.key, 8'h00});
      retire.set = set_t'(entry.set);
      retire.has_way = entry.has_way;
      retire.way = way_t'(entry.way);
      retire.victim_valid = entry.victim_valid;
      retire.victim_key = entry.victim_key;
      retire.admit = stim.admit;
      retire.changed = stim.changed;
      retire.fill_error = stim.fill_error;
    end
    maint_step = stim.step;
    check_outputs(idle_expect);
    next_cycle();

    // S+1: set and probes
    drive_noise();
    maint_step = stim.step;
    set_sel.valid = stim.req;
    set_sel.set = set_t'(key_set.exists(stim.key) ? key_set[stim.key] : 0);
    mshr_match = mshr_probe;
    wb_match = wb_probe;
    check_outputs(idle_expect);
    next_cycle();

    // S+2: key info
    drive_noise();
    maint_step = stim.step;
    mshr_free_id = stim.free_id;
    key_info.valid = stim.req;
    key_info.slot = '{
        valid: 1'b1,
        req_valid: stim.req,
        maint_valid: stim.maint,
        issue: '{
            tenant: stim.tenant,
            key: stim.key,
            tag: stim.tag,
            opcode: stim.opcode,
            rid: stim.rid,
            epoch: stim.epoch
        }
    };
    key_info.set = set_sel.set;
    key_info.set = set_t'(key_set.exists(stim.key) ? key_set[stim.key] : 0);
    key_info.addr = stim.addr;
    key_info.format = stim.format;
    key_info.check = stim.check;
    check_outputs(idle_expect);
    next_cycle();

    // S+3: outputs
    drive_noise();
    check_outputs(expected);
    next_cycle();
    slot_count++;

    for (int index = 0; index < gap; index++) begin
      drive_noise();
      check_outputs(idle_expect);
      next_cycle();
    end
  endtask

  task automatic slot_with(stim_t stim, int gap, output expect_t expected);
    probe_wb_saved = probe_wb(stim.key);
    if (stim.retire) mshrs_saved = mshrs[stim.ret_id];
    run_slot(stim, gap, expected);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  function automatic stim_t empty_stim();
    stim_t stim = '{default: '0};
    stim.free_id = pick_mshr_id();
    stim.step = '{op: MAINT_FLUSH, scope: SCOPE_ALL, table_id: '0, tenant: '0, set: '0};
    stim.key = pool[0];
    stim.ret_id = -1;
    return stim;
  endfunction

  function automatic void add_request(inout stim_t stim, input key_t key, input opcode_e opcode);
    stim.req = 1'b1;
    stim.key = key;
    stim.tenant = desc[key.table_id].owner;
    stim.opcode = Training ? opcode : OP_LOOKUP;
    stim.rid = rid_t'($urandom);
    stim.epoch = 1'($urandom);
    stim.tag = tag_t'($urandom);
    stim.check = KH_OK;
    stim.addr = addr_t'({$urandom, $urandom});
    stim.format = format_e'($urandom_range(1));
  endfunction

  function automatic void add_retire(inout stim_t stim, input int id, input bit admit,
                                     input bit changed, input bit fill_error);
    stim.retire = 1'b1;
    stim.ret_id = id;
    stim.admit = admit;
    stim.changed = Training ? changed : 1'b0;
    stim.fill_error = fill_error;
  endfunction

  function automatic int mshr_of(key_t key);
    foreach (mshrs[id]) if (mshrs[id].open && mshrs[id].key == key) return id;
    return -1;
  endfunction

  task automatic request(key_t key, opcode_e opcode, output expect_t expected);
    stim_t stim = empty_stim();
    add_request(stim, key, opcode);
    slot_with(stim, 0, expected);
  endtask

  task automatic retire_key(key_t key, bit admit, bit changed, output expect_t expected);
    stim_t stim = empty_stim();
    int    id = mshr_of(key);
    if (id < 0) $fatal(1, "%s: no open MSHR for directed key %h", Name, key);
    add_retire(stim, id, admit, changed, 1'b0);
    slot_with(stim, 0, expected);
  endtask

  task automatic maint(maint_op_e op, maint_scope_e scope, table_t table_id, tenant_t tenant,
                       int set, output expect_t expected);
    stim_t stim = empty_stim();
    stim.maint = 1'b1;
    stim.step  = '{op: op, scope: scope, table_id: table_id, tenant: tenant, set: set_t'(set)};
    slot_with(stim, 0, expected);
  endtask

  function automatic void expect_that(bit condition, string what);
    checks++;
    if (!condition) fail($sformatf("directed: %s", what));
  endfunction

  // Bring a key into a way: miss, then admitted retirement
  task automatic install(key_t key, bit dirty, output int way);
    expect_t expected;
    request(key, dirty ? OP_UPDATE : OP_LOOKUP, expected);
    expect_that(expected.cmd.cmd == MSHR_CMD_ALLOC && expected.cmd.has_way, "install misses");
    retire_key(key, 1'b1, dirty, expected);
    expect_that(expected.ret_ack.outcome == RET_ALLOCATE, "install allocates");
    way = find_way(key_set[key], key);
  endtask

  function automatic key_t directed_key(int table_id, int row, int set, tenant_t owner);
    key_t key;
    key.table_id = table_t'(table_id);
    key.row = row_t'(row);
    key_set[key] = set;
    desc[table_id].owner = owner;
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // An update hits a reserved victim just before its MSHR retires
  task automatic case_update_reserved_victim();
    localparam int Set = 5;
    expect_t expected;
    key_t    key_a = directed_key(40, 1, Set, 0);
    key_t    key_b = directed_key(40, 2, Set, 0);
    key_t    key_c = directed_key(40, 3, Set, 0);
    key_t    key_d = directed_key(40, 4, Set, 0);
    int      way_a;
    int      way_b;

    $display("%s: directed update of a reserved victim before its retirement", Name);
    tenant_cfg[0].way_mask = 16'h0003;
    install(key_a, 1'b0, way_a);
    install(key_b, 1'b0, way_b);

    // Miss on C reserves A, then an update hits A in the next slot
    request(key_c, OP_LOOKUP, expected);
    expect_that(
        expected.cmd.has_way && expected.cmd.way == way_t'(way_a) &&
                expected.cmd.victim_key == key_a,
        "C takes A as victim");
    request(key_a, OP_UPDATE, expected);
    expect_that(
        expected.decision == DEC_HIT && m_reserved[Set][way_a] &&
                expected.da_req.op == (Training ? DA_UPDATE : DA_LOOKUP),
        "update hits the reserved victim");

    // The retirement in the next slot evicts A dirty: victim read, then fill
    retire_key(key_c, 1'b1, 1'b0, expected);
    if (Training) begin
      expect_that(
          expected.ret_ack.outcome == RET_ALLOCATE && expected.da_ret[0].valid &&
                  expected.da_ret[0].op == DA_VICTIM && expected.da_ret[0].key == key_a &&
                  expected.da_ret[1].op == DA_FILL && expected.wb_alloc.valid,
          "retirement writes back the updated victim before its fill");
    end

    // A now comes from its write-back entry and replaces clean B
    request(key_a, OP_LOOKUP, expected);
    expect_that(expected.decision == (Training ? DEC_WB_HIT : DEC_MISS),
                "A is forwarded from its write-back entry");
    retire_key(key_a, 1'b1, 1'b0, expected);

    // Same slot: the retirement evicts dirty C while a lookup of C arrives
    request(key_c, OP_UPDATE, expected);
    request(key_a, OP_UPDATE, expected);
    request(key_d, OP_LOOKUP, expected);
    expect_that(expected.cmd.victim_key == key_c, "D takes C as victim");
    begin
      stim_t stim = empty_stim();
      add_request(stim, key_c, OP_LOOKUP);
      add_retire(stim, mshr_of(key_d), 1'b1, 1'b0, 1'b0);
      slot_with(stim, 0, expected);
      if (Training) begin
        expect_that(
            expected.da_ret[0].op == DA_VICTIM && expected.decision == DEC_WB_HIT &&
                    expected.cmd.wb_id == expected.wb_alloc.wb_id,
            "a lookup in the evicting slot takes the new write-back entry");
      end
    end
    retire_key(key_c, 1'b1, 1'b0, expected);
    tenant_cfg[0].way_mask = 16'hFFFF;
  endtask

  // A mask shrinks while dirty rows live in the removed ways
  task automatic case_mask_shrink();
    localparam int Set = 6;
    expect_t expected;
    key_t    keys     [NumWays];
    key_t    extra    [      4];
    int      way;
    int      steps;

    $display("%s: directed way mask shrink under dirty rows", Name);
    tenant_cfg[1].way_mask = 16'hFFFF;
    for (int index = 0; index < NumWays; index++) begin
      keys[index] = directed_key(41, index, Set, 1);
      install(keys[index], index >= 8, way);
      expect_that(way == index, "rows fill ways in order");
    end
    tenant_cfg[1].way_mask = 16'h00FF;
    stat_mask_change++;

    // Rows in removed ways still hit, and updates keep them dirty
    for (int index = 8; index < NumWays; index++) begin
      request(keys[index], index[0] ? OP_UPDATE : OP_LOOKUP, expected);
      expect_that(expected.decision == DEC_HIT && expected.da_req.way == way_t'(index),
                  "a row in a removed way hits");
    end

    // New rows go only to the remaining ways
    for (int index = 0; index < 4; index++) begin
      extra[index] = directed_key(42, index, Set, 1);
      request(extra[index], OP_LOOKUP, expected);
      expect_that(expected.cmd.has_way && expected.cmd.way < 8, "miss allocates inside the mask");
      retire_key(extra[index], 1'b1, 1'b0, expected);
    end

    // A tenant flush writes back every dirty row, the removed ways included
    steps = 0;
    do begin
      maint(MAINT_FLUSH, SCOPE_TENANT, '0, 1, Set, expected);
      steps++;
    end while (expected.ack.revisit && steps < 40);
    expect_that(steps == (Training ? 8 : 1), "flush visits the set once per dirty row");
    for (int index = 8; index < NumWays; index++) begin
      expect_that(m_valid[Set][index] && !m_dirty[Set][index], "flushed rows stay clean");
    end
    tenant_cfg[1].way_mask = 16'hFFFF;
  endtask

  // Invalidate drops a reserved way, whose reservation stays
  task automatic case_invalidate_reserved();
    localparam int Set = 7;
    expect_t expected;
    key_t    key_p = directed_key(43, 1, Set, 2);
    key_t    key_q = directed_key(43, 2, Set, 2);
    key_t    key_r = directed_key(44, 3, Set, 2);
    key_t    key_s = directed_key(45, 4, Set, 2);
    int      way;

    $display("%s: directed invalidate of a reserved way", Name);
    tenant_cfg[2].way_mask = 16'h0001;
    install(key_p, 1'b0, way);
    request(key_q, OP_LOOKUP, expected);
    expect_that(expected.cmd.victim_valid && expected.cmd.way == 0, "Q reserves P's way");

    maint(MAINT_INVALIDATE, SCOPE_ALL, '0, '0, Set, expected);
    expect_that(!m_valid[Set][0] && m_reserved[Set][0], "P dropped, reservation kept");

    // The reserved way is not chosen again
    request(key_r, OP_LOOKUP, expected);
    expect_that(expected.cmd.valid && !expected.cmd.has_way,
                "no way while the only one is reserved");

    // Q fills the invalid way without a victim read
    retire_key(key_q, 1'b1, 1'b0, expected);
    expect_that(expected.ret_ack.outcome == RET_ALLOCATE && !expected.da_ret[0].valid,
                "fill without a victim read");
    retire_key(key_r, 1'b1, 1'b0, expected);
    expect_that(expected.ret_ack.outcome == RET_DROP, "no way, no allocation");

    // A dirty reserved way is written back and dropped
    request(key_q, OP_UPDATE, expected);
    request(key_s, OP_LOOKUP, expected);
    expect_that(expected.cmd.victim_key == key_q, "S reserves dirty Q");
    wb_ok[2] = 1'b1;
    maint(MAINT_INVALIDATE, SCOPE_TABLE, 43, '0, Set, expected);
    expect_that((expected.da_maint.valid == Training) && !m_valid[Set][0] && m_reserved[Set][0],
                "dirty reserved Q written back and dropped");
    retire_key(key_s, 1'b1, 1'b0, expected);
    expect_that(expected.ret_ack.outcome == RET_ALLOCATE && !expected.da_ret[0].valid,
                "S fills the dropped way");
    tenant_cfg[2].way_mask = 16'hFFFF;
  endtask

  // A dirty victim finds no write-back entry
  task automatic case_dirty_victim_no_entry();
    localparam int Set = 4;
    expect_t expected;
    key_t    keys     [6];
    int      way;

    $display("%s: directed dirty victim without a write-back entry", Name);
    for (int index = 0; index < 6; index++) keys[index] = directed_key(46, index, Set, 3);
    tenant_cfg[3].way_mask = 16'h0001;
    install(keys[0], 1'b1, way);
    expect_that(m_dirty[Set][0] == Training, "K0 resident dirty");

    // Clean row: no allocation, reservation cleared
    request(keys[1], OP_LOOKUP, expected);
    wb_ok[3] = 1'b0;
    retire_key(keys[1], 1'b1, 1'b0, expected);
    if (Training) begin
      expect_that(
          expected.ret_ack.outcome == RET_DROP && !expected.wb_alloc.valid &&
                  !expected.da_ret[1].valid && !m_reserved[Set][0],
          "clean row dropped, reservation cleared");
    end

    // Changed row: held by mshr until an entry is free, then it evicts
    request(keys[2], OP_UPDATE, expected);
    expect_that(expected.cmd.has_way, "way free again");
    if (Training) begin
      expect_that(!retire_allowed(mshr_of(keys[2]), 1'b1, 1'b1, 1'b0),
                  "changed row waits for an entry");
    end
    wb_ok[3] = 1'b1;
    retire_key(keys[2], 1'b1, 1'b1, expected);
    expect_that(expected.ret_ack.outcome == RET_ALLOCATE, "changed row allocates");
    if (Training) begin
      expect_that(
          expected.da_ret[0].op == DA_VICTIM && expected.da_ret[0].key == keys[0] &&
                  m_dirty[Set][0],
          "K0 evicted, K2 resident dirty");
    end

    // Changed row not admitted goes to a write-back entry from its buffer
    request(keys[3], OP_UPDATE, expected);
    retire_key(keys[3], 1'b0, 1'b1, expected);
    if (Training) begin
      expect_that(expected.ret_ack.outcome == RET_WRITE && expected.wb_alloc.src == WB_SRC_MSHR,
                  "changed row written, not placed");
    end
    tenant_cfg[3].way_mask = 16'hFFFF;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  function automatic way_mask_t random_mask();
    case ($urandom_range(
        7
    ))
      0: return 16'hFFFF;
      1: return 16'h00FF;
      2: return 16'hFF00;
      3: return 16'h000F;
      4: return 16'h0000;
      default: return way_mask_t'($urandom);
    endcase
  endfunction

  // Favour keys of open MSHRs and their victims, so that requests meet them
  function automatic key_t random_key();
    key_t open_keys[$];
    key_t victim_keys[$];
    int pick = $urandom_range(99);
    foreach (mshrs[id]) begin
      if (mshrs[id].open) begin
        open_keys.push_back(mshrs[id].key);
        if (mshrs[id].victim_valid) victim_keys.push_back(mshrs[id].victim_key);
      end
    end
    if (pick < 20 && open_keys.size() > 0) return open_keys[$urandom_range(open_keys.size()-1)];
    if (pick < 30 && victim_keys.size() > 0) begin
      return victim_keys[$urandom_range(victim_keys.size()-1)];
    end
    return pool[$urandom_range(NumKeys-1)];
  endfunction

  function automatic stim_t random_stim();
    stim_t stim = empty_stim();
    int    eligible[$];
    int    kind = $urandom_range(99);

    // Retirement of a random filled MSHR
    foreach (mshrs[id])
    if (mshrs[id].open && slot_count - mshrs[id].born >= 2) eligible.push_back(id);
    if (eligible.size() > 0 && $urandom_range(99) < 55) begin
      int id = eligible[$urandom_range(eligible.size()-1)];
      bit fill_error = $urandom_range(99) < 6;
      bit admit = 1'($urandom_range(1));
      bit changed = !fill_error && mshrs[id].has_update && ($urandom_range(99) < 85);
      if (retire_allowed(id, admit, changed, fill_error)) begin
        add_retire(stim, id, admit, changed, fill_error);
      end
    end

    // Request, walk step or neither
    if (kind < 72 && open_mshrs() < MaxOpen) begin
      add_request(stim, random_key(), $urandom_range(99) < 40 ? OP_UPDATE : OP_LOOKUP);
      if ($urandom_range(99) < 4) begin
        stim.check  = kh_check_e'($urandom_range(1, 3));
        stim.tenant = tenant_t'($urandom_range(NumTenants - 1));
      end
    end else if (kind < 86) begin
      stim.maint = 1'b1;
      stim.step = '{
          op: $urandom_range(99) < 50 ? MAINT_FLUSH : MAINT_INVALIDATE,
          scope: maint_scope_e'($urandom_range(2)),
          table_id: table_t'($urandom_range(7)),
          tenant: tenant_t'($urandom_range(NumTenants - 1)),
          set: set_t'($urandom_range(NumSets - 1))
      };
      if (stim.step.scope == SCOPE_ALL && $urandom_range(99) < 70) stim.step.op = MAINT_FLUSH;
    end
    return stim;
  endfunction

  // Change configuration between slots, as software may
  function automatic void random_config();
    if ($urandom_range(99) < 3) begin
      tenant_cfg[$urandom_range(NumTenants-1)].way_mask = random_mask();
      stat_mask_change++;
    end
    if ($urandom_range(999) < 5) begin
      desc[$urandom_range(7)].owner = tenant_t'($urandom_range(NumTenants - 1));
    end
    if ($urandom_range(99) < 5) begin
      wb_ok[$urandom_range(NumTenants-1)] = $urandom_range(99) < 75;
    end
    // Poison keys come from the write-back buffer, which the inference build
    // does not have, so its core ties the probe to zero
    if (Training && ($urandom_range(999) < 5)) begin
      poison_keys.delete();
      if ($urandom_range(99) < 70) begin
        poison_keys.push_back(pool[$urandom_range(NumKeys-1)]);
        poison_keys.push_back(pool[$urandom_range(NumKeys-1)]);
      end
    end
  endfunction

  task automatic random_traffic(int slots);
    expect_t expected;
    for (int index = 0; index < slots; index++) begin
      random_config();
      wb_age();
      slot_with(random_stim(), $urandom_range(99) < 60 ? 0 : $urandom_range(1, 4), expected);
      if (slot_count % 2000 == 0) begin
        $display("%s: %0d slots, %0d checks, %0d errors, hits %0d merges %0d misses %0d", Name,
                 slot_count, checks, errors, stat_hit, stat_merge, stat_miss);
      end
    end
  endtask

  // Reset in the middle of a slot, then a slot in the first cycle after it
  task automatic reset_mid_slot();
    expect_t expected;
    stim_t   stim;
    $display("%s: reset in mid-traffic", Name);
    drive_noise();
    slot.valid = 1'b1;
    slot.req_valid = 1'b1;
    slot.maint_valid = 1'b0;
    slot.issue.key = pool[0];
    retire.valid = 1'b0;
    next_cycle();
    drive_noise();
    set_sel.valid = 1'b1;
    rst_n = 1'b0;
    for (int index = 0; index < 3; index++) begin
      next_cycle();
      drive_noise();
      check_outputs(idle_expect);
    end
    model_reset();
    rst_n = 1'b1;
    stim  = empty_stim();
    add_request(stim, pool[0], OP_LOOKUP);
    slot_with(stim, 0, expected);
    expect_that(expected.decision == DEC_MISS && expected.admit.free_way,
                "first request after reset misses into an empty set");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    idle_expect = '{default: '0};
    drive_noise();
    for (int table_id = 0; table_id < NumTables; table_id++) begin
      desc[table_id] = '0;
      desc[table_id].enable = 1'b1;
      desc[table_id].owner = tenant_t'($urandom_range(NumTenants - 1));
    end
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      tenant_cfg[tenant] = '0;
      tenant_cfg[tenant].way_mask = 16'hFFFF;
      wb_ok[tenant] = 1'b1;
    end
    for (int index = 0; index < NumKeys; index++) begin
      pool[index].table_id = table_t'(index % 8);
      pool[index].row = row_t'(100 + index / 8);
      key_set[pool[index]] = index % TrafficSets;
    end
    wb_free = '0;
    wb_free_id = '0;
    model_reset();

    repeat (4) next_cycle();
    rst_n = 1'b1;

    // Directed cases on their own sets, with entries held
    wb_frozen = 1'b1;
    case_update_reserved_victim();
    case_mask_shrink();
    case_invalidate_reserved();
    case_dirty_victim_no_entry();
    wb_frozen = 1'b0;

    // Random traffic, a reset in the middle, and more traffic
    $display("%s: random traffic on %0d sets, %0d keys", Name, TrafficSets, NumKeys);
    random_traffic(RandomSlots / 2);
    reset_mid_slot();
    random_traffic(RandomSlots / 2);

    $display("%s: %0d slots, %0d checks, %0d errors", Name, slot_count, checks, errors);
    $display("%s: hits %0d (updates %0d, reserved %0d, outside mask %0d), merges %0d", Name,
             stat_hit, stat_update_hit, stat_reserved_hit, stat_outside_mask_hit, stat_merge);
    $display(
        "%s: misses %0d, from write-back %0d (same slot %0d), no way %0d, aged %0d, free way %0d",
        Name, stat_miss, stat_wb_hit, stat_wb_bypass, stat_no_way, stat_aged, stat_free_way);
    $display("%s: decerr %0d, poison %0d, mask changes %0d, hits on a way filled in the slot %0d",
             Name, stat_decerr, stat_poison, stat_mask_change, stat_fill_hit);
    $display("%s: retire allocate %0d (victim %0d), drop %0d, write %0d, error %0d", Name,
             stat_ret[RET_ALLOCATE], stat_ret_victim, stat_ret[RET_DROP], stat_ret[RET_WRITE],
             stat_ret[RET_ERROR]);
    $display("%s: walk write-backs %0d, drops %0d, revisits %0d", Name, stat_maint_alloc,
             stat_maint_drop, stat_revisit);

    // Require enough of every kind of traffic
    if (stat_hit < 1000 || stat_merge < 200 || stat_miss < 500 ||
        stat_decerr < 50 || stat_no_way < 20 || stat_aged < 50 ||
        stat_reserved_hit < 20 || stat_fill_hit < 10 || stat_outside_mask_hit < 20 || stat_ret[RET_ALLOCATE] < 300 ||
        stat_ret[RET_DROP] < 100 || stat_ret[RET_ERROR] < 20 || stat_maint_drop < 50 ||
        (Training && (stat_update_hit < 300 || stat_poison < 20 || stat_ret_victim < 50 ||
                      stat_ret[RET_WRITE] < 50 ||
                      stat_maint_alloc < 50 || stat_revisit < 10 || stat_wb_hit < 20 ||
                      stat_wb_bypass < 10))) begin
      fail("too little traffic of some kind");
    end
    if (errors == 0) $display("%s: PASS", Name);
    else $fatal(1, "%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule

// Inference build of the same test
module tb_tagpipe_infer;
  tb_tagpipe #(.Training(1'b0)) test ();
endmodule
