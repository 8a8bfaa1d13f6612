// Sketch counter bank with scheduler and sweeper

module bzt_sketch_bank
  import bzt_pkg::*;
#(
    parameter  int unsigned NumTenants  = MaxTenants,
    localparam int unsigned TenantIdxW  = (NumTenants > 1) ? $clog2(NumTenants) : 1,
    localparam int unsigned SweepCountW = SketchWordIdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Key read, always granted in the cycle it is asked
    input logic             key_rd_i,
    input sketch_word_idx_t key_rd_idx_i,

    // Key write, held until granted
    input logic                              key_wr_i,
    input sketch_word_idx_t                  key_wr_idx_i,
    input logic             [TenantIdxW-1:0] key_wr_tenant_i,
    input sketch_word_t                      key_wr_word_i,

    // Victim read, held until granted
    input logic             vic_rd_i,
    input sketch_word_idx_t vic_rd_idx_i,

    // Current epoch of every tenant
    input logic [NumTenants-1:0] epoch_i,

    // Aging sweep of one region
    input  logic                               sweep_start_i,
    input  sketch_word_idx_t                   sweep_base_i,
    input  logic             [SweepCountW-1:0] sweep_words_i,
    input  logic                               sweep_epoch_i,
    output logic                               sweep_busy_o,
    output logic                               clear_busy_o,
    output logic                               sweep_cancel_o,

    // Read data, one cycle after the grant. Words not yet written read as zero.
    output logic         key_data_valid_o,
    output logic         vic_data_valid_o,
    output sketch_word_t rd_word_o
);

  `include "bzt_assert.svh"

  typedef enum logic [2:0] {
    SW_CLEAR = 3'd0,
    SW_IDLE  = 3'd1,
    SW_READ  = 3'd2,
    SW_CHECK = 3'd3,
    SW_WRITE = 3'd4
  } sweep_state_e;

  typedef enum logic [1:0] {
    RD_NONE  = 2'd0,
    RD_KEY   = 2'd1,
    RD_VIC   = 2'd2,
    RD_SWEEP = 2'd3
  } read_owner_e;

  localparam int unsigned WordBits = $bits(sketch_word_t);

  // Halve every counter of a word
  function automatic sketch_word_t halve(
      input logic [SketchCountersPerWord-1:0][SketchCounterW-1:0] count, input logic epoch);
    sketch_word_t result;
    result.epoch = epoch;
    for (int counter = 0; counter < SketchCountersPerWord; counter++) begin
      result.count[counter] = count[counter] >> 1;
    end
    return result;
  endfunction

  logic                               wr_pending_q;
  sketch_word_idx_t                   wr_idx_q;
  logic             [ TenantIdxW-1:0] wr_tenant_q;
  sketch_word_t                       wr_word_q;
  logic                               vic_pending_q;
  sketch_word_idx_t                   vic_idx_q;
  logic                               vic_req;
  sketch_word_idx_t                   vic_idx;
  logic                               grant_key_rd;
  logic                               grant_key_wr;
  logic                               grant_vic;
  logic                               grant_sweep;
  logic                               sweep_req;
  logic                               sweep_we;
  sketch_word_t                       sweep_wdata;
  sketch_word_t                       key_wdata;
  logic                               ram_req;
  logic                               ram_we;
  sketch_word_idx_t                   ram_addr;
  sketch_word_t                       ram_wdata;
  logic             [   WordBits-1:0] ram_rdata;
  logic             [SketchWords-1:0] written_q;
  logic                               rd_written_q;
  read_owner_e                        rd_owner_q;

  sweep_state_e                       sweep_state_q;
  sketch_word_idx_t                   sweep_ptr_q;
  logic             [SweepCountW-1:0] sweep_left_q;
  logic                               sweep_epoch_q;
  logic                               sweep_cancel_q;
  sketch_word_t                       sweep_word_q;
  logic                               sweep_advance;

  // -------------------------------------------------------------------------
  // Scheduler: key read, key write, victim read, sweep
  // -------------------------------------------------------------------------

  assign vic_req = vic_pending_q || vic_rd_i;
  assign vic_idx = vic_pending_q ? vic_idx_q : vic_rd_idx_i;

  assign grant_key_rd = key_rd_i;
  assign grant_key_wr = wr_pending_q && !key_rd_i;
  assign grant_vic = vic_req && !key_rd_i && !wr_pending_q;
  assign grant_sweep = sweep_req && !key_rd_i && !wr_pending_q && !vic_req;

  // Hold the key write and the victim read until granted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pending_q <= 1'b0;
      wr_idx_q <= '0;
      wr_tenant_q <= '0;
      wr_word_q <= '0;
      vic_pending_q <= 1'b0;
      vic_idx_q <= '0;
    end else begin
      if (key_wr_i) begin
        wr_pending_q <= 1'b1;
        wr_idx_q <= key_wr_idx_i;
        wr_tenant_q <= key_wr_tenant_i;
        wr_word_q <= key_wr_word_i;
      end else if (grant_key_wr) begin
        wr_pending_q <= 1'b0;
      end
      vic_pending_q <= vic_req && !grant_vic;
      if (vic_rd_i) vic_idx_q <= vic_rd_idx_i;
    end
  end

  // Store the word halved under the new epoch if the tenant aged after it
  // was computed
  assign key_wdata = (wr_word_q.epoch != epoch_i[wr_tenant_q]) ? halve(
      wr_word_q.count, epoch_i[wr_tenant_q]
  ) : wr_word_q;

  always_comb begin
    ram_req = grant_key_rd || grant_key_wr || grant_vic || grant_sweep;
    ram_we = grant_key_wr || (grant_sweep && sweep_we);
    ram_addr = sweep_ptr_q;
    ram_wdata = sweep_wdata;
    if (grant_key_rd) begin
      ram_addr = key_rd_idx_i;
    end else if (grant_key_wr) begin
      ram_addr  = wr_idx_q;
      ram_wdata = key_wdata;
    end else if (grant_vic) begin
      ram_addr = vic_idx;
    end
  end

  bzt_ram_sp #(
      .Depth(SketchWords),
      .Width(WordBits)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Mark words written since reset. A word the clear pass has not reached
  // reads as zero, and the pass skips a word a lookup has already written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      rd_written_q <= 1'b0;
      rd_owner_q <= RD_NONE;
    end else begin
      if (ram_req && ram_we) written_q[ram_addr] <= 1'b1;
      if (ram_req && !ram_we) rd_written_q <= written_q[ram_addr];
      if (grant_key_rd) begin
        rd_owner_q <= RD_KEY;
      end else if (grant_vic) begin
        rd_owner_q <= RD_VIC;
      end else if (grant_sweep && !sweep_we) begin
        rd_owner_q <= RD_SWEEP;
      end else begin
        rd_owner_q <= RD_NONE;
      end
    end
  end

  assign rd_word_o = rd_written_q ? sketch_word_t'(ram_rdata) : '0;
  assign key_data_valid_o = (rd_owner_q == RD_KEY);
  assign vic_data_valid_o = (rd_owner_q == RD_VIC);

  // -------------------------------------------------------------------------
  // Sweeper: clear after reset, then halve stale words of a region
  // -------------------------------------------------------------------------

  always_comb begin
    sweep_req = 1'b0;
    sweep_we = 1'b0;
    sweep_wdata = sweep_word_q;
    sweep_advance = 1'b0;
    unique case (sweep_state_q)
      SW_CLEAR: begin
        sweep_wdata = '0;
        sweep_we = 1'b1;
        sweep_req = !written_q[sweep_ptr_q];
        sweep_advance = written_q[sweep_ptr_q] || grant_sweep;
      end
      SW_READ: begin
        sweep_req = 1'b1;
      end
      SW_CHECK: begin
        sweep_advance = !rd_written_q || (rd_word_o.epoch == sweep_epoch_q);
      end
      SW_WRITE: begin
        sweep_req = !sweep_cancel_q;
        sweep_we = 1'b1;
        sweep_advance = sweep_cancel_q || grant_sweep;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_state_q <= SW_CLEAR;
      sweep_ptr_q <= '0;
      sweep_left_q <= SweepCountW'(SketchWords);
      sweep_epoch_q <= 1'b0;
      sweep_cancel_q <= 1'b0;
      sweep_word_q <= '0;
    end else begin
      // Drop the sweep write if a lookup wrote the word after the sweep read
      if (grant_key_wr && (wr_idx_q == sweep_ptr_q)) begin
        sweep_cancel_q <= 1'b1;
      end

      unique case (sweep_state_q)
        SW_IDLE: begin
          if (sweep_start_i) begin
            sweep_state_q <= SW_READ;
            sweep_ptr_q   <= sweep_base_i;
            sweep_left_q  <= sweep_words_i;
            sweep_epoch_q <= sweep_epoch_i;
          end
        end
        SW_READ: begin
          if (grant_sweep) begin
            sweep_state_q  <= SW_CHECK;
            sweep_cancel_q <= 1'b0;
          end
        end
        SW_CHECK: begin
          if (!sweep_advance) begin
            sweep_state_q <= SW_WRITE;
            sweep_word_q  <= halve(rd_word_o.count, sweep_epoch_q);
          end
        end
        default: begin
        end
      endcase

      if (sweep_advance) begin
        sweep_ptr_q  <= sweep_ptr_q + 1'b1;
        sweep_left_q <= sweep_left_q - 1'b1;
        if (sweep_left_q == SweepCountW'(1)) begin
          sweep_state_q <= SW_IDLE;
        end else if (sweep_state_q != SW_CLEAR) begin
          sweep_state_q <= SW_READ;
        end
      end
    end
  end

  assign sweep_busy_o = (sweep_state_q == SW_READ) || (sweep_state_q == SW_CHECK) ||
                        (sweep_state_q == SW_WRITE);
  assign clear_busy_o = (sweep_state_q == SW_CLEAR);
  assign sweep_cancel_o = (sweep_state_q == SW_WRITE) && sweep_cancel_q;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  // No request of a kind arrives while one of that kind still waits
  `BZT_ASSERT(KeyWriteNotLost, key_wr_i |-> !wr_pending_q || grant_key_wr)
  `BZT_ASSERT(VictimReadNotLost, vic_rd_i |-> !vic_pending_q)
  // A key read never passes a waiting key write, so it sees every increment
  `BZT_ASSERT(KeyReadAfterWrite, key_rd_i |-> !wr_pending_q)
  `BZT_ASSERT(VictimReadAfterWrite, grant_vic |-> !wr_pending_q)
  `BZT_ASSERT(SweepStartIdle, sweep_start_i |-> (sweep_state_q == SW_IDLE))
  `BZT_ASSERT(SweepIdleQuiet, (sweep_state_q == SW_IDLE) |-> !sweep_req)
  `BZT_ASSERT(SweepCheckOwnsData, (sweep_state_q == SW_CHECK) |-> (rd_owner_q == RD_SWEEP))
  `BZT_ASSERT(OneGrant, $onehot0({grant_key_rd, grant_key_wr, grant_vic, grant_sweep}))
  `BZT_ASSERT(SweepWordsNonZero, sweep_start_i |-> (sweep_words_i != '0))

endmodule
