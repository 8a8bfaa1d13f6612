// Aging sweep against increments of the word it halves

module tb_sketch_sweep;
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 2;
  localparam int unsigned ClearCycles = 1200;
  localparam int unsigned SettleCycles = 400;
  localparam int unsigned KeyCounter = 5;
  localparam int unsigned NeighbourCounter = 9;
  localparam int unsigned WindowCounter = 12;
  localparam int unsigned KeyCount = 9;
  localparam int unsigned NeighbourCount = 7;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  tenant_cfg_t [NumTenants-1:0] cfg;
  key_info_t                    key_info;
  admit_req_t                   admit_req;
  victim_idx_t                  victim_idx;
  admit_t                       admit;
  logic        [NumTenants-1:0] ctr_admit;
  logic        [NumTenants-1:0] ctr_reject;

  bzt_sketch #(
      .NumTenants(NumTenants)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tenant_cfg_i(cfg),
      .key_info_i  (key_info),
      .admit_req_i (admit_req),
      .victim_idx_i(victim_idx),
      .admit_o     (admit),
      .ctr_admit_o (ctr_admit),
      .ctr_reject_o(ctr_reject)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int cases = 0;
  int drops = 0;
  int racing_cases = 0;

  // Count sweep writes dropped because a lookup wrote the word first
  always @(posedge clk) if (rst_n) drops += $countones(dut.sweep_cancel);

  function automatic sketch_word_t ram_word(int row, int word);
    case (row)
      0: return dut.g_bank[0].u_bank.u_ram.g_flops.mem_q[word];
      1: return dut.g_bank[1].u_bank.u_ram.g_flops.mem_q[word];
      2: return dut.g_bank[2].u_bank.u_ram.g_flops.mem_q[word];
      default: return dut.g_bank[3].u_bank.u_ram.g_flops.mem_q[word];
    endcase
  endfunction

  // One lookup of tenant 0 whose four counters sit at one word and counter in every row
  task automatic lookup(int word, int counter);
    key_info_t key;
    key = '0;
    key.valid = 1'b1;
    key.slot.valid = 1'b1;
    key.slot.req_valid = 1'b1;
    key.check = KH_OK;
    key.slot.issue.opcode = OP_LOOKUP;
    key.slot.issue.tenant = '0;
    for (int row = 0; row < SketchRows; row++) key.sketch_idx[row] = SketchIdxW'(word * SketchCountersPerWord + counter);
    key_info <= key;
    @(posedge clk);
    key_info <= '0;
    repeat (3) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    key_info <= '0;
    admit_req <= '0;
    victim_idx <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (ClearCycles) @(posedge clk);
  endtask

  // Every counter of the region in every row, with the word's epoch
  task automatic check_region(string name, int base, int words, int key_word, int expected_key,
                              int expected_neighbour, int expected_window, logic epoch);
    for (int row = 0; row < SketchRows; row++) begin
      for (int word = base; word < base + words; word++) begin
        sketch_word_t stored;
        stored = ram_word(row, word);
        if (stored.epoch !== epoch) begin
          $error("%s: row %0d word %0d epoch %0b, expected %0b", name, row, word, stored.epoch, epoch);
          errors++;
        end
        for (int counter = 0; counter < SketchCountersPerWord; counter++) begin
          int expected;
          expected = 0;
          if (word == key_word && counter == KeyCounter) expected = expected_key;
          if (word == key_word && counter == NeighbourCounter) expected = expected_neighbour;
          if (word == base && counter == WindowCounter) expected = expected_window;
          if (stored.count[counter] !== 4'(expected)) begin
            $error("%s: row %0d word %0d counter %0d is %0d, expected %0d", name, row, word, counter,
                   stored.count[counter], expected);
            errors++;
          end
          checks++;
        end
      end
    end
  endtask

  // Load the key and a neighbour in one word, complete the window, then look the key up again
  // the given number of cycles after the lookup that completed it
  task automatic run_case(int log2_words, int key_position, bit key_completes, int delay);
    int base, words, key_word, window;
    int expected_key, expected_window;
    sketch_word_t start_word;
    string name;
    int drops_before;
    base = 16;
    words = 1 << log2_words;
    key_word = base + key_position;
    window = KeyCount + NeighbourCount + (key_completes ? 1 : 2);
    name = $sformatf("region %0d words, key in word %0d, %s completes the window, delay %0d", words,
                     key_position, key_completes ? "key" : "other lookup", delay);
    cfg = '0;
    cfg[0].weight = 4'd1;
    cfg[0].sketch_base = sketch_word_idx_t'(base);
    cfg[0].sketch_log2_words = SketchLog2W'(log2_words);
    cfg[0].aging_window = AgingWindowW'(window);
    cfg[1].weight = 4'd1;
    cfg[1].sketch_base = sketch_word_idx_t'(512);
    apply_reset();
    drops_before = drops;
    start_word = ram_word(0, base);

    for (int count = 0; count < KeyCount; count++) lookup(key_word, KeyCounter);
    for (int count = 0; count < NeighbourCount; count++) lookup(key_word, NeighbourCounter);
    if (key_completes) begin
      lookup(key_word, KeyCounter);
      expected_key = (KeyCount + 1) / 2;
      expected_window = 0;
    end else begin
      lookup(base, WindowCounter);
      lookup(base, WindowCounter);
      expected_key = KeyCount / 2;
      expected_window = 1;
    end

    // The window completed with the lookup above, whose slot began four cycles ago
    repeat (delay - 4) @(posedge clk);
    lookup(key_word, KeyCounter);
    repeat (SettleCycles) @(posedge clk);
    check_region(name, base, words, key_word, expected_key + 1, NeighbourCount / 2, expected_window,
                 ~start_word.epoch);
    cases++;
    if (drops != drops_before) racing_cases++;
  endtask

  initial begin
    $display("tb_sketch_sweep: start");
    cfg = '0;
    key_info = '0;
    admit_req = '0;
    victim_idx = '0;
    for (int log2_words = 0; log2_words <= 4; log2_words += 2) begin
      for (int position = 0; position < (1 << log2_words); position++) begin
        for (int completes = 0; completes < 2; completes++) begin
          $display("tb_sketch_sweep: region of %0d words, key in word %0d, %s, %0d sweep writes dropped so far",
                   1 << log2_words, position, completes ? "key completes the window" :
                   "another lookup completes the window", drops);
          for (int delay = 4; delay <= 24 + 2 * (1 << log2_words); delay++) begin
            run_case(log2_words, position, completes, delay);
          end
        end
      end
    end
    $display("tb_sketch_sweep: %0d cases, %0d counters checked, %0d sweep writes dropped in %0d cases, %0d errors",
             cases, checks, drops, racing_cases, errors);
    if (errors != 0) $fatal(1, "tb_sketch_sweep: FAIL with %0d errors", errors);
    if (racing_cases == 0) $fatal(1, "tb_sketch_sweep: no case dropped a sweep write");
    $display("tb_sketch_sweep: PASS");
    $finish;
  end

endmodule
