// AXI memory model self-test

module tb_axi_mem_self;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;

  localparam int Rows = 48;
  localparam int Bursts = 3000;
  localparam logic [AddrW-1:0] Base = 40'h00_4000_0000;
  localparam int ErrorRow = 40;

  logic clk;
  logic rst_n;

  logic arvalid, arready, rvalid, rready, rlast, awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic [AxiIdW-1:0] arid, rid, awid, bid;
  logic [AddrW-1:0] araddr, awaddr;
  logic [DataW-1:0] rdata, wdata;
  logic [1:0] rresp, bresp;

  bzt_axi_mem #(.HasWrite(1'b1), .MaxReads(16), .MaxWrites(16)) u_mem (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(arready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (AxiLen),
    .m_axi_arsize_o (AxiSize),
    .m_axi_arburst_o(AxiBurstIncr),
    .m_axi_arcache_o(AxiCache),
    .m_axi_arprot_o (AxiProt),
    .m_axi_rvalid_i (rvalid),
    .m_axi_rready_o (rready),
    .m_axi_rid_i    (rid),
    .m_axi_rdata_i  (rdata),
    .m_axi_rresp_i  (rresp),
    .m_axi_rlast_i  (rlast),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(awready),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (AxiLen),
    .m_axi_awsize_o (AxiSize),
    .m_axi_awburst_o(AxiBurstIncr),
    .m_axi_awcache_o(AxiCache),
    .m_axi_awprot_o (AxiProt),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (wready),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  ('1),
    .m_axi_wlast_o  (wlast),
    .m_axi_bvalid_i (bvalid),
    .m_axi_bready_o (bready),
    .m_axi_bid_i    (bid),
    .m_axi_bresp_i  (bresp)
  );

  assign rready = rst_n;
  assign bready = rst_n;

  // Clock and reset
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle++;

  // Master state
  row_data_t shadow[Rows];
  bit        row_busy[Rows];
  int        read_row_of_id[64];
  int        read_beat_of_id[64];
  bit        read_error_of_id[64];
  bit        read_id_busy[64];
  int        write_row_of_id[64];
  row_data_t write_data_of_id[64];
  bit        write_id_busy[64];
  int        write_queue[$];
  int        write_beat;
  int        reads_done, writes_done, read_errors_seen, write_errors_seen, interleaved, reordered_b;
  int        last_rid;
  int        b_order[$];
  int        issued;
  bit        stop_issue;

  // Read order as the master sees it
  longint unsigned ar_order_of_id[64];
  longint unsigned ar_order;
  int        mid_burst_idle, nested, overtaken;

  function automatic int free_id(input bit write);
    int start;
    start = $urandom_range(0, 63);
    for (int step = 0; step < 64; step++) begin
      int id;
      id = (start + step) % 64;
      if (!(write ? write_id_busy[id] : read_id_busy[id])) return id;
    end
    return -1;
  endfunction

  function automatic int free_row();
    int start;
    start = $urandom_range(0, Rows - 1);
    for (int step = 0; step < Rows; step++) begin
      int row;
      row = (start + step) % Rows;
      if (!row_busy[row]) return row;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      wlast <= 1'b0;
      write_beat = 0;
    end else begin

      // Count idle R cycles in the middle of a burst
      if (!rvalid) begin
        foreach (read_id_busy[id]) begin
          if (read_id_busy[id] && read_beat_of_id[id] != 0) begin
            mid_burst_idle++;
            break;
          end
        end
      end

      // Read data
      if (rvalid && rready) begin
        int row;
        row = read_row_of_id[rid];
        if (!read_id_busy[rid]) fail($sformatf("self: R for idle id %0d", rid));
        if (rvalid && rid != last_rid && read_beat_of_id[last_rid] != 0 && read_id_busy[last_rid]) interleaved++;
        last_rid = rid;

        // A whole burst inside another, and a burst that starts ahead of an older one
        if (rlast && read_beat_of_id[rid] == 3) begin
          foreach (read_id_busy[id]) begin
            if (id != rid && read_id_busy[id] && read_beat_of_id[id] != 0) begin
              nested++;
              break;
            end
          end
        end
        if (read_beat_of_id[rid] == 0) begin
          foreach (read_id_busy[id]) begin
            if (id != rid && read_id_busy[id] && read_beat_of_id[id] == 0 && ar_order_of_id[id] < ar_order_of_id[rid]) begin
              overtaken++;
              break;
            end
          end
        end
        if (rresp != AXI_OKAY) read_error_of_id[rid] = 1'b1;
        else if (rdata !== shadow[row][read_beat_of_id[rid]*DataW+:DataW])
          fail($sformatf("self: read data of row %0d beat %0d", row, read_beat_of_id[rid]));
        if (rlast != (read_beat_of_id[rid] == 3)) fail("self: RLAST misplaced");
        read_beat_of_id[rid]++;
        if (rlast) begin
          if (row == ErrorRow && !read_error_of_id[rid]) fail("self: range error not seen on a read");
          if (read_error_of_id[rid]) read_errors_seen++;
          read_id_busy[rid] = 1'b0;
          row_busy[row] = 1'b0;
          reads_done++;
        end
      end

      // Write responses
      if (bvalid && bready) begin
        int row;
        if (!write_id_busy[bid]) fail($sformatf("self: B for idle id %0d", bid));
        row = write_row_of_id[bid];
        if (b_order.size() > 0 && b_order[0] != bid) reordered_b++;
        foreach (b_order[index]) if (b_order[index] == bid) begin
          b_order.delete(index);
          break;
        end
        if (bresp == AXI_OKAY) shadow[row] = write_data_of_id[bid];
        else write_errors_seen++;
        write_id_busy[bid] = 1'b0;
        row_busy[row] = 1'b0;
        writes_done++;
      end

      // Address channels
      if (arvalid && arready) arvalid <= 1'b0;
      if (awvalid && awready) awvalid <= 1'b0;
      if ((!arvalid || arready) && !stop_issue && $urandom_range(0, 3) == 0) begin
        int id, row;
        id = free_id(1'b0);
        row = free_row();
        if (id >= 0 && row >= 0) begin
          read_id_busy[id] = 1'b1;
          read_row_of_id[id] = row;
          read_beat_of_id[id] = 0;
          read_error_of_id[id] = 1'b0;
          ar_order_of_id[id] = ar_order++;
          row_busy[row] = 1'b1;
          arvalid <= 1'b1;
          arid <= AxiIdW'(id);
          araddr <= Base + AddrW'(row) * 256;
          issued++;
        end
      end
      if ((!awvalid || awready) && !stop_issue && $urandom_range(0, 3) == 0) begin
        int id, row;
        id = free_id(1'b1);
        row = free_row();
        if (id >= 0 && row >= 0 && row != ErrorRow) begin
          write_id_busy[id] = 1'b1;
          write_row_of_id[id] = row;
          write_data_of_id[id] = random_payload(1'b0);
          row_busy[row] = 1'b1;
          write_queue.push_back(id);
          b_order.push_back(id);
          awvalid <= 1'b1;
          awid <= AxiIdW'(id);
          awaddr <= Base + AddrW'(row) * 256;
          issued++;
        end
      end

      // Write data in AW order
      if (wvalid && wready) begin
        write_beat++;
        if (write_beat == 4) begin
          write_beat = 0;
          void'(write_queue.pop_front());
        end
      end
      if (write_queue.size() > 0 && $urandom_range(0, 3) != 0) begin
        wvalid <= 1'b1;
        wdata <= write_data_of_id[write_queue[0]][write_beat*DataW+:DataW];
        wlast <= write_beat == 3;
      end else if (!(wvalid && !wready)) begin
        wvalid <= 1'b0;
      end
    end
  end

  // Issue a number of bursts and wait until every one has completed
  task automatic run_bursts(input string what, input int bursts);
    int target;
    longint unsigned limit;
    target = issued + bursts;
    limit = cycle + 200000;
    interleaved = 0;
    mid_burst_idle = 0;
    nested = 0;
    overtaken = 0;
    read_errors_seen = 0;
    stop_issue = 1'b0;
    $display("tb_axi_mem_self: %s, %0d bursts", what, bursts);
    while (issued < target && cycle < limit) begin
      @(posedge clk);
      if (cycle % 5000 == 0) $display("tb_axi_mem_self: cycle %0d, %0d reads and %0d writes done",
                                      cycle, reads_done, writes_done);
    end
    stop_issue = 1'b1;
    while (reads_done + writes_done < issued && cycle < limit + 20000) @(posedge clk);
    repeat (5) @(posedge clk);
    if (reads_done + writes_done != issued) fail($sformatf("self: %s, watchdog, bursts left outstanding", what));
    if (read_errors_seen == 0) fail($sformatf("self: %s, no read error seen", what));
    foreach (shadow[row]) begin
      if (u_mem.peek_row(Base + AddrW'(row) * 256) !== shadow[row]) fail($sformatf("self: %s, image row %0d", what, row));
    end
    $display("tb_axi_mem_self: %s, %0d interleaved beats, %0d idle cycles inside bursts, %0d bursts inside others, %0d bursts ahead of older ones",
             what, interleaved, mid_burst_idle, nested, overtaken);
  endtask

  // Turn every read behaviour off
  task automatic modes_off();
    u_mem.r_pause_percent = 0;
    u_mem.r_step_percent = 0;
    u_mem.r_defer_percent = 0;
    u_mem.interleave = 1'b1;
  endtask

  initial begin
    longint unsigned earlier;

    rst_n = 1'b0;
    foreach (shadow[row]) shadow[row] = u_mem.peek_row(Base + AddrW'(row) * 256);
    u_mem.add_error_range(Base + ErrorRow * 256, Base + ErrorRow * 256 + 255, AXI_SLVERR, 1'b0);
    u_mem.inject_write_error_once(Base + 3 * 256, AXI_DECERR);
    u_mem.read_latency_min = 20;
    u_mem.read_latency_max = 120;
    u_mem.write_latency_min = 10;
    u_mem.write_latency_max = 200;
    modes_off();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Default behaviour
    run_bursts("random latency, backpressure and errors", Bursts);
    if (interleaved == 0) fail("self: no interleaved read data seen");
    if (mid_burst_idle != 0) fail($sformatf("self: %0d idle R cycles inside bursts with pauses off", mid_burst_idle));
    if (reordered_b == 0) fail("self: no out-of-order B seen");
    if (u_mem.w_beats_ahead == 0) fail("self: no W beat taken ahead of its AW");
    if (write_errors_seen != 1) fail($sformatf("self: %0d write errors, expected one", write_errors_seen));
    $display("tb_axi_mem_self: %0d reads, %0d writes, %0d reordered B, %0d W beats ahead of AW",
             reads_done, writes_done, reordered_b, u_mem.w_beats_ahead);

    // Pauses inside bursts, one burst at a time
    modes_off();
    u_mem.interleave = 1'b0;
    u_mem.r_pause_percent = 30;
    earlier = u_mem.r_pause_cycles;
    run_bursts("pauses inside bursts", Bursts / 2);
    if (u_mem.r_pause_cycles == earlier || mid_burst_idle == 0) fail("self: no pause inside a burst seen");
    if (interleaved != 0) fail($sformatf("self: %0d interleaved beats with interleaving off", interleaved));

    // Bursts set aside for other IDs
    modes_off();
    u_mem.interleave = 1'b0;
    u_mem.r_step_percent = 30;
    earlier = u_mem.r_step_asides;
    run_bursts("bursts set aside", Bursts / 2);
    if (u_mem.r_step_asides == earlier) fail("self: no burst set aside");
    if (interleaved == 0 || nested == 0) fail("self: no burst seen inside another");

    // Deferred whole bursts
    modes_off();
    u_mem.r_defer_percent = 30;
    earlier = u_mem.r_deferred;
    run_bursts("deferred whole bursts", Bursts / 2);
    if (u_mem.r_deferred == earlier || overtaken == 0) fail("self: no burst overtaken");
    if (interleaved != 0 || mid_burst_idle != 0) fail("self: a deferred-burst phase did not send whole bursts");

    if (error_count == 0) $display("tb_axi_mem_self: PASS");
    $finish;
  end

endmodule
