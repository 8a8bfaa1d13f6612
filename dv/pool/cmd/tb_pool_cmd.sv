// Pooling engine intake, framing and gradient buffer test

module tb_pool_cmd #(
    parameter bit Training = 1'b1,
    parameter string Name = "tb_pool_cmd"
);
  import bzt_pkg::*;
  import bzt_pool_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned StallLimit = 20000;

  // Entry packing of the register header over DPI
  import "DPI-C" function int unsigned pool_regs_entry_word(
    input int unsigned word,
    input int unsigned weight_bits,
    input int unsigned table_index,
    input int unsigned row,
    input int unsigned direction,
    input int unsigned empty,
    input int unsigned bag_id
  );

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  logic                              idx_tvalid = 1'b0;
  logic                              idx_tready;
  pool_entry_t                       idx_tdata = '0;
  logic                              idx_tlast = 1'b0;
  logic                              grad_tvalid = 1'b0;
  logic                              grad_tready;
  data_t                             grad_tdata = '0;
  logic                              grad_tlast = 1'b0;
  logic                              enable = 1'b0;
  logic          [    NumTables-1:0] format = '0;
  logic                              cmd_valid;
  pool_cmd_t                         cmd;
  logic                              cmd_ready = 1'b0;
  logic                              grad_present;
  pool_grad_rd_t                     grad_rd = '0;
  data_t                             grad_data;
  logic                              grad_release = 1'b0;
  logic          [GradRowCountW-1:0] grad_rows;
  pool_err_evt_t                     err;

  bzt_pool_cmd #(
      .Training(Training)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .idx_tvalid_i  (idx_tvalid),
      .idx_tready_o  (idx_tready),
      .idx_tdata_i   (idx_tdata),
      .idx_tlast_i   (idx_tlast),
      .grad_tvalid_i (grad_tvalid),
      .grad_tready_o (grad_tready),
      .grad_tdata_i  (grad_tdata),
      .grad_tlast_i  (grad_tlast),
      .enable_i      (enable),
      .format_i      (format),
      .cmd_valid_o   (cmd_valid),
      .cmd_o         (cmd),
      .cmd_ready_i   (cmd_ready),
      .grad_present_o(grad_present),
      .grad_rd_i     (grad_rd),
      .grad_data_o   (grad_data),
      .grad_release_i(grad_release),
      .grad_rows_o   (grad_rows),
      .err_o         (err)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint last_progress = 0;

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
    if (cycle - last_progress > StallLimit) begin
      $fatal(1, "%s: no progress for %0d cycles", Name, StallLimit);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  typedef struct {
    pool_entry_t entry;
    bit          last;
  } stim_entry_t;

  typedef logic [BeatsPerRow-1:0][DataW-1:0] grad_row_t;

  stim_entry_t idx_stream[$];
  grad_row_t grad_stream[$];

  // Mix of the generated bags, in percent
  int g_bags = 100;
  int g_max_len = 12;
  int g_backward = 40;
  int g_empty_bag = 8;
  int g_empty_entry = 5;
  int g_direction_flip = 4;
  int g_format_flip = 6;

  // Source pacing, in percent
  int p_idx_valid = 70;
  int p_grad_valid = 70;
  int p_ready = 70;
  int grad_delay = 0;

  // Extra cycles before a release, beyond the pace of the specification, to
  // keep every row waiting for its release
  int release_slack = 0;

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < int'(DataW / 32); word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // A table whose format bit is the given one, or any if none has it
  function automatic table_t table_with_format(bit format_bit);
    for (int attempt = 0; attempt < 64; attempt++) begin
      table_t candidate = table_t'($urandom);
      if (format[candidate] == format_bit) return candidate;
    end
    return table_t'($urandom);
  endfunction

  function automatic pool_entry_t make_entry(table_t table_id, direction_e direction, bit empty,
                                             bag_id_t bag_id);
    pool_entry_t        entry;
    logic        [95:0] words;
    fp32_t              weight = $urandom;
    row_t               row = row_t'($urandom);

    // Pack half the entries with the header's routine, the other half with
    // random reserved bits
    if ($urandom_range(1) == 0) begin
      for (int word = 0; word < 3; word++) begin
        words[word*32+:32] =
            pool_regs_entry_word(word, weight, table_id, row, direction, empty, bag_id);
      end
      entry = pool_entry_t'(words);
    end else begin
      entry = pool_entry_t'({$urandom, $urandom, $urandom});
      entry.weight = weight;
      entry.row = row;
      entry.table_id = table_id;
      entry.direction = direction;
      entry.empty = empty;
      entry.bag_id = bag_id;
    end
    return entry;
  endfunction

  // Append bags to the index stream and their rows to the gradient stream
  function automatic void generate_bags(int bags);
    for (int bag = 0; bag < bags; bag++) begin
      direction_e direction = ($urandom_range(99) < g_backward) ? DIR_BACKWARD : DIR_FORWARD;
      bit         first_format = 1'($urandom);
      int         length = $urandom_range(1, g_max_len);
      bit         empty_bag = $urandom_range(99) < g_empty_bag;
      if (empty_bag) length = 1;
      for (int index = 0; index < length; index++) begin
        stim_entry_t stim;
        direction_e  entry_direction = direction;
        bit          entry_format = first_format;
        bit          empty = empty_bag || ($urandom_range(99) < g_empty_entry);
        if (index > 0 && $urandom_range(99) < g_direction_flip) begin
          entry_direction = direction_e'(!direction);
        end
        if (index > 0 && $urandom_range(99) < g_format_flip) entry_format = !first_format;
        stim.entry = make_entry(table_with_format(entry_format), entry_direction, empty,
                                bag_id_t'($urandom));
        stim.last = index == length - 1;
        idx_stream.push_back(stim);
      end
      if (Training && direction == DIR_BACKWARD) begin
        grad_row_t row;
        for (int beat = 0; beat < int'(BeatsPerRow); beat++) row[beat] = random_data();
        grad_stream.push_back(row);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------

  bit no_first_gap = 1'b0;

  task automatic run_index_source();
    bit gap = !no_first_gap;
    while (idx_stream.size() != 0) begin
      stim_entry_t stim = idx_stream.pop_front();
      while (gap && $urandom_range(99) >= p_idx_valid) @(negedge clk);
      gap = 1'b1;
      idx_tvalid = 1'b1;
      idx_tdata = stim.entry;
      idx_tlast = stim.last;
      do @(posedge clk); while (!idx_tready);
      @(negedge clk);
      idx_tvalid = 1'b0;
      idx_tdata  = pool_entry_t'({$urandom, $urandom, $urandom});
      idx_tlast  = 1'($urandom);
    end
  endtask

  task automatic run_grad_source();
    bit gap = !no_first_gap;
    repeat (grad_delay) @(negedge clk);
    while (grad_stream.size() != 0) begin
      grad_row_t row = grad_stream.pop_front();
      for (int beat = 0; beat < int'(BeatsPerRow); beat++) begin
        while (gap && $urandom_range(99) >= p_grad_valid) @(negedge clk);
        gap = 1'b1;
        grad_tvalid = 1'b1;
        grad_tdata = row[beat];
        grad_tlast = beat == BeatsPerRow - 1;
        do @(posedge clk); while (!grad_tready);
        @(negedge clk);
        grad_tvalid = 1'b0;
        grad_tdata  = random_data();
        grad_tlast  = 1'($urandom);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: framing of accepted entries, in order
  // ---------------------------------------------------------------------------

  typedef struct {
    pool_entry_t entry;
    bit          last;
    bit [1:0]    format_seen;
  } accepted_t;

  accepted_t     accepted                   [$];
  pool_err_evt_t seen_err                   [$];
  grad_row_t     grad_sent                  [$];

  bit            m_first;
  direction_e    m_direction;
  format_e       m_format;
  bag_id_t       m_bag_id;
  int            m_bwd_bags;
  int            m_row;
  longint        grad_beats_taken;
  grad_row_t     grad_building;
  int            releases_sent;

  // Statistics
  int            stat_entries = 0;
  int            stat_bags = 0;
  int            stat_bwd_bags = 0;
  int            stat_lookups = 0;
  int            stat_updates = 0;
  int            stat_empty = 0;
  int            stat_refused               [3];
  int            stat_format_either = 0;
  int            stat_reads = 0;
  int            stat_rows = 0;
  int            stat_full_rows = 0;
  int            stat_rows_ahead = 0;
  int            stat_none_after_update = 0;
  int            stat_idx_full = 0;
  int            stat_before_release = 0;

  function automatic void model_reset();
    accepted.delete();
    seen_err.delete();
    grad_sent.delete();
    m_first = 1'b1;
    m_direction = DIR_FORWARD;
    m_format = FMT_FP32;
    m_bag_id = '0;
    m_bwd_bags = 0;
    m_row = -1;
    grad_beats_taken = 0;
    releases_sent = 0;
  endfunction

  // Check one framed entry against the next accepted one
  function automatic void check_cmd(pool_cmd_t got);
    accepted_t   head;
    direction_e  direction;
    format_e     bag_format;
    bag_id_t     bag_id;
    bit          refuse_backward;
    bit          refuse_direction;
    bit          may_match;
    bit          may_differ;
    bit          refused;
    pool_err_e   code;
    entry_kind_e kind;

    if (accepted.size() == 0) begin
      fail("framed entry with none accepted");
      return;
    end
    head = accepted.pop_front();
    stat_entries++;

    // The first entry sets the bag; its format is one its table had since
    // it was accepted
    if (m_first) begin
      direction = Training ? head.entry.direction : DIR_FORWARD;
      if (!head.format_seen[got.format]) fail("bag format its table never had");
      bag_format = got.format;
      bag_id = head.entry.bag_id;
      stat_bags++;
      if (direction == DIR_BACKWARD) begin
        m_row = m_bwd_bags;
        m_bwd_bags++;
        stat_bwd_bags++;
      end
    end else begin
      direction = m_direction;
      bag_format = m_format;
      bag_id = m_bag_id;
    end

    // Refuse on the first check that applies
    refuse_backward = !Training && (head.entry.direction == DIR_BACKWARD);
    refuse_direction = head.entry.direction != direction;
    may_match = head.format_seen[bag_format];
    may_differ = head.format_seen[!bag_format];
    if (may_match && may_differ) stat_format_either++;
    code = POOL_ERR_NONE;
    if (head.entry.empty) refused = 1'b0;
    else if (refuse_backward) code = POOL_ERR_BACKWARD;
    else if (refuse_direction) code = POOL_ERR_DIRECTION;
    else if (!may_match) code = POOL_ERR_FORMAT;
    else if (may_differ && got.status == ST_DECERR) code = POOL_ERR_FORMAT;
    refused = code != POOL_ERR_NONE;

    if (head.entry.empty || refused) kind = KIND_NONE;
    else if (direction == DIR_BACKWARD) kind = KIND_UPDATE;
    else kind = KIND_LOOKUP;

    check_equal("cmd kind", got.kind, kind);
    check_equal("cmd table", got.table_id, head.entry.table_id);
    check_equal("cmd row", got.row, head.entry.row);
    check_equal("cmd weight", got.weight, head.entry.weight);
    check_equal("cmd format", got.format, bag_format);
    check_equal("cmd direction", got.direction, direction);
    check_equal("cmd first", got.first, m_first);
    check_equal("cmd last", got.last, head.last);
    check_equal("cmd bag id", got.bag_id, bag_id);
    check_equal("cmd status", got.status, refused ? ST_DECERR : ST_OKAY);

    // The refusal was logged when it was framed
    if (refused) begin
      if (seen_err.size() == 0) begin
        fail("refused entry not logged");
      end else begin
        pool_err_evt_t logged = seen_err.pop_front();
        check_equal("error code", logged.code, code);
        check_equal("error table", logged.table_id, head.entry.table_id);
        check_equal("error row", logged.row, head.entry.row);
        check_equal("error bag", logged.bag_id, bag_id);
        check_equal("error tag", logged.tag, 0);
      end
      stat_refused[code-POOL_ERR_FORMAT]++;
    end else if (seen_err.size() != 0) begin
      fail("error logged for an entry that was not refused");
      seen_err.delete();
    end
    if (head.entry.empty) stat_empty++;
    if (kind == KIND_LOOKUP) stat_lookups++;
    if (kind == KIND_UPDATE) stat_updates++;

    m_first = head.last;
    m_direction = direction;
    m_format = bag_format;
    m_bag_id = bag_id;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue model: takes framed entries, reads gradient beats, releases rows
  // ---------------------------------------------------------------------------

  typedef struct {
    int    row;
    beat_t beat;
  } read_t;

  bit            issue_on = 1'b0;
  bit            ready_roll = 1'b0;
  read_t         read_plan                [$];
  read_t         read_driven;
  bit            read_driven_valid = 1'b0;
  read_t         read_check;
  bit            read_check_valid = 1'b0;
  longint        release_at               [$];
  longint        now = 0;
  logic          take_ok;

  pool_grad_rd_t next_grad_rd = '0;
  logic          next_release = 1'b0;

  // Take a backward entry only with its row present, and an update only once
  // the previous update's reads have all been made. The outputs change at the
  // falling edge, which for registered inputs is the same as a decision made
  // from them in the cycle.
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready <= 1'b0;
      grad_rd <= '0;
      grad_release <= 1'b0;
    end else begin
      take_ok = 1'b1;
      if (Training && cmd.direction == DIR_BACKWARD && !grad_present) take_ok = 1'b0;
      if (cmd.kind == KIND_UPDATE && read_plan.size() != 0) take_ok = 1'b0;
      cmd_ready <= issue_on && ready_roll && take_ok;
      grad_rd <= next_grad_rd;
      grad_release <= next_release;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_grad_rd = '0;
      next_release = 1'b0;
      ready_roll   = 1'b0;
      read_plan.delete();
      release_at.delete();
      read_driven_valid = 1'b0;
      read_check_valid  = 1'b0;
      model_reset();
    end else begin
      automatic bit took = cmd_valid && cmd_ready;
      automatic pool_cmd_t took_cmd = cmd;
      now++;

      // Check the beat read in the cycle before, then note this cycle's read
      if (read_check_valid) begin
        if (read_check.row < 0 || read_check.row >= grad_sent.size()) begin
          fail($sformatf("read of row %0d, of which %0d were sent", read_check.row, grad_sent.size()
               ));
        end else begin
          check_equal($sformatf("gradient beat %0d of row %0d", read_check.beat, read_check.row),
                      grad_data, grad_sent[read_check.row][read_check.beat]);
        end
        stat_reads++;
      end
      read_check_valid = read_driven_valid;
      read_check = read_driven;

      // Follow formats while entries are in cmd
      foreach (accepted[index]) begin
        accepted[index].format_seen[format[accepted[index].entry.table_id]] = 1'b1;
      end

      // Accept index entries and gradient beats
      if (idx_tvalid && idx_tready) begin
        accepted_t entry;
        entry.entry = idx_tdata;
        entry.last = idx_tlast;
        entry.format_seen = '0;
        entry.format_seen[format[idx_tdata.table_id]] = 1'b1;
        accepted.push_back(entry);
        last_progress = cycle;
      end
      if (grad_tvalid && grad_tready) begin
        automatic int beat = int'(grad_beats_taken % BeatsPerRow);
        grad_building[beat] = grad_tdata;
        if (beat == BeatsPerRow - 1) grad_sent.push_back(grad_building);
        grad_beats_taken++;
        last_progress = cycle;
        if (grad_beats_taken > longint'(BeatsPerRow) * (GradRows + releases_sent)) begin
          fail("gradient port took more rows than the buffer holds");
        end
      end
      if (err.valid) seen_err.push_back(err);

      // Take the framed entry
      if (took) begin
        check_cmd(took_cmd);
        last_progress = cycle;
        if (Training && m_direction == DIR_BACKWARD) begin
          if (release_at.size() != 0) stat_before_release++;
          if (grad_sent.size() <= m_row) begin
            fail($sformatf("backward entry taken before its row %0d was in", m_row));
          end
          if (took_cmd.kind == KIND_UPDATE) begin
            for (int beat = 0; beat < int'(BeatsPerRow); beat++) begin
              read_t read;
              read.row  = m_row;
              read.beat = beat_t'(beat);
              read_plan.push_back(read);
            end
          end
          if (took_cmd.last) begin
            if (took_cmd.kind == KIND_UPDATE) begin
              release_at.push_back(now + 5 + $urandom_range(release_slack));
            end else begin
              release_at.push_back(now + 1 + $urandom_range(release_slack));
              if (read_plan.size() != 0) stat_none_after_update++;
            end
          end
        end
      end

      // Drive the next cycle's read and release, as issue's registers would
      read_driven_valid = read_plan.size() != 0;
      if (read_driven_valid) read_driven = read_plan.pop_front();
      next_grad_rd = '{valid: read_driven_valid, beat: read_driven_valid ? read_driven.beat : '0};
      // Send one due release a cycle, the earliest first
      next_release = 1'b0;
      foreach (release_at[index]) begin
        if (!next_release && release_at[index] <= now + 1) begin
          release_at.delete(index);
          next_release = 1'b1;
          releases_sent++;
        end
      end
      ready_roll = $urandom_range(99) < p_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------

  bit     enable_prev = 1'b0;
  bit     reset_prev = 1'b1;
  longint quiet_since = 0;
  int     rows_seen = 0;
  int     releases_seen = 0;
  longint beats_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_seen = 0;
      releases_seen = 0;
      beats_seen = 0;
      check_equal("idx_tready in reset", idx_tready, 1'b0);
      check_equal("grad_tready in reset", grad_tready, 1'b0);
      check_equal("cmd_valid in reset", cmd_valid, 1'b0);
      check_equal("err in reset", err.valid, 1'b0);
    end else begin
      // No entry after the cycle in which enable was seen clear
      if (idx_tvalid && idx_tready && !enable_prev) fail("entry taken while disabled");
      if (reset_prev) begin
        check_equal("idx_tready in the first cycle after reset", idx_tready, 1'b0);
        check_equal("grad_tready in the first cycle after reset", grad_tready, 1'b0);
      end
      if (idx_tvalid && !idx_tready && enable_prev) stat_idx_full++;

      // Rows buffered, once the ports have been quiet a while
      if (grad_tvalid && grad_tready) begin
        if (beats_seen % BeatsPerRow == 0) rows_seen++;
        beats_seen++;
      end
      if (grad_release) releases_seen++;
      if ((grad_tvalid && grad_tready) || grad_release || grad_rd.valid) quiet_since = cycle;
      if (cycle - quiet_since > 8) begin
        check_equal("gradient rows buffered", grad_rows, rows_seen - releases_seen);
      end
      if (!Training) begin
        check_equal("grad_tready in inference", grad_tready, 1'b0);
        check_equal("grad_present in inference", grad_present, 1'b0);
      end
    end
    enable_prev = enable;
    reset_prev  = !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    #1 rst_n = 1'b0;
    enable = 1'b0;
    @(posedge clk);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until every accepted entry is framed and taken and every row freed
  task automatic drain(string phase);
    int waited = 0;
    while ((idx_stream.size() != 0 || grad_stream.size() != 0 || accepted.size() != 0 ||
            cmd_valid || release_at.size() != 0 || read_plan.size() != 0) && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    if (waited >= 200000) fail({phase, ": did not drain"});
    check_equal({phase, ": accepted entries left"}, accepted.size(), 0);
    check_equal({phase, ": errors left unmatched"}, seen_err.size(), 0);
    check_equal({phase, ": framing at a bag boundary"}, m_first, 1);
    check_equal({phase, ": gradient rows left"}, grad_rows, 0);
    check_equal({phase, ": row present after drain"}, grad_present, 0);
    if (Training)
      check_equal({phase, ": rows against backward bags"}, grad_sent.size(), m_bwd_bags);
    check_equal({phase, ": releases against backward bags"}, releases_sent,
                Training ? m_bwd_bags : 0);
  endtask

  // Run the sources until both streams are sent and drained
  task automatic run_traffic(string phase, int bags);
    $display("%s: %s, %0d bags", Name, phase, bags);
    generate_bags(bags);
    enable   = 1'b1;
    issue_on = 1'b1;
    fork
      run_index_source();
      run_grad_source();
    join
    drain(phase);
  endtask

  // Rows ahead of their bags: with the index port closed the buffer takes
  // exactly four rows, then the bags use them
  task automatic test_rows_ahead();
    longint taken_before;
    if (!Training) return;
    $display("%s: rows ahead of their bags", Name);
    enable = 1'b0;
    g_backward = 100;
    g_empty_bag = 0;
    generate_bags(GradRows + 2);
    taken_before = grad_beats_taken;
    fork
      run_grad_source();
      begin
        repeat (300) @(negedge clk);
        check_equal("beats taken ahead of the bags", grad_beats_taken - taken_before,
                    BeatsPerRow * GradRows);
        check_equal("rows buffered ahead of the bags", grad_rows, GradRows);
        check_equal("gradient ready with the buffer full", grad_tready, 1'b0);
        stat_rows_ahead += GradRows;
        last_progress = cycle;
        enable = 1'b1;
        issue_on = 1'b1;
        run_index_source();
      end
    join
    drain("rows ahead");
    g_backward  = 40;
    g_empty_bag = 8;
  endtask

  // With issue stopped and gaps between entries, the intake queue fills
  // completely before the index port stops
  task automatic test_intake_fill();
    $display("%s: intake queue fill", Name);
    g_backward = 0;
    generate_bags(40);
    issue_on = 1'b0;
    enable = 1'b1;
    p_idx_valid = 40;
    fork
      run_index_source();
      begin
        repeat (300) @(negedge clk);
        // The whole queue and the output register
        check_equal("entries held with issue stopped", accepted.size(), IntakeDepth + 1);
        check_equal("index ready with the queue full", idx_tready, 1'b0);
        last_progress = cycle;
        issue_on = 1'b1;
      end
    join
    drain("intake fill");
    p_idx_valid = 70;
    g_backward  = 40;
  endtask

  // One-entry backward bags at full rate: each takes the next row while the
  // bag before it waits for its release, so a bag leaves every four cycles,
  // the pace of an update's reads
  task automatic test_bag_rate(int bags);
    longint first_take;
    longint last_take;
    int     taken_before;
    real    cycles_per_bag;
    if (!Training) return;
    $display("%s: one-entry backward bags at full rate", Name);
    g_backward = 100;
    g_max_len = 1;
    g_empty_bag = 0;
    g_empty_entry = 0;
    g_direction_flip = 0;
    g_format_flip = 0;
    p_idx_valid = 100;
    p_grad_valid = 100;
    p_ready = 100;
    taken_before = stat_entries;
    first_take = -1;
    fork
      run_traffic("bag rate", bags);
      begin
        while (stat_entries - taken_before < bags) begin
          @(posedge clk);
          if (cmd_valid && cmd_ready) begin
            if (stat_entries - taken_before == 20) first_take = now;
            last_take = now;
          end
        end
      end
    join
    cycles_per_bag = real'(last_take - first_take) / real'(bags - 21);
    $display("%s: %0.2f cycles a bag", Name, cycles_per_bag);
    if (cycles_per_bag > 4.01)
      fail($sformatf("%0.2f cycles a one-entry backward bag", cycles_per_bag));
    g_backward = 40;
    g_max_len = 12;
    g_empty_bag = 8;
    g_empty_entry = 5;
    g_direction_flip = 4;
    g_format_flip = 6;
    p_idx_valid = 70;
    p_grad_valid = 70;
    p_ready = 70;
  endtask

  // Runs of empty and refused backward bags, longer than the buffer
  task automatic test_empty_runs();
    $display("%s: runs of empty backward bags", Name);
    g_backward  = 100;
    g_empty_bag = 100;
    run_traffic("empty backward bags", 3 * GradRows);
    g_empty_bag = 0;
    g_max_len = 3;
    g_direction_flip = 60;
    g_format_flip = 30;
    run_traffic("backward bags ending in refused entries", 4 * GradRows);
    g_backward  = 0;
    g_empty_bag = 100;
    run_traffic("empty forward bags", 20);
    g_backward = 40;
    g_empty_bag = 8;
    g_max_len = 12;
    g_direction_flip = 4;
    g_format_flip = 6;
  endtask

  // Gradient rows late: long backward bags wait for rows that come after
  // the intake queue has filled
  task automatic test_late_rows();
    $display("%s: gradient rows after their bags' entries", Name);
    g_backward  = 100;
    g_max_len   = 40;
    g_empty_bag = 0;
    grad_delay  = 400;
    run_traffic("late rows", 12);
    grad_delay  = 0;
    g_max_len   = 12;
    g_backward  = 40;
    g_empty_bag = 8;
  endtask

  // Format bits and enable changing under traffic
  task automatic test_changes(int bags);
    bit running = 1'b1;
    $display("%s: format and enable changes under traffic, %0d bags", Name, bags);
    generate_bags(bags);
    enable   = 1'b1;
    issue_on = 1'b1;
    fork
      begin
        fork
          run_index_source();
          run_grad_source();
        join
        running = 1'b0;
      end
      begin
        while (running) begin
          @(negedge clk);
          if ($urandom_range(99) < 3) format[$urandom_range(NumTables-1)] ^= 1'b1;
          if ($urandom_range(999) < 5) begin
            enable = 1'b0;
            repeat ($urandom_range(1, 40)) @(negedge clk);
            enable = 1'b1;
          end
        end
      end
    join
    drain("changes");
  endtask

  // Reset in mid-traffic, with transfers offered in the first cycle after
  task automatic test_reset_traffic(int rounds);
    $display("%s: reset in mid-traffic, %0d rounds", Name, rounds);
    for (int round = 0; round < rounds; round++) begin
      generate_bags(60);
      enable   = 1'b1;
      issue_on = 1'b1;
      fork
        run_index_source();
        run_grad_source();
        begin
          repeat ($urandom_range(20, 400)) @(posedge clk);
          #($urandom_range(1, 9));
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      idx_stream.delete();
      grad_stream.delete();
      enable = 1'b0;
      idx_tvalid = 1'b0;
      grad_tvalid = 1'b0;
      @(posedge clk);
      repeat ($urandom_range(1, 3)) @(negedge clk);

      // Offer both ports in the first cycle after reset, and open the index
      // port some cycles later
      generate_bags(30);
      rst_n = 1'b1;
      no_first_gap = 1'b1;
      last_progress = cycle;
      issue_on = 1'b1;
      fork
        run_index_source();
        run_grad_source();
        begin
          @(posedge clk);
          check_equal("index taken in the first cycle after reset", idx_tready, 1'b0);
          check_equal("gradient taken in the first cycle after reset", grad_tready, 1'b0);
          @(posedge clk);
          if (Training) check_equal("grad_tready in the second cycle", grad_tready, 1'b1);
          check_equal("idx_tready before enable", idx_tready, 1'b0);
          repeat ($urandom_range(0, 20)) @(negedge clk);
          enable = 1'b1;
        end
      join
      no_first_gap = 1'b0;
      drain("after reset");
    end
  endtask

  initial begin
    for (int word = 0; word < 2; word++) format[word*32+:32] = $urandom;
    model_reset();
    $display("%s: Training %0d", Name, Training);
    reset_dut();
    test_rows_ahead();
    test_intake_fill();
    test_bag_rate(200);
    run_traffic("random bags", 3000);
    test_empty_runs();
    test_late_rows();
    g_max_len = 3;
    g_backward = 80;
    release_slack = 40;
    run_traffic("slow releases", 600);
    release_slack = 0;
    g_max_len = 12;
    g_backward = 40;
    p_idx_valid = 100;
    p_grad_valid = 100;
    p_ready = 100;
    run_traffic("full rate", 400);
    p_idx_valid = 100;
    p_ready = 20;
    run_traffic("slow issue", 200);
    p_idx_valid = 70;
    p_grad_valid = 30;
    p_ready = 70;
    run_traffic("slow gradient", 200);
    p_grad_valid = 70;
    test_changes(1500);
    test_reset_traffic(10);
    run_traffic("random bags after resets", 500);
    $display("%s: %0d checks, %0d entries in %0d bags (%0d backward)", Name, checks, stat_entries,
             stat_bags, stat_bwd_bags);
    $display(
        "%s: %0d lookups, %0d updates, %0d empty, refused %0d format %0d direction %0d backward",
        Name, stat_lookups, stat_updates, stat_empty, stat_refused[0], stat_refused[1],
        stat_refused[2]);
    $display("%s: %0d gradient reads, %0d entries with either format, %0d releases behind reads",
             Name, stat_reads, stat_format_either, stat_none_after_update);
    $display("%s: index port held off in %0d cycles, %0d backward entries before a release", Name,
             stat_idx_full, stat_before_release);
    if (stat_refused[0] == 0 || (Training && stat_refused[1] == 0) ||
        (!Training && stat_refused[2] == 0) || stat_empty == 0) begin
      fail("a refusal or empty case was never framed");
    end
    if (Training && (stat_none_after_update == 0 || stat_reads == 0)) begin
      fail("no release behind an update's reads");
    end
    if (errors == 0) $display("%s: PASS", Name);
    else $display("%s: FAIL with %0d errors", Name, errors);
    $finish;
  end

endmodule
