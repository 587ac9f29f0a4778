module gates_expect;

  import dkd_model_pkg::*;
  import dkd_bfm_pkg::*;

  dkd_iss iss;
  bit [31:0] words[bit [31:0]];

  task automatic read_image(string path);
    int fd;
    string line;
    bit [31:0] word_addr = 0;
    bit [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open image %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "\n" || line[0] == "/" || line[0] == "#") continue;
      if (line[0] == "@") begin
        void'($sscanf(line.substr(1, line.len() - 1), "%h", word_addr));
        continue;
      end
      if ($sscanf(line, "%h", value) == 1) begin
        words[word_addr*4] = value;
        word_addr++;
      end
    end
    $fclose(fd);
    if (words.size() == 0) $fatal(1, "image %s holds no words", path);
  endtask

  // The model runs context 0 alone to its test-end store. The file lists the
  // image, then the device writes in program order, the d-tcm bytes that the
  // model knows at the end and the test-end code, one record a line.
  initial begin
    string image;
    string out;
    int value;
    int fd;
    bit [31:0] boot;
    bit [31:0] mask;
    retire_t seen;
    retire_t expected;
    string err;
    longint steps;
    bit done;
    int stores;
    dev_store_t last;
    bit [31:0] end_code;

    boot  = 0;
    steps = 0;
    done  = 0;
    if (!$value$plusargs("image=%s", image)) $fatal(1, "no +image");
    if (!$value$plusargs("out=%s", out)) $fatal(1, "no +out");
    if ($value$plusargs("boot=%h", value)) boot = value;
    read_image(image);

    iss = new();
    iss.standalone = 1;
    iss.add_err_window(DEV_SLVERR_LO, DEV_SLVERR_HI, RESP_SLVERR);
    iss.add_err_window(DEV_DECERR_LO, DEV_DECERR_HI, RESP_DECERR);
    foreach (words[addr]) iss.write_word(addr, words[addr]);
    iss.reset(1'b1, boot);
    while (!done && steps < 2_000_000) begin
      seen = '0;
      stores = iss.dev_stores[0].size();
      expected = iss.step(0, seen, err);
      steps++;
      if (err != "") $display("model note packet %08x: %s", expected.pc, err);
      if (iss.state[0] != ST_RUN) $fatal(1, "context 0 left the run state at %08x", expected.pc);
      if (iss.dev_stores[0].size() > stores) begin
        last = iss.dev_stores[0][$];
        if (last.addr == DEV_TEST_END) begin
          end_code = last.data;
          done = 1;
        end
      end
    end
    if (!done) $fatal(1, "no test end after %0d packets", steps);

    fd = $fopen(out, "w");
    if (fd == 0) $fatal(1, "cannot write %s", out);
    foreach (words[addr]) begin
      if (region_of(addr) == REGION_CACHE) $fwrite(fd, "cache %08x %08x 0\n", addr, words[addr]);
      else $fwrite(fd, "load %08x %08x 0\n", addr, words[addr]);
    end
    foreach (iss.dev_stores[0][i])
    $fwrite(
        fd,
        "dev %08x %0x %08x\n",
        iss.dev_stores[0][i].addr,
        iss.dev_stores[0][i].size,
        iss.dev_stores[0][i].data
    );
    for (int word = 0; word < DTCM_WORDS; word++) begin
      if (iss.dtcm_valid[word] == 0) continue;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{iss.dtcm_valid[word][b]}};
      $fwrite(fd, "dtcm %08x %08x %08x\n", DTCM_BASE + 4 * word, mask, iss.dtcm[word] & mask);
    end
    $fwrite(fd, "end %08x 0 0\n", end_code);
    $fclose(fd);
    $display("model: test end %08x after %0d packets, %0d device writes", end_code, steps,
             iss.dev_stores[0].size());
    $finish;
  end

endmodule
