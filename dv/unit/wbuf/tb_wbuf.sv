// Write-back buffer unit test

module tb_wbuf #(
    parameter int unsigned NumTenants = 4,
    parameter int unsigned NumTrackers = 16,
    parameter string Name = "tb_wbuf"
);
  import bzt_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned RandomCycles = 60_000;
  localparam int unsigned NumKeyTables = 8;
  localparam int unsigned NumKeyRows = 4;
  localparam int unsigned Share = NumPoisonEntries / NumTenants;
  localparam int unsigned ReleaseSlack = 12;
  localparam int unsigned DoneSlack = 4;
  localparam int unsigned SuppressBound = 40;
  localparam int unsigned ClearSlack = 4;
  localparam int unsigned Places = NumTenants + 1;
  localparam int unsigned PlaceAll = NumTenants;
  localparam int NoEntry = -1;
  localparam int unsigned StallCycles = 3000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  tenant_cfg_t   [  NumTenants-1:0] cfg;
  descriptor_t   [   NumTables-1:0] desc;
  slot_t                            slot;
  wb_match_t                        match;
  poison_probe_t                    probe;
  logic                             probe_hit;
  logic          [  NumTenants-1:0] wb_free;
  wb_id_t                           wb_free_id;
  wb_alloc_t                        alloc;
  wb_forward_t                      forward;
  wb_beat_t                         da_beat;
  wb_copy_t                         mshr_copy;
  fwd_beat_t                        fwd_beat;
  write_req_t                       write_req;
  logic                             write_ready;
  write_next_t                      write_next;
  write_beat_t                      write_beat;
  logic                             write_beat_ready;
  write_done_t                      write_resp;
  write_done_t                      write_done;
  logic          [ NumTrackers-1:0] trk_busy;
  poison_clear_t                    poison_mark;
  poison_clear_t                    poison_clear;
  err_evt_t      [WbErrSources-1:0] err;

  bzt_wbuf #(
      .NumTenants (NumTenants),
      .NumTrackers(NumTrackers)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tenant_cfg_i      (cfg),
      .desc_i            (desc),
      .slot_i            (slot),
      .match_o           (match),
      .poison_probe_i    (probe),
      .poison_hit_o      (probe_hit),
      .wb_free_o         (wb_free),
      .wb_free_id_o      (wb_free_id),
      .alloc_i           (alloc),
      .forward_i         (forward),
      .da_beat_i         (da_beat),
      .mshr_copy_i       (mshr_copy),
      .fwd_beat_o        (fwd_beat),
      .write_req_o       (write_req),
      .write_ready_i     (write_ready),
      .write_next_i      (write_next),
      .write_beat_o      (write_beat),
      .write_beat_ready_i(write_beat_ready),
      .write_resp_i      (write_resp),
      .write_done_o      (write_done),
      .trk_busy_o        (trk_busy),
      .poison_mark_i     (poison_mark),
      .poison_clear_i    (poison_clear),
      .err_o             (err)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef enum int {
    EntFree,
    EntLive,
    EntReleasable
  } ent_state_e;

  typedef struct {
    ent_state_e state;
    int         serial;
    key_t       key;
    int         tenant;
    int         trk;
    bit         from_mshr;
    // Packed, because Verilator emits C++ that does not build for an unpacked wide array here
    data_t [BeatsPerRow-1:0] data;
    bit         poison;
    int         pushed;
    int         copied_at;
    bit         superseded;
    bit         forward;
    int         fwd_mshr;
    bit [3:0]   fwd_seen;
    bit         requested;
    int         w_seen;
    bit         suppressed;
    int         hold_until;
    int         releasable_at;
    int         eligible_at;
  } entry_t;

  typedef struct {
    bit   busy;
    int   entry_serial;
    int   entry;
    key_t key;
    int   tenant;
    int   alloc_cycle;
    bit   requested;
    bit   w_done;
    int   b_due;
    bit   b_error;
    bit   b_sent;
    int   b_sent_at;
    bit   suppress_left;
    bit   inherited;
  } tracker_t;

  typedef struct {
    err_code_e code;
    key_t      key;
    int        due;
  } err_expect_t;

  typedef struct {
    int entry;
    bit from_mshr;
    int start;
  } copy_job_t;

  int            cycle = 0;
  int            last_done = 0;
  int            errors = 0;
  int            checks = 0;
  int            serial_next = 1;

  entry_t        ent                      [NumWbEntries];
  tracker_t      trk                      [ NumTrackers];
  int            key_writes               [       key_t] [$];
  bit            poison_keys              [       key_t];
  bit            table_poison             [   NumTables];
  bit [Places-1:0] key_marks              [       key_t];
  bit [Places-1:0] table_marks            [   NumTables];
  int            clear_until              [   NumTables];
  err_expect_t   err_expect               [           $];

  // Copy-in sources
  copy_job_t     da_jobs                  [           $];
  copy_job_t     mshr_jobs                [           $];
  int            da_beat_next = 0;
  int            mshr_beat_next = 0;
  int            copy_delay_high = 8;
  int            copy_gap_percent = 20;

  // Slots
  int            slot_cycle = -100;
  int            any_slot_cycle = -100;
  key_t          slot_key;
  int            slot_hit_entry = NoEntry;
  bit            pend_alloc;
  wb_alloc_t     pend_alloc_rec;
  bit            pend_forward;
  wb_forward_t   pend_forward_rec;
  int            next_mshr = 0;
  int            alloc_percent = 70;
  int            forward_percent = 40;
  int            slot_gap_high = 8;
  int            mshr_source_percent = 40;
  int            da_poison_percent = 4;
  int            fixed_tenant = -1;
  key_t          fixed_key;
  bit            use_fixed_key = 1'b0;
  bit            stream_on = 1'b0;
  key_t          stream_key;

  // Memory side
  int            aw_order                 [           $];
  int            w_current = -1;
  int            w_after = -1;
  int            w_beat_expect = 0;
  int            ready_percent = 70;
  int            beat_ready_percent = 70;
  int            b_low = 5;
  int            b_high = 200;
  int            b_error_percent = 5;
  int            error_tenant = -1;
  key_t          error_key;
  int            error_key_left = 0;
  int            poison_alloc_after = -1;
  int            b_queue                  [           $];

  // Probes
  bit            probe_pending;
  key_t          probe_key;
  bit            probe_expect;
  bit            probe_dont_care;

  // Statistics
  int            n_allocs = 0;
  int            n_probe_hits = 0;
  int            n_late_hits = 0;
  int            n_forwards = 0;
  int            n_fwd_beats = 0;
  int            n_fwd_poison = 0;
  int            n_writes = 0;
  int            n_w_beats = 0;
  int            n_b = 0;
  int            n_b_errors = 0;
  int            n_suppressed = 0;
  int            n_table_poison = 0;
  int            n_clears = 0;
  int            n_unmarks = 0;
  int            n_stale_pairs = 0;
  int            n_pending_hits = 0;
  int            n_errors_seen = 0;
  int            n_inherited = 0;
  bit            failed_done;
  key_t          failed_key;
  int            tenant_writes            [  NumTenants];

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic fail(string message);
    $error("%s: cycle %0d: %s", Name, cycle, message);
    errors++;
  endtask

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  function automatic key_t random_key();
    key_t key;
    key.table_id = table_t'($urandom_range(NumKeyTables - 1));
    key.row = row_t'($urandom_range(NumKeyRows - 1));
    return key;
  endfunction

  function automatic int owner_of(key_t key);
    return int'(desc[key.table_id].owner);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic bit key_poisoned(key_t key);
    return poison_keys.exists(key) || table_poison[key.table_id];
  endfunction

  function automatic bit poison_dont_care(key_t key);
    return cycle <= clear_until[key.table_id];
  endfunction

  // Entries held by a tenant: lower bound counts live entries only
  function automatic int held(int tenant, bit upper);
    int count;
    count = 0;
    for (int index = 0; index < NumWbEntries; index++) begin
      if (ent[index].state == EntLive && (tenant < 0 || ent[index].tenant == tenant)) count++;
      if (upper && ent[index].state == EntReleasable &&
          cycle < ent[index].releasable_at + int'(ReleaseSlack) &&
          (tenant < 0 || ent[index].tenant == tenant))
        count++;
    end
    return count;
  endfunction

  function automatic int trackers_busy();
    int count;
    count = 0;
    for (int index = 0; index < NumTrackers; index++) if (trk[index].busy) count++;
    return count;
  endfunction

  // Oldest pending write of the key
  function automatic bit oldest_of_key(int id);
    return key_writes.exists(trk[id].key) && key_writes[trk[id].key].size() != 0 &&
        key_writes[trk[id].key][0] == id;
  endfunction

  // A row with an uncorrectable word whose write may be suppressed now
  function automatic bit suppressible(int index);
    return ent[index].state == EntLive && ent[index].poison &&
           ent[index].pushed == int'(BeatsPerRow) && !ent[index].requested &&
           (!ent[index].forward || ent[index].fwd_seen == 4'hF);
  endfunction

  function automatic bit forwarding(int index);
    return ent[index].forward && ent[index].fwd_seen != 4'hF;
  endfunction

  task automatic maybe_releasable(int index);
    if (ent[index].state != EntLive) return;
    if (ent[index].forward && ent[index].fwd_seen != 4'hF) return;
    if (cycle <= ent[index].hold_until) return;
    if (ent[index].w_seen == int'(BeatsPerRow) || ent[index].suppressed) begin
      ent[index].state = EntReleasable;
      ent[index].releasable_at = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Poison store
  // ---------------------------------------------------------------------------

  // A poisoning of a key or table already poisoned unmarks it, so a clear
  // marked before it leaves it poisoned
  task automatic poison(key_t key);
    int owner;
    int used;
    owner = owner_of(key);
    if (poison_keys.exists(key)) begin
      if (key_marks[key] != '0) n_unmarks++;
      key_marks[key] = '0;
      return;
    end
    if (table_poison[key.table_id]) begin
      if (table_marks[key.table_id] != '0) n_unmarks++;
      table_marks[key.table_id] = '0;
      return;
    end
    used = 0;
    foreach (poison_keys[stored]) if (owner_of(stored) == owner) used++;
    if (used < int'(Share)) begin
      poison_keys[key] = 1'b1;
      key_marks[key] = '0;
    end else begin
      table_poison[key.table_id] = 1'b1;
      table_marks[key.table_id] = '0;
      n_table_poison++;
      err_expect.push_back('{code: ERR_POISON_FULL, key: key, due: cycle + int'(DoneSlack)});
    end
  endtask

  // Mark what a clear of the place lifts
  task automatic mark_clear(int place, bit all, table_t table_id);
    foreach (poison_keys[stored]) begin
      if (all || stored.table_id == table_id) key_marks[stored][place] = 1'b1;
    end
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      if (all || table_index == int'(table_id)) table_marks[table_index][place] = table_poison[table_index];
    end
  endtask

  // Lift what the place marked
  task automatic apply_clear(int place, bit all, table_t table_id);
    key_t doomed[$];
    foreach (poison_keys[stored]) begin
      if (key_marks[stored][place]) doomed.push_back(stored);
    end
    foreach (doomed[index]) begin
      poison_keys.delete(doomed[index]);
      key_marks.delete(doomed[index]);
    end
    foreach (key_marks[stored]) key_marks[stored][place] = 1'b0;
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      if (table_marks[table_index][place]) table_poison[table_index] = 1'b0;
      table_marks[table_index][place] = 1'b0;
      if (all || table_index == int'(table_id)) clear_until[table_index] = cycle + int'(ClearSlack);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outputs of one cycle
  // ---------------------------------------------------------------------------

  task automatic observe_done();
    int id;
    int index;
    if (!write_done.valid) return;
    last_done = cycle;
    id = int'(write_done.trk_id);
    if (id >= NumTrackers || !trk[id].busy) begin
      fail($sformatf("write done for idle tracker %0d", id));
      return;
    end
    check(oldest_of_key(id), $sformatf("write %0d done before an older write of its key", id));
    index = trk[id].entry;
    if (trk[id].b_sent) begin
      // A write behind a failed write of its key reports the error again
      // without poisoning or logging
      check(write_done.error == (trk[id].b_error || trk[id].inherited), $sformatf(
            "write %0d done error %0b, B said %0b, older write failed %0b",
            id,
            write_done.error,
            trk[id].b_error,
            trk[id].inherited
            ));
      if (trk[id].b_error) begin
        poison(trk[id].key);
        err_expect.push_back('{code: ERR_WRITE, key: trk[id].key, due: cycle + int'(DoneSlack)});
      end else if (trk[id].inherited) begin
        n_inherited++;
      end
    end else begin
      // Suppressed write of a row holding an uncorrectable word, whose entry
      // may already hold a new row
      if (!trk[id].suppress_left) begin
        check(index >= 0 && ent[index].serial == trk[id].entry_serial && suppressible(index),
              $sformatf("write %0d done without B and not suppressible", id));
        if (index >= 0 && ent[index].serial == trk[id].entry_serial) begin
          ent[index].suppressed = 1'b1;
          maybe_releasable(index);
        end
      end
      check(write_done.error, $sformatf("suppressed write %0d done without error", id));
      poison(trk[id].key);
      err_expect.push_back('{code: ERR_WRITE_SUPPR, key: trk[id].key,
                           due: cycle + int'(DoneSlack)});
      n_suppressed++;
    end
    void'(key_writes[trk[id].key].pop_front());
    trk[id].busy = 1'b0;

    // Pass the error on to every newer write of the key, including one
    // allocated in the cycle before this completion
    if (write_done.error) begin
      int newer[$];
      newer = key_writes[trk[id].key];
      foreach (newer[position]) trk[newer[position]].inherited = 1'b1;
      failed_done = 1'b1;
      failed_key  = trk[id].key;
    end
  endtask

  task automatic observe_errors();
    for (int source = 0; source < WbErrSources; source++) begin
      int found;
      if (!err[source].valid) continue;
      n_errors_seen++;
      found = -1;
      foreach (err_expect[index]) begin
        if (found < 0 && err_expect[index].code == err[source].code &&
            err_expect[index].key == err[source].key)
          found = index;
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected error %s for table %0d row %0d",
             err[source].code.name(),
             err[source].key.table_id,
             err[source].key.row
             ));
      end else begin
        check(int'(err[source].tenant) == owner_of(err[source].key),
              "error logged for a tenant other than the table's owner");
        err_expect.delete(found);
      end
    end
    foreach (err_expect[index]) begin
      if (err_expect[index].due < cycle) begin
        fail($sformatf(
             "error %s for table %0d row %0d not logged",
             err_expect[index].code.name(),
             err_expect[index].key.table_id,
             err_expect[index].key.row
             ));
        err_expect.delete(index);
        break;
      end
    end
  endtask

  // A newly busy tracker names the allocation of the previous cycle
  bit                     alloc_last;
  int                     alloc_last_entry;
  logic [NumTrackers-1:0] trk_busy_prev;

  task automatic observe_trackers();
    logic [NumTrackers-1:0] rose;
    int id;
    rose = trk_busy & ~trk_busy_prev;
    if (alloc_last) begin
      check($onehot(rose), $sformatf("allocation raised %0d tracker bits", $countones(rose)));
      id = -1;
      for (int index = 0; index < NumTrackers; index++) if (rose[index]) id = index;
      if (id >= 0) begin
        int index;
        index = alloc_last_entry;
        check(!trk[id].busy, $sformatf("tracker %0d given while busy", id));
        trk[id] = '{default: 0};
        trk[id].busy = 1'b1;
        trk[id].entry = index;
        trk[id].entry_serial = ent[index].serial;
        trk[id].key = ent[index].key;
        trk[id].tenant = ent[index].tenant;
        trk[id].alloc_cycle = cycle - 1;
        trk[id].inherited = failed_done && (failed_key == ent[index].key);
        ent[index].trk = id;
        if (!key_writes.exists(ent[index].key)) key_writes[ent[index].key] = {};
        if (key_writes[ent[index].key].size() != 0) n_stale_pairs++;
        key_writes[ent[index].key].push_back(id);
      end
    end else begin
      check(rose == '0, "tracker bit rose without an allocation");
    end
    for (int index = 0; index < NumTrackers; index++) begin
      check(trk_busy[index] == trk[index].busy, $sformatf(
            "tracker %0d busy %0b, expected %0b", index, trk_busy[index], trk[index].busy));
    end
    trk_busy_prev = trk_busy;
  endtask

  // Key probe answered one cycle after the slot, against the state of the
  // slot cycle
  int exp_live;
  int exp_maybe;
  int exp_newest;
  bit exp_poisoned;
  bit exp_dont_care;

  task automatic expect_match();
    exp_live  = NoEntry;
    exp_maybe = NoEntry;
    for (int index = 0; index < NumWbEntries; index++) begin
      // An entry whose W beats have all been taken no longer matches
      if (ent[index].state != EntFree && ent[index].key == slot_key && !ent[index].superseded &&
          ent[index].w_seen != int'(BeatsPerRow)) begin
        // A row whose write may have been suppressed can be gone already
        if (ent[index].state == EntLive && !suppressible(index)) exp_live = index;
        else exp_maybe = index;
      end
    end
    exp_newest = -1;
    if (key_writes.exists(slot_key) && key_writes[slot_key].size() != 0) begin
      exp_newest = key_writes[slot_key][$];
    end
    exp_poisoned  = key_poisoned(slot_key);
    exp_dont_care = poison_dont_care(slot_key);
  endtask

  task automatic observe_match();
    if (slot_cycle != cycle - 1) return;
    slot_hit_entry = NoEntry;
    if (exp_live != NoEntry) begin
      check(match.wb_hit && int'(match.wb_id) == exp_live, $sformatf(
            "probe missed live entry %0d (hit %0b id %0d)", exp_live, match.wb_hit, match.wb_id));
      slot_hit_entry = exp_live;
    end else if (exp_maybe != NoEntry && match.wb_hit) begin
      check(int'(match.wb_id) == exp_maybe, "probe hit the wrong drained entry");
      slot_hit_entry = exp_maybe;
      ent[exp_maybe].state = EntLive;
      n_late_hits++;
    end else begin
      check(!match.wb_hit, $sformatf("probe hit entry %0d with no entry of the key", match.wb_id));
    end
    if (slot_hit_entry != NoEntry) begin
      n_probe_hits++;
      // A probe in the cycle of the last W beat still matches, and its hold
      // keeps the entry past the release the beat allowed
      ent[slot_hit_entry].state = EntLive;
      ent[slot_hit_entry].hold_until = cycle + 2;
    end

    check(match.write_pending == (exp_newest >= 0), $sformatf(
          "probe write_pending %0b, expected %0b", match.write_pending, exp_newest >= 0));
    if (exp_newest >= 0) begin
      check(int'(match.write_trk) == exp_newest, $sformatf(
            "probe write_trk %0d, expected newest %0d", match.write_trk, exp_newest));
      n_pending_hits++;
    end
    if (!exp_dont_care) begin
      check(match.poisoned == exp_poisoned, $sformatf(
            "probe poisoned %0b, expected %0b", match.poisoned, exp_poisoned));
    end
  endtask

  task automatic observe_probe();
    if (!probe_pending) return;
    probe_pending = 1'b0;
    if (!probe_dont_care) begin
      check(probe_hit == probe_expect, $sformatf(
            "poison probe %0b, expected %0b", probe_hit, probe_expect));
    end
  endtask

  task automatic observe_forward();
    int index;
    int beat;
    if (!fwd_beat.valid) return;
    index = NoEntry;
    for (int candidate = 0; candidate < NumWbEntries; candidate++) begin
      if (ent[candidate].state != EntFree && ent[candidate].forward &&
          ent[candidate].fwd_seen != 4'hF &&
          ent[candidate].fwd_mshr == int'(fwd_beat.mshr_id))
        index = candidate;
    end
    if (index == NoEntry) begin
      fail($sformatf("forward beat to MSHR %0d with no forward pending", fwd_beat.mshr_id));
      return;
    end
    beat = int'(fwd_beat.beat);
    check(!ent[index].fwd_seen[beat], $sformatf("forward beat %0d sent twice", beat));
    check(fwd_beat.data == ent[index].data[beat], $sformatf(
          "forward beat %0d of entry %0d differs", beat, index));
    check(fwd_beat.poison == ent[index].poison, $sformatf(
          "forward poison %0b, expected %0b", fwd_beat.poison, ent[index].poison));
    if (fwd_beat.poison) n_fwd_poison++;
    ent[index].fwd_seen[beat] = 1'b1;
    n_fwd_beats++;
    maybe_releasable(index);
  endtask

  // Write address: taken in this cycle if ready is high
  task automatic observe_write_req();
    int id;
    int index;
    addr_t expected;
    if (!write_req.valid || !write_ready) return;
    id = int'(write_req.trk_id);
    if (id >= NumTrackers || !trk[id].busy) begin
      fail($sformatf("write request for idle tracker %0d", id));
      return;
    end
    index = trk[id].entry;
    check(!trk[id].requested, $sformatf("write %0d requested twice", id));
    check(ent[index].serial == trk[id].entry_serial && ent[index].state != EntFree, $sformatf(
          "write %0d requested after its entry left", id));
    check(ent[index].pushed == int'(BeatsPerRow), $sformatf("write %0d before its copy-in", id));
    check(!ent[index].poison, $sformatf("write %0d of a row with an uncorrectable word", id));
    check(oldest_of_key(id), $sformatf("write %0d requested before an older write's B", id));
    expected = {row_addr_t'(desc[trk[id].key.table_id].base + row_addr_t'(trk[id].key.row)), 8'h00};
    check(write_req.addr == expected, $sformatf(
          "write %0d address %h, expected %h", id, write_req.addr, expected));
    check(int'(write_req.tenant) == trk[id].tenant, $sformatf(
          "write %0d charged to tenant %0d, expected %0d", id, write_req.tenant, trk[id].tenant));
    trk[id].requested = 1'b1;
    ent[index].requested = 1'b1;
    aw_order.push_back(id);
    n_writes++;
    tenant_writes[trk[id].tenant]++;
  endtask

  task automatic observe_write_beat();
    int id;
    int index;
    if (!write_beat.valid || !write_beat_ready) return;
    id = int'(write_beat.trk_id);
    check(write_next.valid && id == int'(write_next.trk_id), $sformatf(
          "W beat of write %0d, axim takes %0d", id, write_next.trk_id));
    check(int'(write_beat.beat) == w_beat_expect, $sformatf(
          "W beat %0d, expected %0d", write_beat.beat, w_beat_expect));
    if (id >= NumTrackers || !trk[id].busy || !trk[id].requested) begin
      fail($sformatf("W beat of write %0d before its request", id));
      return;
    end
    index = trk[id].entry;
    check(write_beat.data == ent[index].data[write_beat.beat], $sformatf(
          "W beat %0d of write %0d differs", write_beat.beat, id));
    ent[index].w_seen++;
    w_beat_expect++;
    n_w_beats++;
    if (w_beat_expect == int'(BeatsPerRow)) begin
      trk[id].w_done = 1'b1;
      trk[id].b_due = cycle + $urandom_range(b_high, b_low);
      trk[id].b_error = chance(b_error_percent) ||
          (error_tenant >= 0 && owner_of(trk[id].key) == error_tenant);
      if (error_key_left > 0 && trk[id].key == error_key) begin
        trk[id].b_error = 1'b1;
        error_key_left--;
      end
      w_current = w_after;
      w_after = -1;
      w_beat_expect = 0;
      maybe_releasable(index);
    end
  endtask

  // Wb free: a tenant below its minimum with room left must be offered one
  task automatic observe_free();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (held(
              tenant, 1'b1
          ) < int'(cfg[tenant].wb_quota.min) && held(
              -1, 1'b1
          ) < int'(NumWbEntries) && trackers_busy() < int'(NumTrackers) - 1) begin
        check(wb_free[tenant], $sformatf("tenant %0d below its minimum not offered an entry", tenant
              ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Inputs of one cycle
  // ---------------------------------------------------------------------------

  task automatic clear_inputs();
    slot = '0;
    probe = '0;
    alloc = '0;
    forward = '0;
    da_beat = '0;
    mshr_copy = '0;
    write_ready = 1'b0;
    write_next = '0;
    write_beat_ready = 1'b0;
    write_resp = '0;
    poison_mark = '0;
    poison_clear = '0;
  endtask

  task automatic drive_slot();
    alloc_last = 1'b0;

    // S+3: decisions registered by tagpipe
    if (cycle == slot_cycle + 3) begin
      if (pend_forward) begin
        forward = pend_forward_rec;
        n_forwards++;
      end
      if (pend_alloc) begin
        alloc = pend_alloc_rec;
      end
      pend_forward = 1'b0;
      pend_alloc = 1'b0;
    end

    // S+2: decide from the probe and the free port
    if (cycle == slot_cycle + 2) begin
      int index;
      pend_forward = 1'b0;
      pend_alloc = 1'b0;
      // Allocate no MSHR from an entry still forwarding, because tagpipe
      // merges such a request into the MSHR that the forward fills
      if (slot_hit_entry != NoEntry && !forwarding(slot_hit_entry) &&
          chance(forward_percent)) begin
        index = slot_hit_entry;
        pend_forward = 1'b1;
        pend_forward_rec = '{
            valid: 1'b1,
            wb_id: wb_id_t'(index),
            mshr_id: mshr_id_t'(next_mshr)
        };
        ent[index].forward = 1'b1;
        ent[index].fwd_mshr = next_mshr;
        ent[index].fwd_seen = '0;
        ent[index].hold_until = cycle + 1;
        next_mshr = (next_mshr + 1) % int'(MaxMshrs);
      end
      if (chance(alloc_percent)) begin
        int   tenant;
        key_t key;
        key = use_fixed_key ? fixed_key : random_key();
        tenant = (fixed_tenant >= 0) ?
            fixed_tenant : (chance(70) ? owner_of(key) : $urandom_range(NumTenants - 1));
        if (wb_free[tenant]) begin
          index = int'(wb_free_id);
          check(ent[index].state != EntLive || suppressible(index), $sformatf(
                "free port offers live entry %0d", index));
          pend_alloc = 1'b1;
          pend_alloc_rec = '0;
          pend_alloc_rec.valid = 1'b1;
          pend_alloc_rec.src = (poison_alloc_after != 0 && chance(mshr_source_percent)) ?
              WB_SRC_MSHR : WB_SRC_DATAARR;
          pend_alloc_rec.tenant = tenant_t'(tenant);
          pend_alloc_rec.key = key;
          pend_alloc_rec.mshr_id = mshr_id_t'($urandom_range(MaxMshrs - 1));
          pend_alloc_rec.wb_id = wb_id_t'(index);
        end
      end
    end

    // Apply the allocation to the model in the cycle it is driven
    if (alloc.valid) begin
      int index;
      index = int'(alloc.wb_id);
      if (ent[index].state == EntLive) begin
        check(suppressible(index), $sformatf("allocation over live entry %0d", index));
        if (ent[index].trk >= 0) trk[ent[index].trk].suppress_left = 1'b1;
      end
      for (int other = 0; other < NumWbEntries; other++) begin
        if (ent[other].state != EntFree && ent[other].key == alloc.key)
          ent[other].superseded = 1'b1;
      end
      ent[index] = '{default: 0};
      ent[index].state = EntLive;
      ent[index].serial = serial_next++;
      ent[index].key = alloc.key;
      ent[index].tenant = int'(alloc.tenant);
      ent[index].trk = -1;
      ent[index].from_mshr = (alloc.src == WB_SRC_MSHR);
      ent[index].hold_until = -1;
      for (int beat = 0; beat < BeatsPerRow; beat++) ent[index].data[beat] = random_data();
      ent[index].poison = !ent[index].from_mshr && chance(da_poison_percent);
      if (poison_alloc_after == 0) begin
        ent[index].from_mshr = 1'b0;
        ent[index].poison = 1'b1;
        check(alloc.src == WB_SRC_DATAARR, "forced uncorrectable row not copied from dataarr");
      end
      if (poison_alloc_after >= 0) poison_alloc_after--;
      check(held(int'(alloc.tenant), 1'b0) <= int'(cfg[alloc.tenant].wb_quota.cap), $sformatf(
            "tenant %0d holds more entries than its cap", alloc.tenant));
      check(held(-1, 1'b0) <= int'(NumWbEntries), "more entries than the buffer holds");
      if (ent[index].from_mshr) begin
        mshr_jobs.push_back('{entry: index, from_mshr: 1'b1,
                            start: cycle + $urandom_range(copy_delay_high, 1)});
      end else begin
        da_jobs.push_back('{entry: index, from_mshr: 1'b0,
                          start: cycle + $urandom_range(copy_delay_high, 1)});
      end
      alloc_last = 1'b1;
      alloc_last_entry = index;
      n_allocs++;
    end

    // S: a request probing the stream key in every slot
    if (stream_on) begin
      if (cycle >= any_slot_cycle + int'(SlotCycles) && cycle > slot_cycle + 3) begin
        slot.valid = 1'b1;
        slot.req_valid = 1'b1;
        slot_key = stream_key;
        slot.issue.key = slot_key;
        slot.issue.tenant = tenant_t'(owner_of(slot_key));
        any_slot_cycle = cycle;
        slot_cycle = cycle;
        expect_match();
      end
      return;
    end

    // S: a new slot with a probe
    if (cycle >= any_slot_cycle + int'(SlotCycles) + int'($urandom_range(
            slot_gap_high - 4, 0
        )) && cycle > slot_cycle + 3) begin
      slot.valid = 1'b1;
      slot.req_valid = chance(85);
      slot.maint_valid = !slot.req_valid && chance(50);
      slot_key = use_fixed_key && chance(60) ? fixed_key : random_key();
      slot.issue.key = slot_key;
      slot.issue.tenant = tenant_t'(owner_of(slot_key));
      any_slot_cycle = cycle;
      if (slot.req_valid) begin
        slot_cycle = cycle;
        expect_match();
      end
    end
  endtask

  // Copy-in streams, one row at a time per source, beats in order
  task automatic drive_copy();
    if (da_jobs.size() != 0 && da_jobs[0].start <= cycle && !chance(copy_gap_percent)) begin
      int index;
      index = da_jobs[0].entry;
      da_beat.valid = 1'b1;
      da_beat.wb_id = wb_id_t'(index);
      da_beat.beat = beat_t'(da_beat_next);
      da_beat.data = ent[index].data[da_beat_next];
      da_beat.poison = (da_beat_next == int'(BeatsPerRow) - 1) && ent[index].poison;
      ent[index].pushed++;
      da_beat_next++;
      if (da_beat_next == int'(BeatsPerRow)) begin
        da_beat_next = 0;
        ent[index].copied_at = cycle;
        void'(da_jobs.pop_front());
      end
    end
    if (mshr_jobs.size() != 0 && mshr_jobs[0].start <= cycle && !chance(copy_gap_percent)) begin
      int index;
      index = mshr_jobs[0].entry;
      mshr_copy.valid = 1'b1;
      mshr_copy.wb_id = wb_id_t'(index);
      mshr_copy.beat = beat_t'(mshr_beat_next);
      mshr_copy.data = ent[index].data[mshr_beat_next];
      ent[index].pushed++;
      mshr_beat_next++;
      if (mshr_beat_next == int'(BeatsPerRow)) begin
        mshr_beat_next = 0;
        ent[index].copied_at = cycle;
        void'(mshr_jobs.pop_front());
      end
    end
  endtask

  // axim: AW ready, W order by its own pick, B after a latency
  task automatic drive_memory();
    int pick;
    write_ready = chance(ready_percent);
    if (w_current < 0 && aw_order.size() != 0 && chance(80)) begin
      pick = $urandom_range(aw_order.size() - 1);
      w_current = aw_order[pick];
      aw_order.delete(pick);
      w_beat_expect = 0;
    end
    if (w_current >= 0 && w_after < 0 && aw_order.size() != 0 && chance(80)) begin
      pick = $urandom_range(aw_order.size() - 1);
      w_after = aw_order[pick];
      aw_order.delete(pick);
    end
    if (w_current >= 0) begin
      write_next = '{
          valid: 1'b1,
          trk_id: trk_id_t'(w_current),
          after_valid: w_after >= 0,
          after_trk_id: trk_id_t'(w_after >= 0 ? w_after : 0)
      };
      write_beat_ready = chance(beat_ready_percent);
    end

    for (int id = 0; id < NumTrackers; id++) begin
      if (trk[id].busy && trk[id].w_done && !trk[id].b_sent && trk[id].b_due <= cycle) begin
        trk[id].b_sent = 1'b1;
        trk[id].b_sent_at = int'(MaxCycles);
        b_queue.push_back(id);
      end
    end
    if (b_queue.size() != 0) begin
      pick = b_queue.pop_front();
      write_resp = '{valid: 1'b1, trk_id: trk_id_t'(pick), error: trk[pick].b_error};
      trk[pick].b_sent_at = cycle;
      n_b++;
      if (trk[pick].b_error) n_b_errors++;
    end
  endtask

  bit   force_probe = 1'b0;
  key_t force_probe_key;

  task automatic drive_probe();
    if (!force_probe && !chance(30)) return;
    probe.valid = 1'b1;
    probe.key = force_probe ? force_probe_key : random_key();
    force_probe = 1'b0;
    probe_pending = 1'b1;
    probe_key = probe.key;
    probe_expect = key_poisoned(probe.key);
    probe_dont_care = poison_dont_care(probe.key);
  endtask

  // Software clears a table, or all, once no write of it is pending. The
  // clear is marked at once and lifted some cycles later, at the done of
  // its invalidate, while new writes of the table may fail.
  int clear_percent = 1;
  bit force_clear = 1'b0;
  bit force_clear_all = 1'b0;
  table_t force_clear_table;
  int lift_at[Places] = '{default: -1};
  table_t lift_table[Places];

  task automatic drive_clear();
    table_t table_id;
    bit all;
    bit busy;
    int place;
    bit lifted;

    // Lift one due clear
    lifted = 1'b0;
    for (place = 0; place < int'(Places); place++) begin
      if (lift_at[place] >= 0 && cycle >= lift_at[place]) begin
        all = place == int'(PlaceAll);
        poison_clear = '{
            valid: 1'b1,
            all: all,
            tenant: all ? '0 : tenant_t'(place),
            table_id: all ? '0 : lift_table[place]
        };
        apply_clear(place, all, lift_table[place]);
        lift_at[place] = -1;
        lifted = 1'b1;
        break;
      end
    end

    // Mark a new one
    if (force_clear) begin
      all = force_clear_all;
      table_id = force_clear_table;
      force_clear = 1'b0;
      force_clear_all = 1'b0;
    end else begin
      if (lifted || !chance(clear_percent)) return;
      all = chance(15);
      table_id = table_t'($urandom_range(NumKeyTables - 1));
      busy = 1'b0;
      for (int id = 0; id < NumTrackers; id++) begin
        if (trk[id].busy && (all || trk[id].key.table_id == table_id)) busy = 1'b1;
      end
      if (busy) return;
    end
    place = all ? int'(PlaceAll) : int'(desc[table_id].owner);
    if (lift_at[place] >= 0) return;
    poison_mark = '{
        valid: 1'b1,
        all: all,
        tenant: all ? '0 : tenant_t'(place),
        table_id: all ? '0 : table_id
    };
    mark_clear(place, all, table_id);
    lift_at[place] = cycle + $urandom_range(1, 200);
    lift_table[place] = table_id;
    n_clears++;
  endtask

  // Probe one key and check the answer against the model
  task automatic probe_now(key_t key);
    force_probe = 1'b1;
    force_probe_key = key;
    run(3);
  endtask

  // Mark a clear now and wait for its lift
  task automatic clear_now(bit all, table_t table_id, int delay);
    int place;
    place = all ? int'(PlaceAll) : int'(desc[table_id].owner);
    while (lift_at[place] >= 0) tick();
    force_clear = 1'b1;
    force_clear_all = all;
    force_clear_table = table_id;
    tick();
    check(lift_at[place] >= 0, "forced clear not marked");
    lift_at[place] = cycle + delay;
    while (lift_at[place] >= 0) tick();
    run(int'(ClearSlack) + 2);
  endtask

  // Liveness of suppressed writes and B responses
  task automatic check_progress();
    for (int id = 0; id < NumTrackers; id++) begin
      if (trk[id].busy && trk[id].b_sent && cycle > trk[id].b_sent_at + int'(DoneSlack)) begin
        fail($sformatf("write %0d not done %0d cycles after its B", id, DoneSlack));
        trk[id].b_sent_at = cycle + 100000;
      end
    end
    for (int index = 0; index < NumWbEntries; index++) begin
      int id;
      id = ent[index].trk;
      if (ent[index].state == EntLive && ent[index].poison && id >= 0 &&
          ent[index].pushed == int'(BeatsPerRow) && trk[id].busy &&
          trk[id].entry_serial == ent[index].serial && oldest_of_key(
              id
          ) && (!ent[index].forward || ent[index].fwd_seen == 4'hF) &&
              cycle > ent[index].hold_until) begin
        if (ent[index].eligible_at == 0) ent[index].eligible_at = cycle;
        if (cycle > ent[index].eligible_at + int'(SuppressBound)) begin
          fail($sformatf("suppressed write %0d not completed", id));
          ent[index].eligible_at = int'(MaxCycles);
        end
      end else begin
        ent[index].eligible_at = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clocking
  // ---------------------------------------------------------------------------

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > int'(MaxCycles)) $fatal(1, "%s: watchdog at cycle %0d", Name, cycle);
    if (trackers_busy() != 0 && cycle > last_done + int'(StallCycles)) begin
      $fatal(1, "%s: no write completed for %0d cycles", Name, StallCycles);
    end

    clear_inputs();
    failed_done = 1'b0;

    // Outputs of this cycle
    observe_done();
    observe_trackers();
    observe_errors();
    observe_match();
    observe_probe();
    observe_forward();
    observe_free();
    for (int index = 0; index < NumWbEntries; index++) maybe_releasable(index);
    check_progress();

    drive_slot();
    drive_copy();
    drive_memory();
    drive_probe();
    drive_clear();

    // Handshakes of this cycle
    @(negedge clk);
    observe_write_req();
    observe_write_beat();
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain(int limit);
    int start;
    int saved_alloc;
    bit busy;
    start = cycle;
    saved_alloc = alloc_percent;
    alloc_percent = 0;
    do begin
      tick();
      busy = (trackers_busy() != 0) || (held(-1, 1'b0) != 0);
    end while (busy && cycle < start + limit);
    if (busy) fail("buffer did not drain");
    alloc_percent = saved_alloc;
  endtask

  task automatic reset_model();
    for (int index = 0; index < NumWbEntries; index++) ent[index] = '{default: 0};
    for (int index = 0; index < NumWbEntries; index++) ent[index].trk = -1;
    for (int id = 0; id < NumTrackers; id++) trk[id] = '{default: 0};
    key_writes.delete();
    poison_keys.delete();
    key_marks.delete();
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      table_poison[table_index] = 1'b0;
      table_marks[table_index]  = '0;
      clear_until[table_index]  = -1;
    end
    for (int place = 0; place < int'(Places); place++) lift_at[place] = -1;
    err_expect.delete();
    da_jobs.delete();
    mshr_jobs.delete();
    da_beat_next   = 0;
    mshr_beat_next = 0;
    aw_order.delete();
    b_queue.delete();
    w_current = -1;
    w_after = -1;
    w_beat_expect = 0;
    slot_cycle = -100;
    any_slot_cycle = -100;
    slot_hit_entry = NoEntry;
    pend_alloc = 1'b0;
    pend_forward = 1'b0;
    probe_pending = 1'b0;
    alloc_last = 1'b0;
    trk_busy_prev = '0;
    failed_done = 1'b0;
    error_key_left = 0;
    poison_alloc_after = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // A key probed in every slot, as by hits on a flushed row or by requests
  // to a poisoned key, must not keep its sent entry from being freed. The
  // entry is charged to a tenant whose cap is 1, so that tenant can take
  // another entry only once it is freed.
  task automatic case_probe_stream();
    key_t hot_key;
    int   tenant;
    quota_cfg_t saved_quota;
    int   saved_forward;
    int   saved_poison;
    int   saved_b_error;
    int   index;
    int   start;
    int   sent_at;
    int   freed_at;
    int   start_writes;
    $display("%s: one key probed in every slot while its entry drains", Name);
    drain(5000);
    hot_key = '{table_id: table_t'(6), row: row_t'(NumKeyRows + 3)};
    tenant = (owner_of(hot_key) + 1) % int'(NumTenants);
    saved_quota = cfg[tenant].wb_quota;
    saved_forward = forward_percent;
    saved_poison = da_poison_percent;
    saved_b_error = b_error_percent;
    cfg[tenant].wb_quota.min = quota_t'(1);
    cfg[tenant].wb_quota.cap = quota_t'(1);
    forward_percent = 0;
    da_poison_percent = 0;
    b_error_percent = 0;

    // Place the hot key in an entry charged to the other tenant
    fixed_tenant = tenant;
    use_fixed_key = 1'b1;
    fixed_key = hot_key;
    alloc_percent = 100;
    start = n_allocs;
    while (n_allocs == start && cycle < int'(MaxCycles)) tick();
    alloc_percent = 0;
    use_fixed_key = 1'b0;
    index = alloc_last_entry;
    check(ent[index].key == hot_key, "hot key not placed");

    // Probe it in every slot until its W beats are sent, then time the free
    stream_key = hot_key;
    stream_on = 1'b1;
    start = cycle;
    while (ent[index].w_seen != int'(BeatsPerRow) && cycle < start + 2000) tick();
    check(ent[index].w_seen == int'(BeatsPerRow), "hot entry never sent");
    sent_at = cycle;
    while (!wb_free[tenant] && cycle < sent_at + 2000) tick();
    freed_at = cycle;
    $display("%s: hot entry freed %0d cycles after its last W beat, probed in every slot", Name,
             freed_at - sent_at);
    check(freed_at - sent_at <= int'(ReleaseSlack), $sformatf(
          "hot entry held %0d cycles after its last W beat", freed_at - sent_at));

    // The charged tenant keeps writing back while the stream goes on
    start_writes = tenant_writes[tenant];
    alloc_percent = 100;
    run(4000);
    $display("%s: tenant %0d sent %0d writes during the stream", Name, tenant,
             tenant_writes[tenant] - start_writes);
    check(tenant_writes[tenant] >= start_writes + 50, $sformatf(
          "tenant %0d sent only %0d writes during the stream", tenant,
          tenant_writes[tenant] - start_writes));

    stream_on = 1'b0;
    fixed_tenant = -1;
    alloc_percent = 70;
    cfg[tenant].wb_quota = saved_quota;
    forward_percent = saved_forward;
    da_poison_percent = saved_poison;
    b_error_percent = saved_b_error;
    drain(5000);
  endtask

  // An entry forwarded to an MSHR that retires without placing the row must
  // answer every later request while its write waits for W. The stream asks
  // for an MSHR from every hit on an entry that is not forwarding, so each
  // forward after the first stands for a request after such a retirement.
  // A newer entry of the key then takes over the probe.
  task automatic case_forward_retired();
    key_t hot_key;
    int   tenant;
    int   saved_ready;
    int   saved_beat_ready;
    int   saved_source;
    int   index;
    int   newer;
    int   start;
    int   fwd_start;
    int   slots;
    int   hits;
    int   newer_hits;
    int   start_writes;
    int   allocs;
    $display("%s: forwarded entry probed again while its W waits", Name);
    drain(5000);
    hot_key = '{table_id: table_t'(3), row: row_t'(NumKeyRows + 5)};
    tenant = owner_of(hot_key);
    saved_ready = ready_percent;
    saved_beat_ready = beat_ready_percent;
    saved_source = mshr_source_percent;
    forward_percent = 0;
    da_poison_percent = 0;
    b_error_percent = 0;
    ready_percent = 0;
    beat_ready_percent = 0;

    // Place the key in an entry whose write cannot leave
    fixed_tenant = tenant;
    use_fixed_key = 1'b1;
    fixed_key = hot_key;
    mshr_source_percent = 0;
    alloc_percent = 100;
    start = n_allocs;
    while (n_allocs == start && cycle < int'(MaxCycles)) tick();
    alloc_percent = 0;
    index = alloc_last_entry;
    check(ent[index].key == hot_key, "hot key not placed");
    start = cycle;
    while (ent[index].pushed != int'(BeatsPerRow) && cycle < start + 200) tick();

    // Probe the key in every slot and forward from each hit that may
    stream_key = hot_key;
    stream_on = 1'b1;
    forward_percent = 100;
    fwd_start = n_fwd_beats;
    slots = 0;
    hits = 0;
    start = cycle;
    while (cycle < start + 400) begin
      tick();
      if (slot_cycle == cycle - 1) begin
        slots++;
        if (match.wb_hit && int'(match.wb_id) == index) hits++;
      end
    end
    $display("%s: held entry answered %0d of %0d probes and forwarded %0d rows", Name, hits,
             slots, (n_fwd_beats - fwd_start) / int'(BeatsPerRow));
    check(ent[index].w_seen == 0, "held entry sent W beats");
    check(n_fwd_beats - fwd_start >= 3 * int'(BeatsPerRow), $sformatf(
          "held entry forwarded %0d beats, expected three rows or more", n_fwd_beats - fwd_start));
    check(slots >= 50 && hits == slots, $sformatf("held entry answered %0d of %0d probes", hits,
                                                   slots));

    // Place the row an MSHR changed: the newer entry answers, the older not
    forward_percent = 0;
    mshr_source_percent = 100;
    alloc_percent = 100;
    start = cycle;
    allocs = n_allocs;
    while (n_allocs == allocs && cycle < start + 400) tick();
    alloc_percent = 0;
    newer = alloc_last_entry;
    check(newer != index && ent[newer].key == hot_key, "no newer entry of the hot key");
    newer_hits = 0;
    start = cycle;
    while (cycle < start + 100) begin
      tick();
      if (slot_cycle == cycle - 1 && match.wb_hit) begin
        check(int'(match.wb_id) != index, "superseded entry answered the probe");
        if (int'(match.wb_id) == newer) newer_hits++;
      end
    end
    $display("%s: %0d hits of the newer entry", Name, newer_hits);
    check(newer_hits >= 10, $sformatf("newer entry answered %0d probes", newer_hits));

    // Let both writes go
    start_writes = tenant_writes[tenant];
    stream_on = 1'b0;
    use_fixed_key = 1'b0;
    fixed_tenant = -1;
    ready_percent = saved_ready;
    beat_ready_percent = saved_beat_ready;
    mshr_source_percent = saved_source;
    drain(5000);
    check(tenant_writes[tenant] >= start_writes + 2, "held writes of the hot key not sent");
    alloc_percent = 70;
    forward_percent = 40;
    da_poison_percent = 4;
    b_error_percent = 5;
  endtask

  // A flushed row updated and evicted again: the newer entry matches, the
  // older one writes first
  task automatic case_stale_pair();
    int pairs;
    $display("%s: flushed row evicted again, two entries of one key", Name);
    pairs = n_stale_pairs;
    use_fixed_key = 1'b1;
    fixed_key = '{table_id: table_t'(2), row: row_t'(1)};
    b_low = 300;
    b_high = 400;
    forward_percent = 0;
    run(400);
    use_fixed_key = 1'b0;
    b_low = 5;
    b_high = 200;
    forward_percent = 40;
    drain(5000);
    check(n_stale_pairs > pairs, "no second entry of one key was made");
  endtask

  // One tenant's writes all fail: its keys fill its poison share, then its
  // table is poisoned, and another tenant's writes keep completing
  task automatic case_failing_tenant();
    int start_writes;
    int tables;
    $display("%s: tenant 0 writes fail, tenant 1 writes continue", Name);
    error_tenant = 0;
    b_low = 50;
    b_high = 100;
    tables = n_table_poison;
    start_writes = tenant_writes[1];
    run(6000);
    check(tenant_writes[1] > start_writes + 50, "tenant 1 writes stalled behind tenant 0 errors");
    check(n_table_poison > tables, "poison share never filled");
    error_tenant = -1;
    b_low = 5;
    b_high = 200;
    drain(5000);
  endtask

  // Forwards from entries whose copy-in is slow
  task automatic case_slow_copy();
    int start_writes;
    $display("%s: forward with slow copy-in", Name);
    start_writes = n_fwd_beats;
    copy_delay_high = 60;
    copy_gap_percent = 60;
    forward_percent = 90;
    use_fixed_key = 1'b1;
    fixed_key = '{table_id: table_t'(5), row: row_t'(2)};
    run(3000);
    use_fixed_key = 1'b0;
    copy_delay_high = 8;
    copy_gap_percent = 20;
    forward_percent = 40;
    drain(5000);
    check(n_fwd_beats > start_writes + 40, "too few forwarded beats");
  endtask

  // A clear lifts the keys poisoned before it was marked, and a write of
  // the table that fails between the mark and the lift stays poisoned
  task automatic case_clear_after_mark();
    key_t old_key;
    key_t late_key;
    int   place;
    int   allocs;
    int   start;
    $display("%s: write failing between a clear's mark and its lift", Name);
    drain(5000);
    clear_percent = 0;
    b_error_percent = 0;
    old_key = '{table_id: table_t'(3), row: row_t'(0)};
    late_key = '{table_id: table_t'(3), row: row_t'(2)};
    place = owner_of(old_key);
    clear_now(1'b1, '0, 1);

    // Poison a key of table 3 through failing writes. Fail only that key, so
    // the owner's share keeps room and the late failure poisons a key, not
    // the table.
    error_key = old_key;
    error_key_left = 1000;
    use_fixed_key = 1'b1;
    fixed_key = old_key;
    alloc_percent = 100;
    run(12);
    alloc_percent = 0;
    drain(5000);
    error_key_left = 0;
    check(key_poisoned(old_key), "failing write did not poison its key");

    // Mark a clear of table 3 and hold its lift
    force_clear = 1'b1;
    force_clear_table = table_t'(3);
    tick();
    check(lift_at[place] >= 0, "clear not marked");
    lift_at[place] = int'(MaxCycles);

    // Fail a write of another key of table 3 after the mark
    error_key = late_key;
    error_key_left = 1;
    fixed_key = late_key;
    alloc_percent = 100;
    allocs = n_allocs;
    start = cycle;
    while (n_allocs == allocs && cycle < start + 1000) tick();
    alloc_percent = 0;
    drain(5000);
    check(key_poisoned(late_key), "failing write after the mark did not poison its key");
    check(!key_marks.exists(late_key) || key_marks[late_key] == '0,
          "key poisoned after the mark is marked");

    // Lift, then probe both keys
    lift_at[place] = cycle;
    while (lift_at[place] >= 0) tick();
    run(int'(ClearSlack) + 2);
    check(!key_poisoned(old_key), "clear did not lift the key poisoned before it");
    check(key_poisoned(late_key), "clear lifted the key poisoned after its mark");
    probe_now(old_key);
    probe_now(late_key);

    // A second clear lifts the late key
    clear_now(1'b0, table_t'(3), 10);
    check(!key_poisoned(late_key), "second clear did not lift the key");
    probe_now(late_key);

    use_fixed_key = 1'b0;
    alloc_percent = 70;
    clear_percent = 1;
    b_error_percent = 5;
    b_low = 5;
    b_high = 200;
  endtask

  // Several writes of one key wait behind the first, which fails on B or is
  // suppressed. The key is poisoned and logged once, and every newer write
  // still goes to HBM in order and completes with the error, so a fill that
  // waits for the newest write is cancelled.
  task automatic older_write_error(key_t key, bit suppress_first);
    int inherited;
    int errors_seen;
    int start;
    drain(5000);
    alloc_percent = 0;
    clear_percent = 0;
    b_error_percent = 0;
    da_poison_percent = 0;
    forward_percent = 0;

    // Start from an empty poison store
    clear_now(1'b1, '0, 1);

    // Queue writes of the key behind a first write whose B is slow. With
    // suppress_first the second write holds an uncorrectable word and is
    // suppressed once the first completes.
    inherited = n_inherited;
    errors_seen = n_errors_seen;
    use_fixed_key = 1'b1;
    fixed_key = key;
    fixed_tenant = owner_of(key);
    if (suppress_first) poison_alloc_after = 1;
    else begin
      error_key = key;
      error_key_left = 1;
    end
    b_low = 300;
    b_high = 400;
    alloc_percent = 100;
    run(48);
    alloc_percent = 0;
    poison_alloc_after = -1;
    check(key_writes.exists(key) && key_writes[key].size() >= 4, $sformatf(
          "only %0d writes of the key pending", key_writes.exists(key) ? key_writes[key].size() : 0
          ));
    b_low  = 5;
    b_high = 40;

    // Let the writes of the key complete
    start  = cycle;
    while (key_writes[key].size() != 0 && cycle < start + 4000) tick();
    check(key_writes[key].size() == 0, "writes of the key did not complete");
    check(key_poisoned(key), "key not poisoned");
    check(n_inherited >= inherited + (suppress_first ? 2 : 3), $sformatf(
          "%0d newer writes completed with the older write's error", n_inherited - inherited));
    run(int'(DoneSlack) + 2);
    check(n_errors_seen == errors_seen + 1, $sformatf(
          "%0d errors logged for one failed write", n_errors_seen - errors_seen));

    use_fixed_key = 1'b0;
    fixed_tenant = -1;
    alloc_percent = 70;
    clear_percent = 1;
    b_error_percent = 5;
    da_poison_percent = 4;
    forward_percent = 40;
    b_low = 5;
    b_high = 200;
    drain(5000);
  endtask

  task automatic case_older_write_error();
    $display("%s: newer writes of a key behind a write whose B fails", Name);
    older_write_error('{table_id: table_t'(6), row: row_t'(3)}, 1'b0);
    $display("%s: newer writes of a key behind a suppressed write", Name);
    older_write_error('{table_id: table_t'(7), row: row_t'(1)}, 1'b1);
  endtask

  // Reset under traffic, then an allocation in the first cycle after it
  task automatic case_reset();
    $display("%s: reset under traffic", Name);
    run(500);
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    reset_model();
    last_done = cycle;
    repeat (3) @(posedge clk);
    #1;
    check(
        !write_req.valid && !write_beat.valid && !write_done.valid && !fwd_beat.valid &&
          trk_busy == '0 && wb_free == '0,
        "outputs active in reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    cycle++;
    check(wb_free != '0, "no entry offered in the first cycle after reset");
    clear_inputs();
    alloc = '0;
    alloc.valid = 1'b1;
    alloc.src = WB_SRC_DATAARR;
    alloc.tenant = tenant_t'(1);
    alloc.key = '{table_id: table_t'(1), row: row_t'(3)};
    alloc.wb_id = wb_free_id;
    begin
      int index;
      index = int'(wb_free_id);
      ent[index] = '{default: 0};
      ent[index].state = EntLive;
      ent[index].serial = serial_next++;
      ent[index].key = alloc.key;
      ent[index].tenant = 1;
      ent[index].trk = -1;
      ent[index].hold_until = -1;
      for (int beat = 0; beat < BeatsPerRow; beat++) ent[index].data[beat] = random_data();
      da_jobs.push_back('{entry: index, from_mshr: 1'b0, start: cycle + 1});
      alloc_last = 1'b1;
      alloc_last_entry = index;
      n_allocs++;
    end
    @(negedge clk);
    run(200);
    drain(5000);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      cfg[tenant] = '0;
      cfg[tenant].weight = weight_t'(1);
      cfg[tenant].wb_quota.min = quota_t'(1 + (tenant % 2));
      cfg[tenant].wb_quota.cap = quota_t'($urandom_range(NumWbEntries, 4));
      tenant_writes[tenant] = 0;
    end
    for (int table_index = 0; table_index < NumTables; table_index++) begin
      desc[table_index] = '0;
      desc[table_index].enable = 1'b1;
      desc[table_index].owner = tenant_t'(table_index % NumTenants);
      desc[table_index].base = row_addr_t'({$urandom(), 4'h0});
      desc[table_index].row_count = row_count_t'(1 << 20);
    end
    clear_inputs();
    reset_model();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("%s: random traffic, %0d tenants, %0d trackers", Name, NumTenants, NumTrackers);
    for (int chunk = 0; chunk < 6; chunk++) begin
      ready_percent = (chunk % 2 == 0) ? 90 : 40;
      beat_ready_percent = (chunk % 3 == 0) ? 95 : 50;
      run(RandomCycles / 6);
      $display("%s: cycle %0d, %0d allocations, %0d writes, %0d forwards, %0d checks", Name, cycle,
               n_allocs, n_writes, n_fwd_beats, checks);
    end
    drain(10000);

    case_forward_retired();
    case_stale_pair();
    case_probe_stream();
    case_slow_copy();
    case_failing_tenant();
    case_clear_after_mark();
    case_older_write_error();
    case_reset();

    $display("%s: %0d allocations, %0d probe hits (%0d late), %0d pending probes", Name, n_allocs,
             n_probe_hits, n_late_hits, n_pending_hits);
    $display("%s: %0d forwards, %0d forward beats (%0d poisoned), %0d writes, %0d W beats", Name,
             n_forwards, n_fwd_beats, n_fwd_poison, n_writes, n_w_beats);
    $display("%s: %0d B (%0d errors), %0d suppressed, %0d table poisonings, %0d clears (%0d unmarks)", Name,
             n_b, n_b_errors, n_suppressed, n_table_poison, n_clears, n_unmarks);
    $display("%s: %0d stale pairs, %0d errors logged, %0d errors passed on", Name, n_stale_pairs,
             n_errors_seen, n_inherited);
    $display("%s: %0d checks, %0d failures", Name, checks, errors);
    if (errors != 0) $fatal(1, "%s: %0d failures", Name, errors);
    if (n_allocs < 1000 || n_forwards < 100 || n_suppressed < 10 || n_b_errors < 20 ||
        n_table_poison < 1 || n_stale_pairs < 20 || n_fwd_poison < 4 || n_clears < 5) begin
      $fatal(1, "%s: too little traffic", Name);
    end
    $display("%s: PASS", Name);
    $finish;
  end

endmodule
