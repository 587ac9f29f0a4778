`include "dkd_defs.vh"

module tb_apb_regs;

  localparam int NumCtx = 4;
  localparam int Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic boot_run = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic sr_valid = 1'b0;
  logic sr_ready;
  logic sr_write = 1'b0;
  logic [15:0] sr_addr = '0;
  logic [31:0] sr_wdata = '0;
  logic [3:0] sr_strb = '0;
  logic sr_rvalid;
  logic [31:0] sr_rdata;
  logic sr_err;

  logic [1:0] primary_ctx = '0;
  logic apb_primary_we;
  logic [1:0] apb_primary_wdata;
  logic [NumCtx*3-1:0] ctx_state;
  logic [4:0] rq_count = '0;
  logic [NumCtx*8-1:0] ctx_tid = '0;
  logic [NumCtx*32-1:0] ctx_pc;
  logic [NumCtx-1:0] loc_sched = '0;
  logic buserr_set = 1'b0;
  logic [1:0] buserr_ctx = '0;
  logic [31:0] buserr_addr = '0;
  logic [NumCtx-1:0] loc_buserr;
  logic [3:0] cnt_issue = '0;
  logic cnt_pstall = 1'b0;
  logic [NumCtx-1:0] cnt_retire_pkt = '0;
  logic [NumCtx*3-1:0] cnt_retire_ops = '0;
  logic [NumCtx-1:0] irq_req;
  logic [NumCtx*7-1:0] irq_code;
  logic [NumCtx*4-1:0] irq_prio;
  logic [NumCtx-1:0] irq_pending_any;
  logic [NumCtx-1:0] dbg_halt_req;
  logic [NumCtx-1:0] dbg_resume;
  logic [NumCtx-1:0] dbg_pc_we;
  logic [31:0] dbg_pc_wdata;

  dkd_apb_regs dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .boot_run         (boot_run),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (pstrb),
      .s_apb_pready     (pready),
      .s_apb_prdata     (prdata),
      .s_apb_pslverr    (pslverr),
      .sr_valid         (sr_valid),
      .sr_ready         (sr_ready),
      .sr_write         (sr_write),
      .sr_addr          (sr_addr),
      .sr_wdata         (sr_wdata),
      .sr_strb          (sr_strb),
      .sr_rvalid        (sr_rvalid),
      .sr_rdata         (sr_rdata),
      .sr_err           (sr_err),
      .primary_ctx      (primary_ctx),
      .apb_primary_we   (apb_primary_we),
      .apb_primary_wdata(apb_primary_wdata),
      .ctx_state        (ctx_state),
      .rq_count         (rq_count),
      .ctx_tid          (ctx_tid),
      .ctx_pc           (ctx_pc),
      .loc_sched        (loc_sched),
      .buserr_set       (buserr_set),
      .buserr_ctx       (buserr_ctx),
      .buserr_addr      (buserr_addr),
      .loc_buserr       (loc_buserr),
      .cnt_issue        (cnt_issue),
      .cnt_pstall       (cnt_pstall),
      .cnt_retire_pkt   (cnt_retire_pkt),
      .cnt_retire_ops   (cnt_retire_ops),
      .irq_src          (64'd0),
      .irq_ack          (4'd0),
      .ctx_level        (16'd0),
      .ctx_irq_en       (4'd0),
      .irq_req          (irq_req),
      .irq_code         (irq_code),
      .irq_prio         (irq_prio),
      .irq_pending_any  (irq_pending_any),
      .dbg_halt_req     (dbg_halt_req),
      .dbg_resume       (dbg_resume),
      .dbg_pc_we        (dbg_pc_we),
      .dbg_pc_wdata     (dbg_pc_wdata)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // scheduler stand-in: halts a few cycles after a request, runs again on resume
  logic [2:0] state[NumCtx];
  logic [31:0] pc[NumCtx];
  int halt_delay[NumCtx];
  logic [NumCtx-1:0] poke = '0;
  logic [2:0] poke_state[NumCtx];
  bit force_no_halt = 1'b0;
  int n_resume_pulses = 0;
  int n_pc_writes = 0;

  for (genvar c = 0; c < NumCtx; c++) begin : g_pack
    assign ctx_state[c*3+:3] = state[c];
    assign ctx_pc[c*32+:32]  = pc[c];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        state[c] <= (c == 0) ? (boot_run ? `DKD_CST_RUN : `DKD_CST_HALT) : `DKD_CST_FREE;
        pc[c] <= 32'h0000_0100 * (c + 1);
        halt_delay[c] <= 0;
      end
      primary_ctx <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (dbg_resume[c]) begin
          if (state[c] != `DKD_CST_HALT) $fatal(1, "resume of context %0d that is not halted", c);
          state[c] <= `DKD_CST_RUN;
          n_resume_pulses++;
        end else if (poke[c]) begin
          state[c] <= poke_state[c];
        end else if (dbg_halt_req[c] && state[c] != `DKD_CST_HALT && !force_no_halt) begin
          if (halt_delay[c] == 0) halt_delay[c] <= 1 + $urandom_range(5);
          else if (halt_delay[c] == 1) begin
            state[c] <= `DKD_CST_HALT;
            halt_delay[c] <= 0;
          end else halt_delay[c] <= halt_delay[c] - 1;
        end
        if (dbg_pc_we[c]) begin
          if (state[c] != `DKD_CST_HALT) $fatal(1, "pc write to running context %0d", c);
          pc[c] <= dbg_pc_wdata;
          n_pc_writes++;
        end
      end
      if (apb_primary_we) primary_ctx <= apb_primary_wdata;
    end
  end

  task automatic set_state(int c, logic [2:0] value);
    @(negedge clk);
    poke[c] = 1'b1;
    poke_state[c] = value;
    @(negedge clk);
    poke[c] = 1'b0;
  endtask

  // apb master, random idle cycles, waits in the access phase for pready
  int apb_waits = 0;
  int apb_access_cycle = 0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    repeat ($urandom_range(2)) @(negedge clk);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    @(negedge clk);
    penable = 1'b1;
    apb_access_cycle = cycle;
    forever begin
      #2;
      if (pready) break;
      apb_waits++;
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // core path, answered two cycles after it is taken
  task automatic core(input bit write, input logic [15:0] addr, input logic [31:0] data,
                      input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                      input bit now = 1'b0);
    if (!now) @(negedge clk);
    sr_valid = 1'b1;
    sr_write = write;
    sr_addr  = addr;
    sr_wdata = data;
    sr_strb  = strb;
    forever begin
      #2;
      if (sr_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    sr_valid = 1'b0;
    #2;
    if (sr_rvalid) $fatal(1, "core answer one cycle early");
    @(negedge clk);
    #2;
    if (!sr_rvalid) $fatal(1, "core answer missing two cycles after the request");
    rdata = sr_rdata;
    err   = sr_err;
  endtask

  int n_checked = 0;

  logic [15:0] ro_regs[] = '{
      `DKD_SR_ID,
      `DKD_SR_BUSERR_ADDR,
      `DKD_SR_CTX_STATE,
      `DKD_SR_RQ_COUNT,
      `DKD_SR_CTX_TID,
      `DKD_SR_CNT_CYCLE_LO,
      `DKD_SR_CNT_CYCLE_HI,
      `DKD_SR_CNT_ISSUE0,
      `DKD_SR_CNT_PSTALL,
      `DKD_SR_INTC_LEVEL_HI,
      16'h2104
  };
  logic [15:0] unmapped[] = '{
      16'h001C,
      16'h00FC,
      16'h0104,
      16'h0144,
      16'h01F0,
      16'h0200,
      16'h0FFC,
      16'h1128,
      16'h1200,
      16'h2018,
      16'h2400,
      16'h3000,
      16'h8000,
      16'hFFFC
  };

  task automatic expect_read(bit use_core, logic [15:0] addr, logic [31:0] value,
                             bit err_expected = 1'b0);
    logic [31:0] rdata;
    logic err;
    if (use_core) core(1'b0, addr, '0, '0, rdata, err);
    else apb(1'b0, addr, '0, '0, rdata, err);
    if (err !== err_expected || (!err_expected && rdata !== value)) begin
      $fatal(1, "read %h: %h err %b, expected %h err %b", addr, rdata, err, value, err_expected);
    end
    n_checked++;
  endtask

  task automatic expect_write(bit use_core, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                              bit err_expected);
    logic [31:0] rdata;
    logic err;
    if (use_core) core(1'b1, addr, data, strb, rdata, err);
    else apb(1'b1, addr, data, strb, rdata, err);
    if (err !== err_expected) $fatal(1, "write %h: err %b, expected %b", addr, err, err_expected);
    n_checked++;
  endtask

  function automatic logic [31:0] state_word();
    logic [31:0] word = '0;
    for (int c = 0; c < NumCtx; c++) word[c*4+:3] = state[c];
    return word;
  endfunction

  function automatic logic [15:0] dbg(int c, logic [7:0] offset);
    return `DKD_SR_DBG_CTX0 + 16'(c) * `DKD_SR_DBG_CTX_STRIDE + {8'd0, offset};
  endfunction

  // counter events with their expected totals
  longint exp_issue[4];
  longint exp_retire_pkt[NumCtx];
  longint exp_retire_ops[NumCtx];
  longint exp_pstall;

  task automatic drive_events(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      cnt_issue = 4'($urandom);
      cnt_pstall = 1'($urandom);
      cnt_retire_pkt = 4'($urandom);
      for (int c = 0; c < NumCtx; c++) cnt_retire_ops[c*3+:3] = 3'($urandom_range(4));
      for (int s = 0; s < 4; s++) exp_issue[s] += cnt_issue[s];
      for (int c = 0; c < NumCtx; c++) begin
        exp_retire_pkt[c] += cnt_retire_pkt[c];
        exp_retire_ops[c] += 64'(cnt_retire_ops[c*3+:3]);
      end
      exp_pstall += cnt_pstall;
    end
    @(negedge clk);
    cnt_issue = '0;
    cnt_pstall = 1'b0;
    cnt_retire_pkt = '0;
    cnt_retire_ops = '0;
  endtask

  task automatic do_reset(bit run);
    @(negedge clk);
    rst_n = 1'b0;
    boot_run = run;
    psel = 1'b0;
    penable = 1'b0;
    sr_valid = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #2;
      if (pready || sr_ready || sr_rvalid) $fatal(1, "register port active in reset");
    end
    rst_n = 1'b1;
  endtask

  initial begin
    logic [31:0] rdata;
    logic err;
    int first_cycle;
    logic [31:0] first_value;
    longint saved_issue[4];
    longint saved_retire_pkt[NumCtx];
    longint saved_retire_ops[NumCtx];
    longint saved_pstall;
    void'($urandom(32'h0a9b_0001));

    do_reset(1'b0);

    // first access right after reset, from apb
    @(negedge clk);
    expect_read(1'b0, `DKD_SR_ID, `DKD_SR_ID_VALUE);
    expect_read(1'b1, `DKD_SR_ID, `DKD_SR_ID_VALUE);

    // boot halt and the debug registers
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_STATUS), 32'h41);
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_CAUSE), 32'h2);
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_PC), 32'h100);
    expect_write(1'b0, dbg(0, `DKD_SR_DBG_PC), 32'h0000_4560, 4'hF, 1'b0);
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_PC), 32'h0000_4560);
    expect_write(1'b0, dbg(0, `DKD_SR_DBG_PC), 32'hAABB_CCDD, 4'b0100, 1'b0);
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_PC), 32'h00BB_4560);
    expect_write(1'b0, dbg(0, `DKD_SR_DBG_CTRL), 32'h2, 4'hF, 1'b0);
    repeat (3) @(negedge clk);
    if (state[0] != `DKD_CST_RUN) $fatal(1, "resume did not reach the scheduler");
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_STATUS), 32'h10);
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_CAUSE), 32'h0);
    expect_write(1'b0, dbg(0, `DKD_SR_DBG_PC), 32'h0000_9990, 4'hF, 1'b0);
    repeat (3) @(negedge clk);
    if (pc[0] != 32'h00BB_4560) $fatal(1, "pc written while running");

    // halt on request, for every context
    for (int c = 0; c < NumCtx; c++) begin
      set_state(c, `DKD_CST_RUN);
      expect_write(1'b1, dbg(c, `DKD_SR_DBG_CTRL), 32'h1, 4'h1, 1'b0);
      repeat (10) @(negedge clk);
      if (dbg_halt_req[c]) $fatal(1, "halt request of context %0d still held after the halt", c);
      expect_read(1'b0, dbg(c, `DKD_SR_DBG_STATUS), 32'h41);
      expect_read(1'b0, dbg(c, `DKD_SR_DBG_CAUSE), 32'h1);
      expect_read(1'b0, dbg(c, `DKD_SR_DBG_CTRL), 32'h0);
      expect_read(1'b1, dbg(c, `DKD_SR_DBG_SEL), 32'h0);
      expect_write(1'b1, dbg(c, `DKD_SR_DBG_DATA), 32'h1234, 4'hF, 1'b0);
      expect_write(1'b1, dbg(c, `DKD_SR_DBG_STATUS), 32'h0, 4'hF, 1'b1);
      expect_write(1'b1, dbg(c, `DKD_SR_DBG_CAUSE), 32'h0, 4'hF, 1'b1);
      expect_write(1'b0, dbg(c, `DKD_SR_DBG_CTRL), 32'h2, 4'h1, 1'b0);
      repeat (3) @(negedge clk);
      expect_read(1'b0, dbg(c, `DKD_SR_DBG_STATUS), 32'h10);
    end
    // a halt withdrawn by resume before it takes effect
    set_state(2, `DKD_CST_WFI);
    force_no_halt = 1'b1;
    expect_write(1'b0, dbg(2, `DKD_SR_DBG_CTRL), 32'h1, 4'h1, 1'b0);
    if (!dbg_halt_req[2]) $fatal(1, "halt request not raised");
    expect_write(1'b0, dbg(2, `DKD_SR_DBG_CTRL), 32'h2, 4'h1, 1'b0);
    @(negedge clk);
    if (dbg_halt_req[2]) $fatal(1, "halt request not withdrawn");
    force_no_halt = 1'b0;
    expect_read(1'b0, dbg(4, `DKD_SR_DBG_STATUS), 32'h0, 1'b1);
    expect_read(1'b0, dbg(1, 8'h18), 32'h0, 1'b1);

    // local registers
    expect_read(1'b1, `DKD_SR_CTX_STATE, state_word());
    rq_count = 5'd13;
    expect_read(1'b0, `DKD_SR_RQ_COUNT, 32'd13);
    ctx_tid = 32'h07_00_FE_01;
    expect_read(1'b1, `DKD_SR_CTX_TID, 32'h07_00_FE_01);
    ctx_tid = 32'h00_2A_00_03;
    expect_read(1'b0, `DKD_SR_CTX_TID, 32'h00_2A_00_03);
    expect_write(1'b0, `DKD_SR_PRIMARY, 32'h2, 4'h1, 1'b0);
    @(negedge clk);
    expect_read(1'b1, `DKD_SR_PRIMARY, 32'h2);
    expect_write(1'b1, `DKD_SR_PRIMARY, 32'h3, 4'h0, 1'b0);
    expect_read(1'b1, `DKD_SR_PRIMARY, 32'h2);
    foreach (ro_regs[i]) expect_write((i % 2) != 0, ro_regs[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    foreach (unmapped[i]) expect_read((i % 2) != 0, unmapped[i], 32'h0, 1'b1);
    foreach (unmapped[i]) expect_write((i % 2) != 0, unmapped[i], 32'h0, 4'hF, 1'b1);

    // bus-write errors: sticky, w1c, and a new error wins over a clear in the same cycle
    @(negedge clk);
    buserr_set  = 1'b1;
    buserr_ctx  = 2'd1;
    buserr_addr = 32'h4000_1230;
    @(negedge clk);
    buserr_ctx  = 2'd3;
    buserr_addr = 32'h4000_4560;
    @(negedge clk);
    buserr_set = 1'b0;
    if (loc_buserr !== 4'b1010) $fatal(1, "loc_buserr %b", loc_buserr);
    expect_read(1'b0, `DKD_SR_BUSERR, 32'hA);
    expect_read(1'b1, `DKD_SR_BUSERR_ADDR, 32'h4000_4560);
    expect_write(1'b0, `DKD_SR_BUSERR, 32'h2, 4'h1, 1'b0);
    expect_read(1'b0, `DKD_SR_BUSERR, 32'h8);
    fork
      expect_write(1'b1, `DKD_SR_BUSERR, 32'h8, 4'h1, 1'b0);
      begin
        // the write reaches the register in the cycle after the core handshake
        @(negedge clk);
        @(negedge clk);
        buserr_set = 1'b1;
        buserr_ctx = 2'd3;
        @(negedge clk);
        buserr_set = 1'b0;
      end
    join
    expect_read(1'b0, `DKD_SR_BUSERR, 32'h8);
    expect_write(1'b0, `DKD_SR_BUSERR, 32'h8, 4'h1, 1'b0);
    expect_read(1'b0, `DKD_SR_BUSERR, 32'h0);
    if (loc_buserr !== 4'b0000) $fatal(1, "loc_buserr not cleared");

    // interrupt controller registers through this path
    expect_write(1'b0, `DKD_SR_INTC_CFG0 + 16'd12, 32'h0000_0325, 4'hF, 1'b0);
    expect_read(1'b1, `DKD_SR_INTC_CFG0 + 16'd12, 32'h0000_0325);
    expect_write(1'b1, `DKD_SR_INTC_LEVEL_LO, 32'h0, 4'hF, 1'b1);

    // counters, totals checked against the events driven
    expect_write(1'b0, `DKD_SR_CNT_CTRL, 32'h3, 4'h1, 1'b0);
    expect_read(1'b0, `DKD_SR_CNT_CTRL, 32'h1);
    foreach (exp_issue[i]) exp_issue[i] = 0;
    foreach (exp_retire_pkt[i]) begin
      exp_retire_pkt[i] = 0;
      exp_retire_ops[i] = 0;
    end
    exp_pstall = 0;
    drive_events(700);
    repeat (3) @(negedge clk);

    // the cycle counter advances by the cycles between two reads
    apb(1'b0, `DKD_SR_CNT_CYCLE_LO, '0, '0, rdata, err);
    first_cycle = apb_access_cycle;
    first_value = rdata;
    repeat ($urandom_range(40)) @(negedge clk);
    apb(1'b0, `DKD_SR_CNT_CYCLE_LO, '0, '0, rdata, err);
    if (rdata - first_value != 32'(apb_access_cycle - first_cycle)) begin
      $fatal(1, "cycle counter advanced %0d over %0d cycles", rdata - first_value,
             apb_access_cycle - first_cycle);
    end
    if (first_value < 700) $fatal(1, "cycle counter %0d after 700 cycles", first_value);
    expect_read(1'b1, `DKD_SR_CNT_CYCLE_HI, 32'h0);

    // disabled counters hold
    expect_write(1'b0, `DKD_SR_CNT_CTRL, 32'h0, 4'h1, 1'b0);
    for (int round = 0; round < 2; round++) begin
      expect_read(1'b1, `DKD_SR_CNT_PSTALL, 32'(exp_pstall));
      for (int i = 0; i < 4; i++)
      expect_read((i % 2) != 0, `DKD_SR_CNT_ISSUE0 + 16'(4 * i), 32'(exp_issue[i]));
      for (int i = 0; i < NumCtx; i++) begin
        expect_read((i % 2) != 0, `DKD_SR_CNT_RETPKT0 + 16'(4 * i), 32'(exp_retire_pkt[i]));
        expect_read((i % 2) != 0, `DKD_SR_CNT_RETOP0 + 16'(4 * i), 32'(exp_retire_ops[i]));
      end
      if (round == 0) begin
        foreach (exp_issue[i]) saved_issue[i] = exp_issue[i];
        saved_pstall = exp_pstall;
        foreach (exp_retire_pkt[i]) begin
          saved_retire_pkt[i] = exp_retire_pkt[i];
          saved_retire_ops[i] = exp_retire_ops[i];
        end
        drive_events(50);
        foreach (exp_issue[i]) exp_issue[i] = saved_issue[i];
        exp_pstall = saved_pstall;
        foreach (exp_retire_pkt[i]) begin
          exp_retire_pkt[i] = saved_retire_pkt[i];
          exp_retire_ops[i] = saved_retire_ops[i];
        end
      end
    end
    expect_write(1'b1, `DKD_SR_CNT_CTRL, 32'h2, 4'h1, 1'b0);
    expect_read(1'b0, `DKD_SR_CNT_ISSUE0, 32'h0);
    expect_read(1'b0, `DKD_SR_CNT_CYCLE_LO, 32'h0);

    // apb and core traffic at once, on different registers
    fork
      for (int i = 0; i < 200; i++) begin
        automatic int n = $urandom_range(31);
        automatic logic [31:0] value = {22'd0, 2'($urandom), 2'd0, 6'($urandom)};
        expect_write(1'b0, `DKD_SR_INTC_CFG0 + 16'(4 * n), value, 4'hF, 1'b0);
        expect_read(1'b0, `DKD_SR_INTC_CFG0 + 16'(4 * n), value);
      end
      for (int i = 0; i < 300; i++) begin
        automatic int n = 32 + $urandom_range(31);
        automatic logic [31:0] value = {22'd0, 2'($urandom), 2'd0, 6'($urandom)};
        expect_write(1'b1, `DKD_SR_INTC_CFG0 + 16'(4 * n), value, 4'hF, 1'b0);
        expect_read(1'b1, `DKD_SR_INTC_CFG0 + 16'(4 * n), value);
      end
    join
    if (apb_waits < 200) $fatal(1, "apb never waited behind the core");

    // reset in the middle of traffic, then a core access in the first cycle after it
    for (int round = 0; round < 8; round++) begin
      fork
        for (int i = 0; i < 100; i++) begin
          automatic int n = $urandom_range(31);
          automatic logic [31:0] value = {22'd0, 2'($urandom), 2'd0, 6'($urandom)};
          expect_write(1'b0, `DKD_SR_INTC_CFG0 + 16'(4 * n), value, 4'hF, 1'b0);
          expect_read(1'b0, `DKD_SR_INTC_CFG0 + 16'(4 * n), value);
        end
        for (int i = 0; i < 100; i++) begin
          automatic int n = 32 + $urandom_range(31);
          automatic logic [31:0] value = {22'd0, 2'($urandom), 2'd0, 6'($urandom)};
          expect_write(1'b1, `DKD_SR_INTC_CFG0 + 16'(4 * n), value, 4'hF, 1'b0);
          expect_read(1'b1, `DKD_SR_INTC_CFG0 + 16'(4 * n), value);
        end
        repeat (5 + $urandom_range(60)) @(negedge clk);
      join_any
      disable fork;
      do_reset(round % 2 == 0);
      core(1'b0, `DKD_SR_INTC_CFG0 + 16'(4 * round), '0, '0, rdata, err, 1'b1);
      if (rdata !== 32'd0 || err !== 1'b0) $fatal(1, "configuration survived the reset");
      expect_read(1'b0, dbg(0, `DKD_SR_DBG_CAUSE), (round % 2 == 0) ? 32'h0 : 32'h2);
    end

    // reset with boot_run set leaves context 0 running and nothing halted at boot
    do_reset(1'b1);
    expect_read(1'b1, dbg(0, `DKD_SR_DBG_CAUSE), 32'h0);
    expect_read(1'b0, `DKD_SR_CNT_CTRL, 32'h1);
    expect_read(1'b0, `DKD_SR_INTC_CFG0 + 16'd12, 32'h0);

    $display("register checks %0d, apb wait cycles %0d, resume pulses %0d, pc writes %0d",
             n_checked, apb_waits, n_resume_pulses, n_pc_writes);
    $display("TEST PASSED");
    $finish;
  end

endmodule
