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
  int           host_beats = 0;
  int           row_errors = 0;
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

  // Count the strays logged, the row errors and the beats passed up
  always @(posedge clk) begin
    if (rst_n && err.valid && (err.code == ADA_ERR_RSP_STRAY)) begin
      strays++;
      stray_tag = err.tag;
    end
    if (rst_n && ctr_row_error) row_errors++;
    if (rst_n && host_valid) host_beats++;
  end

  // Present one response of the given length, status and tag
  task automatic respond(tag_t tag, int beats = 1, status_e status = ST_OKAY);
    for (int beat = 0; beat < beats; beat++) begin
      row_valid = 1'b1;
      row_last = (beat == beats - 1);
      row_user = '{tag: tag, opcode: (beats == 1) ? OP_UPDATE : OP_LOOKUP, status: status};
      @(posedge clk);
      while (!row_ready) @(posedge clk);
      #0.5;
    end
    row_valid = 1'b0;
    row_last = 1'b0;
  endtask

  task automatic expect_counts(string what, int want_strays, int want_beats, int want_errors);
    repeat (4) @(posedge clk);
    #0.5;
    if (strays != want_strays || host_beats != want_beats || row_errors != want_errors) begin
      $error("%s: %s: %0d strays, %0d host beats, %0d row errors, expected %0d, %0d, %0d", Name,
             what, strays, host_beats, row_errors, want_strays, want_beats, want_errors);
      errors++;
    end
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

    // A response ends in the cycle in which a request is forwarded. It
    // leaves the input slice one cycle after its handshake, so forward then.
    // The request is owed from that cycle, so the response settles it.
    $display("%s: response ending as request 9 is forwarded", Name);
    respond(7'd3);
    fwd = '{valid: 1'b1, tag: 7'd9, stepped: 1'b0};
    @(posedge clk);
    #0.5 fwd = '0;
    expect_counts("response ending as request 9 is forwarded", 0, 1, 0);

    // The response settled request 9, so the response to request 9 is a
    // stray now, dropped and logged
    $display("%s: response to request 9, now a stray", Name);
    respond(7'd9);
    expect_counts("stray of tag 9", 1, 1, 0);
    if (stray_tag != 7'd9) begin
      $error("%s: RSP_STRAY with tag %0d, expected 9", Name, stray_tag);
      errors++;
    end
    if (!drained || !rsp_idle) begin
      $error("%s: a response is still owed", Name);
      errors++;
    end

    // A POISON response ending as a stepped request of its own tag is
    // forwarded takes that request's stepped bit, not the one left by the
    // lookup forwarded with the tag before
    $display("%s: POISON ending as stepped request 21 is forwarded", Name);
    fwd = '{valid: 1'b1, tag: 7'd21, stepped: 1'b0};
    @(posedge clk);
    #0.5 fwd = '0;
    respond(7'd21);
    expect_counts("lookup 21 answered", 1, 2, 0);
    respond(7'd21, 1, ST_POISON);
    fwd = '{valid: 1'b1, tag: 7'd21, stepped: 1'b1};
    @(posedge clk);
    #0.5 fwd = '0;
    expect_counts("POISON settling stepped request 21", 1, 3, 1);
    respond(7'd21);
    expect_counts("stray of tag 21", 2, 3, 1);

    // A POISON of another tag settling stepped request 31, forwarded in its
    // cycle with nothing else owed, takes request 31's stepped bit
    $display("%s: POISON of tag 30 ending as stepped request 31 is forwarded", Name);
    respond(7'd30, 1, ST_POISON);
    fwd = '{valid: 1'b1, tag: 7'd31, stepped: 1'b1};
    @(posedge clk);
    #0.5 fwd = '0;
    expect_counts("POISON of tag 30 settling stepped request 31", 2, 4, 2);
    respond(7'd31);
    expect_counts("stray of tag 31", 3, 4, 2);

    // A four-beat stray is dropped whole, also when a request is forwarded
    // while it passes, and the request stays owed
    $display("%s: four-beat stray with a forward inside it", Name);
    fork
      respond(7'd40, BeatsPerRow);
      begin
        repeat (3) @(posedge clk);
        #0.5 fwd = '{valid: 1'b1, tag: 7'd41, stepped: 1'b1};
        @(posedge clk);
        #0.5 fwd = '0;
      end
    join
    expect_counts("four-beat stray", 4, 4, 2);
    if (stray_tag != 7'd40 || drained) begin
      $error("%s: stray tag %0d, drained %b, expected tag 40 with request 41 owed", Name, stray_tag,
             drained);
      errors++;
    end
    respond(7'd41, 1, ST_DECERR);
    expect_counts("DECERR to request 41", 4, 5, 3);
    if (!drained || !rsp_idle) begin
      $error("%s: a response is still owed at the end", Name);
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
