// Adagrad response path, stray beside a forwarded request

module tb_ada_rsp_stray;
  import bzt_pkg::*;
  import bzt_ada_pkg::*;

  localparam string Name = "tb_ada_rsp_stray";

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  ada_fwd_t     fwd;
  ada_own_rsp_t own;
  logic         own_ready;
  logic         drained;
  ada_err_evt_t err;
  logic         ctr_row_error;
  logic         rsp_idle;
  logic         row_valid;
  logic         row_ready;
  logic         row_last;
  rsp_user_t    row_user;
  logic         host_valid;
  data_t        host_data;
  tenant_t      host_tid;
  logic         host_last;
  rsp_user_t    host_user;
  int           errors = 0;
  int           strays = 0;
  tag_t         stray_tag;

  always #1 clk = !clk;

  bzt_ada_rsp dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fwd_i            (fwd),
      .own_i            (own),
      .own_ready_o      (own_ready),
      .drained_o        (drained),
      .tenant_i         (tenant_t'(0)),
      .err_o            (err),
      .ctr_row_error_o  (ctr_row_error),
      .rsp_idle_o       (rsp_idle),
      .row_rsp_tvalid_i (row_valid),
      .row_rsp_tready_o (row_ready),
      .row_rsp_tdata_i  ('0),
      .row_rsp_tid_i    (tenant_t'(0)),
      .row_rsp_tlast_i  (row_last),
      .row_rsp_tuser_i  (row_user),
      .host_rsp_tvalid_o(host_valid),
      .host_rsp_tready_i(1'b1),
      .host_rsp_tdata_o (host_data),
      .host_rsp_tid_o   (host_tid),
      .host_rsp_tlast_o (host_last),
      .host_rsp_tuser_o (host_user)
  );

  // Count the strays logged
  always @(posedge clk) begin
    if (rst_n && err.valid && (err.code == ADA_ERR_RSP_STRAY)) begin
      strays++;
      stray_tag = err.tag;
    end
  end

  // Present one single-beat OKAY response with the given tag
  task automatic respond(tag_t tag);
    row_valid = 1'b1;
    row_last = 1'b1;
    row_user = '{tag: tag, opcode: OP_LOOKUP, status: ST_OKAY};
    @(posedge clk);
    while (!row_ready) @(posedge clk);
    #0.5;
    row_valid = 1'b0;
  endtask

  initial begin
    fwd = '0;
    own = '0;
    row_valid = 1'b0;
    row_last = 1'b0;
    row_user = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #0.5;

    // A stray ends in the cycle in which a request is forwarded. It passes
    // the input slice one cycle after its handshake, so forward then.
    $display("%s: stray ending as request 9 is forwarded", Name);
    respond(7'd3);
    fwd = '{valid: 1'b1, tag: 7'd9, stepped: 1'b0};
    @(posedge clk);
    #0.5 fwd = '0;
    repeat (4) @(posedge clk);
    #0.5;
    if (strays != 0) begin
      $error("%s: the stray that ended while request 9 was owed was logged as RSP_STRAY", Name);
      errors++;
    end

    // The stray settled request 9, so its own response is the stray now
    $display("%s: response to request 9", Name);
    respond(7'd9);
    repeat (4) @(posedge clk);
    #0.5;
    if ((strays != 1) || (stray_tag != 7'd9)) begin
      $error("%s: expected one RSP_STRAY with tag 9, saw %0d, last tag %0d", Name, strays, stray_tag);
      errors++;
    end
    if (!drained || !rsp_idle) begin
      $error("%s: a response is still owed", Name);
      errors++;
    end

    if (errors != 0) begin
      $display("%s: FAIL, %0d errors", Name, errors);
      $finish(1);
    end
    $display("%s: PASS", Name);
    $finish;
  end

endmodule
