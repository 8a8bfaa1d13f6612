// AXI manager unit test

module tb_axim;
  import bzt_pkg::*;

  localparam int unsigned NumTenants = 4;
  localparam int unsigned NumMshrs = 64;
  localparam int unsigned NumTrackers = 16;
  localparam int unsigned IdsPerTenant = NumMshrs / NumTenants;
  localparam int unsigned MaxCycles = 1_000_000;
  localparam int unsigned ShareCycles = 100_000;
  localparam real ShareTolerance = 0.05;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  tenant_cfg_t [NumTenants-1:0] cfg;

  fill_req_t                    fill_req;
  logic                         fill_ready;
  fill_beat_t                   fill_beat;
  write_req_t                   write_req;
  logic                         write_ready;
  write_next_t                  write_next;
  write_beat_t                  write_beat;
  logic                         write_beat_ready;
  write_done_t                  write_resp;
  logic        [NumTenants-1:0] ctr_wb_row;

  logic                         arvalid;
  logic                         arready;
  axi_id_t                      arid;
  addr_t                        araddr;
  logic        [           7:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic        [           3:0] arcache;
  logic        [           2:0] arprot;
  logic                         rvalid;
  logic                         rready;
  axi_id_t                      rid;
  data_t                        rdata;
  logic        [           1:0] rresp;
  logic                         rlast;
  logic                         awvalid;
  logic                         awready;
  axi_id_t                      awid;
  addr_t                        awaddr;
  logic        [           7:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic        [           3:0] awcache;
  logic        [           2:0] awprot;
  logic                         wvalid;
  logic                         wready;
  data_t                        wdata;
  logic        [   DataW/8-1:0] wstrb;
  logic                         wlast;
  logic                         bvalid;
  logic                         bready;
  axi_id_t                      bid;
  logic        [           1:0] bresp;

  bzt_axim #(
      .NumTenants (NumTenants),
      .NumMshrs   (NumMshrs),
      .NumTrackers(NumTrackers),
      .Training   (1'b1)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tenant_cfg_i      (cfg),
      .fill_req_i        (fill_req),
      .fill_ready_o      (fill_ready),
      .fill_beat_o       (fill_beat),
      .write_req_i       (write_req),
      .write_ready_o     (write_ready),
      .write_next_o      (write_next),
      .write_beat_i      (write_beat),
      .write_beat_ready_o(write_beat_ready),
      .write_resp_o      (write_resp),
      .ctr_wb_row_o      (ctr_wb_row),
      .m_axi_arvalid_o   (arvalid),
      .m_axi_arready_i   (arready),
      .m_axi_arid_o      (arid),
      .m_axi_araddr_o    (araddr),
      .m_axi_arlen_o     (arlen),
      .m_axi_arsize_o    (arsize),
      .m_axi_arburst_o   (arburst),
      .m_axi_arcache_o   (arcache),
      .m_axi_arprot_o    (arprot),
      .m_axi_rvalid_i    (rvalid),
      .m_axi_rready_o    (rready),
      .m_axi_rid_i       (rid),
      .m_axi_rdata_i     (rdata),
      .m_axi_rresp_i     (rresp),
      .m_axi_rlast_i     (rlast),
      .m_axi_awvalid_o   (awvalid),
      .m_axi_awready_i   (awready),
      .m_axi_awid_o      (awid),
      .m_axi_awaddr_o    (awaddr),
      .m_axi_awlen_o     (awlen),
      .m_axi_awsize_o    (awsize),
      .m_axi_awburst_o   (awburst),
      .m_axi_awcache_o   (awcache),
      .m_axi_awprot_o    (awprot),
      .m_axi_wvalid_o    (wvalid),
      .m_axi_wready_i    (wready),
      .m_axi_wdata_o     (wdata),
      .m_axi_wstrb_o     (wstrb),
      .m_axi_wlast_o     (wlast),
      .m_axi_bvalid_i    (bvalid),
      .m_axi_bready_o    (bready),
      .m_axi_bid_i       (bid),
      .m_axi_bresp_i     (bresp)
  );

  // Inference build: reads only, write outputs tied off
  logic                         infer_fill_ready;
  fill_beat_t                   infer_fill_beat;
  logic                         infer_write_ready;
  write_next_t                  infer_write_next;
  logic                         infer_write_beat_ready;
  write_done_t                  infer_write_resp;
  logic        [NumTenants-1:0] infer_ctr_wb_row;
  logic                         infer_arvalid;
  axi_id_t                      infer_arid;
  addr_t                        infer_araddr;
  logic        [           7:0] infer_arlen;
  logic        [           2:0] infer_arsize;
  logic        [           1:0] infer_arburst;
  logic        [           3:0] infer_arcache;
  logic        [           2:0] infer_arprot;
  logic                         infer_rready;
  logic                         infer_awvalid;
  axi_id_t                      infer_awid;
  addr_t                        infer_awaddr;
  logic        [           7:0] infer_awlen;
  logic        [           2:0] infer_awsize;
  logic        [           1:0] infer_awburst;
  logic        [           3:0] infer_awcache;
  logic        [           2:0] infer_awprot;
  logic                         infer_wvalid;
  data_t                        infer_wdata;
  logic        [   DataW/8-1:0] infer_wstrb;
  logic                         infer_wlast;
  logic                         infer_bready;

  bzt_axim #(
      .NumTenants (NumTenants),
      .NumMshrs   (NumMshrs),
      .NumTrackers(NumTrackers),
      .Training   (1'b0)
  ) dut_infer (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tenant_cfg_i      (cfg),
      .fill_req_i        ('0),
      .fill_ready_o      (infer_fill_ready),
      .fill_beat_o       (infer_fill_beat),
      .write_req_i       (write_req),
      .write_ready_o     (infer_write_ready),
      .write_next_o      (infer_write_next),
      .write_beat_i      (write_beat),
      .write_beat_ready_o(infer_write_beat_ready),
      .write_resp_o      (infer_write_resp),
      .ctr_wb_row_o      (infer_ctr_wb_row),
      .m_axi_arvalid_o   (infer_arvalid),
      .m_axi_arready_i   (1'b1),
      .m_axi_arid_o      (infer_arid),
      .m_axi_araddr_o    (infer_araddr),
      .m_axi_arlen_o     (infer_arlen),
      .m_axi_arsize_o    (infer_arsize),
      .m_axi_arburst_o   (infer_arburst),
      .m_axi_arcache_o   (infer_arcache),
      .m_axi_arprot_o    (infer_arprot),
      .m_axi_rvalid_i    (1'b0),
      .m_axi_rready_o    (infer_rready),
      .m_axi_rid_i       ('0),
      .m_axi_rdata_i     ('0),
      .m_axi_rresp_i     ('0),
      .m_axi_rlast_i     (1'b0),
      .m_axi_awvalid_o   (infer_awvalid),
      .m_axi_awready_i   (awready),
      .m_axi_awid_o      (infer_awid),
      .m_axi_awaddr_o    (infer_awaddr),
      .m_axi_awlen_o     (infer_awlen),
      .m_axi_awsize_o    (infer_awsize),
      .m_axi_awburst_o   (infer_awburst),
      .m_axi_awcache_o   (infer_awcache),
      .m_axi_awprot_o    (infer_awprot),
      .m_axi_wvalid_o    (infer_wvalid),
      .m_axi_wready_i    (wready),
      .m_axi_wdata_o     (infer_wdata),
      .m_axi_wstrb_o     (infer_wstrb),
      .m_axi_wlast_o     (infer_wlast),
      .m_axi_bvalid_i    (bvalid),
      .m_axi_bready_o    (infer_bready),
      .m_axi_bid_i       (bid),
      .m_axi_bresp_i     (bresp)
  );

  always #5 clk = ~clk;

  // -------------------------------------------------------------------------
  // Traffic settings of the running phase
  // -------------------------------------------------------------------------

  bit reads_on;
  bit writes_on;
  int ar_ready_percent;
  int aw_ready_percent;
  int w_ready_percent;
  int w_valid_percent;
  int r_valid_percent;
  int b_valid_percent;
  int error_percent;
  int latency_low;
  int latency_high;
  int mem_max_reads;
  int fill_tenants;
  int write_percent = 30;
  bit [NumTenants-1:0] write_tenants = '1;

  // -------------------------------------------------------------------------
  // Scoreboard state
  // -------------------------------------------------------------------------

  typedef enum int {
    ID_FREE,
    ID_ASKED,
    ID_QUEUED,
    ID_READING
  } id_state_e;

  typedef struct {
    data_t data;
    int    beat;
    bit    error;
  } fill_expect_t;

  id_state_e    read_state             [   NumMshrs];
  addr_t        read_addr              [   NumMshrs];
  int           read_ready_at          [   NumMshrs];
  int           read_beats_sent        [   NumMshrs];
  fill_expect_t fill_expect            [   NumMshrs] [          $];
  int           reads_in_memory;

  id_state_e    write_state            [NumTrackers];
  int           write_tenant           [NumTrackers];
  addr_t        write_addr             [NumTrackers];
  data_t        write_data             [NumTrackers] [BeatsPerRow];
  int           write_beats_given      [NumTrackers];
  int           write_ready_at         [NumTrackers];
  bit           write_has_aw           [NumTrackers];
  int           write_w_beats          [NumTrackers];
  bit           write_b_error          [NumTrackers];
  int           aw_order               [          $];
  data_t        w_seen_data            [          $];
  bit           w_seen_last            [          $];
  int           b_expect               [          $];
  bit           b_expect_error         [          $];

  longint       cycle = 0;
  int           errors = 0;
  int           next_expected = -1;
  int           next_checks = 0;
  int           checks = 0;
  int           fills_done = 0;
  int           fill_errors = 0;
  int           writes_done = 0;
  int           write_errors = 0;
  int           ar_count               [ NumTenants];
  int           aw_count               [ NumTenants];
  int           wb_pulses              [ NumTenants];
  bit           measuring;
  int           measure_ar             [ NumTenants];
  int           backlog_cycles         [ NumTenants];
  int           write_backlog_cycles   [ NumTenants];
  int           measure_cycles;
  int           fill_rr = 0;
  bit           traffic_on = 1'b0;
  bit           first_fill_after_reset;
  int           first_fill_cycle;
  int           since_reset = 0;

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int id_tenant(int id);
    return id / IdsPerTenant;
  endfunction

  function automatic void clear_models();
    for (int id = 0; id < NumMshrs; id++) begin
      read_state[id] = ID_FREE;
      read_beats_sent[id] = 0;
      fill_expect[id].delete();
    end
    for (int trk = 0; trk < NumTrackers; trk++) begin
      write_state[trk] = ID_FREE;
      write_beats_given[trk] = 0;
      write_has_aw[trk] = 1'b0;
      write_w_beats[trk] = 0;
    end
    reads_in_memory = 0;
    next_expected   = -1;
    aw_order.delete();
    w_seen_data.delete();
    w_seen_last.delete();
    b_expect.delete();
    b_expect_error.delete();
  endfunction

  function automatic void check_attributes(string channel, logic [7:0] len, logic [2:0] size,
                                           logic [1:0] burst, logic [3:0] cache, logic [2:0] prot,
                                           addr_t addr);
    if ((len !== AxiLen) || (size !== AxiSize) || (burst !== AxiBurstIncr) ||
        (cache !== AxiCache) || (prot !== AxiProt) || (addr[7:0] !== 8'h00)) begin
      $error("%s attributes len %0d size %0d burst %0d cache %0h prot %0d addr %h", channel, len,
             size, burst, cache, prot, addr);
      errors++;
    end
    checks++;
  endfunction

  // -------------------------------------------------------------------------
  // Bus models, stepped at every clock edge from the values of the cycle
  // -------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      since_reset++;
      if (cycle > MaxCycles) $fatal(1, "tb_axim: watchdog at cycle %0d", cycle);

      // Readies must be high out of reset
      if (!rready || !bready || !fill_ready || !write_ready) begin
        if (since_reset > 1) begin
          $error("a ready is low out of reset");
          errors++;
        end
      end

      // Inference build keeps its write outputs low
      if (infer_awvalid || infer_wvalid || infer_bready || infer_write_ready ||
          infer_write_next.valid || infer_write_beat_ready || infer_write_resp.valid ||
          (infer_ctr_wb_row != '0) || infer_arvalid || infer_fill_beat.valid ||
          infer_wlast || (infer_wstrb != '0) || (infer_wdata != '0) || (infer_awid != '0) ||
          (infer_awaddr != '0)) begin
        $error("inference build drives a write output or reads without a fill");
        errors++;
      end

      // Fill request handshake
      if (fill_req.valid && fill_ready) begin
        read_state[fill_req.mshr_id] = ID_QUEUED;
        if (first_fill_after_reset) begin
          first_fill_cycle = since_reset;
          first_fill_after_reset = 1'b0;
        end
      end

      // AR handshake
      if (arvalid && arready) begin
        automatic int id = int'(arid);
        check_attributes("AR", arlen, arsize, arburst, arcache, arprot, araddr);
        if ((id >= NumMshrs) || (read_state[id] != ID_QUEUED) || (araddr !== read_addr[id])) begin
          $error("AR id %0d addr %h not a queued fill", id, araddr);
          errors++;
        end else begin
          read_state[id] = ID_READING;
          read_ready_at[id] = int'(cycle) + $urandom_range(latency_high, latency_low);
          read_beats_sent[id] = 0;
          reads_in_memory++;
          ar_count[id_tenant(id)]++;
          if (measuring) measure_ar[id_tenant(id)]++;
        end
      end

      // R beat taken: expect it on fill_beat next cycle
      if (rvalid && rready) begin
        automatic fill_expect_t entry;
        entry.data  = rdata;
        entry.beat  = read_beats_sent[rid];
        entry.error = rresp[1];
        fill_expect[rid].push_back(entry);
        read_beats_sent[rid]++;
        if (read_beats_sent[rid] == BeatsPerRow) reads_in_memory--;
      end

      // Fill beats in order per id
      if (fill_beat.valid) begin
        automatic int id = int'(fill_beat.mshr_id);
        if (fill_expect[id].size() == 0) begin
          $error("fill beat for mshr %0d with none expected", id);
          errors++;
        end else begin
          automatic fill_expect_t entry = fill_expect[id].pop_front();
          if ((fill_beat.data !== entry.data) || (int'(fill_beat.beat) != entry.beat) ||
              (fill_beat.error !== entry.error)) begin
            $error("fill beat mshr %0d beat %0d error %0b, expected beat %0d error %0b", id,
                   fill_beat.beat, fill_beat.error, entry.beat, entry.error);
            errors++;
          end
          checks++;
          if (entry.error) fill_errors++;
          if (entry.beat == BeatsPerRow - 1) begin
            read_state[id] = ID_FREE;
            fills_done++;
          end
        end
      end

      // Write request handshake
      if (write_req.valid && write_ready) begin
        write_state[write_req.trk_id] = ID_QUEUED;
      end

      // The write named after the head becomes the head once the head's last beat is taken
      if (next_expected >= 0) begin
        if (!write_next.valid || (int'(write_next.trk_id) != next_expected)) begin
          $error("axim named tracker %0d after the head, then took %0d next", next_expected,
                 write_next.trk_id);
          errors++;
        end
        next_checks++;
      end
      next_expected = -1;

      // W beat given by the write-back buffer
      if (write_beat.valid && write_beat_ready) begin
        if (!write_next.valid || (write_beat.trk_id != write_next.trk_id)) begin
          $error("W beat of tracker %0d taken while axim asked for %0d", write_beat.trk_id,
                 write_next.trk_id);
          errors++;
        end
        write_beats_given[write_beat.trk_id]++;
        if (write_beats_given[write_beat.trk_id] == BeatsPerRow && write_next.after_valid) begin
          next_expected = int'(write_next.after_trk_id);
        end
      end

      // AW handshake
      if (awvalid && awready) begin
        automatic int trk = int'(awid);
        check_attributes("AW", awlen, awsize, awburst, awcache, awprot, awaddr);
        if ((trk >= NumTrackers) || (write_state[trk] != ID_QUEUED) || write_has_aw[trk] ||
            (awaddr !== write_addr[trk])) begin
          $error("AW id %0d addr %h not a queued write", trk, awaddr);
          errors++;
        end else begin
          write_has_aw[trk] = 1'b1;
          aw_order.push_back(trk);
          aw_count[write_tenant[trk]]++;
        end
      end

      // W handshake: beats belong to writes in AW order
      if (wvalid && wready) begin
        if (wstrb !== '1) begin
          $error("W strobes %h", wstrb);
          errors++;
        end
        w_seen_data.push_back(wdata);
        w_seen_last.push_back(wlast);
      end
      while ((aw_order.size() > 0) && (w_seen_data.size() > 0)) begin
        automatic int trk = aw_order[0];
        automatic int beat = write_w_beats[trk];
        if ((w_seen_data[0] !== write_data[trk][beat]) ||
            (w_seen_last[0] !== (beat == BeatsPerRow - 1))) begin
          $error("W beat %0d of tracker %0d: wrong data or last %0b", beat, trk, w_seen_last[0]);
          errors++;
        end
        checks++;
        void'(w_seen_data.pop_front());
        void'(w_seen_last.pop_front());
        write_w_beats[trk]++;
        if (write_w_beats[trk] == BeatsPerRow) begin
          void'(aw_order.pop_front());
          write_state[trk] = ID_READING;
          write_ready_at[trk] = int'(cycle) + $urandom_range(latency_high, latency_low);
        end
      end

      // B handshake: expect it on write_resp next cycle
      if (bvalid && bready) begin
        b_expect.push_back(int'(bid));
        b_expect_error.push_back(bresp[1]);
      end
      if (write_resp.valid) begin
        if (b_expect.size() == 0) begin
          $error("write response with no B");
          errors++;
        end else begin
          automatic int trk = b_expect.pop_front();
          automatic bit error = b_expect_error.pop_front();
          if ((int'(write_resp.trk_id) != trk) || (write_resp.error !== error)) begin
            $error("write response tracker %0d error %0b, expected %0d %0b", write_resp.trk_id,
                   write_resp.error, trk, error);
            errors++;
          end
          checks++;
          if (error) write_errors++;
          write_state[trk] = ID_FREE;
          write_has_aw[trk] = 1'b0;
          write_w_beats[trk] = 0;
          write_beats_given[trk] = 0;
          writes_done++;
        end
      end

      for (int tenant = 0; tenant < NumTenants; tenant++) wb_pulses[tenant] += ctr_wb_row[tenant];

      // Backlog of each tenant while measuring
      if (measuring) begin
        measure_cycles++;
        for (int tenant = 0; tenant < NumTenants; tenant++) begin
          for (int id = tenant * IdsPerTenant; id < (tenant + 1) * IdsPerTenant; id++) begin
            if (read_state[id] == ID_QUEUED) begin
              backlog_cycles[tenant]++;
              break;
            end
          end
          for (int trk = 0; trk < NumTrackers; trk++) begin
            if ((write_state[trk] == ID_QUEUED) && !write_has_aw[trk] &&
                (write_tenant[trk] == tenant)) begin
              write_backlog_cycles[tenant]++;
              break;
            end
          end
        end
      end

      drive_next();
    end
  end

  // Choose the values the testbench presents in the next cycle
  task automatic drive_next();
    int candidates[$];

    // Fill request, held until taken
    if (!(fill_req.valid && !fill_ready)) begin
      fill_req <= '0;
      if (traffic_on && reads_on) begin
        for (int step = 0; step < fill_tenants; step++) begin
          int tenant = (fill_rr + step) % fill_tenants;
          for (int id = tenant * IdsPerTenant; id < (tenant + 1) * IdsPerTenant; id++) begin
            if (read_state[id] == ID_FREE) begin
              candidates.push_back(id);
              break;
            end
          end
          if (candidates.size() > 0) break;
        end
        fill_rr = (fill_rr + 1) % fill_tenants;
        if (candidates.size() > 0) begin
          int id = candidates[0];
          fill_req_t request;
          read_state[id] = ID_ASKED;
          read_addr[id] = {$urandom_range(255, 0), $urandom, 8'h00};
          request.valid = 1'b1;
          request.mshr_id = mshr_id_t'(id);
          request.tenant = tenant_t'(id_tenant(id));
          request.addr = read_addr[id];
          fill_req <= request;
        end
      end
    end

    // Write request, held until taken
    if (!(write_req.valid && !write_ready)) begin
      write_req <= '0;
      if (traffic_on && writes_on && ($urandom_range(99, 0) < write_percent)) begin
        candidates.delete();
        for (int trk = 0; trk < NumTrackers; trk++) begin
          if (write_state[trk] == ID_FREE) candidates.push_back(trk);
        end
        if (candidates.size() > 0) begin
          int trk = candidates[$urandom_range(candidates.size()-1, 0)];
          write_req_t request;
          write_state[trk] = ID_ASKED;
          do
          write_tenant[trk] = $urandom_range(NumTenants - 1, 0);
          while (!write_tenants[write_tenant[trk]]);
          write_addr[trk] = {$urandom_range(255, 0), $urandom, 8'h00};
          for (int beat = 0; beat < BeatsPerRow; beat++) write_data[trk][beat] = random_data();
          write_beats_given[trk] = 0;
          request.valid = 1'b1;
          request.trk_id = trk_id_t'(trk);
          request.tenant = tenant_t'(write_tenant[trk]);
          request.addr = write_addr[trk];
          write_req <= request;
        end
      end
    end

    // W beats of the write axim asks for, held until taken
    if (!(write_beat.valid && !write_beat_ready)) begin
      write_beat <= '0;
      if (write_next.valid && ($urandom_range(99, 0) < w_valid_percent)) begin
        int trk = int'(write_next.trk_id);
        int given = write_beats_given[trk];
        if (given < BeatsPerRow) begin
          write_beat_t beat;
          beat.valid  = 1'b1;
          beat.trk_id = trk_id_t'(trk);
          beat.beat   = beat_t'(given);
          beat.data   = write_data[trk][given];
          write_beat <= beat;
        end
      end
    end

    // Address and data readies
    arready <= ($urandom_range(99, 0) < ar_ready_percent) && (reads_in_memory < mem_max_reads);
    awready <= ($urandom_range(99, 0) < aw_ready_percent);
    wready  <= ($urandom_range(99, 0) < w_ready_percent);

    // R: any read whose latency has passed, interleaved beat by beat
    rvalid  <= 1'b0;
    if ($urandom_range(99, 0) < r_valid_percent) begin
      candidates.delete();
      for (int id = 0; id < NumMshrs; id++) begin
        if ((read_state[id] == ID_READING) && (read_beats_sent[id] < BeatsPerRow) &&
            (read_ready_at[id] <= cycle)) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() > 0) begin
        int id = candidates[$urandom_range(candidates.size()-1, 0)];
        rvalid <= 1'b1;
        rid <= axi_id_t'(id);
        rdata <= random_data();
        rlast <= (read_beats_sent[id] == BeatsPerRow - 1);
        rresp <= ($urandom_range(
            999, 0
        ) < error_percent * 10) ? ($urandom_range(
            1, 0
        ) ? AXI_SLVERR : AXI_DECERR) : AXI_OKAY;
      end
    end

    // B: any write with all W beats whose latency has passed
    if (!(bvalid && !bready)) begin
      bvalid <= 1'b0;
      if ($urandom_range(99, 0) < b_valid_percent) begin
        candidates.delete();
        for (int trk = 0; trk < NumTrackers; trk++) begin
          if ((write_state[trk] == ID_READING) && (write_ready_at[trk] <= cycle)) begin
            candidates.push_back(trk);
          end
        end
        if (candidates.size() > 0) begin
          int trk = candidates[$urandom_range(candidates.size()-1, 0)];
          write_state[trk] = ID_ASKED;
          write_ready_at[trk] = int'(MaxCycles) * 2;
          bvalid <= 1'b1;
          bid <= axi_id_t'(trk);
          bresp <= ($urandom_range(
              99, 0
          ) < error_percent) ? ($urandom_range(
              1, 0
          ) ? AXI_SLVERR : AXI_DECERR) : AXI_OKAY;
        end
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // AR picks of other tenants while a tenant waits
  // -------------------------------------------------------------------------

  // A pick shows as a new AR in the next cycle. Each tenant's window opens
  // in the cycle after its queue turns non-empty or after its own pick, and
  // counts the picks of other tenants until its next pick.
  int fills_queued [NumTenants];
  int window_start [NumTenants];
  int others_picked[NumTenants];
  int most_picked  [NumTenants];
  int ar_weights   [NumTenants];
  bit gap_measuring = 1'b0;
  bit ar_valid_prev = 1'b0;
  bit ar_ready_prev = 1'b0;
  int gap_cycle = 0;

  function automatic int ar_term(int tenant);
    int sum;
    sum = NumTenants - 1;
    for (int other = 0; other < NumTenants; other++) begin
      if (other != tenant) sum += (ar_weights[other] == 0) ? 1 : ar_weights[other];
    end
    return sum;
  endfunction

  function automatic void clear_gaps();
    foreach (fills_queued[tenant]) begin
      fills_queued[tenant]  = 0;
      window_start[tenant]  = 0;
      others_picked[tenant] = 0;
    end
    ar_valid_prev = 1'b0;
    ar_ready_prev = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_gaps();
    end else begin
      gap_cycle++;

      // Count a pick made in the previous cycle
      if (arvalid && (!ar_valid_prev || ar_ready_prev)) begin
        automatic int picked = id_tenant(int'(arid));
        automatic int pick_cycle = gap_cycle - 1;
        for (int tenant = 0; tenant < NumTenants; tenant++) begin
          if ((tenant != picked) && (fills_queued[tenant] > 0) &&
              (pick_cycle >= window_start[tenant])) begin
            others_picked[tenant]++;
            if (gap_measuring && (others_picked[tenant] > most_picked[tenant])) begin
              most_picked[tenant] = others_picked[tenant];
            end
          end
        end
        fills_queued[picked]--;
        others_picked[picked] = 0;
        window_start[picked]  = pick_cycle + 1;
      end

      // Open a window when a queue turns non-empty
      if (fill_req.valid && fill_ready) begin
        automatic int tenant = id_tenant(int'(fill_req.mshr_id));
        if (fills_queued[tenant] == 0) begin
          others_picked[tenant] = 0;
          window_start[tenant]  = gap_cycle + 1;
        end
        fills_queued[tenant]++;
      end

      ar_valid_prev = arvalid;
      ar_ready_prev = arready;
    end
  end

  // Read shares of the measured phase against the weights
  task automatic check_shares(string phase, int w0, int w1, int w2, int w3);
    int total;
    int weights[NumTenants];
    int weight_sum;
    total = 0;
    weights = '{w0, w1, w2, w3};
    weight_sum = w0 + w1 + w2 + w3;
    foreach (measure_ar[tenant]) total += measure_ar[tenant];
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      automatic real share = real'(measure_ar[tenant]) / real'(total);
      automatic real target = real'(weights[tenant]) / real'(weight_sum);
      automatic real deviation = (share - target) / target;
      $display(
          "MEASURE axim_drr_share%s tenant=%0d weight=%0d read_bytes=%0d share=%.4f target=%.4f deviation=%.2f%% backlog=%.1f%%",
          phase, tenant, weights[tenant], measure_ar[tenant] * 256, share, target,
          deviation * 100.0, 100.0 * backlog_cycles[tenant] / measure_cycles);
      if ((deviation > ShareTolerance) || (deviation < -ShareTolerance)) begin
        $error("tenant %0d share %.4f outside 5%% of %.4f", tenant, share, target);
        errors++;
      end
      checks++;
    end
    if (total < 4000) begin
      $error("only %0d reads measured", total);
      errors++;
    end
  endtask

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------

  task automatic set_weights(int w0, int w1, int w2, int w3);
    cfg = '0;
    cfg[0].weight = weight_t'(w0);
    cfg[1].weight = weight_t'(w1);
    cfg[2].weight = weight_t'(w2);
    cfg[3].weight = weight_t'(w3);
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    fill_req <= '0;
    write_req <= '0;
    write_beat <= '0;
    arready <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    rvalid <= 1'b0;
    bvalid <= 1'b0;
    rid <= '0;
    rdata <= '0;
    rresp <= '0;
    rlast <= 1'b0;
    bid <= '0;
    bresp <= '0;
    repeat (cycles) @(posedge clk);
    clear_models();
    rst_n <= 1'b1;
    since_reset = 0;
    first_fill_after_reset = 1'b1;
    first_fill_cycle = -1;
    // Present a fill in the first cycle after reset
    if (reads_on) begin
      fill_req_t request;
      read_state[0] = ID_ASKED;
      read_addr[0] = {8'h12, 24'h345678, 8'h00};
      request.valid = 1'b1;
      request.mshr_id = '0;
      request.tenant = '0;
      request.addr = read_addr[0];
      fill_req <= request;
    end
  endtask

  task automatic drain(string phase);
    int waited = 0;
    traffic_on = 1'b0;
    forever begin
      bit busy = 1'b0;
      for (int id = 0; id < NumMshrs; id++) busy |= (read_state[id] != ID_FREE);
      for (int trk = 0; trk < NumTrackers; trk++) busy |= (write_state[trk] != ID_FREE);
      if (!busy) break;
      @(posedge clk);
      waited++;
      if (waited > 50_000) $fatal(1, "tb_axim: %s did not drain", phase);
    end
    repeat (4) @(posedge clk);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (wb_pulses[tenant] != aw_count[tenant]) begin
        $error("%s: tenant %0d write-back pulses %0d, AWs %0d", phase, tenant, wb_pulses[tenant],
               aw_count[tenant]);
        errors++;
      end
      checks++;
    end
    $display("tb_axim: %s drained, %0d fills, %0d writes, %0d errors", phase, fills_done,
             writes_done, errors);
  endtask

  task automatic run_cycles(string phase, int cycles);
    traffic_on = 1'b1;
    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      if ((step + 1) % 20000 == 0) begin
        $display("tb_axim: %s %0d cycles, %0d fills, %0d writes, %0d errors", phase, step + 1,
                 fills_done, writes_done, errors);
      end
    end
  endtask

  initial begin
    $display("tb_axim: start");
    clear_models();
    foreach (ar_count[tenant]) begin
      ar_count[tenant] = 0;
      aw_count[tenant] = 0;
      wb_pulses[tenant] = 0;
      measure_ar[tenant] = 0;
      backlog_cycles[tenant] = 0;
    end
    measuring = 1'b0;
    measure_cycles = 0;
    fill_tenants = NumTenants;

    // Random traffic with backpressure, errors and random weights
    set_weights($urandom_range(15, 0), $urandom_range(15, 0), 0, $urandom_range(15, 0));
    reads_on = 1'b1;
    writes_on = 1'b1;
    ar_ready_percent = 60;
    aw_ready_percent = 50;
    w_ready_percent = 60;
    w_valid_percent = 70;
    r_valid_percent = 80;
    b_valid_percent = 70;
    error_percent = 5;
    latency_low = 1;
    latency_high = 120;
    mem_max_reads = 24;
    apply_reset(3);
    run_cycles("random", 40000);
    drain("random");

    // Reset in mid-traffic, then a fill in the first cycle after reset
    run_cycles("before reset", 3000);
    apply_reset(2);
    run_cycles("after reset", 20000);
    if ((first_fill_cycle < 1) || (first_fill_cycle > 2)) begin
      $error("first fill after reset taken in cycle %0d", first_fill_cycle);
      errors++;
    end
    checks++;
    drain("after reset");
    foreach (ar_count[tenant]) begin
      ar_count[tenant]  = 0;
      aw_count[tenant]  = 0;
      wb_pulses[tenant] = 0;
    end

    // A stalled AW channel leaves reads running, and a stalled AR leaves writes
    begin
      automatic int fills_before = fills_done;
      automatic int writes_before = writes_done;
      aw_ready_percent = 0;
      run_cycles("aw stalled", 4000);
      if (fills_done - fills_before < 400) begin
        $error("only %0d fills while AW was stalled", fills_done - fills_before);
        errors++;
      end
      aw_ready_percent = 50;
      ar_ready_percent = 0;
      run_cycles("ar stalled", 4000);
      if (writes_done - writes_before < 200) begin
        $error("only %0d writes while AR was stalled", writes_done - writes_before);
        errors++;
      end
      checks += 2;
      ar_ready_percent = 60;
      drain("stalls");
      $display("tb_axim: %0d fills with AW stalled, %0d writes in both stalls",
               fills_done - fills_before, writes_done - writes_before);
      foreach (ar_count[tenant]) begin
        ar_count[tenant]  = 0;
        aw_count[tenant]  = 0;
        wb_pulses[tenant] = 0;
      end
    end

    // Shares at 4:2:1:1 with the memory as the bottleneck
    set_weights(4, 2, 1, 1);
    writes_on = 1'b0;
    ar_ready_percent = 100;
    r_valid_percent = 100;
    error_percent = 0;
    latency_low = 80;
    latency_high = 400;
    mem_max_reads = 16;
    apply_reset(2);
    run_cycles("share warm-up", 2000);
    measuring = 1'b1;
    run_cycles("share", ShareCycles);
    measuring = 1'b0;
    drain("share");
    check_shares("", 4, 2, 1, 1);

    // The same shares while tenants 0 and 3 keep writes waiting on a slow AW,
    // and the AR picks of other tenants while each tenant waits
    foreach (measure_ar[tenant]) begin
      measure_ar[tenant] = 0;
      backlog_cycles[tenant] = 0;
      ar_count[tenant] = 0;
      aw_count[tenant] = 0;
      wb_pulses[tenant] = 0;
      most_picked[tenant] = 0;
      write_backlog_cycles[tenant] = 0;
    end
    measure_cycles = 0;
    ar_weights = '{4, 2, 1, 1};
    writes_on = 1'b1;
    write_tenants = 4'b1001;
    write_percent = 100;
    aw_ready_percent = 5;
    w_ready_percent = 100;
    w_valid_percent = 100;
    b_valid_percent = 100;
    apply_reset(2);
    run_cycles("writes warm-up", 2000);
    measuring = 1'b1;
    gap_measuring = 1'b1;
    run_cycles("share with writes", ShareCycles);
    measuring = 1'b0;
    gap_measuring = 1'b0;
    drain("share with writes");
    check_shares("_writes", 4, 2, 1, 1);
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      $display("MEASURE axim_ar_term tenant=%0d write_backlog=%.1f%% most_other_picks=%0d term=%0d",
               tenant, 100.0 * write_backlog_cycles[tenant] / measure_cycles, most_picked[tenant],
               ar_term(tenant));
      if (most_picked[tenant] > ar_term(tenant)) begin
        $error("tenant %0d waited for %0d picks of other tenants, AR term %0d", tenant,
               most_picked[tenant], ar_term(tenant));
        errors++;
      end
      checks++;
    end
    $display("tb_axim: %0d writes of tenants 0 and 3 during the shares", aw_count[0] + aw_count[3]);
    if ((write_backlog_cycles[0] < measure_cycles / 2) ||
        (write_backlog_cycles[3] < measure_cycles / 2) || (aw_count[0] + aw_count[3] < 1000) ||
        (aw_count[1] + aw_count[2] != 0)) begin
      $error("writes of tenants 0 and 3: %0d (waiting %0d and %0d cycles), of tenants 1 and 2: %0d",
             aw_count[0] + aw_count[3], write_backlog_cycles[0], write_backlog_cycles[3],
             aw_count[1] + aw_count[2]);
      errors++;
    end
    checks++;

    $display("tb_axim: %0d checks, %0d fills (%0d beats with errors), %0d writes (%0d B errors)",
             checks, fills_done, fill_errors, writes_done, write_errors);
    $display("tb_axim: %0d heads named in advance", next_checks);
    if (errors != 0) $fatal(1, "tb_axim: FAIL with %0d errors", errors);
    if ((fills_done < 5000) || (writes_done < 1000) || (fill_errors == 0) ||
        (write_errors == 0) || (next_checks < 100)) begin
      $fatal(1, "tb_axim: not enough traffic exercised");
    end
    $display("tb_axim: PASS");
    $finish;
  end

endmodule
