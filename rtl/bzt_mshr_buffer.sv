// MSHR fill buffer

module bzt_mshr_buffer
  import bzt_pkg::*;
#(
    parameter int unsigned NumMshrs = MaxMshrs,
    parameter int unsigned PoolSlots = 8,
    localparam int unsigned IdW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1,
    localparam int unsigned SlotW = (PoolSlots > 1) ? $clog2(PoolSlots) : 1,
    localparam int unsigned PoolCountW = $clog2(PoolSlots + 1),
    localparam int unsigned NumWriters = 3
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Writes in priority order: R beat, forwarded beat, gradacc result
    input  fill_beat_t [NumWriters-1:0] write_i,
    output logic       [  NumBanks-1:0] wrote_o,
    output mshr_id_t   [  NumBanks-1:0] wrote_id_o,
    output logic       [PoolCountW-1:0] pool_free_o,
    // Copy into a way by dataarr, never refused
    input  fill_rd_t                    fill_rd_i,
    output data_t                       fill_data_o,
    // Replay reads
    input  fill_rd_t                    replay_rd_i,
    output logic                        replay_grant_o,
    output logic       [  NumBanks-1:0] replay_free_o,
    output data_t                       replay_data_o,
    // Copy into a write-back entry
    input  logic                        copy_start_i,
    input  mshr_id_t                    copy_id_i,
    input  wb_id_t                      copy_wb_id_i,
    output logic                        copy_idle_o,
    output logic                        copy_done_o,
    output mshr_id_t                    copy_done_id_o,
    output wb_copy_t                    wb_copy_o
);

  `include "bzt_assert.svh"

  // ---------------------------------------------------------------------------
  // Write pool for beats whose bank is taken. An R beat is written in its
  // cycle unless dataarr's read, which cannot wait, takes its bank. It then
  // waits here and drains ahead of every other access to the bank.
  // ---------------------------------------------------------------------------

  logic [PoolSlots-1:0] slot_valid_q, slot_valid_d;
  beat_t      [ PoolSlots-1:0]            slot_beat_q;
  mshr_id_t   [ PoolSlots-1:0]            slot_id_q;
  data_t                                  slot_data_q  [PoolSlots];

  logic       [  NumBanks-1:0]            fixed_read;
  logic       [  NumBanks-1:0]            drain;
  logic       [  NumBanks-1:0][SlotW-1:0] drain_slot;
  logic       [  NumBanks-1:0]            direct;
  fill_beat_t [  NumBanks-1:0]            direct_write;
  logic       [  NumBanks-1:0]            bank_used;
  logic       [NumWriters-1:0]            push;
  logic       [NumWriters-1:0]            push_placed;
  logic       [NumWriters-1:0][SlotW-1:0] push_slot;
  logic       [ PoolSlots-1:0]            slot_taken;

  // Fixed reads by dataarr come first
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      fixed_read[bank] = fill_rd_i.valid && (fill_rd_i.beat == beat_t'(bank));
    end
  end

  // Drain the pool, then write arriving beats directly
  always_comb begin
    push = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      drain[bank] = 1'b0;
      drain_slot[bank] = '0;
      direct[bank] = 1'b0;
      direct_write[bank] = '0;
      bank_used[bank] = fixed_read[bank];

      for (int slot = PoolSlots - 1; slot >= 0; slot--) begin
        if (slot_valid_q[slot] && (slot_beat_q[slot] == beat_t'(bank))) begin
          drain_slot[bank] = SlotW'(slot);
        end
      end
      for (int slot = 0; slot < PoolSlots; slot++) begin
        if (slot_valid_q[slot] && (slot_beat_q[slot] == beat_t'(bank)) && !bank_used[bank]) begin
          drain[bank] = 1'b1;
          bank_used[bank] = 1'b1;
        end
      end

      for (int writer = 0; writer < NumWriters; writer++) begin
        if (write_i[writer].valid && (write_i[writer].beat == beat_t'(bank))) begin
          if (!bank_used[bank]) begin
            direct[bank] = 1'b1;
            direct_write[bank] = write_i[writer];
            bank_used[bank] = 1'b1;
          end else begin
            push[writer] = 1'b1;
          end
        end
      end
    end
  end

  // Place pushed beats in slots free at the start of the cycle
  always_comb begin
    slot_taken  = '0;
    push_placed = '0;
    push_slot   = '0;
    for (int writer = 0; writer < NumWriters; writer++) begin
      for (int slot = 0; slot < PoolSlots; slot++) begin
        if (push[writer] && !push_placed[writer] && !slot_valid_q[slot] && !slot_taken[slot]) begin
          push_placed[writer] = 1'b1;
          push_slot[writer] = SlotW'(slot);
          slot_taken[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    slot_valid_d = slot_valid_q | slot_taken;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (drain[bank]) slot_valid_d[drain_slot[bank]] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  // Slot contents are written only when a slot is taken
  always_ff @(posedge clk_i) begin
    for (int writer = 0; writer < NumWriters; writer++) begin
      if (push[writer] && push_placed[writer]) begin
        slot_beat_q[push_slot[writer]] <= write_i[writer].beat;
        slot_id_q[push_slot[writer]]   <= write_i[writer].mshr_id;
        slot_data_q[push_slot[writer]] <= write_i[writer].data;
      end
    end
  end

  always_comb begin
    pool_free_o = '0;
    for (int slot = 0; slot < PoolSlots; slot++) begin
      pool_free_o = pool_free_o + PoolCountW'(!slot_valid_q[slot]);
    end
  end

  // ---------------------------------------------------------------------------
  // Copy into a write-back entry, after the writes of each bank
  // ---------------------------------------------------------------------------

  logic                    copy_active_q;
  mshr_id_t                copy_id_q;
  wb_id_t                  copy_wb_id_q;
  logic     [NumBanks-1:0] copy_left_q;
  logic     [NumBanks-1:0] copy_read;
  logic     [NumBanks-1:0] copy_left_d;
  beat_t                   copy_beat;
  logic                    copy_out_valid_q;
  wb_id_t                  copy_out_wb_id_q;
  beat_t                   copy_out_beat_q;

  always_comb begin
    copy_read = '0;
    copy_beat = '0;
    for (int bank = NumBanks - 1; bank >= 0; bank--) begin
      if (copy_active_q && copy_left_q[bank] && !bank_used[bank]) copy_beat = beat_t'(bank);
    end
    if (copy_active_q && copy_left_q[copy_beat] && !bank_used[copy_beat]) begin
      copy_read[copy_beat] = 1'b1;
    end
    copy_left_d = copy_left_q & ~copy_read;
  end

  assign copy_idle_o    = !copy_active_q;
  assign copy_done_o    = copy_active_q && (copy_read != '0) && (copy_left_d == '0);
  assign copy_done_id_o = copy_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q    <= 1'b0;
      copy_id_q        <= '0;
      copy_wb_id_q     <= '0;
      copy_left_q      <= '0;
      copy_out_valid_q <= 1'b0;
      copy_out_wb_id_q <= '0;
      copy_out_beat_q  <= '0;
    end else begin
      if (copy_start_i) begin
        copy_active_q <= 1'b1;
        copy_id_q     <= copy_id_i;
        copy_wb_id_q  <= copy_wb_id_i;
        copy_left_q   <= '1;
      end else if (copy_active_q) begin
        copy_active_q <= copy_left_d != '0;
        copy_left_q   <= copy_left_d;
      end
      copy_out_valid_q <= copy_read != '0;
      copy_out_wb_id_q <= copy_wb_id_q;
      copy_out_beat_q  <= copy_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay reads take what is left
  // ---------------------------------------------------------------------------

  logic [BankW-1:0] replay_bank;

  assign replay_bank = BankW'(replay_rd_i.beat);
  assign replay_free_o = ~bank_used & ~copy_read;
  assign replay_grant_o = replay_rd_i.valid && replay_free_o[replay_bank];

  // ---------------------------------------------------------------------------
  // Beat banks
  // ---------------------------------------------------------------------------

  data_t [NumBanks-1:0] bank_rdata;
  beat_t                fixed_bank_q;
  beat_t                replay_bank_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_banks
    logic            ram_req;
    logic            ram_we;
    logic  [IdW-1:0] ram_addr;
    data_t           ram_wdata;

    // Select the one access of the bank
    always_comb begin
      ram_req   = 1'b1;
      ram_we    = 1'b0;
      ram_addr  = '0;
      ram_wdata = direct_write[bank].data;
      if (fixed_read[bank]) begin
        ram_addr = IdW'(fill_rd_i.mshr_id);
      end else if (drain[bank]) begin
        ram_we    = 1'b1;
        ram_addr  = IdW'(slot_id_q[drain_slot[bank]]);
        ram_wdata = slot_data_q[drain_slot[bank]];
      end else if (direct[bank]) begin
        ram_we   = 1'b1;
        ram_addr = IdW'(direct_write[bank].mshr_id);
      end else if (copy_read[bank]) begin
        ram_addr = IdW'(copy_id_q);
      end else if (replay_grant_o && (replay_bank == BankW'(bank))) begin
        ram_addr = IdW'(replay_rd_i.mshr_id);
      end else begin
        ram_req = 1'b0;
      end
    end

    bzt_ram_sp #(
        .Depth(NumMshrs),
        .Width(DataW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(bank_rdata[bank])
    );

    assign wrote_o[bank] = drain[bank] || direct[bank];
    assign wrote_id_o[bank] = drain[bank] ? slot_id_q[drain_slot[bank]] :
                                            direct_write[bank].mshr_id;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_bank_q  <= '0;
      replay_bank_q <= '0;
    end else begin
      if (fill_rd_i.valid) fixed_bank_q <= fill_rd_i.beat;
      if (replay_grant_o) replay_bank_q <= replay_rd_i.beat;
    end
  end

  assign fill_data_o = bank_rdata[fixed_bank_q];
  assign replay_data_o = bank_rdata[replay_bank_q];
  assign wb_copy_o = '{
          valid: copy_out_valid_q,
          wb_id: copy_out_wb_id_q,
          beat: copy_out_beat_q,
          data: bank_rdata[copy_out_beat_q]
      };

  // Unused fields
  logic unused_fields;
  assign unused_fields = ^{write_i[0].error, write_i[1].error, write_i[2].error};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  for (genvar writer = 0; writer < NumWriters; writer++) begin : g_push_checks
    `BZT_ASSERT(PoolNeverFull, push[writer] |-> push_placed[writer])
  end
  `BZT_ASSERT(CopyStartIdle, copy_start_i |-> !copy_active_q)

endmodule
