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
  logic [NumCtx-1:0] ctx_quiet = '1;
  logic [NumCtx-1:0] halt_event = '0;
  logic [NumCtx*3-1:0] halt_code = '0;
  logic [NumCtx-1:0] dbg_step;
  logic [NumCtx-1:0] dbg_cfg_ebreak;
  logic [NumCtx-1:0] dbg_cfg_stepie;
  logic [4*28-1:0] bp_addr;
  logic [4*NumCtx-1:0] bp_mask;
  logic [2*30-1:0] wp_addr;
  logic [2*NumCtx-1:0] wp_mask;
  logic [1:0] wp_load;
  logic [1:0] wp_store;
  logic item_valid;
  logic [1:0] item_ctx;
  logic [15:0] item_sel;
  logic item_write;
  logic [31:0] item_wdata;
  logic [31:0] item_rdata;
  logic item_err;
  logic tcm_req;
  logic tcm_itcm;
  logic tcm_we;
  logic [16:2] tcm_addr;
  logic [31:0] tcm_wdata;
  logic [3:0] tcm_wstrb;
  logic tcm_gnt;
  logic tcm_done;
  logic [31:0] tcm_rdata;
  logic tcm_err;
  logic bus_req;
  logic bus_write;
  logic [31:0] bus_addr;
  logic [31:0] bus_wdata;
  logic [3:0] bus_wstrb;
  logic bus_accept;
  logic bus_done;
  logic [31:0] bus_rdata;
  logic bus_err;

  // tcm error checking, driven by the testbench's tcm stand-ins
  logic dtcm_ecc_en;
  logic dtcm_inject_arm;
  logic dtcm_inject_double;
  logic dtcm_inject_done = 1'b0;
  logic dtcm_walk_start;
  logic dtcm_walk_busy;
  logic [2:0] dtcm_ecc_corr_count = '0;
  logic dtcm_ecc_uncorr = 1'b0;
  logic [16:2] dtcm_ecc_addr = '0;
  logic itcm_ecc_en;
  logic itcm_inject_arm;
  logic itcm_inject_double;
  logic itcm_inject_done = 1'b0;
  logic itcm_walk_start;
  logic itcm_walk_busy;
  logic [2:0] itcm_ecc_corr_count = '0;
  logic itcm_ecc_uncorr = 1'b0;
  logic [15:3] itcm_ecc_addr = '0;
  logic ecc_corrected;
  logic ecc_uncorrected;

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
      .ctx_quiet        (ctx_quiet),
      .halt_event       (halt_event),
      .halt_code        (halt_code),
      .dbg_halt_req     (dbg_halt_req),
      .dbg_resume       (dbg_resume),
      .dbg_step         (dbg_step),
      .dbg_pc_we        (dbg_pc_we),
      .dbg_pc_wdata     (dbg_pc_wdata),
      .dbg_cfg_ebreak   (dbg_cfg_ebreak),
      .dbg_cfg_stepie   (dbg_cfg_stepie),
      .bp_addr          (bp_addr),
      .bp_mask          (bp_mask),
      .wp_addr          (wp_addr),
      .wp_mask          (wp_mask),
      .wp_load          (wp_load),
      .wp_store         (wp_store),
      .item_valid       (item_valid),
      .item_ctx         (item_ctx),
      .item_sel         (item_sel),
      .item_write       (item_write),
      .item_wdata       (item_wdata),
      .item_rdata       (item_rdata),
      .item_err         (item_err),
      .tcm_req          (tcm_req),
      .tcm_itcm         (tcm_itcm),
      .tcm_we           (tcm_we),
      .tcm_addr         (tcm_addr),
      .tcm_wdata        (tcm_wdata),
      .tcm_wstrb        (tcm_wstrb),
      .tcm_gnt          (tcm_gnt),
      .tcm_done         (tcm_done),
      .tcm_rdata        (tcm_rdata),
      .tcm_err          (tcm_err),
      .bus_req          (bus_req),
      .bus_write        (bus_write),
      .bus_addr         (bus_addr),
      .bus_wdata        (bus_wdata),
      .bus_wstrb        (bus_wstrb),
      .bus_accept       (bus_accept),
      .bus_done         (bus_done),
      .bus_rdata        (bus_rdata),
      .bus_err          (bus_err),
      .dtcm_ecc_en      (dtcm_ecc_en),
      .dtcm_inject_arm  (dtcm_inject_arm),
      .dtcm_inject_double(dtcm_inject_double),
      .dtcm_inject_done (dtcm_inject_done),
      .dtcm_walk_start  (dtcm_walk_start),
      .dtcm_walk_busy   (dtcm_walk_busy),
      .dtcm_ecc_corr_count(dtcm_ecc_corr_count),
      .dtcm_ecc_uncorr  (dtcm_ecc_uncorr),
      .dtcm_ecc_addr    (dtcm_ecc_addr),
      .itcm_ecc_en      (itcm_ecc_en),
      .itcm_inject_arm  (itcm_inject_arm),
      .itcm_inject_double(itcm_inject_double),
      .itcm_inject_done (itcm_inject_done),
      .itcm_walk_start  (itcm_walk_start),
      .itcm_walk_busy   (itcm_walk_busy),
      .itcm_ecc_corr_count(itcm_ecc_corr_count),
      .itcm_ecc_uncorr  (itcm_ecc_uncorr),
      .itcm_ecc_addr    (itcm_ecc_addr),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrected  (ecc_uncorrected)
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

  // register items of the halted contexts: x0 to x31, four accumulators, two csrs
  logic [31:0] items[NumCtx][int];
  int n_item_writes = 0;

  function automatic bit item_exists(logic [15:0] sel);
    return sel < 16'h28 || sel == 16'h1340 || sel == 16'h1F14;
  endfunction

  function automatic logic [31:0] item_value(int c, logic [15:0] sel);
    if (sel == 16'h0) return 32'h0;
    if (items[c].exists(int'(sel))) return items[c][int'(sel)];
    return 32'h0;
  endfunction

  assign item_err = item_valid && !item_exists(item_sel);
  assign item_rdata = item_valid ? item_value(int'(item_ctx), item_sel) : 32'h0;

  always @(posedge clk) begin
    if (rst_n && item_valid && state[item_ctx] != `DKD_CST_HALT) begin
      $fatal(1, "item access to context %0d that is not halted", item_ctx);
    end
    if (rst_n && item_write) begin
      if (!item_exists(item_sel)) $fatal(1, "write of item %h that does not exist", item_sel);
      if (item_sel != 16'h0 && item_sel != 16'h1F14) items[item_ctx][int'(item_sel)] <= item_wdata;
      n_item_writes++;
    end
  end

  // tcm words granted after a random wait and done one to five cycles later,
  // the word is read or written in the cycle before its done
  logic [31:0] tcm_mem[2][int];
  int tcm_wait = 0;
  bit tcm_open = 1'b0;
  int tcm_done_wait = 0;
  logic tcm_done_reg = 1'b0;
  logic [31:0] tcm_word_reg;
  logic tcm_open_we;
  int tcm_open_bank;
  int tcm_open_word;
  logic [31:0] tcm_open_wdata;
  logic [3:0] tcm_open_wstrb;
  int n_tcm_done = 0;
  int n_tcm_late = 0;

  assign tcm_gnt = rst_n && tcm_req && !tcm_open && tcm_wait == 0;
  assign tcm_done = tcm_done_reg;
  assign tcm_rdata = tcm_done_reg ? tcm_word_reg : 32'hDEAD_BEEF;
  logic tcm_err_reg = 1'b0;
  assign tcm_err = tcm_done_reg ? tcm_err_reg : 1'($urandom);

  // words marked bad read as uncorrectable and refuse a partial write until a whole write
  bit tcm_bad[2][int];

  function automatic logic [31:0] tcm_access(int bank, int word, logic we, logic [31:0] wdata,
                                             logic [3:0] wstrb);
    logic [31:0] old = tcm_mem[bank].exists(word) ? tcm_mem[bank][word] : 32'h0;
    bit bad = tcm_bad[bank].exists(word);
    // the i-tcm takes every debug write as a partial write of its lane pair
    bit whole = we && wstrb == 4'hF && bank == 0;
    tcm_err_reg = bad && !whole;
    if (whole) tcm_bad[bank].delete(word);
    if (we && !tcm_err_reg) begin
      for (int b = 0; b < 4; b++) if (wstrb[b]) old[b*8+:8] = wdata[b*8+:8];
      tcm_mem[bank][word] = old;
    end
    return old;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tcm_open <= 1'b0;
      tcm_done_reg <= 1'b0;
    end else begin
      tcm_done_reg <= 1'b0;
      if (tcm_req && tcm_wait > 0) tcm_wait <= tcm_wait - 1;
      else if (!tcm_req) tcm_wait <= $urandom_range(4);
      if (tcm_gnt) begin
        automatic int latency = $urandom_range(1, 5);
        if (latency == 1) begin
          tcm_word_reg <= tcm_access(tcm_itcm ? 1 : 0, int'(tcm_addr), tcm_we, tcm_wdata, tcm_wstrb);
          tcm_done_reg <= 1'b1;
        end else begin
          tcm_open <= 1'b1;
          tcm_done_wait <= latency - 2;
          tcm_open_we <= tcm_we;
          tcm_open_bank <= tcm_itcm ? 1 : 0;
          tcm_open_word <= int'(tcm_addr);
          tcm_open_wdata <= tcm_wdata;
          tcm_open_wstrb <= tcm_wstrb;
          n_tcm_late++;
        end
      end else if (tcm_open && tcm_done_wait > 0) begin
        tcm_done_wait <= tcm_done_wait - 1;
      end else if (tcm_open) begin
        tcm_word_reg <= tcm_access(tcm_open_bank, tcm_open_word, tcm_open_we, tcm_open_wdata,
                                   tcm_open_wstrb);
        tcm_done_reg <= 1'b1;
        tcm_open <= 1'b0;
      end
      if (tcm_done_reg) n_tcm_done++;
    end
  end

  // an apb transfer never completes while a tcm word is still on its way
  always @(posedge clk) begin
    if (rst_n && pready && (tcm_open || tcm_done_reg || (tcm_req && !tcm_gnt))) begin
      $fatal(1, "apb transfer completed before its tcm word was done");
    end
  end

  // bus words: accepted and answered after random waits, errors at 0x7fffe000
  logic [31:0] bus_mem[int];
  int bus_accept_wait = 0;
  int bus_done_wait = -1;
  logic bus_busy = 1'b0;
  logic [31:0] bus_word_reg;
  logic bus_err_reg;

  assign bus_accept = bus_req && !bus_busy && bus_accept_wait == 0;
  assign bus_done = bus_busy && bus_done_wait == 0;
  assign bus_rdata = bus_done ? bus_word_reg : 32'h0;
  assign bus_err = bus_done && bus_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_busy <= 1'b0;
      bus_accept_wait <= 0;
    end else begin
      // the top level sends every debug bus access as a four-byte access
      if (bus_req && bus_addr[1:0] != 2'b00)
        $fatal(1, "debug bus address %08x is not a word address", bus_addr);
      if (bus_req && !bus_busy && bus_accept_wait > 0) bus_accept_wait <= bus_accept_wait - 1;
      if (bus_accept) begin
        automatic int word = int'(bus_addr[31:2]);
        automatic logic [31:0] old = bus_mem.exists(word) ? bus_mem[word] : 32'h0;
        bus_busy <= 1'b1;
        bus_done_wait <= $urandom_range(6);
        bus_err_reg <= bus_addr[31:12] == 20'h7FFFE;
        if (bus_write) begin
          for (int b = 0; b < 4; b++) if (bus_wstrb[b]) old[b*8+:8] = bus_wdata[b*8+:8];
          if (bus_addr[31:12] != 20'h7FFFE) bus_mem[word] = old;
        end
        bus_word_reg <= old;
      end else if (bus_busy && bus_done_wait > 0) begin
        bus_done_wait <= bus_done_wait - 1;
      end else if (bus_done) begin
        bus_busy <= 1'b0;
        bus_accept_wait <= $urandom_range(3);
      end
    end
  end

  // apb master, random idle cycles, waits in the access phase for pready
  int apb_waits = 0;
  int apb_access_cycle = 0;
  int apb_done_cycle = 0;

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
    apb_done_cycle = cycle;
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
      `DKD_SR_ECC_DTCM_ADDR,
      `DKD_SR_ECC_ITCM_ADDR,
      16'h2104
  };
  logic [15:0] unmapped[] = '{
      16'h001C,
      16'h00FC,
      16'h0104,
      16'h0144,
      16'h01F0,
      16'h0220,
      16'h02FC,
      16'h0FFC,
      16'h1128,
      16'h1200,
      16'h201C,
      16'h2448,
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

  // tcm walk stand-in: busy from one to three cycles after the start for walk_len cycles
  int walk_len = 60;
  int n_walk_starts[2] = '{0, 0};
  int walk_delay[2] = '{0, 0};
  int walk_left[2] = '{0, 0};
  logic [1:0] walk_busy_tb = 2'b00;
  int walk_end_cycle = 0;
  int n_walk_holds = 0;

  assign dtcm_walk_busy = walk_busy_tb[0];
  assign itcm_walk_busy = walk_busy_tb[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_tb <= 2'b00;
      walk_delay   <= '{0, 0};
      walk_left    <= '{0, 0};
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (t == 0 ? dtcm_walk_start : itcm_walk_start) begin
          if (walk_busy_tb[t] || walk_delay[t] != 0) $fatal(1, "walk %0d started while running", t);
          n_walk_starts[t]++;
          walk_delay[t] <= 1 + $urandom_range(2);
        end else if (walk_delay[t] == 1) begin
          walk_busy_tb[t] <= 1'b1;
          walk_left[t] <= walk_len;
          walk_delay[t] <= 0;
        end else if (walk_delay[t] > 1) begin
          walk_delay[t] <= walk_delay[t] - 1;
        end
        if (walk_busy_tb[t] && walk_left[t] == 1) begin
          walk_busy_tb[t] <= 1'b0;
          walk_end_cycle <= cycle;
        end else if (walk_busy_tb[t]) begin
          walk_left[t] <= walk_left[t] - 1;
        end
      end
    end
  end

  function automatic bit walk_running_tb();
    return walk_busy_tb != 2'b00 || walk_delay[0] != 0 || walk_delay[1] != 0;
  endfunction

  // error reports with the testbench's own model of status, address and count registers
  logic [3:0] exp_ecc_status = 4'h0;
  logic [14:0] exp_dtcm_addr = '0;
  logic [12:0] exp_itcm_addr = '0;
  logic [15:0] exp_dtcm_count = '0;
  logic [15:0] exp_itcm_count = '0;
  bit exp_dtcm_reported = 1'b0;
  bit exp_itcm_reported = 1'b0;

  function automatic logic [15:0] saturate(logic [15:0] count, logic [2:0] add);
    int sum = int'(count) + int'(add);
    return (sum > 16'hFFFF) ? 16'hFFFF : 16'(sum);
  endfunction

  task automatic drive_reports(int cycles, int corr_percent, int uncorr_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      dtcm_ecc_corr_count = ($urandom_range(99) < corr_percent) ? 3'($urandom_range(1, 7)) : 3'd0;
      itcm_ecc_corr_count = ($urandom_range(99) < corr_percent) ? 3'($urandom_range(1, 7)) : 3'd0;
      dtcm_ecc_uncorr = ($urandom_range(99) < uncorr_percent);
      itcm_ecc_uncorr = ($urandom_range(99) < uncorr_percent);
      dtcm_ecc_addr = 15'($urandom);
      itcm_ecc_addr = 13'($urandom);
      if ((dtcm_ecc_corr_count != 0 || dtcm_ecc_uncorr) && !exp_ecc_status[1]) begin
        exp_dtcm_addr = dtcm_ecc_addr;
        exp_dtcm_reported = 1'b1;
      end
      if ((itcm_ecc_corr_count != 0 || itcm_ecc_uncorr) && !exp_ecc_status[3]) begin
        exp_itcm_addr = itcm_ecc_addr;
        exp_itcm_reported = 1'b1;
      end
      exp_ecc_status |= {itcm_ecc_uncorr, itcm_ecc_corr_count != 0, dtcm_ecc_uncorr,
                         dtcm_ecc_corr_count != 0};
      exp_dtcm_count = saturate(exp_dtcm_count, dtcm_ecc_corr_count);
      exp_itcm_count = saturate(exp_itcm_count, itcm_ecc_corr_count);
    end
    @(negedge clk);
    dtcm_ecc_corr_count = 3'd0;
    itcm_ecc_corr_count = 3'd0;
    dtcm_ecc_uncorr = 1'b0;
    itcm_ecc_uncorr = 1'b0;
  endtask

  task automatic check_ecc_registers();
    expect_read($urandom_range(1), `DKD_SR_ECC_STATUS, {28'd0, exp_ecc_status});
    expect_read($urandom_range(1), `DKD_SR_ECC_DTCM_ADDR,
                exp_dtcm_reported ? (`DKD_DTCM_BASE | {15'd0, exp_dtcm_addr, 2'b00}) : 32'h0);
    expect_read($urandom_range(1), `DKD_SR_ECC_ITCM_ADDR, {16'd0, exp_itcm_addr, 3'b000});
    expect_read($urandom_range(1), `DKD_SR_ECC_DTCM_COUNT, {16'd0, exp_dtcm_count});
    expect_read($urandom_range(1), `DKD_SR_ECC_ITCM_COUNT, {16'd0, exp_itcm_count});
    if (ecc_corrected !== (exp_ecc_status[0] | exp_ecc_status[2])
        || ecc_uncorrected !== (exp_ecc_status[1] | exp_ecc_status[3])) begin
      $fatal(1, "ecc outputs %b %b with status %b", ecc_corrected, ecc_uncorrected, exp_ecc_status);
    end
  endtask

  task automatic pulse_inject_done(int t);
    @(negedge clk);
    if (t == 0) dtcm_inject_done = 1'b1;
    else itcm_inject_done = 1'b1;
    @(negedge clk);
    dtcm_inject_done = 1'b0;
    itcm_inject_done = 1'b0;
  endtask

  logic [15:0] ecc_zero_regs[] = '{
      `DKD_SR_ECC_STATUS,
      `DKD_SR_ECC_DTCM_ADDR,
      `DKD_SR_ECC_ITCM_ADDR,
      `DKD_SR_ECC_DTCM_COUNT,
      `DKD_SR_ECC_ITCM_COUNT,
      `DKD_SR_ECC_INJECT,
      `DKD_SR_ECC_WALK
  };
  logic [2:0] busy_states[] = '{`DKD_CST_RUN, `DKD_CST_JOIN, `DKD_CST_WFI, `DKD_CST_RUN};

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
    expect_read(1'b0, dbg(0, `DKD_SR_DBG_CAUSE), 32'h2);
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
      expect_write(1'b1, dbg(c, `DKD_SR_DBG_DATA), 32'h1234, 4'hF, 1'b1);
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
    expect_read(1'b0, dbg(5, `DKD_SR_DBG_STATUS), 32'h0, 1'b1);
    expect_read(1'b0, dbg(1, 8'h1C), 32'h0, 1'b1);

    // register items of a halted and quiet context, from apb only
    set_state(1, `DKD_CST_HALT);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_0005, 4'hF, 1'b0);
    expect_read(1'b1, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_0005);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'hCAFE_F00D, 4'hF, 1'b0);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'hCAFE_F00D);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0000_AB00, 4'b0010, 1'b0);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'hCAFE_AB0D);
    if (items[1][5] !== 32'hCAFE_AB0D) $fatal(1, "item write did not reach x5");
    expect_read(1'b1, dbg(1, `DKD_SR_DBG_DATA), 32'h0, 1'b1);
    expect_write(1'b1, dbg(1, `DKD_SR_DBG_DATA), 32'h0, 4'hF, 1'b1);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_0000, 4'hF, 1'b0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0000_0055, 4'hF, 1'b0);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_0030, 4'hF, 1'b0);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0, 1'b1);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0, 4'hF, 1'b1);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_1F14, 4'hF, 1'b0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0000_0001, 4'hF, 1'b0);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_1340, 4'hF, 1'b0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h1357_9BDF, 4'hF, 1'b0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_0023, 4'hF, 1'b0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0000_00A5, 4'h1, 1'b0);
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0000_1340, 4'hF, 1'b0);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h1357_9BDF);
    if (items[1][32'h23] !== 32'h0000_00A5) $fatal(1, "accumulator item not written");
    ctx_quiet[1] = 1'b0;
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_SEL), 32'h0, 1'b1);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_DATA), 32'h0, 1'b1);
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_STATUS), 32'h40);
    ctx_quiet[1] = 1'b1;
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_STATUS), 32'h41);
    expect_read(1'b0, dbg(3, `DKD_SR_DBG_SEL), 32'h0, 1'b1);
    expect_write(1'b0, dbg(3, `DKD_SR_DBG_DATA), 32'h0, 4'hF, 1'b1);
    expect_write(1'b0, dbg(3, `DKD_SR_DBG_CTRL), 32'h4, 4'h1, 1'b1);
    if (n_item_writes != 6) $fatal(1, "%0d item writes, expected 6", n_item_writes);

    // causes reported by the pipeline
    @(negedge clk);
    halt_event[1] = 1'b1;
    halt_code[3+:3] = 3'(`DKD_DBG_CAUSE_WP);
    @(negedge clk);
    halt_event[1] = 1'b0;
    expect_read(1'b0, dbg(1, `DKD_SR_DBG_CAUSE), 32'h10);

    // a step is a resume with the step flag
    fork
      expect_write(1'b0, dbg(1, `DKD_SR_DBG_CTRL), 32'h4, 4'h1, 1'b0);
      begin
        while (!dbg_resume[1]) @(posedge clk);
        if (!dbg_step[1]) $fatal(1, "step without its flag");
      end
    join
    repeat (3) @(negedge clk);
    if (state[1] != `DKD_CST_RUN) $fatal(1, "step did not start the context");
    expect_write(1'b0, dbg(1, `DKD_SR_DBG_CTRL), 32'h2, 4'h1, 1'b0);
    @(negedge clk);
    if (dbg_step != '0) $fatal(1, "step flag on a plain resume");

    // configuration and triggers
    expect_write(1'b0, dbg(2, `DKD_SR_DBG_CFG), 32'hFFFF_FFFF, 4'hF, 1'b0);
    expect_read(1'b0, dbg(2, `DKD_SR_DBG_CFG), 32'h3);
    if (dbg_cfg_ebreak !== 4'b0100 || dbg_cfg_stepie !== 4'b0100) $fatal(1, "cfg outputs");
    expect_write(1'b0, dbg(2, `DKD_SR_DBG_CFG), 32'h2, 4'hF, 1'b0);
    expect_read(1'b1, dbg(2, `DKD_SR_DBG_CFG), 32'h2);
    expect_write(1'b0, `DKD_SR_DBG_BP0 + 16'h10, 32'h1234_567F, 4'hF, 1'b0);
    expect_read(1'b0, `DKD_SR_DBG_BP0 + 16'h10, 32'h1234_5670);
    expect_write(1'b1, `DKD_SR_DBG_BP0 + 16'h14, 32'hFFFF_FFFF, 4'hF, 1'b0);
    expect_read(1'b0, `DKD_SR_DBG_BP0 + 16'h14, 32'h0000_000F);
    if (bp_addr[2*28+:28] !== 28'h1234_567 || bp_mask[2*4+:4] !== 4'hF) $fatal(1, "bp outputs");
    expect_write(1'b0, `DKD_SR_DBG_WP0 + 16'h08, 32'h0002_0107, 4'hF, 1'b0);
    expect_read(1'b0, `DKD_SR_DBG_WP0 + 16'h08, 32'h0002_0104);
    expect_write(1'b0, `DKD_SR_DBG_WP0 + 16'h0C, 32'h0000_FF3A, 4'hF, 1'b0);
    expect_read(1'b0, `DKD_SR_DBG_WP0 + 16'h0C, 32'h0000_030A);
    if (wp_addr[30+:30] !== 30'h0000_8041 || wp_mask[4+:4] !== 4'hA || wp_load !== 2'b10
        || wp_store !== 2'b10) begin
      $fatal(1, "wp outputs");
    end

    // memory words: both tcms, the bus, and the regions that fail
    set_state(3, `DKD_CST_RUN);
    begin
      automatic logic [31:0] addrs[5] = '{32'h0002_0010, 32'h0000_0100, 32'h4000_0040, 32'h8000_1000,
                                32'h0003_FFFC};
      foreach (addrs[i]) begin
        automatic logic [31:0] value = $urandom();
        expect_write(1'b0, `DKD_SR_DBG_MEM_ADDR, addrs[i] | 32'h3, 4'hF, 1'b0);
        expect_read(1'b1, `DKD_SR_DBG_MEM_ADDR, addrs[i]);
        expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, value, 4'hF, 1'b0);
        expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, value);
        expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h00AA_0000, 4'b0100, 1'b0);
        expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, {value[31:24], 8'hAA, value[15:0]});
        expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'hFFFF_FFFF, 4'b0000, 1'b0);
        expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, {value[31:24], 8'hAA, value[15:0]});
        expect_read(1'b1, `DKD_SR_DBG_MEM_DATA, 32'h0, 1'b1);
      end
      if (tcm_mem[0][4] === 32'hx || tcm_mem[1][32'h40] === 32'hx || tcm_mem[0][32'h7FFF] === 32'hx)
        $fatal(1, "tcm words not in the expected banks");
      addrs = '{32'h0004_0000, 32'h0004_2440, 32'h1000_0000, 32'h0001_0000, 32'h7FFF_E010};
      foreach (addrs[i]) begin
        expect_write(1'b0, `DKD_SR_DBG_MEM_ADDR, addrs[i], 4'hF, 1'b0);
        expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h0, 1'b1);
        expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h0, 4'hF, 1'b1);
      end
    end

    // tcm words of both tcms at every latency of the model
    for (int i = 0; i < 40; i++) begin
      automatic logic [31:0] addr = ($urandom_range(1) == 0) ? {16'd0, 14'($urandom), 2'b00}
                                                              : 32'h0002_0000 | {15'd0, 15'($urandom), 2'b00};
      automatic logic [31:0] value = $urandom();
      expect_write(1'b0, `DKD_SR_DBG_MEM_ADDR, addr, 4'hF, 1'b0);
      expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, value, 4'hF, 1'b0);
      expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, value);
    end

    // error checking registers: reset values and control
    expect_read(1'b0, `DKD_SR_ECC_CTRL, 32'h3);
    if (dtcm_ecc_en !== 1'b1 || itcm_ecc_en !== 1'b1) $fatal(1, "checking off after reset");
    foreach (ecc_zero_regs[i]) expect_read((i % 2) != 0, ecc_zero_regs[i], 32'h0);
    expect_write(1'b0, `DKD_SR_ECC_CTRL, 32'hFFFF_FFFE, 4'hF, 1'b0);
    expect_read(1'b1, `DKD_SR_ECC_CTRL, 32'h2);
    if (dtcm_ecc_en !== 1'b0 || itcm_ecc_en !== 1'b1) $fatal(1, "checking enables %b %b", dtcm_ecc_en,
                                                            itcm_ecc_en);
    expect_write(1'b1, `DKD_SR_ECC_CTRL, 32'h1, 4'h2, 1'b0);
    expect_read(1'b0, `DKD_SR_ECC_CTRL, 32'h2);
    expect_write(1'b1, `DKD_SR_ECC_CTRL, 32'h3, 4'h1, 1'b0);
    expect_read(1'b0, `DKD_SR_ECC_CTRL, 32'h3);

    // reports: sticky status, kept uncorrectable address, saturating counts
    drive_reports(600, 40, 3);
    check_ecc_registers();
    expect_write(1'b0, `DKD_SR_ECC_STATUS, 32'h5, 4'hF, 1'b0);
    exp_ecc_status &= 4'hA;
    check_ecc_registers();
    if (!exp_ecc_status[1] || !exp_ecc_status[3]) $fatal(1, "no uncorrectable report driven");
    drive_reports(40, 60, 0);
    check_ecc_registers();
    expect_write(1'b1, `DKD_SR_ECC_STATUS, 32'hF, 4'hF, 1'b0);
    exp_ecc_status = 4'h0;
    check_ecc_registers();
    if (ecc_corrected !== 1'b0 || ecc_uncorrected !== 1'b0) $fatal(1, "ecc outputs after clear");
    drive_reports(40, 60, 0);
    check_ecc_registers();
    drive_reports(200, 30, 10);
    check_ecc_registers();

    // a write sets a count, byte strobes apply, and the count saturates
    expect_write(1'b0, `DKD_SR_ECC_DTCM_COUNT, 32'hABCD_FFF0, 4'hF, 1'b0);
    expect_write(1'b1, `DKD_SR_ECC_ITCM_COUNT, 32'h0000_FF77, 4'h1, 1'b0);
    exp_dtcm_count = 16'hFFF0;
    exp_itcm_count[7:0] = 8'h77;
    check_ecc_registers();
    drive_reports(60, 90, 0);
    check_ecc_registers();
    if (exp_dtcm_count != 16'hFFFF) $fatal(1, "d-tcm count not driven to saturation");
    expect_write(1'b1, `DKD_SR_ECC_DTCM_COUNT, 32'h0, 4'h3, 1'b0);
    exp_dtcm_count = 16'h0;
    check_ecc_registers();

    // a new report wins over a clear of its status bit in the same cycle
    fork
      expect_write(1'b1, `DKD_SR_ECC_STATUS, 32'hF, 4'h1, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        dtcm_ecc_uncorr = 1'b1;
        dtcm_ecc_addr   = 15'h1234;
        itcm_ecc_corr_count = 3'd2;
        itcm_ecc_addr = 13'h0ABC;
        @(negedge clk);
        dtcm_ecc_uncorr = 1'b0;
        itcm_ecc_corr_count = 3'd0;
      end
    join
    exp_ecc_status = 4'b0110;
    exp_dtcm_addr = 15'h1234;
    exp_itcm_addr = 13'h0ABC;
    exp_itcm_count = exp_itcm_count + 16'd2;
    check_ecc_registers();
    expect_write(1'b0, `DKD_SR_ECC_STATUS, 32'hF, 4'h1, 1'b0);
    exp_ecc_status = 4'h0;
    check_ecc_registers();

    // injection arm bits clear on their tcm's done, a new arming wins over a done
    expect_write(1'b0, `DKD_SR_ECC_INJECT, 32'hFFFF_FF33, 4'hF, 1'b0);
    expect_read(1'b1, `DKD_SR_ECC_INJECT, 32'h33);
    if ({itcm_inject_double, itcm_inject_arm, dtcm_inject_double, dtcm_inject_arm} !== 4'hF)
      $fatal(1, "injection outputs not armed");
    pulse_inject_done(0);
    expect_read(1'b0, `DKD_SR_ECC_INJECT, 32'h32);
    if (dtcm_inject_arm !== 1'b0 || dtcm_inject_double !== 1'b1) $fatal(1, "d-tcm arm not cleared");
    pulse_inject_done(1);
    expect_read(1'b0, `DKD_SR_ECC_INJECT, 32'h30);
    if (itcm_inject_arm !== 1'b0) $fatal(1, "i-tcm arm not cleared");
    fork
      expect_write(1'b1, `DKD_SR_ECC_INJECT, 32'h1, 4'h1, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        dtcm_inject_done = 1'b1;
        @(negedge clk);
        dtcm_inject_done = 1'b0;
      end
    join
    expect_read(1'b0, `DKD_SR_ECC_INJECT, 32'h1);
    expect_write(1'b0, `DKD_SR_ECC_INJECT, 32'h0, 4'h1, 1'b0);
    expect_read(1'b0, `DKD_SR_ECC_INJECT, 32'h0);

    // the walk is refused while any context runs, sleeps in a join or waits in wfi
    for (int c = 0; c < NumCtx; c++) set_state(c, (c % 2 == 0) ? `DKD_CST_HALT : `DKD_CST_FREE);
    foreach (busy_states[i]) begin
      automatic int c = $urandom_range(NumCtx - 1);
      automatic logic [2:0] old_state = state[c];
      set_state(c, busy_states[i]);
      expect_write(i % 2 != 0, `DKD_SR_ECC_WALK, (i % 2 == 0) ? 32'h1 : 32'h2, 4'h1, 1'b1);
      expect_write(1'b0, `DKD_SR_ECC_WALK, 32'h3, 4'hF, 1'b1);
      expect_read(1'b0, `DKD_SR_ECC_WALK, 32'h0);
      set_state(c, old_state);
    end
    repeat (4) @(negedge clk);
    if (n_walk_starts[0] != 0 || n_walk_starts[1] != 0) $fatal(1, "a refused walk started");
    expect_write(1'b0, `DKD_SR_ECC_WALK, 32'h3, 4'h0, 1'b0);
    repeat (4) @(negedge clk);
    if (n_walk_starts[0] != 0 || n_walk_starts[1] != 0) $fatal(1, "walk started without strobe");

    // walks of each tcm and of both: a second start is ignored, and a resume, a step or a
    // primary select from apb waits for the end while other accesses go ahead
    for (int round = 0; round < 6; round++) begin
      automatic logic [1:0] bits = 2'(round % 3 + 1);
      automatic int starts_before[2] = '{n_walk_starts[0], n_walk_starts[1]};
      automatic int resumed_cycle;
      walk_len = 70 + $urandom_range(40);
      set_state(1, `DKD_CST_HALT);
      expect_write(round % 2 != 0, `DKD_SR_ECC_WALK, {30'd0, bits}, 4'h1, 1'b0);
      expect_read(1'b0, `DKD_SR_ECC_WALK, {30'd0, bits});
      expect_write(1'b0, `DKD_SR_ECC_WALK, 32'h3 & {30'd0, bits}, 4'h1, 1'b0);
      expect_write(1'b0, `DKD_SR_ECC_CTRL, 32'h3, 4'h1, 1'b0);
      if (n_walk_starts[0] - starts_before[0] != int'(bits[0])
          || n_walk_starts[1] - starts_before[1] != int'(bits[1])) begin
        $fatal(1, "walk starts %0d %0d for bits %b", n_walk_starts[0] - starts_before[0],
               n_walk_starts[1] - starts_before[1], bits);
      end
      case (round % 3)
        0: begin
          // resume or step of a halted context
          fork
            expect_write(1'b0, dbg(1, `DKD_SR_DBG_CTRL), (round < 3) ? 32'h2 : 32'h4, 4'h1, 1'b0);
            begin
              while (!dbg_resume[1]) @(posedge clk);
              resumed_cycle = cycle;
            end
          join
          if (walk_running_tb() || resumed_cycle < walk_end_cycle) begin
            $fatal(1, "resume in cycle %0d, walk ended in cycle %0d", resumed_cycle,
                   walk_end_cycle);
          end
          n_walk_holds++;
        end
        1: begin
          // primary select from apb waits, from the core path it goes ahead
          expect_write(1'b1, `DKD_SR_PRIMARY, 32'h1, 4'h1, 1'b0);
          @(negedge clk);
          if (primary_ctx !== 2'd1 || !walk_running_tb()) $fatal(1, "core primary write held");
          expect_write(1'b0, `DKD_SR_PRIMARY, 32'h3, 4'h1, 1'b0);
          if (walk_running_tb() || apb_done_cycle <= walk_end_cycle) begin
            $fatal(1, "primary write done in cycle %0d, walk ended in cycle %0d", apb_done_cycle,
                   walk_end_cycle);
          end
          @(negedge clk);
          if (primary_ctx !== 2'd3) $fatal(1, "primary write lost after the walk");
          n_walk_holds++;
        end
        default: begin
          // a halt request and other registers are not held
          set_state(2, `DKD_CST_FREE);
          expect_write(1'b0, dbg(2, `DKD_SR_DBG_CTRL), 32'h3, 4'h1, 1'b0);
          expect_read(1'b0, `DKD_SR_ECC_WALK, {30'd0, bits});
          expect_write(1'b0, dbg(3, `DKD_SR_DBG_CTRL), 32'h2, 4'h0, 1'b0);
          if (!walk_running_tb()) $fatal(1, "walk ended before the unheld accesses");
          while (walk_running_tb()) @(negedge clk);
          expect_read(1'b1, `DKD_SR_ECC_WALK, 32'h0);
          set_state(2, `DKD_CST_FREE);
        end
      endcase
      while (walk_running_tb()) @(negedge clk);
      expect_read(1'b0, `DKD_SR_ECC_WALK, 32'h0);
    end
    if (n_walk_holds != 4) $fatal(1, "%0d held accesses checked", n_walk_holds);

    // core writes of ECC_WALK in back-to-back cycles start one walk, whenever the tcm shows busy
    for (int round = 0; round < 8; round++) begin
      automatic int starts_before = n_walk_starts[0];
      walk_len = 20;
      @(negedge clk);
      sr_valid = 1'b1;
      sr_write = 1'b1;
      sr_addr  = `DKD_SR_ECC_WALK;
      sr_wdata = 32'h1;
      sr_strb  = 4'h1;
      for (int i = 0; i < 6; i++) begin
        @(negedge clk);
        if (i == 3) sr_valid = 1'b0;
        #2;
        if (i >= 1 && i <= 4 && (!sr_rvalid || sr_err)) $fatal(1, "back-to-back walk write %0d", i);
      end
      while (walk_running_tb()) @(negedge clk);
      if (n_walk_starts[0] != starts_before + 1) $fatal(1, "back-to-back writes started %0d walks",
                                                        n_walk_starts[0] - starts_before);
    end

    // debug words that meet an uncorrectable codeword end with pslverr and write nothing
    set_state(3, `DKD_CST_RUN);
    begin
      automatic logic [31:0] dtcm_word = 32'h0002_0F00;
      automatic logic [31:0] itcm_word = 32'h0000_0F04;
      expect_write(1'b0, `DKD_SR_DBG_MEM_ADDR, dtcm_word, 4'hF, 1'b0);
      expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h1111_2222, 4'hF, 1'b0);
      tcm_bad[0][int'(dtcm_word[16:2])] = 1'b1;
      expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h0, 1'b1);
      expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h0000_00FF, 4'h1, 1'b1);
      if (tcm_mem[0][int'(dtcm_word[16:2])] !== 32'h1111_2222) $fatal(1, "refused write written");
      expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h3333_4444, 4'hF, 1'b0);
      expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h3333_4444);
      expect_write(1'b0, `DKD_SR_DBG_MEM_ADDR, itcm_word, 4'hF, 1'b0);
      expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h5555_6666, 4'hF, 1'b0);
      tcm_bad[1][int'(itcm_word[16:2])] = 1'b1;
      expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h0, 1'b1);
      expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h7777_8888, 4'hF, 1'b1);
      if (tcm_mem[1][int'(itcm_word[16:2])] !== 32'h5555_6666) $fatal(1, "refused write written");
      tcm_bad[1].delete(int'(itcm_word[16:2]));
      expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h5555_6666);
    end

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

    // reset in the middle of a debug memory access, then the first access after it
    for (int round = 0; round < 6; round++) begin
      do_reset(1'b0);
      expect_write(1'b0, `DKD_SR_DBG_MEM_ADDR, (round % 2 == 0) ? 32'h4000_0100 : 32'h0002_0100,
                   4'hF, 1'b0);
      fork
        expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h0);
        repeat (2 + $urandom_range(4)) @(negedge clk);
      join_any
      disable fork;
      do_reset(1'b0);
      #2;
      if (bus_req || tcm_req || item_valid) $fatal(1, "debug port active after reset");
      expect_read(1'b0, `DKD_SR_DBG_MEM_ADDR, 32'h0);
      expect_write(1'b0, `DKD_SR_DBG_MEM_ADDR, 32'h0002_0200, 4'hF, 1'b0);
      expect_write(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h600D_0000 + 32'(round), 4'hF, 1'b0);
      expect_read(1'b0, `DKD_SR_DBG_MEM_DATA, 32'h600D_0000 + 32'(round));
    end

    // reset with boot_run set leaves context 0 running and nothing halted at boot
    do_reset(1'b1);
    expect_read(1'b1, dbg(0, `DKD_SR_DBG_CAUSE), 32'h0);
    expect_read(1'b0, `DKD_SR_CNT_CTRL, 32'h1);
    expect_read(1'b0, `DKD_SR_INTC_CFG0 + 16'd12, 32'h0);

    $display("register checks %0d, apb wait cycles %0d, resume pulses %0d, pc writes %0d",
             n_checked, apb_waits, n_resume_pulses, n_pc_writes);
    $display("tcm words done %0d, %0d of them later than one cycle after the grant", n_tcm_done,
             n_tcm_late);
    if (n_tcm_late < 40 || n_tcm_done - n_tcm_late < 10) $fatal(1, "tcm latencies not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
