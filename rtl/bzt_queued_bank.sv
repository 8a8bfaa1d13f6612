// Single-port bank with a yielding write queue

module bzt_queued_bank #(
    parameter  int unsigned Depth      = 64,
    parameter  int unsigned Width      = 32,
    parameter  int unsigned QueueDepth = 2,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Read, never delayed, data in the next cycle
    input  logic             rd_req_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,

    // Write, made at once or queued behind earlier writes
    input logic             wr_req_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i,

    // Write made in the RAM in this cycle
    output logic             wr_done_o,
    output logic [AddrW-1:0] wr_done_addr_o
);

  `include "bzt_assert.svh"

  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [Width-1:0] data;
  } pending_write_t;

  logic head_write;
  logic direct_write;
  logic enqueue;
  logic [CountW-1:0] queue_count_d, queue_count_q;
  pending_write_t [QueueDepth-1:0] queue_d, queue_q;
  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [Width-1:0] ram_wdata;

  // Give the read the RAM, and the queue head every cycle without a read
  assign head_write   = (queue_count_q != '0) && !rd_req_i;
  assign direct_write = wr_req_i && !rd_req_i && (queue_count_q == '0);
  assign enqueue      = wr_req_i && !direct_write;

  // Shift the queue on a write and append behind the remaining entries
  always_comb begin
    queue_d       = queue_q;
    queue_count_d = queue_count_q;
    if (head_write) begin
      for (int entry = 0; entry < int'(QueueDepth) - 1; entry++) begin
        queue_d[entry] = queue_q[entry+1];
      end
      queue_count_d = queue_count_d - 1'b1;
    end
    if (enqueue) begin
      for (int entry = 0; entry < int'(QueueDepth); entry++) begin
        if (queue_count_d == CountW'(entry)) begin
          queue_d[entry] = '{addr: wr_addr_i, data: wr_data_i};
        end
      end
      queue_count_d = queue_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_d;
    end
  end

  // Hold queued writes without reset
  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  // Select the RAM access
  assign ram_req   = rd_req_i || head_write || direct_write;
  assign ram_we    = head_write || direct_write;
  assign ram_addr  = rd_req_i ? rd_addr_i : head_write ? queue_q[0].addr : wr_addr_i;
  assign ram_wdata = head_write ? queue_q[0].data : wr_data_i;

  bzt_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rd_data_o)
  );

  assign wr_done_o      = ram_we;
  assign wr_done_addr_o = head_write ? queue_q[0].addr : wr_addr_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `BZT_ASSERT_INIT(QueueDepthValid, QueueDepth >= 1)

  // The user never sends a write that meets a read with the queue full
  `BZT_ASSERT(QueueNoOverflow,
              !(enqueue && !head_write && (32'(queue_count_q) == QueueDepth)))
  `BZT_ASSERT(QueueCountInRange, 32'(queue_count_q) <= QueueDepth)

  // A read takes the RAM in its own cycle
  `BZT_ASSERT(ReadNeverWaits, rd_req_i |-> ram_req && !ram_we && (ram_addr == rd_addr_i))
  `BZT_ASSERT(WriteOnlyWithoutRead, ram_we |-> !rd_req_i)

  `BZT_ASSERT_KNOWN(ReadReqKnown, rd_req_i)
  `BZT_ASSERT_KNOWN(WriteReqKnown, wr_req_i)
  `BZT_ASSERT(ReadAddrInRange, rd_req_i |-> !$isunknown(rd_addr_i) && (32'(rd_addr_i) < Depth))
  `BZT_ASSERT(WriteAddrInRange, wr_req_i |-> !$isunknown(wr_addr_i) && (32'(wr_addr_i) < Depth))

`ifndef SYNTHESIS
  // Reference list of the writes taken and not yet made, in order
  localparam int unsigned RefDepth = QueueDepth + 1;

  pending_write_t ref_q[RefDepth];
  int unsigned ref_head_q;
  int unsigned ref_count_q;
  logic ref_any;
  pending_write_t ref_oldest;

  assign ref_any = (ref_count_q != 0) || wr_req_i;
  assign ref_oldest = (ref_count_q != 0) ? ref_q[ref_head_q] :
                                           '{addr: wr_addr_i, data: wr_data_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= 0;
      ref_count_q <= 0;
    end else begin
      if (ram_we) begin
        ref_head_q <= (ref_head_q + 1) % RefDepth;
      end
      ref_count_q <= ref_count_q + 32'(wr_req_i) - 32'(ram_we);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_req_i) begin
      ref_q[(ref_head_q + ref_count_q) % RefDepth] <= '{addr: wr_addr_i, data: wr_data_i};
    end
  end

  // Every write taken is made exactly once, in the order taken, in the first
  // cycle that has no read
  `BZT_ASSERT(WriteHasSource, ram_we |-> ref_any)
  `BZT_ASSERT(WriteInOrder, ram_we |-> (ram_addr == ref_oldest.addr) &&
                                       (ram_wdata == ref_oldest.data))
  `BZT_ASSERT(WriteNotHeld, ref_any && !rd_req_i |-> ram_we)
  `BZT_ASSERT(QueueHoldsPending, 32'(queue_count_q) == ref_count_q)
  `BZT_ASSERT(DoneNamesWrite, wr_done_o |-> wr_done_addr_o == ref_oldest.addr)

  // A read never names an address whose write is still queued. A write that
  // arrives with the read is made after it, so the read returns the old word.
  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_read_checks
    `BZT_ASSERT(ReadNotQueued,
                rd_req_i && (CountW'(entry) < queue_count_q) |->
                    queue_q[entry].addr != rd_addr_i)
  end
`endif

  `BZT_COVER(WriteQueued, enqueue)
  `BZT_COVER(QueueFull, 32'(queue_count_q) == QueueDepth)
  `BZT_COVER(WriteMeetsRead, wr_req_i && rd_req_i)

endmodule
