// SECDED encoder and decoder test

module tb_secded;
  import bzt_pkg::*;

  localparam int unsigned RandomWords = 400;
  localparam int unsigned ExhaustiveWords = 6;
  localparam int unsigned DoublesPerWord = 300;

  logic [WordW-1:0] data;
  logic [CodeW-1:0] code;
  logic [CodeW-1:0] received;
  logic [WordW-1:0] decoded;
  logic             corrected;
  logic             uncorrectable;

  int               errors = 0;
  int               clean_checks = 0;
  int               single_checks = 0;
  int               double_checks = 0;

  bzt_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  bzt_secded_dec u_dec (
      .code_i         (received),
      .data_o         (decoded),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // Decode one received word and compare with the expected outcome
  task automatic expect_decode(input logic [CodeW-1:0] word, input bit exp_corrected,
                               input bit exp_uncorrectable, input string what);
    received = word;
    #1;
    if (corrected !== exp_corrected || uncorrectable !== exp_uncorrectable) begin
      $error("%s: data %h flags corrected %b uncorrectable %b, expected %b %b", what, data,
             corrected, uncorrectable, exp_corrected, exp_uncorrectable);
      errors++;
    end else if (!exp_uncorrectable && decoded !== data) begin
      $error("%s: data %h decoded %h", what, data, decoded);
      errors++;
    end
  endtask

  // Check one data word clean, under every single flip and under doubles
  task automatic check_word(input logic [WordW-1:0] value, input bit all_doubles);
    logic [CodeW-1:0] good;
    data = value;
    #1;
    good = code;
    if (good[WordW-1:0] !== value) begin
      $error("code %h does not carry data %h", good, value);
      errors++;
    end
    expect_decode(good, 1'b0, 1'b0, "clean");
    clean_checks++;
    for (int first = 0; first < CodeW; first++) begin
      expect_decode(good ^ (CodeW'(1) << first), 1'b1, 1'b0, "single");
      single_checks++;
    end
    if (all_doubles) begin
      for (int first = 0; first < CodeW; first++) begin
        for (int second = first + 1; second < CodeW; second++) begin
          expect_decode(good ^ (CodeW'(1) << first) ^ (CodeW'(1) << second), 1'b0, 1'b1, "double");
          double_checks++;
        end
      end
    end else begin
      for (int pick = 0; pick < DoublesPerWord; pick++) begin
        int first;
        int second;
        first  = $urandom_range(CodeW - 1);
        second = $urandom_range(CodeW - 2);
        if (second >= first) second++;
        expect_decode(good ^ (CodeW'(1) << first) ^ (CodeW'(1) << second), 1'b0, 1'b1, "double");
        double_checks++;
      end
    end
  endtask

  initial begin
    // Check that the columns are distinct and of odd weight
    for (int first = 0; first < WordW; first++) begin
      if ($countones(SecdedColumns[first]) % 2 != 1 || $countones(SecdedColumns[first]) < 3) begin
        $error("column %0d has weight %0d", first, $countones(SecdedColumns[first]));
        errors++;
      end
      for (int second = first + 1; second < WordW; second++) begin
        if (SecdedColumns[first] == SecdedColumns[second]) begin
          $error("columns %0d and %0d are equal", first, second);
          errors++;
        end
      end
    end

    $display("tb_secded: %0d words with every double flip", ExhaustiveWords);
    check_word('0, 1'b1);
    check_word('1, 1'b1);
    check_word(64'hAAAA_AAAA_AAAA_AAAA, 1'b1);
    check_word(64'h5555_5555_5555_5555, 1'b1);
    for (int word = 4; word < ExhaustiveWords; word++) begin
      check_word({$urandom(), $urandom()}, 1'b1);
    end

    $display("tb_secded: %0d random words with %0d double flips each", RandomWords, DoublesPerWord);
    for (int word = 0; word < RandomWords; word++) begin
      check_word({$urandom(), $urandom()}, 1'b0);
      if (word % 100 == 99) $display("tb_secded: %0d random words done", word + 1);
    end

    $display("tb_secded: %0d clean, %0d single, %0d double checks", clean_checks, single_checks,
             double_checks);
    if (errors == 0 && single_checks >= (RandomWords + ExhaustiveWords) * CodeW) begin
      $display("tb_secded: PASS");
    end else begin
      $fatal(1, "tb_secded: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
