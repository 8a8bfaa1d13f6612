// Testbench common package

package bzt_tb_pkg;

  import bzt_pkg::*;

  typedef bit [4*DataW-1:0] row_data_t;

  // Pass and fail accounting
  int unsigned error_count;
  longint unsigned cycle;

  function automatic void fail(input string message);
    error_count++;
    $error("%0d: %s", cycle, message);
  endfunction

  // Default memory contents, the same function as default_row_words in the generator
  function automatic longint unsigned splitmix64(input longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [15:0] default_half(input logic [15:0] bits);
    return {bits[0], 8'(120 + 32'(bits[3:1])), bits[10:4]};
  endfunction

  function automatic logic [DataW-1:0] mem_default_line(input longint unsigned line);
    logic [DataW-1:0] data;
    for (int word = 0; word < 16; word++) begin
      longint unsigned z;
      z = splitmix64(line * 16 + longint'(word));
      data[word*32+:32] = {default_half(z[31:16]), default_half(z[15:0])};
    end
    return data;
  endfunction

  // Sparse image of the memory model, in 64-byte lines. It is kept here and
  // not in the model, because tests that share one build each hold a
  // harness, and the reference model's memory view reads one fixed instance.
  logic [DataW-1:0] mem_image[longint unsigned];

  // Compare the rows read back from the memory model with the expected
  // rows, and every other written line with its default contents
  function automatic void check_row_image(input string name,
                                          const ref row_data_t expected[longint unsigned],
                                          const ref row_data_t seen[longint unsigned],
                                          output int mismatches, output int written);
    mismatches = 0;
    written = 0;
    foreach (expected[addr]) begin
      if (seen[addr] != expected[addr]) begin
        mismatches++;
        if (mismatches <= 4) begin
          fail($sformatf("%s: memory row at %h differs from the generator", name, addr));
          for (int beat = 0; beat < 4; beat++) begin
            if (seen[addr][beat*DataW+:DataW] != expected[addr][beat*DataW+:DataW]) begin
              $display("%s:   beat %0d expected %h", name, beat, expected[addr][beat*DataW+:DataW]);
              $display("%s:   beat %0d seen     %h", name, beat, seen[addr][beat*DataW+:DataW]);
            end
          end
        end
      end
    end
    foreach (mem_image[line]) begin
      written++;
      if (!expected.exists((line >> 2) << 8) && mem_image[line] != mem_default_line(line)) begin
        mismatches++;
        if (mismatches <= 4) begin
          fail($sformatf("%s: memory line %h changed, its row was never updated", name, line << 6));
        end
      end
    end
  endfunction

  // Request handed to a tenant's host model
  typedef struct {
    table_t    table_id;
    row_t      row;
    opcode_e   opcode;
    row_data_t payload;
    int        gap;
  } host_item_t;

  host_item_t host_queue[MaxTenants][$];

  // Host behaviour per tenant, in percent per cycle
  typedef struct {
    int request_percent;
    int payload_percent;
    int credit_percent;
    int credit_limit;
    bit paused;
    bit offer_in_reset;
  } host_cfg_t;

  host_cfg_t host_cfg[MaxTenants] = '{default: host_cfg_t'{100, 100, 100, 200, 1'b0, 1'b0}};
  // Payload timing per tenant: a payload waits up to host_payload_delay cycles before its first
  // beat, and with host_payload_early an update's payload may start before its request
  int unsigned host_payload_delay[MaxTenants];
  bit host_payload_early[MaxTenants];
  // A tenant driven by the test through the port's direct inputs. Its host model leaves the
  // request and payload credits to the test and only grants response credits.
  bit host_direct[MaxTenants];

  longint unsigned host_requests[MaxTenants];
  bit host_busy[MaxTenants];

  // Random payload of a row, with some special values in either format
  function automatic row_data_t random_payload(input bit specials);
    row_data_t data;
    for (int word = 0; word < 64; word++) begin
      logic [31:0] value;
      value = {1'b0, 8'(8'd118 + 8'($urandom_range(0, 8))), 23'($urandom())};
      value[31] = $urandom_range(0, 1);
      value[15:0] = {value[31], 8'(8'd118 + 8'($urandom_range(0, 8))), 7'($urandom())};
      if (specials && $urandom_range(0, 15) == 0) begin
        case ($urandom_range(0, 5))
          0: value = 32'h7F80_0000;
          1: value = 32'hFF80_FF80;
          2: value = 32'h7FC0_0001;
          3: value = 32'h0000_0003;
          4: value = {16'h8001, 16'h0040};
          default: value = 32'h7F7F_7F7F;
        endcase
      end
      data[word*32+:32] = value;
    end
    return data;
  endfunction

endpackage
