// Data array backdoor

// Included inside a test module that instantiates the harness as tb. It reads and flips bits of
// the data RAM storage in the simulation model and never drives a port of the block.

  localparam int DataRamBanks = 4;
  localparam int DataRamWays = 16;
  localparam int DataRamWordBits = 72;
  localparam int DataRamBeatBits = 8 * DataRamWordBits;

  typedef logic [DataRamBeatBits-1:0] data_ram_beat_t;

  // Word of the bank RAM that holds one beat of a set and way
  function automatic int data_ram_addr(input int set, input int way, input int beat);
    return (((set / DataRamBanks) * DataRamWays + way) * BeatsPerRow) + beat;
  endfunction

  function automatic data_ram_beat_t data_ram_peek(input int bank, input int addr);
`ifdef BZT_RAM_MACROS
    fail("backdoor: the data array is built from RAM macros, which the backdoor does not reach");
    return 'x;
`else
    case (bank)
      0: return tb.u_dut.u_core.u_dataarr.g_bank[0].u_bank.u_ram.g_flops.mem_q[addr];
      1: return tb.u_dut.u_core.u_dataarr.g_bank[1].u_bank.u_ram.g_flops.mem_q[addr];
      2: return tb.u_dut.u_core.u_dataarr.g_bank[2].u_bank.u_ram.g_flops.mem_q[addr];
      default: return tb.u_dut.u_core.u_dataarr.g_bank[3].u_bank.u_ram.g_flops.mem_q[addr];
    endcase
`endif
  endfunction

  function automatic void data_ram_poke(input int bank, input int addr, input data_ram_beat_t value);
`ifdef BZT_RAM_MACROS
    fail("backdoor: the data array is built from RAM macros, which the backdoor does not reach");
`else
    case (bank)
      0: tb.u_dut.u_core.u_dataarr.g_bank[0].u_bank.u_ram.g_flops.mem_q[addr] = value;
      1: tb.u_dut.u_core.u_dataarr.g_bank[1].u_bank.u_ram.g_flops.mem_q[addr] = value;
      2: tb.u_dut.u_core.u_dataarr.g_bank[2].u_bank.u_ram.g_flops.mem_q[addr] = value;
      default: tb.u_dut.u_core.u_dataarr.g_bank[3].u_bank.u_ram.g_flops.mem_q[addr] = value;
    endcase
`endif
  endfunction

  // Data bits of a stored beat, with the check bytes taken out
  function automatic data_t data_ram_strip(input data_ram_beat_t stored);
    data_t data;
    for (int word = 0; word < 8; word++) data[64*word+:64] = stored[DataRamWordBits*word+:64];
    return data;
  endfunction

  // Ways of a set whose four stored beats hold the given row value
  function automatic int data_ram_find(input int set, input row_data_t value, output int ways[$]);
    int bank;
    bank = set % DataRamBanks;
    ways.delete();
    for (int way = 0; way < DataRamWays; way++) begin
      bit same;
      same = 1'b1;
      for (int beat = 0; beat < BeatsPerRow; beat++) begin
        if (data_ram_strip(data_ram_peek(bank, data_ram_addr(set, way, beat))) !== value[beat*DataW+:DataW]) begin
          same = 1'b0;
        end
      end
      if (same) ways.push_back(way);
    end
    return ways.size();
  endfunction

  // Model's value of a row, as the cache must hold it once traffic has drained
  function automatic row_data_t model_row(input int table_id, input row_t row);
    logic [AddrW-1:0] addr;
    addr = ref_model.row_addr(table_id, row);
    return ref_model.row_value(addr, ref_model.desc[table_id].format);
  endfunction

  // Flip bits of one 72-bit word of a resident row. Bits 0 to 63 are data, 64 to 71 the check
  // byte. Every way holding the row's value is changed, so a stale copy in an invalid way cannot
  // hide the resident one. Returns the number of ways changed, and the ways.
  function automatic int data_ram_flip(input int table_id, input row_t row, input int beat,
                                       input int word, input int bits[$], output int ways[$]);
    int set, bank;
    set = tb.set_of(table_id, row);
    bank = set % DataRamBanks;
    if (data_ram_find(set, model_row(table_id, row), ways) == 0) begin
      fail($sformatf("backdoor: table %0d row %0d not found in set %0d", table_id, row, set));
      return 0;
    end
    foreach (ways[index]) begin
      data_ram_beat_t stored;
      int addr;
      addr = data_ram_addr(set, ways[index], beat);
      stored = data_ram_peek(bank, addr);
      foreach (bits[bit_index]) stored[DataRamWordBits*word+bits[bit_index]] ^= 1'b1;
      data_ram_poke(bank, addr, stored);
    end
    $display("backdoor: table %0d row %0d set %0d way %0d beat %0d word %0d, %0d bits flipped", table_id,
             row, set, ways[0], beat, word, bits.size());
    return ways.size();
  endfunction

  // Undo a flip made by data_ram_flip on the same ways
  function automatic void data_ram_unflip(input int table_id, input row_t row, input int ways[$],
                                          input int beat, input int word, input int bits[$]);
    int set, bank;
    set = tb.set_of(table_id, row);
    bank = set % DataRamBanks;
    foreach (ways[index]) begin
      data_ram_beat_t stored;
      int addr;
      addr = data_ram_addr(set, ways[index], beat);
      stored = data_ram_peek(bank, addr);
      foreach (bits[bit_index]) stored[DataRamWordBits*word+bits[bit_index]] ^= 1'b1;
      data_ram_poke(bank, addr, stored);
    end
  endfunction

  // Way that holds a row now, or -1
  function automatic int data_ram_way(input int table_id, input row_t row);
    int ways[$];
    if (data_ram_find(tb.set_of(table_id, row), model_row(table_id, row), ways) == 0) return -1;
    return ways[0];
  endfunction
