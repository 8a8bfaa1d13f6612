// Data array test

module tb_dataarr;
  import bzt_pkg::*;

  localparam int unsigned NumSets = 32;
  localparam int unsigned NumMshrs = 16;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned NumRows = NumSets * NumWays;
  localparam int unsigned NumRids = MaxRespRows;
  localparam int unsigned EntriesPerSlot = 3;
  localparam int unsigned RandomSlots = 3000;
  localparam int unsigned AfterResetSlots = 800;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned OpTimeout = 3000;
  localparam int unsigned HitPathBudget = 3;
  localparam longint SlotGap = SlotCycles;
  localparam longint Timeout = OpTimeout;

  typedef bit [BeatsPerRow-1:0][DataW-1:0] row_data_t;
  typedef bit [BeatsPerRow-1:0][WordsPerBeat-1:0] word_mask_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  slot_t                     slot;
  da_op_t                    req;
  da_op_t    [          1:0] ret;
  da_op_t                    maint;
  logic                      bank_room;
  rsp_beat_t                 rsp_beat;
  rsp_done_t                 done;
  pay_rd_t                   pay_rd;
  data_t                     pay_data;
  acc_in_t                   acc_in;
  acc_out_t                  acc_out;
  logic      [ NumMshrs-1:0] fill_final;
  fill_rd_t                  fill_rd;
  data_t                     fill_data;
  wb_beat_t                  wb_beat;
  err_evt_t                  err;
  logic      [EccCountW-1:0] corrected;
  effect_t                   effect;

  bzt_dataarr #(
      .NumSets   (NumSets),
      .NumMshrs  (NumMshrs),
      .Training  (1'b1),
      .QueueDepth(QueueDepth)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slot_i      (slot),
      .req_i       (req),
      .ret_i       (ret),
      .maint_i     (maint),
      .bank_room_o (bank_room),
      .rsp_beat_o  (rsp_beat),
      .done_o      (done),
      .pay_rd_o    (pay_rd),
      .pay_data_i  (pay_data),
      .acc_o       (acc_in),
      .acc_i       (acc_out),
      .fill_final_i(fill_final),
      .fill_rd_o   (fill_rd),
      .fill_data_i (fill_data),
      .wb_beat_o   (wb_beat),
      .err_o       (err),
      .corrected_o (corrected),
      .effect_o    (effect)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  // Row contents and the bits flipped in each stored word
  row_data_t             model_data [NumRows];
  bit        [CodeW-1:0] flips      [NumRows] [BeatsPerRow][WordsPerBeat];
  bit                    row_known  [NumRows];
  int                    row_busy   [NumRows];
  longint                row_free_at[NumRows];

  // Lookups and updates by response row
  typedef struct {
    bit         active;
    bit         update;
    int         row;
    row_data_t  expect_data;
    word_mask_t bad_words;
    bit         poisoned;
    int         single_words;
    row_data_t  grad;
    tenant_t    tenant;
    key_t       key;
    logic       epoch;
    format_e    format;
    int         beats;
    int         pay_beats;
    int         acc_beats;
    longint     last_cycle;
    longint     start;
    longint     done_cycle;
    bit         forwarded;
  } rid_rec_t;

  rid_rec_t rid_rec[NumRids];

  // Victim reads by write-back entry
  typedef struct {
    bit         active;
    int         row;
    row_data_t  expect_data;
    word_mask_t bad_words;
    bit         poisoned;
    int         beats;
    longint     last_cycle;
    longint     start;
  } wb_rec_t;

  wb_rec_t wb_rec[NumWbEntries];

  // Fill buffers by MSHR
  typedef struct {
    bit        active;
    int        row;
    row_data_t data;
    longint    final_at;
    int        beats;
    longint    last_cycle;
    longint    start;
  } fill_rec_t;

  fill_rec_t fill_rec[NumMshrs];

  // Expected and seen uncorrectable-word events
  typedef struct {
    tenant_t tenant;
    key_t    key;
  } err_key_t;

  err_key_t err_expected           [          $];
  err_key_t err_seen               [          $];

  // Gradacc model
  acc_out_t acc_sched              [longint];
  data_t    acc_store              [BeatsPerRow];
  bit       acc_store_poison       [BeatsPerRow];
  int       last_acc_row;
  bit       last_acc_valid;

  // Stimulus schedule
  slot_t    slot_at                [longint];
  da_op_t   req_at                 [longint];
  da_op_t   ret0_at                [longint];
  da_op_t   ret1_at                [longint];
  da_op_t   maint_at               [longint];
  bit       room_at                [longint];
  longint   cycle = 0;
  longint   last_slot = -100;
  longint   reset_released = 0;

  // Egress and fill read of the previous cycle
  pay_rd_t  pay_rd_prev;
  fill_rd_t fill_rd_prev;
  logic     access_prev;
  rid_t     access_rid_prev;
  beat_t    access_beat_prev;
  logic     wb_prev;

  // Counts
  int       errors = 0;
  int       checks = 0;
  int       n_lookups = 0;
  int       n_updates = 0;
  int       n_victims = 0;
  int       n_fills = 0;
  int       n_forwards = 0;
  int       n_poisoned = 0;
  int       n_injected_single = 0;
  int       n_injected_double = 0;
  int       n_slips = 0;
  longint   corrected_seen = 0;
  longint   corrected_expected = 0;

  function automatic int row_set(int row);
    return row / NumWays;
  endfunction

  function automatic int row_way(int row);
    return row % NumWays;
  endfunction

  function automatic int row_bank(int row);
    return row_set(row) % NumBanks;
  endfunction

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic data_t random_beat();
    data_t beat;
    for (int word = 0; word < DataW / 32; word++) beat[word*32+:32] = $urandom();
    return beat;
  endfunction

  function automatic row_data_t random_row();
    row_data_t row;
    for (int beat = 0; beat < BeatsPerRow; beat++) row[beat] = random_beat();
    return row;
  endfunction

  // Words holding two flipped bits cannot be corrected
  function automatic word_mask_t bad_words_of(int row);
    word_mask_t mask = '0;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      for (int word = 0; word < WordsPerBeat; word++) begin
        mask[beat][word] = ($countones(flips[row][beat][word]) >= 2);
      end
    end
    return mask;
  endfunction

  function automatic int single_words_of(int row);
    int count = 0;
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      for (int word = 0; word < WordsPerBeat; word++) begin
        if ($countones(flips[row][beat][word]) == 1) count++;
      end
    end
    return count;
  endfunction

  function automatic void clear_flips(int row);
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      for (int word = 0; word < WordsPerBeat; word++) flips[row][beat][word] = '0;
    end
  endfunction

  // Lane-wise integer sum stands in for the FP adders
  function automatic data_t add_beat(data_t row, data_t grad);
    data_t sum;
    for (int lane = 0; lane < FpLanes; lane++) begin
      sum[lane*32+:32] = row[lane*32+:32] + grad[lane*32+:32];
    end
    return sum;
  endfunction

  // Compare the good words of a beat
  function automatic void check_beat(string what, int row, int beat, data_t seen, data_t expected,
                                     bit [WordsPerBeat-1:0] bad);
    for (int word = 0; word < WordsPerBeat; word++) begin
      checks++;
      if (!bad[word] && seen[word*WordW+:WordW] !== expected[word*WordW+:WordW]) begin
        fail($sformatf(
             "%s row %0d beat %0d word %0d read %h expected %h",
             what,
             row,
             beat,
             word,
             seen[word*WordW+:WordW],
             expected[word*WordW+:WordW]
             ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Error injection into the behavioural RAM
  // ---------------------------------------------------------------------------

  function automatic int ram_addr(int row, int beat);
    return (((row_set(row) / NumBanks) * NumWays + row_way(row)) * BeatsPerRow) + beat;
  endfunction

  task automatic flip_ram_bit(int row, int beat, int word, int bit_index);
    int addr = ram_addr(row, beat);
    int position = word * CodeW + bit_index;
    case (row_bank(
        row
    ))
      0: dut.g_bank[0].u_bank.u_ram.g_flops.mem_q[addr][position] ^= 1'b1;
      1: dut.g_bank[1].u_bank.u_ram.g_flops.mem_q[addr][position] ^= 1'b1;
      2: dut.g_bank[2].u_bank.u_ram.g_flops.mem_q[addr][position] ^= 1'b1;
      default: dut.g_bank[3].u_bank.u_ram.g_flops.mem_q[addr][position] ^= 1'b1;
    endcase
    flips[row][beat][word][bit_index] ^= 1'b1;
  endtask

  function automatic bit row_quiet(int row);
    return row_known[row] && (row_busy[row] == 0) && (cycle >= row_free_at[row]);
  endfunction

  // Flip one or two new bits in one word, keeping at most two per word
  task automatic inject(int row, int beat, int word, int count);
    int first;
    int second;
    if (!row_quiet(row)) begin
      fail($sformatf("injection into busy row %0d", row));
      return;
    end
    if ($countones(flips[row][beat][word]) + count > 2) return;
    do first = $urandom_range(CodeW - 1); while (flips[row][beat][word][first]);
    flip_ram_bit(row, beat, word, first);
    if (count == 2) begin
      do second = $urandom_range(CodeW - 1); while (flips[row][beat][word][second]);
      flip_ram_bit(row, beat, word, second);
    end
    if ($countones(flips[row][beat][word]) == 2) n_injected_double++;
    else n_injected_single++;
  endtask

  // ---------------------------------------------------------------------------
  // Responders and checkers, one cycle after each edge
  // ---------------------------------------------------------------------------

  function automatic void free_row(int row);
    row_busy[row]--;
    if (row_busy[row] < 0) fail($sformatf("row %0d completed more often than issued", row));
    row_free_at[row] = cycle + 4;
  endfunction

  task automatic monitor_cycle();
    logic     access;
    rid_t     access_rid;
    beat_t    access_beat;
    acc_out_t result;
    data_t    row_beat;
    logic     poison;
    int       lane;

    // Drive payload, fill data and gradacc results for this cycle
    pay_data = pay_rd_prev.valid ? rid_rec[pay_rd_prev.rid].grad[pay_rd_prev.beat] : random_beat();
    fill_data = fill_rd_prev.valid ? fill_rec[fill_rd_prev.mshr_id].data[fill_rd_prev.beat] :
                random_beat();
    for (int mshr = 0; mshr < NumMshrs; mshr++) begin
      fill_final[mshr] = fill_rec[mshr].active && (cycle >= fill_rec[mshr].final_at);
    end
    if (!fill_final[fill_rd_prev.mshr_id] && fill_rd_prev.valid) begin
      fill_data = random_beat();
    end

    // Nothing leaves while reset is held
    if (!rst_n) begin
      if (rsp_beat.valid || done.valid || pay_rd.valid || acc_in.valid || fill_rd.valid ||
          wb_beat.valid || err.valid || effect.valid || bank_room) begin
        fail("output valid during reset");
      end
      acc_out = '0;
      pay_rd_prev = '0;
      fill_rd_prev = '0;
      access_prev = 1'b0;
      wb_prev = 1'b0;
      return;
    end

    room_at[cycle] = bank_room;
    corrected_seen += corrected;

    // Egress port: one access a cycle, beats 0 to 3 in consecutive cycles
    access      = rsp_beat.valid || pay_rd.valid;
    access_rid  = rsp_beat.valid ? rsp_beat.rid : pay_rd.rid;
    access_beat = rsp_beat.valid ? rsp_beat.beat : pay_rd.beat;
    checks++;
    if (rsp_beat.valid && pay_rd.valid) fail("response beat and payload read in one cycle");
    if (access && access_beat != 0 &&
        !(access_prev && access_rid_prev == access_rid && access_beat_prev == access_beat - 1)) begin
      fail($sformatf(
           "egress beat %0d of rid %0d not after its previous beat", access_beat, access_rid));
    end
    if (access_prev && access_beat_prev != BeatsPerRow - 1 && !(access && access_beat != 0)) begin
      fail("egress stream broken off");
    end
    if (access && access_beat == 0 && slot_at.exists(
            cycle - 1
        ) && slot_at[cycle-1].req_valid && slot_at[cycle-1].issue.opcode == OP_UPDATE) begin
      fail("egress stream starts in S+1 of an update slot");
    end
    access_prev      = access;
    access_rid_prev  = access_rid;
    access_beat_prev = access_beat;

    // Response beats of lookups
    if (rsp_beat.valid) begin
      rid_rec_t rec = rid_rec[rsp_beat.rid];
      if (!rec.active || rec.update) begin
        fail($sformatf("response beat for rid %0d with no lookup", rsp_beat.rid));
      end else begin
        if (rsp_beat.beat != rec.beats) fail("response beat out of order");
        check_beat("lookup", rec.row, rsp_beat.beat, rsp_beat.data, rec.expect_data[rsp_beat.beat],
                   rec.bad_words[rsp_beat.beat]);
        rid_rec[rsp_beat.rid].beats++;
        if (rsp_beat.beat == BeatsPerRow - 1) begin
          checks++;
          if (rsp_beat.poison !== rec.poisoned) fail("last response beat poison flag");
          if (!done.valid || done.rid != rsp_beat.rid) begin
            fail($sformatf("lookup rid %0d completion not on its last beat", rsp_beat.rid));
          end
        end
      end
    end

    // Payload reads of updates
    if (pay_rd.valid) begin
      if (!rid_rec[pay_rd.rid].active || !rid_rec[pay_rd.rid].update) begin
        fail($sformatf("payload read for rid %0d with no update", pay_rd.rid));
      end else begin
        if (pay_rd.beat != rid_rec[pay_rd.rid].pay_beats) fail("payload read out of order");
        rid_rec[pay_rd.rid].pay_beats++;
      end
    end
    pay_rd_prev = pay_rd;

    // Gradacc: take the beat, then drive the result due now
    if (acc_in.valid) begin
      rid_rec_t rec = rid_rec[acc_in.rid];
      checks++;
      if (acc_in.src != ACC_SRC_DATAARR) fail("gradacc input source");
      if (!rec.active || !rec.update) begin
        fail($sformatf("gradacc beat for rid %0d with no update", acc_in.rid));
      end else begin
        if (acc_in.beat != rec.acc_beats) fail("gradacc beat out of order");
        if (acc_in.format != rec.format) fail("gradacc format");
        if (acc_in.grad !== rec.grad[acc_in.beat]) fail("gradacc payload beat");
        if (acc_in.beat == 0) begin
          rid_rec[acc_in.rid].forwarded = acc_in.forward;
          if (acc_in.forward) begin
            n_forwards++;
            foreach (acc_sched[due]) begin
              if (acc_sched[due].beat == acc_in.beat) fail("forwarded beat still in gradacc");
            end
            if (!last_acc_valid || last_acc_row != rec.row) begin
              fail($sformatf("rid %0d forwarded without a result of row %0d", acc_in.rid, rec.row));
            end
          end else begin
            corrected_expected += rec.single_words;
            if (rec.poisoned) err_expected.push_back('{tenant: rec.tenant, key: rec.key});
          end
          last_acc_valid = 1'b1;
          last_acc_row   = rec.row;
        end else if (acc_in.forward != rid_rec[acc_in.rid].forwarded) begin
          fail("forward flag changed within a row");
        end else if (acc_in.forward) begin
          foreach (acc_sched[due]) begin
            if (acc_sched[due].beat == acc_in.beat) fail("forwarded beat still in gradacc");
          end
        end
        if (!acc_in.forward) begin
          check_beat("update read", rec.row, acc_in.beat, acc_in.row, rec.expect_data[acc_in.beat],
                     rec.bad_words[acc_in.beat]);
          if (acc_in.beat == BeatsPerRow - 1 && acc_in.poison !== rec.poisoned) begin
            fail("gradacc poison on the last beat");
          end
          if (acc_in.poison && !rec.poisoned) fail("gradacc poison on a good row");
        end
        rid_rec[acc_in.rid].acc_beats++;
        row_beat = acc_in.forward ? acc_store[acc_in.beat] : acc_in.row;
        poison = acc_in.poison || (acc_in.forward && acc_store_poison[acc_in.beat]);
        result = '0;
        result.valid = 1'b1;
        result.src = ACC_SRC_DATAARR;
        result.beat = acc_in.beat;
        result.data = add_beat(row_beat, acc_in.grad);
        result.poison = poison;
        result.rid = acc_in.rid;
        acc_sched[cycle+AccLatency] = result;
      end
    end
    if (acc_sched.exists(cycle)) begin
      acc_out = acc_sched[cycle];
      acc_sched.delete(cycle);
      acc_store[acc_out.beat] = acc_out.data;
      acc_store_poison[acc_out.beat] = acc_out.poison;
    end else begin
      acc_out = '0;
    end

    // Completions, each with its effect
    checks++;
    if (effect.valid != done.valid) fail("effect without completion or completion without effect");
    if (done.valid) begin
      rid_rec_t rec = rid_rec[done.rid];
      if (!rec.active) begin
        fail($sformatf("completion for idle rid %0d", done.rid));
      end else begin
        status_e expect_status = rec.poisoned ? ST_POISON : ST_OKAY;
        if (done.status != expect_status) begin
          fail($sformatf(
               "rid %0d row %0d status %s expected %s",
               done.rid,
               rec.row,
               done.status.name(),
               expect_status.name()
               ));
        end
        if (effect.tenant != rec.tenant || effect.epoch != rec.epoch || effect.count != 1) begin
          fail("effect fields");
        end
        if (rec.update && (rec.acc_beats != BeatsPerRow || rec.pay_beats != BeatsPerRow)) begin
          fail($sformatf("update rid %0d completed before its beats", done.rid));
        end
        if (!rec.update && rec.beats != BeatsPerRow) fail("lookup completed early");
        rid_rec[done.rid].active = 1'b0;
        rid_rec[done.rid].done_cycle = cycle;
        if (rec.poisoned) n_poisoned++;
        free_row(rec.row);
      end
    end

    // Victim beats into write-back entries
    if (wb_beat.valid) begin
      wb_rec_t rec = wb_rec[wb_beat.wb_id];
      if (!rec.active) begin
        fail($sformatf("write-back beat for idle entry %0d", wb_beat.wb_id));
      end else begin
        if (wb_beat.beat != rec.beats) fail("write-back beat out of order");
        if (wb_beat.beat != 0 && !wb_prev) fail("write-back beats not consecutive");
        check_beat("victim", rec.row, wb_beat.beat, wb_beat.data, rec.expect_data[wb_beat.beat],
                   rec.bad_words[wb_beat.beat]);
        wb_rec[wb_beat.wb_id].beats++;
        if (wb_beat.beat == BeatsPerRow - 1) begin
          checks++;
          if (wb_beat.poison !== rec.poisoned) fail("write-back row poison flag");
          if (rec.poisoned) n_poisoned++;
          wb_rec[wb_beat.wb_id].active = 1'b0;
          free_row(rec.row);
        end
      end
    end
    wb_prev = wb_beat.valid && wb_beat.beat != BeatsPerRow - 1;

    // Fill buffer reads
    if (fill_rd.valid) begin
      fill_rec_t rec = fill_rec[fill_rd.mshr_id];
      checks++;
      if (!rec.active) begin
        fail($sformatf("fill read of idle MSHR %0d", fill_rd.mshr_id));
      end else begin
        if (cycle < rec.final_at) fail("fill read before the buffer is final");
        if (fill_rd.beat != rec.beats) fail("fill read out of order");
        if (fill_rd.beat != 0 && rec.last_cycle != cycle - 1) fail("fill reads not consecutive");
        fill_rec[fill_rd.mshr_id].beats++;
        fill_rec[fill_rd.mshr_id].last_cycle = cycle;
      end
    end
    if (fill_rd_prev.valid && fill_rd_prev.beat == BeatsPerRow - 1) begin
      // The write lands within two cycles of the last data beat
      fill_rec[fill_rd_prev.mshr_id].active = 1'b0;
      free_row(fill_rec[fill_rd_prev.mshr_id].row);
      row_free_at[fill_rec[fill_rd_prev.mshr_id].row] = cycle + 3;
    end
    fill_rd_prev = fill_rd;

    // Uncorrectable-word events
    if (err.valid) begin
      checks++;
      if (err.code != ERR_ECC_UNCORR) fail("error code");
      err_seen.push_back('{tenant: err.tenant, key: err.key});
    end

    // Outstanding operations finish in time
    for (int rid = 0; rid < NumRids; rid++) begin
      if (rid_rec[rid].active && cycle - rid_rec[rid].start > Timeout) begin
        $fatal(1, "rid %0d row %0d did not complete", rid, rid_rec[rid].row);
      end
    end
    for (int entry = 0; entry < NumWbEntries; entry++) begin
      if (wb_rec[entry].active && cycle - wb_rec[entry].start > Timeout) begin
        $fatal(1, "victim into entry %0d did not complete", entry);
      end
    end
    for (int mshr = 0; mshr < NumMshrs; mshr++) begin
      if (fill_rec[mshr].active && cycle > fill_rec[mshr].final_at + Timeout) begin
        $fatal(1, "fill of MSHR %0d did not complete", mshr);
      end
    end
  endtask

  always @(posedge clk) begin
    #1;
    cycle++;
    monitor_cycle();
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "tb_dataarr: watchdog at cycle %0d", cycle);
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Advance one cycle and drive the operations due in it
  task automatic tick();
    @(posedge clk);
    #2;
    slot = slot_at.exists(cycle) ? slot_at[cycle] : '0;
    req = req_at.exists(cycle) ? req_at[cycle] : '0;
    ret = {
      ret1_at.exists(cycle) ? ret1_at[cycle] : '0, ret0_at.exists(cycle) ? ret0_at[cycle] : '0
    };
    maint = maint_at.exists(cycle) ? maint_at[cycle] : '0;
  endtask

  function automatic da_op_t make_op(da_op_e kind, int row);
    da_op_t op = '0;
    op.valid  = 1'b1;
    op.op     = kind;
    op.set    = set_t'(row_set(row));
    op.way    = way_t'(row_way(row));
    op.tenant = tenant_t'($urandom_range(MaxTenants - 1));
    op.key    = key_t'({$urandom(), $urandom()});
    op.format = format_e'($urandom_range(1));
    op.epoch  = $urandom_range(1);
    return op;
  endfunction

  function automatic int free_rid();
    int start = $urandom_range(NumRids - 1);
    for (int offset = 0; offset < NumRids; offset++) begin
      int rid = (start + offset) % NumRids;
      if (!rid_rec[rid].active) return rid;
    end
    return -1;
  endfunction

  function automatic int free_wb();
    for (int entry = 0; entry < NumWbEntries; entry++) if (!wb_rec[entry].active) return entry;
    return -1;
  endfunction

  function automatic int free_mshr();
    int start = $urandom_range(NumMshrs - 1);
    for (int offset = 0; offset < NumMshrs; offset++) begin
      int mshr = (start + offset) % NumMshrs;
      if (!fill_rec[mshr].active) return mshr;
    end
    return -1;
  endfunction

  // Model a lookup or update at the cycle its slot starts
  function automatic da_op_t plan_rid_op(bit update, int row, longint due);
    int rid = free_rid();
    da_op_t op;
    if (rid < 0 || !row_known[row]) return '0;
    op = make_op(update ? DA_UPDATE : DA_LOOKUP, row);
    op.rid = rid_t'(rid);
    rid_rec[rid] = '{
        active: 1'b1,
        update: update,
        row: row,
        expect_data: model_data[row],
        bad_words: bad_words_of(row),
        poisoned: bad_words_of(row) != '0,
        single_words: single_words_of(row),
        grad: random_row(),
        tenant: op.tenant,
        key: op.key,
        epoch: op.epoch,
        format: op.format,
        beats: 0,
        pay_beats: 0,
        acc_beats: 0,
        last_cycle: 0,
        start: due,
        done_cycle: 0,
        forwarded: 1'b0
    };
    row_busy[row]++;
    if (update) begin
      n_updates++;
      if (!rid_rec[rid].poisoned) begin
        for (int beat = 0; beat < BeatsPerRow; beat++) begin
          model_data[row][beat] = add_beat(model_data[row][beat], rid_rec[rid].grad[beat]);
        end
        clear_flips(row);
      end
    end else begin
      n_lookups++;
      corrected_expected += rid_rec[rid].single_words;
      if (rid_rec[rid].poisoned) err_expected.push_back('{tenant: op.tenant, key: op.key});
    end
    return op;
  endfunction

  function automatic da_op_t plan_victim(int row, longint due);
    int entry = free_wb();
    da_op_t op;
    if (entry < 0 || !row_known[row]) return '0;
    op = make_op(DA_VICTIM, row);
    op.wb_id = wb_id_t'(entry);
    wb_rec[entry] = '{
        active: 1'b1,
        row: row,
        expect_data: model_data[row],
        bad_words: bad_words_of(row),
        poisoned: bad_words_of(row) != '0,
        beats: 0,
        last_cycle: 0,
        start: due
    };
    row_busy[row]++;
    n_victims++;
    corrected_expected += single_words_of(row);
    if (wb_rec[entry].poisoned) err_expected.push_back('{tenant: op.tenant, key: op.key});
    return op;
  endfunction

  function automatic da_op_t plan_fill(int row, longint due, int final_delay);
    int mshr = free_mshr();
    da_op_t op;
    if (mshr < 0) return '0;
    op = make_op(DA_FILL, row);
    op.mshr_id = mshr_id_t'(mshr);
    fill_rec[mshr] = '{
        active: 1'b1,
        row: row,
        data: random_row(),
        final_at: cycle + final_delay,
        beats: 0,
        last_cycle: 0,
        start: due
    };
    row_busy[row]++;
    n_fills++;
    model_data[row] = fill_rec[mshr].data;
    clear_flips(row);
    row_known[row] = 1'b1;
    return op;
  endfunction

  // One slot: the retirement (victim, fill or both on one row), then the
  // request or a maintenance victim read
  typedef enum int {
    RET_NONE,
    RET_VICTIM,
    RET_FILL,
    RET_BOTH,
    RET_FILL_SECOND
  } ret_kind_e;

  typedef enum int {
    REQ_NONE,
    REQ_LOOKUP,
    REQ_UPDATE,
    REQ_MAINT
  } req_kind_e;

  typedef struct {
    ret_kind_e ret_kind;
    int        ret_row;
    int        fill_delay;
    req_kind_e req_kind;
    int        req_row;
  } plan_t;

  // Wait for the slot timer and bank room, then start the slot
  task automatic issue_slot(plan_t plan);
    longint due;
    slot_t  new_slot;
    do
      tick();
    while (!(rst_n && cycle >= last_slot + SlotGap && room_at.exists(
        cycle - 1
    ) && room_at[cycle-1]));
    due = cycle + 3;
    new_slot = '0;
    new_slot.valid = 1'b1;
    case (plan.ret_kind)
      RET_VICTIM: ret0_at[due] = plan_victim(plan.ret_row, due);
      RET_FILL: ret0_at[due] = plan_fill(plan.ret_row, due, plan.fill_delay);
      RET_FILL_SECOND: ret1_at[due] = plan_fill(plan.ret_row, due, plan.fill_delay);
      RET_BOTH: begin
        ret0_at[due] = plan_victim(plan.ret_row, due);
        ret1_at[due] = plan_fill(plan.ret_row, due, plan.fill_delay);
      end
      default: ;
    endcase
    case (plan.req_kind)
      REQ_LOOKUP, REQ_UPDATE: begin
        req_at[due] = plan_rid_op(plan.req_kind == REQ_UPDATE, plan.req_row, due);
        new_slot.req_valid = 1'b1;
        new_slot.issue.opcode = (plan.req_kind == REQ_UPDATE) ? OP_UPDATE : OP_LOOKUP;
      end
      REQ_MAINT: begin
        maint_at[due] = plan_victim(plan.req_row, due);
        new_slot.maint_valid = 1'b1;
      end
      default: ;
    endcase
    slot_at[cycle] = new_slot;
    slot = new_slot;
    last_slot = cycle;
  endtask

  function automatic plan_t empty_plan();
    return '{ret_kind: RET_NONE, ret_row: 0, fill_delay: 0, req_kind: REQ_NONE, req_row: 0};
  endfunction

  task automatic slot_req(req_kind_e kind, int row);
    plan_t plan = empty_plan();
    plan.req_kind = kind;
    plan.req_row  = row;
    issue_slot(plan);
  endtask

  task automatic slot_fill(int row, int final_delay);
    plan_t plan = empty_plan();
    plan.ret_kind = RET_FILL;
    plan.ret_row = row;
    plan.fill_delay = final_delay;
    issue_slot(plan);
  endtask

  // Wait until every operation has completed
  task automatic drain();
    bit busy;
    int waited = 0;
    do begin
      tick();
      busy = 0;
      foreach (rid_rec[rid]) busy |= rid_rec[rid].active;
      foreach (wb_rec[entry]) busy |= wb_rec[entry].active;
      foreach (fill_rec[mshr]) busy |= fill_rec[mshr].active;
      waited++;
      if (waited > 20 * Timeout) $fatal(1, "drain did not finish");
    end while (busy);
    repeat (8) tick();
  endtask

  function automatic int row_of(int set, int way);
    return set * NumWays + way;
  endfunction

  // Hot rows: two sets per bank and four ways, to make rows meet
  function automatic int random_row_hot();
    int set = ($urandom_range(1) * NumBanks + $urandom_range(NumBanks - 1)) % NumSets;
    return row_of(set, $urandom_range(3));
  endfunction

  function automatic int random_row_any();
    return $urandom_range(NumRows - 1);
  endfunction

  function automatic int random_known_row();
    int row;
    do
    row = ($urandom_range(2) == 0) ? random_row_any() : random_row_hot();
    while (!row_known[row]);
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------------

  task automatic fill_all_rows(bit only_unknown);
    for (int row = 0; row < NumRows; row++) begin
      plan_t plan = empty_plan();
      if (row % 128 == 127) $display("tb_dataarr: filled %0d rows", row + 1);
      if (only_unknown && row_known[row]) continue;
      while (free_mshr() < 0) tick();
      plan.ret_kind = ($urandom_range(1) == 0) ? RET_FILL : RET_FILL_SECOND;
      plan.ret_row = row;
      plan.fill_delay = $urandom_range(3);
      issue_slot(plan);
    end
    drain();
  endtask

  // Lookup to an idle bank: operation in to first beat out
  task automatic measure_hit_path();
    int row = row_of(5, 3);
    longint arrival;
    int rid;
    slot_req(REQ_LOOKUP, row);
    arrival = cycle + 3;
    rid = req_at[arrival].rid;
    while (!(rsp_beat.valid && rsp_beat.rid == rid && rsp_beat.beat == 0)) tick();
    $display("MEASURE hit_path_cycles=%0d", cycle - arrival);
    checks++;
    if (cycle - arrival > HitPathBudget)
      fail($sformatf("hit path took %0d cycles", cycle - arrival));
    drain();
  endtask

  // A lookup whose stream would start in S+1 of an update slot slips a cycle
  task automatic check_slip();
    int lookup_row = row_of(6, 1);
    int update_row = row_of(9, 2);
    longint arrival;
    int rid;
    plan_t plan = empty_plan();
    slot_req(REQ_LOOKUP, lookup_row);
    arrival = cycle + 3;
    rid = req_at[arrival].rid;
    // Start the update slot one cycle after the earliest, in S0+5
    last_slot = cycle + 1;
    plan.req_kind = REQ_UPDATE;
    plan.req_row = update_row;
    issue_slot(plan);
    while (!(rsp_beat.valid && rsp_beat.rid == rid && rsp_beat.beat == 0)) tick();
    checks++;
    if (cycle - arrival != HitPathBudget + 1) begin
      fail($sformatf("slipped lookup started %0d cycles after arrival", cycle - arrival));
    end else begin
      n_slips++;
    end
    drain();
  endtask

  // Back-to-back updates to one row chain through gradacc, one per slot
  task automatic check_forward_chain(int row, int count, bit poison_first);
    int     rids    [$];
    longint arrival;
    if (poison_first) begin
      inject(row, $urandom_range(3), $urandom_range(WordsPerBeat - 1), 2);
    end
    for (int update = 0; update < count; update++) begin
      slot_req(REQ_UPDATE, row);
      rids.push_back(req_at[cycle+3].rid);
    end
    drain();
    for (int update = 0; update < count; update++) begin
      checks++;
      if (update > 0 && !rid_rec[rids[update]].forwarded) begin
        fail($sformatf("update %0d of the chain was not forwarded", update));
      end
      // The first chained update waits one cycle in the queue, the rest follow each slot
      if (update > 0 && rid_rec[rids[update]].done_cycle - rid_rec[rids[update-1]].done_cycle !=
          SlotCycles + ((update == 1) ? 1 : 0)) begin
        fail($sformatf(
             "chained update %0d completed %0d cycles after the previous",
             update,
             rid_rec[rids[update]].done_cycle - rid_rec[rids[update-1]].done_cycle
             ));
      end
    end
    // Read the row back
    slot_req(REQ_LOOKUP, row);
    drain();
  endtask

  // An update to another row between two updates stops the chain
  task automatic check_chain_broken();
    int row = row_of(12, 2);
    int other = row_of(13, 1);
    int second_rid;
    slot_req(REQ_UPDATE, row);
    slot_req(REQ_UPDATE, other);
    slot_req(REQ_UPDATE, row);
    second_rid = req_at[cycle+3].rid;
    drain();
    checks++;
    if (rid_rec[second_rid].forwarded) fail("update forwarded across another row's update");
    slot_req(REQ_LOOKUP, row);
    drain();
  endtask

  // An uncorrectable word in each beat of a lookup, and the refill after
  task automatic check_poison_beats();
    int row = row_of(10, 7);
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      int seen_before = err_seen.size();
      inject(row, beat, $urandom_range(WordsPerBeat - 1), 2);
      slot_req(REQ_LOOKUP, row);
      drain();
      checks++;
      if (err_seen.size() != seen_before + 1) fail("uncorrectable lookup not logged once");
      slot_fill(row, 2);
      drain();
    end
  endtask

  // Operations on other rows pass a placeholder and a fill that waits
  task automatic check_passing();
    int update_row = row_of(16, 0);
    int lookup_row = row_of(20, 5);
    int fill_row = row_of(17, 3);
    int passer_row = row_of(21, 4);
    int update_rid;
    int lookup_rid;
    int blocked_rid;
    int fill_mshr;
    slot_req(REQ_UPDATE, update_row);
    update_rid = req_at[cycle+3].rid;
    slot_req(REQ_LOOKUP, lookup_row);
    lookup_rid = req_at[cycle+3].rid;
    drain();
    checks++;
    if (rid_rec[lookup_rid].done_cycle >= rid_rec[update_rid].done_cycle) begin
      fail("lookup of another row did not pass the update placeholder");
    end
    slot_fill(fill_row, 200);
    fill_mshr = ret0_at[cycle+3].mshr_id;
    slot_req(REQ_LOOKUP, passer_row);
    lookup_rid = req_at[cycle+3].rid;
    slot_req(REQ_LOOKUP, fill_row);
    blocked_rid = req_at[cycle+3].rid;
    repeat (60) tick();
    checks++;
    if (rid_rec[lookup_rid].active) fail("lookup of another row did not pass a waiting fill");
    if (!fill_rec[fill_mshr].active) fail("fill written before its buffer was final");
    if (!rid_rec[blocked_rid].active) fail("lookup passed the fill of its own row");
    drain();
  endtask

  // Fill one bank with fills that are not final, then release them
  task automatic check_bank_room();
    int accepted = 0;
    int row;
    bit went_low = 0;
    longint release_at = cycle + 100000;
    for (int fill = 0; fill < QueueDepth && !went_low; fill++) begin
      plan_t plan = empty_plan();
      row = row_of(4 * (fill % (NumSets / NumBanks)), fill / (NumSets / NumBanks));
      plan.ret_kind = RET_FILL;
      plan.ret_row = row;
      plan.fill_delay = 100000;
      // Start the slot only while the room check allows it
      do
      tick();
      while (!(cycle >= last_slot + SlotGap && room_at[cycle-1]) && cycle < last_slot + 40);
      if (!(cycle >= last_slot + SlotGap && room_at[cycle-1])) begin
        went_low = 1;
      end else begin
        longint due = cycle + 3;
        ret0_at[due] = plan_fill(row, due, 100000);
        slot = '{valid: 1'b1, req_valid: 1'b0, maint_valid: 1'b0, issue: '0};
        slot_at[cycle] = slot;
        last_slot = cycle;
        accepted++;
      end
    end
    repeat (8) tick();
    checks++;
    $display("tb_dataarr: bank room held %0d waiting fills", accepted);
    if (!went_low || bank_room) fail("bank room stayed high with a full queue");
    // Room stays while a whole slot still fits beside the waiting entries
    if (accepted != QueueDepth - EntriesPerSlot + 1) begin
      fail($sformatf(
           "bank room fell after %0d entries, expected %0d",
           accepted,
           QueueDepth - EntriesPerSlot + 1
           ));
    end
    for (int mshr = 0; mshr < NumMshrs; mshr++) begin
      if (fill_rec[mshr].active) fill_rec[mshr].final_at = cycle + $urandom_range(20);
    end
    drain();
    checks++;
    if (!bank_room) fail("bank room did not return");
  endtask

  // Random traffic with error injection
  task automatic random_traffic(int slots);
    for (int count = 0; count < slots; count++) begin
      plan_t plan = empty_plan();
      int pick = $urandom_range(99);
      if (pick < 12) begin
        plan.ret_kind = RET_BOTH;
      end else if (pick < 18) begin
        plan.ret_kind = RET_FILL;
      end else if (pick < 21) begin
        plan.ret_kind = RET_FILL_SECOND;
      end else if (pick < 28) begin
        plan.ret_kind = RET_VICTIM;
      end
      plan.ret_row = random_known_row();
      plan.fill_delay = ($urandom_range(3) == 0) ? 0 : $urandom_range(40);
      pick = $urandom_range(99);
      if (pick < 40) plan.req_kind = REQ_LOOKUP;
      else if (pick < 80) plan.req_kind = REQ_UPDATE;
      else if (pick < 88) plan.req_kind = REQ_MAINT;
      plan.req_row = ($urandom_range(3) == 0) ? plan.ret_row : random_known_row();
      issue_slot(plan);

      // Sometimes pause, sometimes flip bits in a quiet row
      if ($urandom_range(7) == 0) repeat ($urandom_range(12)) tick();
      if ($urandom_range(9) == 0) begin
        int row = random_known_row();
        if (row_quiet(row)) begin
          inject(row, $urandom_range(3), $urandom_range(WordsPerBeat - 1), ($urandom_range(4
                 ) == 0) ? 2 : 1);
        end
      end
      if (count % 500 == 499) begin
        $display("tb_dataarr: %0d random slots, %0d checks, %0d errors", count + 1, checks, errors);
      end
    end
  endtask

  // Reset in mid-traffic, then an operation in the first cycle after it
  task automatic reset_mid_traffic();
    int row;
    random_traffic(40);
    repeat ($urandom_range(6)) tick();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    // Rows with operations in flight are unknown after reset
    for (int index = 0; index < NumRows; index++) begin
      if (row_busy[index] != 0) begin
        row_known[index] = 1'b0;
        row_busy[index]  = 0;
        clear_flips(index);
      end
    end
    foreach (rid_rec[rid]) rid_rec[rid].active = 1'b0;
    foreach (wb_rec[entry]) wb_rec[entry].active = 1'b0;
    foreach (fill_rec[mshr]) fill_rec[mshr].active = 1'b0;
    acc_sched.delete();
    last_acc_valid = 1'b0;
    slot_at.delete();
    req_at.delete();
    ret0_at.delete();
    ret1_at.delete();
    maint_at.delete();
    err_expected.delete();
    err_seen.delete();
    corrected_expected = 0;
    corrected_seen = 0;
    // Present a lookup and a victim read to the first edge out of reset
    @(negedge clk);
    rst_n = 1'b1;
    reset_released = cycle;
    do row = random_known_row(); while (!row_quiet(row));
    req = plan_rid_op(1'b0, row, cycle);
    ret = {da_op_t'('0), plan_victim(random_known_row(), cycle)};
    slot = '0;
    maint = '0;
    last_slot = -100;
    $display("tb_dataarr: reset in mid-traffic, lookup of row %0d in the first cycle", row);
    drain();
    fill_all_rows(1'b1);
  endtask

  // Read every row back through write-back entries
  task automatic sweep_rows();
    for (int row = 0; row < NumRows; row++) begin
      plan_t plan = empty_plan();
      if (!row_known[row]) continue;
      while (free_wb() < 0) tick();
      plan.req_kind = REQ_MAINT;
      plan.req_row  = row;
      issue_slot(plan);
    end
    drain();
  endtask

  // Match logged errors against the expected ones
  task automatic check_errors();
    checks++;
    if (err_seen.size() != err_expected.size()) begin
      fail($sformatf(
           "%0d uncorrectable events logged, %0d expected", err_seen.size(), err_expected.size()));
    end
    foreach (err_expected[index]) begin
      int found[$] = err_seen.find_first_index(
      item
      ) with (item.tenant == err_expected[index].tenant && item.key == err_expected[index].key);
      checks++;
      if (found.size() == 0) fail("expected uncorrectable event missing");
      else err_seen.delete(found[0]);
    end
    err_expected.delete();
    err_seen.delete();
    checks++;
    if (corrected_seen != corrected_expected) begin
      fail($sformatf("%0d corrected words counted, %0d expected", corrected_seen, corrected_expected
           ));
    end
  endtask

  initial begin
    slot = '0;
    req = '0;
    ret = '0;
    maint = '0;
    pay_data = '0;
    acc_out = '0;
    fill_final = '0;
    fill_data = '0;
    pay_rd_prev = '0;
    fill_rd_prev = '0;
    access_prev = 1'b0;
    wb_prev = 1'b0;
    last_acc_valid = 1'b0;
    last_acc_row = 0;
    foreach (row_known[row]) begin
      row_known[row] = 1'b0;
      row_busy[row] = 0;
      row_free_at[row] = 0;
      clear_flips(row);
    end
    foreach (rid_rec[rid]) rid_rec[rid].active = 1'b0;
    foreach (wb_rec[entry]) wb_rec[entry].active = 1'b0;
    foreach (fill_rec[mshr]) fill_rec[mshr].active = 1'b0;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) tick();

    $display("tb_dataarr: fill every row");
    fill_all_rows(1'b0);
    check_errors();

    $display("tb_dataarr: directed cases");
    measure_hit_path();
    check_slip();
    check_forward_chain(row_of(3, 9), 8, 1'b0);
    check_forward_chain(row_of(7, 4), 4, 1'b1);
    check_chain_broken();
    check_poison_beats();
    check_passing();
    check_bank_room();
    check_errors();

    $display("tb_dataarr: random traffic");
    random_traffic(RandomSlots);
    drain();
    check_errors();

    $display("tb_dataarr: reset in mid-traffic");
    reset_mid_traffic();
    random_traffic(AfterResetSlots);
    drain();

    $display("tb_dataarr: sweep every row");
    sweep_rows();
    check_errors();

    $display("tb_dataarr: %0d lookups, %0d updates (%0d forwarded), %0d victims, %0d fills",
             n_lookups, n_updates, n_forwards, n_victims, n_fills);
    $display("tb_dataarr: %0d single and %0d double flips, %0d poisoned rows, %0d slips",
             n_injected_single, n_injected_double, n_poisoned, n_slips);
    $display("tb_dataarr: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && n_lookups > 1000 && n_updates > 1000 && n_forwards > 20 &&
        n_victims > 500 && n_fills > 500 && n_injected_double > 10 && n_injected_single > 30 &&
        n_slips > 0) begin
      $display("tb_dataarr: PASS");
    end else begin
      $fatal(1, "tb_dataarr: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
