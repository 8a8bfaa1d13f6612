// Copy from a write-back entry whose write then fails on B

module tb_review_wbfwd_error;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  `BZT_HARNESS

  // Watch W and B handshakes of the memory port
  longint unsigned w_seen;
  longint unsigned w_at_b_error;
  longint unsigned b_seen;
  longint unsigned b_error_seen;
  longint unsigned b_error_cycle;

  always @(posedge tb.clk) begin
    if (tb.rst_n && tb.wvalid && tb.wready) w_seen++;
    if (tb.rst_n && tb.u_mem.m_axi_bvalid_i && tb.u_mem.m_axi_bready_o) begin
      b_seen++;
      if (tb.u_mem.m_axi_bresp_i != AXI_OKAY) begin
        b_error_seen++;
        b_error_cycle = cycle;
        w_at_b_error = w_seen;
      end
    end
  end

  // Count tenant 0's answers with OKAY, by opcode
  longint unsigned okay_seen[2];

  always @(posedge tb.clk) begin
    rsp_user_t user;
    user = tb.rsp_tuser;
    if (tb.rst_n && tb.rsp_tvalid && tb.rsp_tready && tb.rsp_tlast && tb.rsp_tid == 0 && user.status == ST_OKAY) begin
      okay_seen[user.opcode]++;
    end
  end

`include "bzt_aw_count.svh"

  function automatic int unsigned total(input int unsigned counts[2][3]);
    int unsigned sum;
    sum = 0;
    foreach (counts[opcode, status]) sum += counts[opcode][status];
    return sum;
  endfunction

  // Check that the log holds the row's write error, then clear it. A write-back of the row copied
  // from the entry fails with the first write, so the count can be two.
  task automatic expect_write_logged(input row_t row, input int count_max);
    logic [31:0] status, logged_row, count;
    tb.u_apb.read(RegErrStatus, status);
    tb.u_apb.read(RegErrKey, logged_row);
    tb.u_apb.read(RegErrCount, count);
    if (!status[0] || status[7:4] != ERR_WRITE || status[10:8] != 0 || status[21:16] != 0 ||
        logged_row[27:0] != row) begin
      fail($sformatf("tb_review_wbfwd_error: log %h row %0d, expected a WRITE error of tenant 0 table 0 row %0d",
                     status, logged_row[27:0], row));
    end
    if (count < 1 || int'(count) > count_max) begin
      fail($sformatf("tb_review_wbfwd_error: ERR_COUNT %0d, expected 1 to %0d", count, count_max));
    end
    tb.u_apb.write(RegErrClear, 32'h1);
    tb.u_apb.write(RegIrqStatus, 32'h1);
  endtask

  // Evict a dirty row by a lookup of a row with a higher estimate, and wait for the victim's AW
  task automatic evict(input row_t victim, input row_t evicting);
    int writes_before;
    writes_before = writes_to(0, victim);
    tb.lookup(0, 0, evicting);
    tb.wait_idle(20000, "evicting lookup");
    for (int wait_cycles = 0; wait_cycles < 2000 && writes_to(0, victim) == writes_before; wait_cycles++) begin
      @(posedge tb.clk);
    end
    if (writes_to(0, victim) == writes_before) fail($sformatf("tb_review_wbfwd_error: row %0d was not evicted", victim));
  endtask

  initial begin
    int round;
    int copied;
    tb.setup("tb_review_wbfwd_error", 4_000_000, 1 << 20);

    // Tenant 0 allocates into way 0 only and holds one MSHR at most
    tb.u_apb.set_way_mask(0, 16'h0001);
    tb.u_apb.write(tb.u_apb.tenant_reg(0, RegTenantMshrQuota), 32'h0000_0101);
    tb.u_mem.read_latency_min = 60;
    tb.u_mem.read_latency_max = 60;
    tb.u_mem.aw_ready_percent = 100;
    tb.u_mem.w_ready_percent = 100;

    // Sweep the release of W across the copy, retirement and freeing of the MSHR
    round = 0;
    copied = 0;
    for (int b_latency = 1; b_latency <= 21; b_latency += 20) begin
      for (int release_delay = 8; release_delay <= 56; release_delay += 2) begin
        for (int shape = 0; shape < 3; shape++) begin
          row_t row, other, ahead, ahead_other, fresh;
          int set;
          int unsigned accepted_before;
          longint unsigned errors_before, w_before, copy_accepted;
          longint unsigned okay_before[2];
          opcode_e first_opcode;
          row = row_t'(7000 + 16 * round);
          set = tb.set_of(0, row);
          other = tb.row_in_set(0, set, row_t'(400000 + 1000 * round));
          ahead = row_t'(20000 + 16 * round);
          while (tb.set_of(0, ahead) == set) ahead++;
          ahead_other = tb.row_in_set(0, tb.set_of(0, ahead), row_t'(700000 + 1000 * round));
          fresh = row_t'(600000 + round);
          if (shape == 0 && release_delay % 16 == 8) begin
            $display("tb_review_wbfwd_error: round %0d, W released %0d cycles after the request, B latency %0d",
                     round, release_delay, b_latency);
          end

          // Start from an empty table and raise the estimates of the evicting rows above the dirty rows'
          tb.u_mem.write_latency_min = 80;
          tb.u_mem.write_latency_max = 80;
          tb.u_apb.maintain(MAINT_INVALIDATE, SCOPE_TABLE, 0, 0, 100000);
          tb.u_apb.set_way_mask(0, 16'h0000);
          repeat (3) begin
            tb.lookup(0, 0, other);
            tb.lookup(0, 0, ahead_other);
          end
          tb.wait_idle(20000, "estimate of the other rows");
          tb.u_apb.set_way_mask(0, 16'h0001);

          // Make the row and the row ahead dirty in the invalid way of their sets
          tb.update(0, 0, row, random_payload(1'b0));
          tb.update(0, 0, ahead, random_payload(1'b0));
          tb.wait_idle(20000, "dirty rows");

          // Hold W and evict the row ahead first. Its four beats fill the W queue and the W register
          // slice, so the row's own beats stay in its write-back entry, which keeps matching.
          tb.u_mem.w_ready_percent = 0;
          tb.u_mem.inject_write_error_once(ref_model.row_addr(0, row), AXI_SLVERR);
          tb.u_mem.write_latency_min = b_latency;
          tb.u_mem.write_latency_max = b_latency;
          repeat (4) @(posedge tb.clk);
          w_before = w_seen;
          errors_before = b_error_seen;
          evict(ahead, ahead_other);
          evict(row, other);

          // Copy the row from the entry: an update, a lookup, or an update with a merged lookup
          accepted_before = total(ref_model.accepted);
          first_opcode = shape == 1 ? OP_LOOKUP : OP_UPDATE;
          okay_before = okay_seen;
          case (shape)
            0: tb.update(0, 0, row, random_payload(1'b0));
            1: tb.lookup(0, 0, row);
            default: begin
              // Let the lookup answer POISON, because it can reach the slot after the entry has sent
              // its W beats and then waits for the failing B
              ref_model.maybe_poison_key(tb.key_of(0, row), 1'b1);
              tb.update(0, 0, row, random_payload(1'b0));
              tb.lookup(0, 0, row);
            end
          endcase

          // Let the write go a set time after the first request was accepted
          for (int wait_cycles = 0; wait_cycles < 2000 && total(ref_model.accepted) == accepted_before;
               wait_cycles++) begin
            @(posedge tb.clk);
          end
          copy_accepted = cycle;
          repeat (release_delay) @(posedge tb.clk);
          tb.u_mem.w_ready_percent = 100;
          tb.wait_idle(20000, "requests copied from the entry");
          ref_model.maybe_poison_key(tb.key_of(0, row), 1'b0);
          for (int wait_cycles = 0; wait_cycles < 2000 && b_error_seen == errors_before; wait_cycles++) begin
            @(posedge tb.clk);
          end
          if (b_error_seen == errors_before) fail($sformatf("tb_review_wbfwd_error: no B error for row %0d", row));

          // Check that the case was reached. A request that waits for a write whose B fails gets
          // POISON, so an OKAY answer to the first request, with the B error after it was accepted,
          // shows that the row was copied from the entry. The eight W beats before that B are the
          // row ahead's four and the row's own.
          if (okay_seen[first_opcode] - okay_before[first_opcode] != 1 || b_error_cycle <= copy_accepted) begin
            fail($sformatf({"tb_review_wbfwd_error: round %0d: %s of row %0d not copied from its write-back entry ",
                            "(%0d OKAY answers, B error %0d cycles after the request)"},
                           round, first_opcode == OP_UPDATE ? "update" : "lookup", row,
                           okay_seen[first_opcode] - okay_before[first_opcode],
                           longint'(b_error_cycle) - longint'(copy_accepted)));
          end else begin
            copied++;
          end
          if (w_at_b_error - w_before != 8) begin
            fail($sformatf("tb_review_wbfwd_error: round %0d: %0d W beats up to the failing B, expected 8",
                           round, w_at_b_error - w_before));
          end
          ref_model.poison_key(tb.key_of(0, row), 1'b1);
          repeat (300) @(posedge tb.clk);
          expect_write_logged(row, 2);

          // The key answers POISON, and the tenant's single MSHR is free again. The fresh row is of the
          // same table, so an answer with data also shows that the table was not poisoned.
          tb.lookup(0, 0, row);
          tb.update(0, 0, row, random_payload(1'b0));
          tb.wait_idle(20000, "requests to the poisoned key");
          tb.lookup(0, 0, fresh);
          tb.wait_idle(20000, "fresh miss at an MSHR cap of 1");

          // Clear the poison and read the row from memory again
          tb.u_apb.poison_clear(0, 1'b0, 200000);
          ref_model.poison_key(tb.key_of(0, row), 1'b0);
          ref_model.forget_row(ref_model.row_addr(0, row));
          tb.u_apb.write(RegIrqStatus, 32'h3);
          tb.lookup(0, 0, row);
          tb.update(0, 0, row, random_payload(1'b0));
          tb.lookup(0, 0, row);
          tb.wait_idle(20000, "key after the clear");
          round++;

          // Stop at the first failing round, because a leaked MSHR stalls every later one
          if (error_count + ref_model.errors > 0) begin
            $display("tb_review_wbfwd_error: stopped after round %0d", round - 1);
            tb.finish();
          end
        end
      end
    end

    $display("tb_review_wbfwd_error: %0d rounds, %0d B responses, %0d with an error", round, b_seen, b_error_seen);
    $display("MEASURE wbfwd_error_copied_rounds=%0d rounds=%0d", copied, round);
    if (copied != round) fail($sformatf("tb_review_wbfwd_error: %0d of %0d rounds copied from the entry", copied, round));
    tb.u_mem.write_latency_min = 80;
    tb.u_mem.write_latency_max = 80;
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    tb.finish();
  end

endmodule
