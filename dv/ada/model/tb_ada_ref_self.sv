// Adagrad reference model against the NumPy cases

module tb_ada_ref_self;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;
  import bzt_ada_ref_pkg::*;

  localparam string RateFile = "dv/tests/cases/ada/ada_rate.txt";
  localparam string StepFile = "dv/tests/cases/ada/ada_steps.txt";
  localparam string SequenceFile = "dv/tests/cases/ada/ada_seq.txt";

  typedef bit [AdaMaxElements*32-1:0] word_list_t;

  int errors;
  int model_errors;

  function automatic void mismatch(input string message);
    errors++;
    if (errors <= 30) $error("tb_ada_ref_self: %s", message);
  endfunction

  // Next line of a case file that is not a comment, or an empty string at its end
  function automatic string case_line(input int handle);
    string line;
    while (!$feof(
        handle
    )) begin
      line = "";
      if ($fgets(line, handle) == 0) return "";
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if (line.len() > 1) return line;
    end
    return "";
  endfunction

  function automatic string first_word(input string line);
    string word;
    if ($sscanf(line, "%s", word) != 1) return "";
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Factors
  // ---------------------------------------------------------------------------

  task automatic check_rates();
    int handle, count;
    string line;
    handle = $fopen(RateFile, "r");
    if (handle == 0) begin
      mismatch({RateFile, " missing"});
      return;
    end
    count = 0;
    forever begin
      bit [31:0] m, lr, eps, root, divisor, k;
      line = case_line(handle);
      if (line == "") break;
      if ($sscanf(line, "%h %h %h %h %h %h", m, lr, eps, root, divisor, k) != 6) begin
        mismatch($sformatf("unparsed factor line: %s", line));
        break;
      end
      if (bzt_ref_fp32_sqrt(m) != root)
        mismatch($sformatf("sqrt(%h): expected %h seen %h", m, root, bzt_ref_fp32_sqrt(m)));
      if (bzt_ref_fp32_add(root, eps) != divisor)
        mismatch($sformatf(
                 "%h + %h: expected %h seen %h", root, eps, divisor, bzt_ref_fp32_add(root, eps)));
      if (bzt_ref_fp32_div(lr, divisor) != k)
        mismatch($sformatf(
                 "%h / %h: expected %h seen %h", lr, divisor, k, bzt_ref_fp32_div(lr, divisor)));
      if (ada_rate(m, lr, eps) != k)
        mismatch(
            $sformatf(
            "rate of m %h lr %h eps %h: expected %h seen %h", m, lr, eps, k, ada_rate(m, lr, eps)));
      count++;
    end
    $fclose(handle);
    $display("tb_ada_ref_self: %0d factors", count);
    if (count == 0) mismatch("no factors");
  endtask

  // ---------------------------------------------------------------------------
  // Stepped updates, every intermediate value
  // ---------------------------------------------------------------------------

  function automatic void compare_words(input string what, input int index, input int count,
                                        input word_list_t expected, input bit [31:0] seen[]);
    for (int word = 0; word < count; word++) begin
      if (seen[word] !== expected[word*32+:32]) begin
        mismatch($sformatf(
                 "step %0d %s word %0d: expected %h seen %h",
                 index,
                 what,
                 word,
                 expected[word*32+:32],
                 seen[word]
                 ));
        return;
      end
    end
  endfunction

  task automatic check_steps();
    int handle, count, levels_seen;
    string line;
    handle = $fopen(StepFile, "r");
    if (handle == 0) begin
      mismatch({StepFile, " missing"});
      return;
    end
    count = 0;
    levels_seen = 0;
    forever begin
      int format;
      bit [31:0] m, lr, eps;
      ada_row_t grad, payload;
      word_list_t words;
      bit [31:0] scalars[6];
      bit [31:0] seen[];
      ada_step_t result;
      int elements;

      line = case_line(handle);
      if (line == "") break;
      if ($sscanf(
              line, "step %d %h %h %h", format, m, lr, eps
          ) != 4 || $sscanf(
              case_line(handle), "grad %h", grad
          ) != 1) begin
        mismatch($sformatf("unparsed step line: %s", line));
        break;
      end
      result = ada_step(format_e'(format), m, lr, eps, grad);
      elements = ada_elements(format_e'(format));
      seen = new[elements];

      // Squares
      void'($sscanf(case_line(handle), "squares %h", words));
      foreach (seen[index]) seen[index] = result.squares[index];
      compare_words("square", count, elements, words, seen);

      // Levels of the pairwise sum
      for (int level = 0; level < result.num_levels; level++) begin
        int number;
        if ($sscanf(
                case_line(handle), "level %d %h", number, words
            ) != 2 || number != level + 1) begin
          mismatch($sformatf("step %0d: level %0d missing", count, level + 1));
          break;
        end
        seen = new[elements >> (level + 1)];
        foreach (seen[index]) seen[index] = result.levels[level][index];
        compare_words($sformatf("level %0d", level + 1), count, elements >> (level + 1), words,
                      seen);
        levels_seen++;
      end

      // Sum, G, m, root, divisor and k
      if ($sscanf(
              case_line(
                  handle
              ),
              "scalars %h %h %h %h %h %h",
              scalars[0],
              scalars[1],
              scalars[2],
              scalars[3],
              scalars[4],
              scalars[5]
          ) != 6) begin
        mismatch($sformatf("step %0d: scalars missing", count));
        break;
      end
      if ({result.sum, result.g, result.m, result.root, result.divisor, result.k} !==
          {scalars[0], scalars[1], scalars[2], scalars[3], scalars[4], scalars[5]})
        mismatch($sformatf(
                 {
                   "step %0d (format %0d, m %h lr %h eps %h): expected sum %h G %h m %h root %h ",
                   "divisor %h k %h, seen %h %h %h %h %h %h"
                 },
                 count,
                 format,
                 m,
                 lr,
                 eps,
                 scalars[0],
                 scalars[1],
                 scalars[2],
                 scalars[3],
                 scalars[4],
                 scalars[5],
                 result.sum,
                 result.g,
                 result.m,
                 result.root,
                 result.divisor,
                 result.k
                 ));

      // Products and payload
      void'($sscanf(case_line(handle), "products %h", words));
      seen = new[elements];
      foreach (seen[index]) seen[index] = result.products[index];
      compare_words("product", count, elements, words, seen);
      void'($sscanf(case_line(handle), "payload %h", payload));
      if (result.payload !== payload)
        mismatch($sformatf("step %0d payload: expected %h seen %h", count, payload, result.payload
                 ));
      if (ada_payload(format_e'(format), scalars[5], grad) !== payload)
        mismatch($sformatf(
                 "step %0d: payload of the case's k %h: expected %h seen %h",
                 count,
                 scalars[5],
                 payload,
                 ada_payload(
                     format_e'(format), scalars[5], grad
                 )
                 ));
      count++;
    end
    $fclose(handle);
    $display("tb_ada_ref_self: %0d stepped updates, %0d levels of pairwise sums", count,
             levels_seen);
    if (count == 0) mismatch("no stepped updates");
  endtask

  // ---------------------------------------------------------------------------
  // Sequences through the model
  // ---------------------------------------------------------------------------

  function automatic void write(input bzt_ada_ref_model model, input bit [11:0] addr,
                                input bit [31:0] data, input string what);
    if (model.write_register(addr, data))
      mismatch($sformatf("write of %s (%h at %h) refused", what, data, addr));
  endfunction

  function automatic void state_command(input bzt_ada_ref_model model, input state_op_e op,
                                        input int table_id);
    write(model, AdaRegStateCmd, 32'(op) | (32'(table_id) << AdaStateCmdTableLsb), "STATE_CMD");
    model.state_done();
  endfunction

  // READ of a word whose value the case gives, with the engine idle
  function automatic void read_back(input bzt_ada_ref_model model, input int unsigned word,
                                    input bit [31:0] value);
    write(model, AdaRegStateAddr, word, "STATE_ADDR");
    state_command(model, STATE_OP_READ, 0);
    model.check_state_read(value, 1'b0, 1'b0);
  endfunction

  // Row server's answer to the request at the head: OKAY, four beats for a lookup
  function automatic void serve(input bzt_ada_ref_model model, input req_t req);
    rsp_user_t user;
    int beats;
    model.grant_response_credit();
    model.check_row_request(req);
    user  = '{req.tag, req.opcode, ST_OKAY};
    beats = req.opcode == OP_LOOKUP ? BeatsPerRow : 1;
    for (int beat = 0; beat < beats; beat++) begin
      data_t data;
      data = {16{$urandom()}};
      model.row_response_beat(req.tenant, data, beat == beats - 1, user);
      model.check_host_response_beat(req.tenant, data, beat == beats - 1, user);
    end
    model.return_row_credits(1, req.opcode == OP_UPDATE);
  endfunction

  task automatic check_sequences();
    int handle, sequences, requests, words;
    int unsigned rows, tenant_id;
    string line, name;
    bzt_ada_ref_model model;
    int unsigned tally[string];
    handle = $fopen(SequenceFile, "r");
    if (handle == 0) begin
      mismatch({SequenceFile, " missing"});
      return;
    end
    sequences = 0;
    requests = 0;
    words = 0;
    forever begin
      string keyword;
      line = case_line(handle);
      if (line == "") break;
      keyword = first_word(line);

      case (keyword)
        "seq": begin
          void'($sscanf(line, "seq %s %h %d", name, rows, tenant_id));
          model = new(rows, MaxTenants);
          write(model, AdaRegTenant, tenant_id, "TENANT");
          write(model, AdaRegCtrl, 1, "CTRL");
          tally["look"] = 0;
          tally["fwd"]  = 0;
          tally["own"]  = 0;
          $display("tb_ada_ref_self: sequence %s, %0d state words, tenant %0d", name, rows,
                   tenant_id);
        end
        "lr", "eps": begin
          bit [31:0] value;
          void'($sscanf(line, "%s %h", keyword, value));
          write(model, keyword == "lr" ? AdaRegLr : AdaRegEps, value, keyword);
        end
        "table": begin
          int table_id, adagrad, format;
          bit [31:0] base, count;
          bit [11:0] offset;
          void'($sscanf(line, "table %d %d %d %h %h", table_id, adagrad, format, base, count));
          offset = AdaRegTableBase + 12'(table_id * AdaTableStride);
          write(model, offset + AdaRegTableCtrl, (format << 1) | adagrad, "TABLE_CTRL");
          write(model, offset + AdaRegTableStateRows, 0, "TABLE_STATE_ROWS");
          write(model, offset + AdaRegTableStateBase, base, "TABLE_STATE_BASE");
          write(model, offset + AdaRegTableStateRows, count, "TABLE_STATE_ROWS");
        end
        "init": begin
          int table_id;
          bit [31:0] value;
          void'($sscanf(line, "init %d %h", table_id, value));
          write(model, AdaRegStateInit, value, "STATE_INIT");
          state_command(model, STATE_OP_INIT, table_id);
        end
        "write": begin
          bit [31:0] word, value;
          void'($sscanf(line, "write %h %h", word, value));
          write(model, AdaRegStateAddr, word, "STATE_ADDR");
          write(model, AdaRegStateWdata, value, "STATE_WDATA");
          state_command(model, STATE_OP_WRITE, 0);
          read_back(model, word, value);
        end
        "poison", "flip": begin
          bit [31:0] word;
          void'($sscanf(line, "%s %h", keyword, word));
          model.corrupt_word(word, keyword == "poison");
        end
        "look": begin
          req_t req;
          int   table_id;
          bit [31:0] row, tag;
          void'($sscanf(line, "look %d %h %h", table_id, row, tag));
          req = '{model.tenant, table_t'(table_id), row_t'(row), tag_t'(tag), OP_LOOKUP};
          if (model.take_request(req) != ADA_ERR_NONE) mismatch("lookup refused");
          if (model.admit() != ADA_KIND_LOOKUP) mismatch("lookup admitted as another kind");
          serve(model, req);
          tally["look"]++;
          requests++;
        end
        "upd": begin
          req_t req;
          int table_id, status;
          bit [31:0] row, tag;
          ada_row_t grad, payload;
          string answer;
          void'($sscanf(line, "upd %d %h %h %h", table_id, row, tag, grad));
          req = '{model.tenant, table_t'(table_id), row_t'(row), tag_t'(tag), OP_UPDATE};
          if (model.take_request(req) != ADA_ERR_NONE) mismatch("update refused");
          model.take_payload_row(model.tenant, grad);
          void'(model.admit());
          line   = case_line(handle);
          answer = first_word(line);
          if (answer == "fwd") begin
            void'($sscanf(line, "fwd %h", payload));
            model.grant_response_credit();
            model.check_row_request(req);
            for (int beat = 0; beat < BeatsPerRow; beat++)
            model.check_row_payload_beat(req.tenant, payload[beat*DataW+:DataW],
                                         beat == BeatsPerRow - 1);
            model.row_response_beat(req.tenant, '0, 1'b1, '{req.tag, OP_UPDATE, ST_OKAY});
            model.check_host_response_beat(req.tenant, '0, 1'b1, '{req.tag, OP_UPDATE, ST_OKAY});
            model.return_row_credits(1, 1);
            tally["fwd"]++;
          end else if ($sscanf(line, "own %d", status) == 1) begin
            model.grant_response_credit();
            model.check_host_response_beat(req.tenant, '0, 1'b1,
                                           '{req.tag, OP_UPDATE, status_e'(status)});
            tally["own"]++;
          end else begin
            mismatch($sformatf("update without its answer: %s", line));
          end
          requests++;
        end
        "state": begin
          bit [31:0] word, value, seen;
          void'($sscanf(line, "state %h %h", word, value));
          model.settle();
          if (!model.state_word(word, seen) || seen !== value)
            mismatch($sformatf("sequence %s word %0d: expected %h seen %h", name, word, value, seen
                     ));
          read_back(model, word, value);
          words++;
        end
        "corrected": begin
          int count;
          void'($sscanf(line, "corrected %d", count));
          if (model.ecc_corrected != count)
            mismatch($sformatf(
                     "sequence %s: expected %0d corrected words, model counts %0d",
                     name,
                     count,
                     model.ecc_corrected
                     ));
        end
        "end": begin
          if (!model.idle()) mismatch($sformatf("sequence %s: model not idle at its end", name));
          if (model.counter(
                  ACTR_LOOKUPS
              ) != tally["look"] || model.counter(
                  ACTR_UPDATES
              ) + model.counter(
                  ACTR_RAW_UPDATES
              ) != tally["fwd"] || model.counter(
                  ACTR_OWN_RSPS
              ) != tally["own"])
            mismatch($sformatf(
                     {
                       "sequence %s: counters %0d %0d %0d %0d against %0d lookups, ",
                       "%0d forwarded and %0d answered updates"
                     },
                     name,
                     model.counter(
                         ACTR_LOOKUPS
                     ),
                     model.counter(
                         ACTR_UPDATES
                     ),
                     model.counter(
                         ACTR_RAW_UPDATES
                     ),
                     model.counter(
                         ACTR_OWN_RSPS
                     ),
                     tally["look"],
                     tally["fwd"],
                     tally["own"]
                     ));
          model_errors += model.errors;
          model.report({"tb_ada_ref_self: sequence ", name});
          sequences++;
        end
        default: mismatch($sformatf("unparsed sequence line: %s", line));
      endcase
    end
    $fclose(handle);
    $display("tb_ada_ref_self: %0d sequences, %0d requests, %0d state words", sequences, requests,
             words);
    if (sequences == 0) mismatch("no sequences");
  endtask

  // ---------------------------------------------------------------------------
  // The model's own checks, each given a fault it must flag
  // ---------------------------------------------------------------------------

  function automatic void expect_flag(input bzt_ada_ref_model model, input int flagged,
                                      input string what);
    if (model.errors == flagged) mismatch($sformatf("the model did not flag %s", what));
    else $display("tb_ada_ref_self: the model flags %s", what);
  endfunction

  task automatic check_flags();
    bzt_ada_ref_model model;
    req_t lookup, update, late;
    ada_row_t grad;
    int flagged;

    model = new(LayoutStateRows, LayoutTenants);
    model.quiet = 1'b1;
    write(model, AdaRegCtrl, 1, "CTRL");
    write(model, AdaRegTenant, 1, "TENANT");
    write(model, AdaRegTableBase + AdaRegTableCtrl, 1, "TABLE_CTRL");
    write(model, AdaRegTableBase + AdaRegTableStateRows, 4, "TABLE_STATE_ROWS");
    write(model, AdaRegStateInit, 32'h3F80_0000, "STATE_INIT");
    state_command(model, STATE_OP_INIT, 0);
    if (!model.write_register(AdaRegTableBase + AdaRegTableStateBase, LayoutStateRows - 3))
      mismatch("region past the store not refused");
    if (!model.write_register(AdaRegTenant, LayoutTenants)) mismatch("tenant out of range taken");
    if (!model.write_register(AdaRegCtrl, 1, 4'h7)) mismatch("partial strobes taken");

    // Lookup, update out of the region, lookup
    lookup = '{3'd1, 6'd0, 28'd2, 7'd10, OP_LOOKUP};
    update = '{3'd1, 6'd0, 28'd9, 7'd11, OP_UPDATE};
    late   = '{3'd1, 6'd0, 28'd2, 7'd12, OP_LOOKUP};
    grad   = {64{32'h3F80_0000}};
    void'(model.take_request(lookup));
    void'(model.take_request(update));
    void'(model.take_request(late));
    model.take_payload_row(3'd1, grad);
    void'(model.admit());
    void'(model.admit());
    void'(model.admit());
    repeat (3) model.grant_response_credit();
    model.check_row_request(lookup);

    // The later lookup must wait for the lookup's response
    flagged = model.errors;
    model.check_row_request(late);
    expect_flag(model, flagged, "a request sent past an own response before the responses ahead");

    // The own response must not pass the lookup's response
    flagged = model.errors;
    model.check_host_response_beat(3'd1, '0, 1'b1, '{7'd11, OP_UPDATE, ST_DECERR});
    expect_flag(model, flagged, "an own response ahead of an earlier response");

    // A wrong payload beat, and one with no update sent
    flagged = model.errors;
    model.check_row_payload_beat(3'd1, '0, 1'b0);
    expect_flag(model, flagged, "a payload beat with no update sent");

    // Stepped update admitted during a fence
    model = new(LayoutStateRows, LayoutTenants);
    model.quiet = 1'b1;
    write(model, AdaRegCtrl, 1, "CTRL");
    write(model, AdaRegTableBase + AdaRegTableCtrl, 1, "TABLE_CTRL");
    write(model, AdaRegTableBase + AdaRegTableStateRows, 4, "TABLE_STATE_ROWS");
    write(model, AdaRegStateCmd, 32'(STATE_OP_INIT), "STATE_CMD");
    update = '{3'd0, 6'd0, 28'd1, 7'd1, OP_UPDATE};
    void'(model.take_request(update));
    model.take_payload_row(3'd0, grad);
    flagged = model.errors;
    void'(model.admit());
    expect_flag(model, flagged, "a stepped update admitted during a fence");

    // Stepped update of an unknown word
    model.state_done();
    write(model, AdaRegTableBase + AdaRegTableStateRows, 8, "TABLE_STATE_ROWS");
    update.row = 6;
    void'(model.take_request(update));
    model.take_payload_row(3'd0, grad);
    flagged = model.errors;
    void'(model.admit());
    expect_flag(model, flagged, "a stepped update of a word never written");

    // Refusals
    update.tenant = 3'd2;
    if (model.take_request(update) != ADA_ERR_REQ_TENANT)
      mismatch("request of another tenant taken");
    if (model.take_payload_beat(3'd2, '0) != ADA_ERR_PAY_TENANT)
      mismatch("beat of another tenant taken");
    if (model.err_status() != ((32'(ADA_ERR_REQ_TENANT) << AdaErrStatusCodeLsb) |
                               (32'd1 << AdaErrStatusTagLsb) | 32'h3))
      mismatch($sformatf("ERR_STATUS %h after two refusals", model.err_status()));
  endtask

  // Responses out of request order, an own response behind them, a stray
  // and an error response to a stepped update, none of which is a mismatch
  task automatic check_order();
    bzt_ada_ref_model model;
    req_t first, second, range, last, stepped;
    rsp_user_t user;
    ada_row_t grad;
    bit [31:0] word;

    model = new(LayoutStateRows, LayoutTenants);
    write(model, AdaRegCtrl, 1, "CTRL");
    write(model, AdaRegTableBase + AdaRegTableCtrl, 1, "TABLE_CTRL");
    write(model, AdaRegTableBase + AdaRegTableStateRows, 2, "TABLE_STATE_ROWS");
    write(model, AdaRegStateInit, 32'h3F80_0000, "STATE_INIT");
    state_command(model, STATE_OP_INIT, 0);
    first = '{3'd0, 6'd5, 28'd1, 7'd20, OP_LOOKUP};
    second = '{3'd0, 6'd5, 28'd2, 7'd21, OP_LOOKUP};
    range = '{3'd0, 6'd0, 28'd2, 7'd22, OP_UPDATE};
    last = '{3'd0, 6'd5, 28'd3, 7'd23, OP_LOOKUP};
    stepped = '{3'd0, 6'd0, 28'd1, 7'd24, OP_UPDATE};
    grad = {64{32'h4000_0000}};
    void'(model.take_request(first));
    void'(model.take_request(second));
    void'(model.take_request(range));
    void'(model.take_request(last));
    void'(model.take_request(stepped));
    model.take_payload_row(3'd0, grad);
    model.take_payload_row(3'd0, grad);
    repeat (5) void'(model.admit());
    repeat (5) model.grant_response_credit();

    // The row server answers the second lookup first
    model.check_row_request(first);
    model.check_row_request(second);
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      user = '{second.tag, OP_LOOKUP, ST_OKAY};
      model.row_response_beat(3'd0, DataW'(beat), beat == BeatsPerRow - 1, user);
    end
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      user = '{first.tag, OP_LOOKUP, ST_OKAY};
      model.row_response_beat(3'd0, DataW'(beat + 8), beat == BeatsPerRow - 1, user);
    end
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      user = '{second.tag, OP_LOOKUP, ST_OKAY};
      model.check_host_response_beat(3'd0, DataW'(beat), beat == BeatsPerRow - 1, user);
    end
    for (int beat = 0; beat < BeatsPerRow; beat++) begin
      user = '{first.tag, OP_LOOKUP, ST_OKAY};
      model.check_host_response_beat(3'd0, DataW'(beat + 8), beat == BeatsPerRow - 1, user);
    end

    // The own response, then the requests behind it
    model.check_host_response_beat(3'd0, '0, 1'b1, '{range.tag, OP_UPDATE, ST_DECERR});
    model.check_row_request(last);
    model.check_row_request(stepped);
    for (int beat = 0; beat < BeatsPerRow; beat++)
      model.check_row_payload_beat(3'd0, model.payloads[0].payload[beat*DataW+:DataW],
                                   beat == BeatsPerRow - 1);

    // POISON to the stepped update, then a stray once nothing is owed, which
    // is dropped
    model.row_response_beat(3'd0, '0, 1'b1, '{stepped.tag, OP_UPDATE, ST_POISON});
    model.row_response_beat(3'd0, '1, 1'b1, '{last.tag, OP_LOOKUP, ST_OKAY});
    model.row_response_beat(3'd0, '0, 1'b1, '{7'd99, OP_LOOKUP, ST_OKAY});
    model.check_host_response_beat(3'd0, '0, 1'b1, '{stepped.tag, OP_UPDATE, ST_POISON});
    model.check_host_response_beat(3'd0, '1, 1'b1, '{last.tag, OP_LOOKUP, ST_OKAY});
    model.return_row_credits(4, 1);

    // The state step stays, and each event is logged in order
    model.settle();
    if (!model.state_word(1, word) || word !== ada_step(FMT_FP32, 32'h3F80_0000, 0, 0, grad).m)
      mismatch($sformatf("state word 1 after a POISON response: %h", word));
    if (model.errors != 0) mismatch($sformatf("%0d mismatches in the order checks", model.errors));
    if (!model.idle()) mismatch("model not idle after the order checks");
    if (model.counter(
            ACTR_ROW_ERRORS
        ) != 1 || model.counter(
            ACTR_OWN_RSPS
        ) != 1 || model.counter(
            ACTR_LOOKUPS
        ) != 3 || model.counter(
            ACTR_UPDATES
        ) != 1)
      mismatch("counters after the order checks");
    if (model.events.size() != 3 || model.events[0].code != ADA_ERR_STATE_RANGE ||
        model.events[1].code != ADA_ERR_ROW_POISON || model.events[2].code != ADA_ERR_RSP_STRAY)
      mismatch($sformatf("events after the order checks: %s", model.events_text()));
    $display("tb_ada_ref_self: responses out of order, an own response, a stray and a row error");
  endtask

  // Response credits kept per tenant over TENANT writes, a stray dropped
  // before the host, and a row-side credit never spent logged with the
  // counts left at their start values
  task automatic check_credits();
    bzt_ada_ref_model model;
    req_t lookup;
    int flagged;

    model = new(LayoutStateRows, LayoutTenants);
    model.quiet = 1'b1;
    write(model, AdaRegCtrl, 1, "CTRL");
    repeat (2) model.grant_response_credit(1);
    model.grant_response_credit(2);
    model.grant_response_credit();
    if (model.rsp_credits_held() != 1) mismatch("response credit of the tenant served not held");
    write(model, AdaRegTenant, 2, "TENANT");
    if (model.rsp_credits_held() != 1) mismatch("tenant 2's response credit lost");
    write(model, AdaRegTenant, 1, "TENANT");
    if (model.rsp_credits_held() != 2) mismatch("tenant 1's response credits lost");
    write(model, AdaRegTenant, 0, "TENANT");
    if (model.rsp_credits_held() != 1) mismatch("tenant 0's response credit lost");
    for (int index = 0; index < 300; index++) model.grant_response_credit(3);
    write(model, AdaRegTenant, 3, "TENANT");
    if (model.rsp_credits_held() != AdaRspCreditMax) mismatch("tenant 3's count not saturated");

    // A lookup of tenant 3 spends its credit only
    lookup = '{3'd3, 6'd0, 28'd2, 7'd10, OP_LOOKUP};
    void'(model.take_request(lookup));
    void'(model.admit());
    model.check_row_request(lookup);
    if (model.rsp_credits_held() != AdaRspCreditMax - 1 || model.rsp_credits[1] != 2)
      mismatch("response credit spent from another tenant");

    // A stray is dropped: a host beat carrying it is one with none due
    model.row_response_beat(3'd3, '1, 1'b1, '{lookup.tag, OP_LOOKUP, ST_OKAY});
    model.row_response_beat(3'd3, '0, 1'b1, '{7'd99, OP_LOOKUP, ST_OKAY});
    model.check_host_response_beat(3'd3, '1, 1'b1, '{lookup.tag, OP_LOOKUP, ST_OKAY});
    if (model.errors != 0) mismatch($sformatf("%0d mismatches before the stray", model.errors));
    flagged = model.errors;
    model.check_host_response_beat(3'd3, '0, 1'b1, '{7'd99, OP_LOOKUP, ST_OKAY});
    expect_flag(model, flagged, "a stray passed to the host");
    model.return_row_credits(1, 0);

    // Credits returned beyond those spent
    model.errors = 0;
    void'(model.write_register(AdaRegErrClear, 0));
    model.return_row_credits(1, 0);
    model.return_row_credits(1, 1);
    model.return_row_credits(0, 1);
    if (model.req_credits != model.req_credit_start || model.pay_credits != model.pay_credit_start)
      mismatch("row credit counts moved past their start values");
    if (model.events.size() != 3 || model.events[0].code != ADA_ERR_CREDIT_SURPLUS ||
        model.events[2].code != ADA_ERR_CREDIT_SURPLUS || model.errors != 0)
      mismatch($sformatf("events after three surplus cycles: %s", model.events_text()));
    if (!model.idle()) mismatch("model not idle after the credit checks");
    $display("tb_ada_ref_self: response credits per tenant, a stray dropped, credit surplus logged");
  endtask

  initial begin
    errors = 0;
    model_errors = 0;
    check_rates();
    check_steps();
    check_sequences();
    check_flags();
    check_order();
    check_credits();
    if (model_errors != 0) mismatch($sformatf("the model flagged %0d mismatches", model_errors));
    if (errors == 0) $display("tb_ada_ref_self: PASS");
    else $error("tb_ada_ref_self: %0d mismatches", errors);
    $finish;
  end

endmodule
