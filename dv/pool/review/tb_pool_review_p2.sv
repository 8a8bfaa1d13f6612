// Empty and refused entries: bag framing and gradient rows

module tb_pool_review_p2;
  `include "pool_review_env.svh"

  localparam longint WatchdogCycles = 2000000;
  localparam int unsigned RandomBags = 300;

  // Stop a hung run
  initial begin
    #(longint'(WatchdogCycles) * 10);
    $fatal(1, "tb_pool_review_p2: watchdog expired after %0d cycles", WatchdogCycles);
  end

  int empty_bags = 0;
  int refused_last_bags = 0;
  int wholly_refused_bags = 0;

  function automatic format_e other(format_e format);
    return format_e'(!format);
  endfunction

  function automatic direction_e reverse(direction_e direction);
    return direction_e'(!direction);
  endfunction

  // A bag and, for a backward bag, its gradient row
  task automatic send_with_row(entry_t entries[$]);
    data_t grad[BeatsPerRow];
    foreach (grad[beat_index]) grad[beat_index] = random_moderate_beat();
    send_bag(entries, grad);
    if (Training && entries[0].direction == DIR_BACKWARD) send_grad(grad);
  endtask

  // A bag of one empty entry, or of several
  task automatic send_empty(direction_e direction, int length = 1);
    entry_t  entries[$];
    format_e format;
    format = format_e'($urandom_range(1));
    for (int index = 0; index < length; index++) begin
      entries.push_back(make_entry(table_of(format), direction, 1'b1));
    end
    send_with_row(entries);
    empty_bags++;
  endtask

  // A bag whose last entry is refused, by format, by direction, or in the
  // inference top as a backward entry; its only entry when length is 1
  task automatic send_refused_last(direction_e direction, int length, int reason);
    entry_t  entries[$];
    format_e format;
    format = format_e'($urandom_range(1));
    for (int index = 0; index < length - 1; index++) begin
      entries.push_back(make_entry(table_of(format), direction));
    end
    case (reason)
      0: entries.push_back(make_entry(table_of(other(format)), direction));
      1: entries.push_back(make_entry(table_of(format), reverse(direction)));
      default: entries.push_back(make_entry(table_of(format), DIR_BACKWARD));
    endcase
    send_with_row(entries);
    refused_last_bags++;
  endtask

  // A backward bag that sends nothing: an empty first entry, then refused ones
  task automatic send_wholly_refused(int length);
    entry_t  entries[$];
    format_e format;
    format = format_e'($urandom_range(1));
    entries.push_back(make_entry(table_of(format), DIR_BACKWARD, 1'b1));
    for (int index = 1; index < length; index++) begin
      if ($urandom_range(1) == 0)
        entries.push_back(make_entry(table_of(other(format)), DIR_BACKWARD));
      else entries.push_back(make_entry(table_of(format), DIR_FORWARD));
    end
    send_with_row(entries);
    wholly_refused_bags++;
  endtask

  // A bag with empty entries anywhere, the first one setting the format
  task automatic send_with_empties(direction_e direction, int length);
    entry_t  entries[$];
    format_e format;
    format = format_e'($urandom_range(1));
    for (int index = 0; index < length; index++) begin
      entries.push_back(make_entry(
                        table_of(format), direction, (index == 0) || ($urandom_range(2) == 0)));
    end
    send_with_row(entries);
  endtask

  task automatic send_normal();
    send_plain_bag($urandom_range(1, 12), (Training && $urandom_range(1
                   ) == 0) ? DIR_BACKWARD : DIR_FORWARD, format_e'($urandom_range(1)));
  endtask

  initial begin
    start_env();
    configure({$urandom(), $urandom()}, tenant_t'($urandom_range(NumTenants - 1)));
    apb_write_ok(PoolRegErrClear, 32'h0);

    $display("tb_pool_review_p2: empty bags of both directions, each followed by a normal bag");
    for (int round = 0; round < 4; round++) begin
      send_empty(DIR_FORWARD, 1 + round);
      send_normal();
      if (Training) begin
        send_empty(DIR_BACKWARD, 1 + round);
        send_plain_bag(3, DIR_BACKWARD, format_e'(round % 2));
      end
    end
    wait_done("empty bags", 100000);

    $display("tb_pool_review_p2: runs of empty bags longer than the gradient buffer");
    for (int index = 0; index < 3 * GradRows; index++)
    send_empty(Training ? DIR_BACKWARD : DIR_FORWARD);
    send_plain_bag(5, Training ? DIR_BACKWARD : DIR_FORWARD, FMT_BF16);
    send_plain_bag(5, DIR_FORWARD, FMT_FP32);
    wait_done("runs of empty bags", 100000);

    $display("tb_pool_review_p2: bags whose last or only entry is refused");
    for (int round = 0; round < 6; round++) begin
      if (Training) begin
        send_refused_last(DIR_FORWARD, 1 + round, round % 2);
        send_normal();
        send_refused_last(DIR_BACKWARD, 2 + round, round % 2);
        send_normal();
      end else begin
        send_refused_last(DIR_FORWARD, 1 + (round / 2), (round % 3 == 2) ? 0 : 2);
        send_normal();
      end
    end
    wait_done("refused last entries", 100000);

    $display("tb_pool_review_p2: runs of bags that send nothing, longer than the gradient buffer");
    for (int index = 0; index < 3 * GradRows; index++) begin
      if (Training) send_wholly_refused($urandom_range(1, 5));
      else send_refused_last(DIR_FORWARD, 1, 2);
    end
    send_plain_bag(6, Training ? DIR_BACKWARD : DIR_FORWARD, FMT_FP32);
    send_plain_bag(6, DIR_FORWARD, FMT_BF16);
    wait_done("runs of bags that send nothing", 100000);

    $display("tb_pool_review_p2: %0d random bags mixing all of these", RandomBags);
    out_ready_percent = 60;
    for (int index = 0; index < RandomBags; index++) begin
      case ($urandom_range(
          5
      ))
        0:
        send_empty(Training && $urandom_range(1) ? DIR_BACKWARD : DIR_FORWARD, $urandom_range(1, 3
                   ));
        1:
        send_refused_last(Training && $urandom_range(1) ? DIR_BACKWARD : DIR_FORWARD,
                          $urandom_range(1, 10), Training ? $urandom_range(1) : $urandom_range(2));
        2:
        if (Training) send_wholly_refused($urandom_range(1, 6));
        else send_refused_last(DIR_FORWARD, 1, 2);
        3:
        send_with_empties(Training && $urandom_range(1) ? DIR_BACKWARD : DIR_FORWARD,
                          $urandom_range(2, 10));
        default: send_normal();
      endcase
    end
    wait_done("random bags", 400000);

    check_counters(refused_entries);
    check_error_log();
    summary("tb_pool_review_p2");
    $display(
        "tb_pool_review_p2: %0d empty bags, %0d with a refused last entry, %0d sending nothing",
        empty_bags, refused_last_bags, wholly_refused_bags);
    if (errors == 0) $display("tb_pool_review_p2: PASS");
    else $fatal(1, "tb_pool_review_p2: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
