// AXI4 memory model

module bzt_axi_mem
  import bzt_pkg::*;
  import bzt_tb_pkg::*;
#(
  parameter bit HasWrite = 1'b1,
  parameter int MaxReads = 64,
  parameter int MaxWrites = 64
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  input  logic                m_axi_arvalid_o,
  output logic                m_axi_arready_i,
  input  logic [AxiIdW-1:0]   m_axi_arid_o,
  input  logic [AddrW-1:0]    m_axi_araddr_o,
  input  logic [7:0]          m_axi_arlen_o,
  input  logic [2:0]          m_axi_arsize_o,
  input  logic [1:0]          m_axi_arburst_o,
  input  logic [3:0]          m_axi_arcache_o,
  input  logic [2:0]          m_axi_arprot_o,

  output logic                m_axi_rvalid_i,
  input  logic                m_axi_rready_o,
  output logic [AxiIdW-1:0]   m_axi_rid_i,
  output logic [DataW-1:0]    m_axi_rdata_i,
  output logic [1:0]          m_axi_rresp_i,
  output logic                m_axi_rlast_i,

  input  logic                m_axi_awvalid_o,
  output logic                m_axi_awready_i,
  input  logic [AxiIdW-1:0]   m_axi_awid_o,
  input  logic [AddrW-1:0]    m_axi_awaddr_o,
  input  logic [7:0]          m_axi_awlen_o,
  input  logic [2:0]          m_axi_awsize_o,
  input  logic [1:0]          m_axi_awburst_o,
  input  logic [3:0]          m_axi_awcache_o,
  input  logic [2:0]          m_axi_awprot_o,

  input  logic                m_axi_wvalid_o,
  output logic                m_axi_wready_i,
  input  logic [DataW-1:0]    m_axi_wdata_o,
  input  logic [DataW/8-1:0]  m_axi_wstrb_o,
  input  logic                m_axi_wlast_o,

  output logic                m_axi_bvalid_i,
  input  logic                m_axi_bready_o,
  output logic [AxiIdW-1:0]   m_axi_bid_i,
  output logic [1:0]          m_axi_bresp_i
);

  // Settings, changed by tests between phases
  int read_latency_min = 80;
  int read_latency_max = 400;
  int write_latency_min = 80;
  int write_latency_max = 400;
  int ar_ready_percent = 80;
  int aw_ready_percent = 80;
  int w_ready_percent = 80;
  bit interleave = 1'b1;

  // Read behaviour that AXI4 allows and the settings above do not give, off unless a plusarg sets it.
  // A pause holds RVALID low after a beat that is not the last of its burst. A step-aside sets a burst
  // aside after such a beat, so that other IDs' beats go first while it waits. A deferral adds latency
  // to a burst at its AR, and bursts are then sent whole, so that later bursts overtake it.
  int r_pause_percent = 0;
  int r_pause_max = 32;
  int r_step_percent = 0;
  int r_step_max = 64;
  int r_defer_percent = 0;
  int r_defer_max = 200;

  // Statistics
  longint unsigned read_bursts;
  longint unsigned read_beats;
  longint unsigned write_bursts;
  longint unsigned w_beats_ahead;
  longint unsigned first_ar_cycle;
  longint unsigned last_r_cycle;
  longint unsigned r_pause_cycles;
  longint unsigned r_step_asides;
  longint unsigned r_deferred;
  longint unsigned r_overtaken;

  // The sparse image of 64-byte lines is mem_image of the testbench package

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    longint unsigned   due;
    int                beat;
    longint unsigned   order;
    logic [1:0]        resp[4];
    logic [DataW-1:0]  data[4];
  } read_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    int                beat;
    logic [1:0]        resp;
    logic [DataW-1:0]  data[4];
  } write_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    longint unsigned   due;
    logic [1:0]        resp;
  } bresp_t;

  typedef struct {
    logic [AddrW-1:0] low;
    logic [AddrW-1:0] high;
    logic [1:0]       resp;
    bit               write;
  } error_range_t;

  logic [DataW:0] w_beats[$];
  int           w_ahead_limit = 8;
  read_t        reads[$];
  write_t       writes[$];
  bresp_t       bresps[$];
  error_range_t error_ranges[$];
  int           reads_of_row[longint unsigned];
  int           writes_of_row[longint unsigned];
  int           current_read;
  bit           read_error_once;
  logic [1:0]   read_error_once_resp;
  logic [AddrW-1:0] read_error_once_addr;
  bit           write_error_once;
  logic [1:0]   write_error_once_resp;
  logic [AddrW-1:0] write_error_once_addr;
  longint unsigned now;
  int           r_outstanding_ids[64];
  longint unsigned read_order;
  int           pause_left;

  // Read and write the image
  function automatic logic [DataW-1:0] peek_line(input longint unsigned line);
    if (mem_image.exists(line)) return mem_image[line];
    return mem_default_line(line);
  endfunction

  function automatic row_data_t peek_row(input logic [AddrW-1:0] addr);
    row_data_t data;
    for (int beat = 0; beat < 4; beat++) data[beat*DataW+:DataW] = peek_line((addr >> 6) + beat);
    return data;
  endfunction

  function automatic void poke_row(input logic [AddrW-1:0] addr, input row_data_t data);
    for (int beat = 0; beat < 4; beat++) mem_image[(addr >> 6) + beat] = data[beat*DataW+:DataW];
  endfunction

  function automatic bit row_written(input logic [AddrW-1:0] addr);
    return mem_image.exists(addr >> 6);
  endfunction

  // Error injection
  function automatic void add_error_range(input logic [AddrW-1:0] low, input logic [AddrW-1:0] high,
                                          input logic [1:0] resp, input bit write);
    error_range_t range;
    range.low = low;
    range.high = high;
    range.resp = resp;
    range.write = write;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
    read_error_once = 1'b0;
    write_error_once = 1'b0;
  endfunction

  function automatic void inject_read_error_once(input logic [AddrW-1:0] addr, input logic [1:0] resp);
    read_error_once = 1'b1;
    read_error_once_addr = addr;
    read_error_once_resp = resp;
  endfunction

  function automatic void inject_write_error_once(input logic [AddrW-1:0] addr, input logic [1:0] resp);
    write_error_once = 1'b1;
    write_error_once_addr = addr;
    write_error_once_resp = resp;
  endfunction

  function automatic logic [1:0] range_error(input logic [AddrW-1:0] addr, input bit write);
    foreach (error_ranges[index]) begin
      if (error_ranges[index].write == write && addr >= error_ranges[index].low &&
          addr <= error_ranges[index].high) begin
        return error_ranges[index].resp;
      end
    end
    return AXI_OKAY;
  endfunction

  function automatic int latency(input bit write);
    if (write) return $urandom_range(write_latency_min, write_latency_max);
    return $urandom_range(read_latency_min, read_latency_max);
  endfunction

  function automatic bit outstanding_idle();
    return reads.size() == 0 && writes.size() == 0 && bresps.size() == 0 && w_beats.size() == 0;
  endfunction

  // Check a burst against the fixed row burst
  function automatic void check_burst(input string channel, input logic [AddrW-1:0] addr,
                                      input logic [7:0] len, input logic [2:0] size,
                                      input logic [1:0] burst, input logic [3:0] cache,
                                      input logic [2:0] prot);
    if (addr[7:0] != 8'h00) fail($sformatf("axi_mem: %s address %h not row aligned", channel, addr));
    if (len != AxiLen || size != AxiSize || burst != AxiBurstIncr || cache != AxiCache ||
        prot != AxiProt) begin
      fail($sformatf("axi_mem: %s burst len %0d size %0d burst %0d cache %b prot %b", channel, len,
                     size, burst, cache, prot));
    end
  endfunction

  function automatic void accept_ar();
    read_t read;
    longint unsigned row;
    check_burst("AR", m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
                m_axi_arcache_o, m_axi_arprot_o);
    row = m_axi_araddr_o >> 8;
    if (writes_of_row.exists(row) && writes_of_row[row] > 0) begin
      fail($sformatf("axi_mem: AR id %0d to %h overlaps a write awaiting B", m_axi_arid_o,
                     m_axi_araddr_o));
    end
    if (r_outstanding_ids[m_axi_arid_o] != 0) begin
      fail($sformatf("axi_mem: AR id %0d reused before its last R", m_axi_arid_o));
    end
    r_outstanding_ids[m_axi_arid_o]++;
    read.id = m_axi_arid_o;
    read.addr = m_axi_araddr_o;
    read.due = now + longint'(latency(1'b0));
    read.beat = 0;
    read.order = read_order++;

    // Defer some bursts so that later ones overtake them
    if (r_defer_percent > 0 && $urandom_range(1, 100) <= r_defer_percent) begin
      read.due += longint'($urandom_range(1, r_defer_max));
      r_deferred++;
    end
    for (int beat = 0; beat < 4; beat++) begin
      read.data[beat] = peek_line((m_axi_araddr_o >> 6) + beat);
      read.resp[beat] = AXI_OKAY;
    end
    begin
      logic [1:0] resp;
      int beat;
      resp = range_error(m_axi_araddr_o, 1'b0);
      if (resp == AXI_OKAY && read_error_once && read_error_once_addr == m_axi_araddr_o) begin
        resp = read_error_once_resp;
        read_error_once = 1'b0;
      end
      beat = $urandom_range(0, 3);
      read.resp[beat] = resp;
    end
    reads.push_back(read);
    reads_of_row[row] = reads_of_row.exists(row) ? reads_of_row[row] + 1 : 1;
    if (read_bursts == 0) first_ar_cycle = now;
    read_bursts++;
  endfunction

  function automatic void accept_aw();
    write_t write;
    longint unsigned row;
    check_burst("AW", m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
                m_axi_awcache_o, m_axi_awprot_o);
    row = m_axi_awaddr_o >> 8;
    if (writes_of_row.exists(row) && writes_of_row[row] > 0) begin
      fail($sformatf("axi_mem: AW id %0d to %h overlaps a write awaiting B", m_axi_awid_o,
                     m_axi_awaddr_o));
    end
    if (reads_of_row.exists(row) && reads_of_row[row] > 0) begin
      fail($sformatf("axi_mem: AW id %0d to %h overlaps a read in flight", m_axi_awid_o,
                     m_axi_awaddr_o));
    end
    foreach (writes[index]) begin
      if (writes[index].id == m_axi_awid_o) fail($sformatf("axi_mem: AW id %0d reused", m_axi_awid_o));
    end
    foreach (bresps[index]) begin
      if (bresps[index].id == m_axi_awid_o) fail($sformatf("axi_mem: AW id %0d reused before B", m_axi_awid_o));
    end
    write.id = m_axi_awid_o;
    write.addr = m_axi_awaddr_o;
    write.beat = 0;
    write.resp = range_error(m_axi_awaddr_o, 1'b1);
    if (write.resp == AXI_OKAY && write_error_once && write_error_once_addr == m_axi_awaddr_o) begin
      write.resp = write_error_once_resp;
      write_error_once = 1'b0;
    end
    writes.push_back(write);
    writes_of_row[row] = writes_of_row.exists(row) ? writes_of_row[row] + 1 : 1;
    write_bursts++;
  endfunction

  // Take a W beat, before or after its AW
  function automatic void accept_w();
    if (writes.size() == 0) w_beats_ahead++;
    w_beats.push_back({m_axi_wlast_o, m_axi_wdata_o});
    if (m_axi_wstrb_o != '1) fail("axi_mem: W strobes not all ones");
  endfunction

  // Give buffered W beats to writes in AW order
  function automatic void match_w();
    bresp_t bresp;
    logic [DataW:0] beat_data;
    while (w_beats.size() > 0 && writes.size() > 0) begin
      beat_data = w_beats.pop_front();
      writes[0].data[writes[0].beat] = beat_data[DataW-1:0];
      if (beat_data[DataW] != (writes[0].beat == 3)) begin
        fail($sformatf("axi_mem: WLAST %0d on beat %0d", beat_data[DataW], writes[0].beat));
      end
      writes[0].beat++;

      // Commit a whole row unless the write fails
      if (writes[0].beat == 4) begin
        if (writes[0].resp == AXI_OKAY) begin
          for (int beat = 0; beat < 4; beat++) mem_image[(writes[0].addr >> 6) + beat] = writes[0].data[beat];
        end
        bresp.id = writes[0].id;
        bresp.addr = writes[0].addr;
        bresp.resp = writes[0].resp;
        bresp.due = now + longint'(latency(1'b1));
        bresps.push_back(bresp);
        void'(writes.pop_front());
      end
    end
  endfunction

  // Pick a read with data due, preferring the burst under way unless interleaving
  function automatic int pick_read();
    int chosen;
    int seen;
    if ((!interleave || r_defer_percent > 0) && current_read >= 0) return current_read;
    chosen = -1;
    seen = 0;
    foreach (reads[index]) begin
      if (reads[index].due <= now) begin
        seen++;
        if ($urandom_range(1, seen) == 1) chosen = index;
      end
    end
    return chosen;
  endfunction

  function automatic int pick_bresp();
    int chosen;
    int seen;
    chosen = -1;
    seen = 0;
    foreach (bresps[index]) begin
      if (bresps[index].due <= now) begin
        seen++;
        if ($urandom_range(1, seen) == 1) chosen = index;
      end
    end
    return chosen;
  endfunction

  int r_index;
  int b_index;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arready_i <= 1'b0;
      m_axi_awready_i <= 1'b0;
      m_axi_wready_i <= 1'b0;
      m_axi_rvalid_i <= 1'b0;
      m_axi_rid_i <= '0;
      m_axi_rdata_i <= '0;
      m_axi_rresp_i <= '0;
      m_axi_rlast_i <= 1'b0;
      m_axi_bvalid_i <= 1'b0;
      m_axi_bid_i <= '0;
      m_axi_bresp_i <= '0;
      reads.delete();
      writes.delete();
      w_beats.delete();
      bresps.delete();
      reads_of_row.delete();
      writes_of_row.delete();
      foreach (r_outstanding_ids[id]) r_outstanding_ids[id] = 0;
      current_read = -1;
      r_index = -1;
      b_index = -1;
      pause_left = 0;
    end else begin
      now++;

      // Take the handshakes of the cycle that ends
      if (m_axi_arvalid_o && m_axi_arready_i) accept_ar();
      if (HasWrite && m_axi_awvalid_o && m_axi_awready_i) accept_aw();
      if (HasWrite && m_axi_wvalid_o && m_axi_wready_i) accept_w();
      if (HasWrite) match_w();
      if (m_axi_rvalid_i && m_axi_rready_o) begin
        read_beats++;
        last_r_cycle = now;

        // Count a burst that starts ahead of an older one
        if (reads[r_index].beat == 0) begin
          foreach (reads[index]) begin
            if (reads[index].order < reads[r_index].order && reads[index].beat == 0) begin
              r_overtaken++;
              break;
            end
          end
        end
        reads[r_index].beat++;
        if (reads[r_index].beat == 4) begin
          longint unsigned row;
          row = reads[r_index].addr >> 8;
          reads_of_row[row]--;
          r_outstanding_ids[reads[r_index].id]--;
          reads.delete(r_index);
          current_read = -1;
        end else begin
          current_read = r_index;

          // Set the burst aside, or pause the channel, before its next beat
          if (r_step_percent > 0 && $urandom_range(1, 100) <= r_step_percent) begin
            reads[r_index].due = now + longint'($urandom_range(1, r_step_max));
            current_read = -1;
            r_step_asides++;
          end
          if (r_pause_percent > 0 && $urandom_range(1, 100) <= r_pause_percent) begin
            pause_left = $urandom_range(1, r_pause_max);
          end
        end
        r_index = -1;
      end
      if (HasWrite && m_axi_bvalid_i && m_axi_bready_o) begin
        longint unsigned row;
        row = bresps[b_index].addr >> 8;
        writes_of_row[row]--;
        bresps.delete(b_index);
        b_index = -1;
      end

      // Drive the ready signals for the next cycle
      m_axi_arready_i <= reads.size() < MaxReads && $urandom_range(1, 100) <= ar_ready_percent;
      m_axi_awready_i <= HasWrite && writes.size() + bresps.size() < MaxWrites &&
                         $urandom_range(1, 100) <= aw_ready_percent;
      m_axi_wready_i <= HasWrite && w_beats.size() < w_ahead_limit && $urandom_range(1, 100) <= w_ready_percent;

      // Hold an R beat that was not taken, else choose the next one
      if (!(m_axi_rvalid_i && !m_axi_rready_o)) begin
        r_index = -1;
        if (pause_left > 0) begin
          pause_left--;
          r_pause_cycles++;
        end else begin
          r_index = pick_read();
        end
        if (r_index >= 0) begin
          m_axi_rvalid_i <= 1'b1;
          m_axi_rid_i <= reads[r_index].id;
          m_axi_rdata_i <= reads[r_index].data[reads[r_index].beat];
          m_axi_rresp_i <= reads[r_index].resp[reads[r_index].beat];
          m_axi_rlast_i <= reads[r_index].beat == 3;
        end else begin
          m_axi_rvalid_i <= 1'b0;
          m_axi_rlast_i <= 1'b0;
        end
      end

      if (HasWrite && !(m_axi_bvalid_i && !m_axi_bready_o)) begin
        b_index = pick_bresp();
        if (b_index >= 0) begin
          m_axi_bvalid_i <= 1'b1;
          m_axi_bid_i <= bresps[b_index].id;
          m_axi_bresp_i <= bresps[b_index].resp;
        end else begin
          m_axi_bvalid_i <= 1'b0;
        end
      end
    end
  end

  // Ready outputs of the manager are high from the second cycle out of reset on
  property p_ready_high(logic ready);
    @(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> ready;
  endproperty

  a_rready_high: assert property (p_ready_high(m_axi_rready_o))
    else fail("axi_mem: RREADY low out of reset");

  if (HasWrite) begin : g_bready
    a_bready_high: assert property (p_ready_high(m_axi_bready_o))
      else fail("axi_mem: BREADY low out of reset");
  end

  // Manager holds a request until it is taken
  property p_hold(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_hold: assert property (p_hold(m_axi_arvalid_o, m_axi_arready_i,
                                     {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
    else fail("axi_mem: AR dropped or changed before ARREADY");

  if (HasWrite) begin : g_write_hold
    a_aw_hold: assert property (p_hold(m_axi_awvalid_o, m_axi_awready_i,
                                       {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
      else fail("axi_mem: AW dropped or changed before AWREADY");
    a_w_hold: assert property (p_hold(m_axi_wvalid_o, m_axi_wready_i,
                                      {m_axi_wlast_o, m_axi_wdata_o[62:0]}))
      else fail("axi_mem: W dropped or changed before WREADY");
  end

  // Read the read behaviour from plusargs. This process stays last in the module, so that the
  // random streams of the processes above, and every seed run before, are unchanged.
  initial begin
    void'($value$plusargs("axi_r_pause=%d", r_pause_percent));
    void'($value$plusargs("axi_r_pause_max=%d", r_pause_max));
    void'($value$plusargs("axi_r_step=%d", r_step_percent));
    void'($value$plusargs("axi_r_step_max=%d", r_step_max));
    void'($value$plusargs("axi_r_defer=%d", r_defer_percent));
    void'($value$plusargs("axi_r_defer_max=%d", r_defer_max));
    if (r_pause_percent > 0) begin
      $display("axi_mem: R pauses after %0d%% of inner beats, 1 to %0d cycles", r_pause_percent, r_pause_max);
    end
    if (r_step_percent > 0) begin
      $display("axi_mem: R bursts step aside after %0d%% of inner beats, 1 to %0d cycles", r_step_percent,
               r_step_max);
    end
    if (r_defer_percent > 0) begin
      $display("axi_mem: %0d%% of R bursts deferred by 1 to %0d cycles, bursts sent whole", r_defer_percent,
               r_defer_max);
    end
  end

  // Report what the read behaviours did
  final begin
    if (r_pause_percent > 0 || r_step_percent > 0 || r_defer_percent > 0) begin
      $display("axi_mem: %0d R bursts, %0d pause cycles, %0d bursts set aside, %0d deferred, %0d started ahead of an older one",
               read_bursts, r_pause_cycles, r_step_asides, r_deferred, r_overtaken);
    end
  end

endmodule
