// Zipf and scan traces against the NumPy image

module tb_trace;

  import bzt_pkg::*;
  import bzt_tb_pkg::*;
  import bzt_ref_pkg::*;

  localparam int MaxOps = 4096;
  localparam int MaxImageRows = 512;
  localparam int PoolRows = 32;

  `BZT_HARNESS

  logic [63:0]     zipf_trace[0:MaxOps+1];
  logic [63:0]     scan_trace[0:MaxOps+1];
  logic [DataW-1:0] zipf_image[0:MaxImageRows*5];
  logic [DataW-1:0] scan_image[0:MaxImageRows*5];
  logic [DataW-1:0] pool_fp32[0:PoolRows*4-1];
  logic [DataW-1:0] pool_bf16[0:PoolRows*4-1];

  typedef struct {
    int          table_id;
    format_e     format;
    int          ops;
    logic [AddrW-1:0] base;
  } trace_info_t;

  function automatic trace_info_t info_of(input logic [63:0] word0, input logic [63:0] word1);
    trace_info_t info;
    if (word0[63:48] != 16'hB27E) fail("tb_trace: trace file missing or not a trace");
    info.table_id = int'(word0[47:40]);
    info.format = format_e'(word0[32]);
    info.ops = int'(word0[31:0]);
    info.base = word1[AddrW-1:0];
    return info;
  endfunction

  function automatic row_data_t pool_row(input format_e format, input int index);
    row_data_t data;
    for (int beat = 0; beat < 4; beat++) begin
      data[beat*DataW+:DataW] = format == FMT_FP32 ? pool_fp32[index*4+beat] : pool_bf16[index*4+beat];
    end
    return data;
  endfunction

  task automatic queue_trace(input int tenant, input logic [63:0] trace[0:MaxOps+1], input trace_info_t info);
    for (int index = 0; index < info.ops; index++) begin
      logic [63:0] word;
      word = trace[index + 2];
      if (word[63:60] == 4'd1) tb.update(tenant, info.table_id, row_t'(word[27:0]), pool_row(info.format, int'(word[51:44])));
      else tb.lookup(tenant, info.table_id, row_t'(word[27:0]));
    end
  endtask

  // Compare memory with the NumPy image: updated rows from the file, all others at their default
  task automatic check_image(input string name, input logic [DataW-1:0] image[0:MaxImageRows*5],
                             input trace_info_t info, input logic [63:0] trace[0:MaxOps+1]);
    bit updated[int];
    int rows, mismatches;
    rows = int'(image[0]);
    mismatches = 0;
    for (int index = 0; index < rows; index++) begin
      int row;
      row_data_t expected;
      row = int'(image[1 + index*5]);
      updated[row] = 1'b1;
      for (int beat = 0; beat < 4; beat++) expected[beat*DataW+:DataW] = image[2 + index*5 + beat];
      if (tb.u_mem.peek_row(info.base + (AddrW'(row) << 8)) !== expected) begin
        mismatches++;
        if (mismatches < 5) fail($sformatf("tb_trace: %s row %0d differs from the NumPy image", name, row));
      end
    end
    for (int index = 0; index < info.ops; index++) begin
      int row;
      row = int'(trace[index + 2][27:0]);
      if (!updated.exists(row)) begin
        for (int beat = 0; beat < 4; beat++) begin
          if (tb.u_mem.peek_line(((info.base + (AddrW'(row) << 8)) >> 6) + beat) !==
              mem_default_line(((info.base + (AddrW'(row) << 8)) >> 6) + beat)) begin
            mismatches++;
            if (mismatches < 5) fail($sformatf("tb_trace: %s row %0d was never updated but changed", name, row));
          end
        end
      end
    end
    $display("tb_trace: %s image, %0d updated rows, %0d mismatches", name, rows, mismatches);
    if (mismatches > 0) fail($sformatf("tb_trace: %s image has %0d mismatches", name, mismatches));
  endtask

  initial begin
    trace_info_t zipf, scan;
    logic [31:0] hits, misses;

    tb.start("tb_trace", 3_000_000);
    $readmemh("dv/tests/cases/zipf_trace.hex", zipf_trace);
    $readmemh("dv/tests/cases/scan_trace.hex", scan_trace);
    $readmemh("dv/tests/cases/zipf_image.hex", zipf_image);
    $readmemh("dv/tests/cases/scan_image.hex", scan_image);
    $readmemh("dv/tests/cases/pay_fp32.hex", pool_fp32);
    $readmemh("dv/tests/cases/pay_bf16.hex", pool_bf16);
    zipf = info_of(zipf_trace[0], zipf_trace[1]);
    scan = info_of(scan_trace[0], scan_trace[1]);

    // Zipf tenant 0 and scanning tenant 1 on disjoint way masks
    tb.hosts_random();
    tb.u_apb.set_table(zipf.table_id, 1'b1, zipf.format, 0, zipf.base, 4096);
    tb.u_apb.set_table(scan.table_id, 1'b1, scan.format, 1, scan.base, 1024);
    tb.u_apb.set_way_mask(0, 16'h00FF);
    tb.u_apb.set_way_mask(1, 16'hFF00);
    $display("tb_trace: zipf trace of %0d requests on table %0d, scan trace of %0d on table %0d",
             zipf.ops, zipf.table_id, scan.ops, scan.table_id);
    queue_trace(0, zipf_trace, zipf);
    queue_trace(1, scan_trace, scan);
    tb.wait_idle(2_500_000, "traces");
    tb.u_apb.read_counter(0, CTR_HIT, hits);
    tb.u_apb.read_counter(0, CTR_MISS, misses);
    $display("tb_trace: zipf tenant %0d hits, %0d misses", hits, misses);

    tb.hosts_default();
    tb.flush_and_check(MAINT_FLUSH, "after flush");
    check_image("zipf", zipf_image, zipf, zipf_trace);
    check_image("scan", scan_image, scan, scan_trace);
    tb.finish();
  end

endmodule
