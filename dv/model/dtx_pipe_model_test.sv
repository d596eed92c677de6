// Pipeline model run over the test programs

module dtx_pipe_model_test;

  import dtx_pkg::*;
  import dtx_reg_pkg::*;
  import dtx_model_pkg::*;
  import dtx_pipe_model_pkg::*;
  import dtx_case_pkg::*;

  string programs[$] = '{"datacenter", "provider", "enterprise", "tunnel", "deep16", "dcfull", "edge"};
  int passed;
  int failed;

  // Write a program's configuration into the shadow bank
  function automatic void configure(dtx_pipe_model model, dtx_program case_file, string path);
    foreach (case_file.lines[i]) begin
      program_line_t line;
      line = case_file.lines[i];
      if (line.kind == LINE_CFG) begin
        if (!model.cfg_write_allowed(
                !model.active_epoch, line.target, line.stage, line.index, 1'b0
            )) begin
          $display("FAIL %s line %0d: write refused by the model", path, i);
          failed++;
        end
        model.cfg_write(!model.active_epoch, line.target, line.stage, line.index, line.data);
      end else if (line.kind == LINE_REG) begin
        if (line.address == REG_PUNT_MASK_LO) model.punt_mask[31:0] = line.value;
        if (line.address == REG_PUNT_MASK_HI) model.punt_mask[63:32] = line.value;
      end
    end
  endfunction

  // Load a program into both banks and insert its entries
  function automatic bit load(dtx_pipe_model model, string path);
    dtx_program case_file;
    case_file = new();
    if (!case_file.load(path)) return 1'b0;
    configure(model, case_file, path);
    model.commit(0, 0);
    configure(model, case_file, path);
    foreach (case_file.lines[i]) begin
      program_line_t line;
      dtx_exact_command command;
      string expected;
      line = case_file.lines[i];
      if (line.kind != LINE_TOKEN) continue;
      if (!token_is_command(line.token.op)) begin
        model.tables.token_written(line.token, 0);
        model.tables.fence(line.stage, 0, 0);
        continue;
      end
      command = model.exact_issue(
          line.stage,
          line.token.op,
          int'(line.token.tag),
          line.token.data[$bits(
              exact_entry_t
          )-1:0],
          0
      );
      if (!model.exact_complete(line.stage, command, STATUS_OK, 0, expected)) begin
        $display("FAIL %s line %0d: insert expected %s", path, i, expected);
        failed++;
      end
    end
    model.tables.compact(1);
    return 1'b1;
  endfunction

  initial begin
    string cases;
    string dump_path;
    int dump;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("CASES=%s", cases)) cases = "dv/tests/cases";
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "model_outputs.txt";
    dump = $fopen(dump_path, "w");

    foreach (programs[p]) begin
      dtx_pipe_model model;
      dtx_packet packets[$];
      int unmodeled;
      model = new();
      packets.delete();
      if (!load(
              model, {cases, "/", programs[p], ".prog"}
          ) || !load_packets(
              {cases, "/", programs[p], ".pkts"}, packets
          )) begin
        $display("FAIL %s: case files not found under %s", programs[p], cases);
        failed++;
        continue;
      end
      unmodeled = 0;
      foreach (packets[i]) begin
        dtx_expect expect_out;
        packets[i].src = i % 2;
        packets[i].in_cycle = 1;
        packets[i].timestamp = 100 * (i + 1);
        packets[i].timed = 1'b1;
        model.admit(packets[i]);
        expect_out = model.predict(packets[i], model.active_epoch, 0, NEVER);
        model.commit_stateful(expect_out);
        if (expect_out.unmodeled || expect_out.choices != 1) unmodeled++;
        $fdisplay(dump, "out model %s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %s %s %s",
                  programs[p], expect_out.stream, expect_out.src, expect_out.seq,
                  expect_out.egress_port, expect_out.egress_queue, expect_out.mirror_session,
                  expect_out.drop, expect_out.punt, expect_out.reason, expect_out.error,
                  packets[i].name, to_hex(packets[i].data), to_hex(expect_out.data));
      end
      $display("pipe model: %s: %0d frames predicted", programs[p], packets.size());
      if (unmodeled == 0) passed++;
      else begin
        $display("FAIL %s: %0d frames used unmodelled features", programs[p], unmodeled);
        failed++;
      end
    end
    $fclose(dump);
    $display("pipe model: outputs in %s", dump_path);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
