module dkd_model_run;

  import dkd_model_pkg::*;

  dkd_iss iss;
  int log_fd[NCTX];

  task automatic load_image(string path);
    int fd;
    string line;
    bit [31:0] word_addr = 0;
    bit [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open image %s", path);
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "\n") continue;
      if (line[0] == "@") void'($sscanf(line.substr(1, line.len() - 1), "%h", word_addr));
      else if ($sscanf(line, "%h", value) == 1) begin
        iss.write_word(word_addr * 4, value);
        word_addr++;
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string image;
    string prefix = "";
    bit [31:0] boot = 0;
    longint limit = 2_000_000;
    longint steps = 0;
    int value;
    retire_t seen;
    retire_t expected;
    string err;
    div_result_t divide;
    int stores;
    bit done = 0;
    bit trace = $test$plusargs("trace");
    dev_store_t last;
    int asleep[NCTX] = '{default: 0};

    iss = new();
    iss.standalone = 1;
    iss.add_err_window(32'h7FFF_E000, 32'h7FFF_EFFF, 2'b10);
    iss.add_err_window(32'h7FFF_D000, 32'h7FFF_DFFF, 2'b11);
    if (!$value$plusargs("image=%s", image)) $fatal(1, "no +image");
    if ($value$plusargs("boot=%h", value)) boot = value;
    if ($value$plusargs("packets=%d", value)) limit = value;
    void'($value$plusargs("retire_log=%s", prefix));
    load_image(image);
    iss.reset(1'b1, boot);
    for (int c = 1; c < NCTX; c++)
      if ($value$plusargs($sformatf("start%0d=%%h", c), value)) begin
        iss.set_pc(c, value);
        iss.resume(c);
      end
    for (int c = 0; c < NCTX; c++) log_fd[c] = (prefix != "") ? $fopen($sformatf("%s.ctx%0d.log", prefix, c), "w") : 0;

    // contexts in turn, one packet each, until a test-end store commits
    while (!done && steps < limit) begin
      for (int c = 0; c < NCTX && !done; c++) begin
        if (iss.state[c] != ST_RUN && iss.state[c] != ST_WFI) continue;
        // without interrupts a context in wfi sleeps until a program sets
        // a source through the testbench register, or for a long while
        if (iss.state[c] == ST_WFI && asleep[c] != 0) begin
          asleep[c]++;
          if (asleep[c] > 100000) begin
            iss.state[c] = ST_RUN;
            asleep[c] = 0;
          end
          continue;
        end
        seen = '0;
        stores = iss.dev_stores[c].size();
        expected = iss.step(c, seen, err);
        steps++;
        if (err != "") $display("model note ctx %0d packet %08x: %s", c, expected.pc, err);
        if (trace && expected.trap)
          $display("ctx %0d trap at %08x cause %0d tval %08x", c, expected.pc, expected.cause, expected.tval);
        if (log_fd[c] != 0)
          for (int k = 0; k < 4; k++)
            if (expected.we[k]) $fwrite(log_fd[c], "%08x %0d %08x\n", expected.pc + 4 * k, expected.rd[k],
                                         expected.wdata[k]);
        while (iss.div_queue[c].size() != 0) begin
          divide = iss.div_queue[c].pop_front();
          if (log_fd[c] != 0) $fwrite(log_fd[c], "%08x %0d %08x\n", divide.pc + 8, divide.rd, divide.data);
        end
        if (iss.dev_stores[c].size() > stores) begin
          last = iss.dev_stores[c][$];
          if ((last.addr == 32'h7FFF_FFF8 || last.addr == 32'h7FFF_FFFC) && last.data != 0)
            foreach (asleep[o]) if (asleep[o] != 0) asleep[o] = 100000;
          if (last.addr == 32'h7FFF_FFF0) begin
            $display("ctx %0d ended the test with %08x after %0d packets", c, last.data, steps);
            done = 1;
            if (last.data != 1) $display("TEST FAILED with code %08x, d-tcm word 0 %08x, %0d traps", last.data, iss.dtcm[0], iss.traps[c]);
          end
        end
        if (iss.state[c] == ST_WFI) asleep[c] = 1;
      end
    end
    for (int c = 0; c < NCTX; c++) if (log_fd[c] != 0) $fclose(log_fd[c]);
    for (int c = 0; c < NCTX; c++)
      if (iss.retired[c] + iss.traps[c] != 0)
        $display("ctx %0d: %0d packets, %0d traps", c, iss.retired[c], iss.traps[c]);
    if (trace) $display("d-tcm word 0: %08x", iss.dtcm[0]);
    if (!done) $fatal(1, "no test end after %0d packets", steps);
    $display("MODEL PASSED");
    $finish;
  end

endmodule
