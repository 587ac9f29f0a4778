`include "dkd_defs.vh"

module tb_intc;

  localparam int NumSrc = 64;
  localparam int NumCtx = 4;
  localparam int Latency = 3;
  localparam int Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] irq_src = '0;
  logic rb_valid = 1'b0;
  logic rb_write = 1'b0;
  logic [15:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [3:0] rb_strb = '0;
  logic [31:0] rb_rdata;
  logic rb_err;
  logic [NumCtx-1:0] irq_ack = '0;
  logic [NumCtx*4-1:0] ctx_level = '0;
  logic [NumCtx-1:0] ctx_irq_en = '0;
  logic [NumCtx-1:0] loc_pending = '0;
  logic [NumCtx-1:0] irq_req;
  logic [NumCtx*7-1:0] irq_code;
  logic [NumCtx*4-1:0] irq_prio;
  logic [NumCtx-1:0] irq_pending_any;

  dkd_intc dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .irq_src        (irq_src),
      .rb_valid       (rb_valid),
      .rb_write       (rb_write),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_strb        (rb_strb),
      .rb_rdata       (rb_rdata),
      .rb_err         (rb_err),
      .irq_ack        (irq_ack),
      .ctx_level      (ctx_level),
      .ctx_irq_en     (ctx_irq_en),
      .loc_pending    (loc_pending),
      .irq_req        (irq_req),
      .irq_code       (irq_code),
      .irq_prio       (irq_prio),
      .irq_pending_any(irq_pending_any)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // model state, written from the register map and the presentation rules
  typedef struct packed {
    logic [3:0] prio;
    logic       edge_mode;
    logic       en;
    logic [1:0] target;
  } cfg_t;

  typedef struct packed {
    logic       valid;
    logic [3:0] prio;
    logic [5:0] src;
  } cand_t;

  // loop bounds are variables so that the model loops are not unrolled
  int                 num_src = NumSrc;
  int                 num_ctx = NumCtx;

  cfg_t               m_cfg              [NumSrc];
  logic  [       3:0] m_thresh           [NumCtx];
  logic  [      63:0] m_sample;
  logic  [      63:0] m_prev;
  logic  [      63:0] m_latched;
  logic  [      63:0] m_clear_d1;
  logic  [      63:0] m_clear_d2;
  cand_t              m_win_d1           [NumCtx];
  cand_t              m_win_d2           [NumCtx];
  logic  [NumCtx-1:0] m_any_d1;

  // pending read back one cycle after a register read
  logic               exp_rd_valid;
  logic  [      31:0] exp_rd_data;
  logic               exp_rd_err;

  int                 n_checks = 0;
  int                 n_req = 0;
  int                 n_ack_edge = 0;
  int                 n_suppressed = 0;
  int                 n_reg_checks = 0;
  int                 n_level_block = 0;
  int                 n_thresh_block = 0;

  function automatic logic [63:0] model_pend();
    logic [63:0] rise = m_sample & ~m_prev;
    logic [63:0] p;
    for (int n = 0; n < num_src; n++) begin
      p[n] = m_cfg[n].edge_mode ? (m_latched[n] | rise[n]) : m_sample[n];
    end
    return p;
  endfunction

  function automatic cand_t model_best(int c, logic [63:0] pend);
    cand_t best = '0;
    for (int n = 0; n < num_src; n++) begin
      if (pend[n] && m_cfg[n].en && m_cfg[n].target == c[1:0] && m_cfg[n].prio > m_thresh[c]) begin
        if (!best.valid || m_cfg[n].prio > best.prio) begin
          best.valid = 1'b1;
          best.prio  = m_cfg[n].prio;
          best.src   = n[5:0];
        end
      end
    end
    return best;
  endfunction

  function automatic logic [31:0] model_read(logic [15:0] addr, output logic err,
                                             input logic write);
    logic [15:0] word = {addr[15:2], 2'b00};
    logic [63:0] pend = model_pend();
    err = 1'b0;
    model_read = '0;
    if (word >= `DKD_SR_INTC_CFG0 && word < `DKD_SR_INTC_CFG0 + 16'h100) begin
      int n = int'(word[7:2]);
      model_read = {22'd0, m_cfg[n].target, 2'd0, m_cfg[n].en, m_cfg[n].edge_mode, m_cfg[n].prio};
    end else if (word == `DKD_SR_INTC_PEND_LO) model_read = pend[31:0];
    else if (word == `DKD_SR_INTC_PEND_HI) model_read = pend[63:32];
    else if (word >= `DKD_SR_INTC_THRESH0 && word < `DKD_SR_INTC_THRESH0 + 16) begin
      model_read = {28'd0, m_thresh[word[3:2]]};
    end else if (word == `DKD_SR_INTC_LEVEL_LO) begin
      model_read = m_sample[31:0];
      err = write;
    end else if (word == `DKD_SR_INTC_LEVEL_HI) begin
      model_read = m_sample[63:32];
      err = write;
    end else begin
      err = 1'b1;
      model_read = '0;
    end
    if (write || err) model_read = '0;
  endfunction

  task automatic model_reset();
    for (int n = 0; n < num_src; n++) m_cfg[n] = '0;
    for (int c = 0; c < num_ctx; c++) begin
      m_thresh[c] = '0;
      m_win_d1[c] = '0;
      m_win_d2[c] = '0;
    end
    m_sample = '0;
    m_prev = '0;
    m_latched = '0;
    m_clear_d1 = '0;
    m_clear_d2 = '0;
    m_any_d1 = '0;
    exp_rd_valid = 1'b0;
  endtask

  // stimulus knobs for the random phases
  int ack_percent = 40;
  int reg_percent = 10;
  bit random_regs = 1'b1;
  bit shuffle_context = 1'b0;
  bit clear_context = 1'b0;
  int step_count = 0;
  logic [NumCtx-1:0] seen_req;

  typedef struct {
    bit          valid;
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_op_t;

  function automatic reg_op_t random_reg_op();
    reg_op_t op;
    int kind = $urandom_range(9);
    op.valid = 1'b1;
    op.strb  = 4'hF;
    op.data  = $urandom;
    if (kind <= 2) begin
      op.write = 1'b1;
      op.addr  = `DKD_SR_INTC_CFG0 + 16'(4 * $urandom_range(NumSrc - 1));
      op.strb  = 4'($urandom_range(15));
    end else if (kind == 3) begin
      op.write = 1'b1;
      op.addr  = ($urandom_range(1) != 0) ? `DKD_SR_INTC_PEND_HI : `DKD_SR_INTC_PEND_LO;
      op.data  = $urandom & $urandom;
      op.strb  = 4'($urandom_range(15));
    end else if (kind == 4) begin
      op.write = 1'b1;
      op.addr  = `DKD_SR_INTC_THRESH0 + 16'(4 * $urandom_range(NumCtx - 1));
      op.data  = $urandom_range(4);
      op.strb  = 4'($urandom_range(15));
    end else if (kind == 5) begin
      // anywhere in the block, writes only where they cannot disturb the configuration
      op.addr  = 16'h1000 + 16'($urandom_range(16'hFFF));
      op.write = 1'($urandom_range(1));
      if (op.addr < `DKD_SR_INTC_PEND_LO + 8 || op.addr[15:4] == 12'(`DKD_SR_INTC_THRESH0 >> 4))
        op.write = 1'b0;
    end else begin
      op.write = 1'b0;
      case ($urandom_range(
          4
      ))
        0: op.addr = `DKD_SR_INTC_CFG0 + 16'(4 * $urandom_range(NumSrc - 1));
        1: op.addr = `DKD_SR_INTC_PEND_LO;
        2: op.addr = `DKD_SR_INTC_PEND_HI;
        3: op.addr = `DKD_SR_INTC_LEVEL_LO + 16'(4 * $urandom_range(1));
        default: op.addr = `DKD_SR_INTC_THRESH0 + 16'(4 * $urandom_range(NumCtx - 1));
      endcase
    end
    return op;
  endfunction

  // one cycle: drive the inputs, check the outputs, advance the model
  task automatic step(input logic [63:0] src_next, input bit allow_ack, input reg_op_t op);
    cand_t        exp_win   [NumCtx];
    logic         exp_req   [NumCtx];
    logic  [63:0] pend;
    logic  [63:0] recent;
    logic  [63:0] clear_now;
    logic  [63:0] w1c;
    logic  [31:0] mask;
    logic         rd_err;
    logic  [31:0] rd_data;

    @(negedge clk);
    irq_src  = src_next;
    irq_ack  = '0;
    rb_valid = 1'b0;
    if (clear_context) begin
      ctx_level = '0;
      ctx_irq_en = '1;
      loc_pending = '0;
      clear_context = 1'b0;
    end
    if (shuffle_context) begin
      for (int c = 0; c < num_ctx; c++) begin
        ctx_level[c*4+:4] = ($urandom_range(3) == 0) ? 4'($urandom_range(8)) : 4'd0;
        ctx_irq_en[c] = ($urandom_range(9) != 0);
        loc_pending[c] = ($urandom_range(9) == 0);
      end
    end
    #1;

    recent = m_clear_d1 | m_clear_d2;
    for (int c = 0; c < num_ctx; c++) begin
      exp_win[c] = m_win_d2[c];
      exp_req[c] = exp_win[c].valid && !recent[exp_win[c].src] && exp_win[c].prio > ctx_level[c*4+:4]
                 && ctx_irq_en[c];
      if (exp_win[c].valid && recent[exp_win[c].src]) n_suppressed++;
      if (exp_win[c].valid && !recent[exp_win[c].src] && exp_win[c].prio <= ctx_level[c*4+:4])
        n_level_block++;
      if (irq_req[c] !== exp_req[c]) begin
        $fatal(1, "cycle %0d ctx %0d: irq_req %b, expected %b (src %0d prio %0d)", cycle, c,
               irq_req[c], exp_req[c], exp_win[c].src, exp_win[c].prio);
      end
      if (exp_req[c]) begin
        n_req++;
        if (irq_code[c*7+:7] !== 7'(`DKD_IRQ_SRC_BASE + 32'(exp_win[c].src))
            || irq_prio[c*4+:4] !== exp_win[c].prio) begin
          $fatal(1, "cycle %0d ctx %0d: code %0d prio %0d, expected source %0d prio %0d", cycle, c,
                 irq_code[c*7+:7], irq_prio[c*4+:4], exp_win[c].src, exp_win[c].prio);
        end
      end
      if (irq_pending_any[c] !== (m_any_d1[c] | loc_pending[c])) begin
        $fatal(1, "cycle %0d ctx %0d: irq_pending_any %b, expected %b", cycle, c,
               irq_pending_any[c], m_any_d1[c] | loc_pending[c]);
      end
      n_checks++;
    end
    seen_req = irq_req;

    if (exp_rd_valid) begin
      if (rb_rdata !== exp_rd_data || rb_err !== exp_rd_err) begin
        $fatal(1, "cycle %0d: register read %h err %b, expected %h err %b", cycle, rb_rdata,
               rb_err, exp_rd_data, exp_rd_err);
      end
      n_reg_checks++;
    end

    // acknowledge some presented requests, as the trap unit does on entry
    clear_now = '0;
    if (allow_ack) begin
      for (int c = 0; c < num_ctx; c++) begin
        if (exp_req[c] && ($urandom_range(99) < ack_percent)) begin
          irq_ack[c] = 1'b1;
          if (m_cfg[exp_win[c].src].edge_mode) begin
            clear_now[exp_win[c].src] = 1'b1;
            n_ack_edge++;
          end
        end
      end
    end

    // register access
    w1c = '0;
    exp_rd_valid = 1'b0;
    if (!op.valid && random_regs && ($urandom_range(99) < reg_percent)) op = random_reg_op();
    if (op.valid) begin
      rb_valid = 1'b1;
      rb_write = op.write;
      rb_addr = op.addr;
      rb_wdata = op.data;
      rb_strb = op.strb;
      rd_data = model_read(op.addr, rd_err, op.write);
      exp_rd_valid = 1'b1;
      exp_rd_data = rd_data;
      exp_rd_err = rd_err;
      mask = {{8{op.strb[3]}}, {8{op.strb[2]}}, {8{op.strb[1]}}, {8{op.strb[0]}}};
      if (op.write && (op.addr[15:2] == 14'(`DKD_SR_INTC_PEND_LO >> 2))) w1c[31:0] = op.data & mask;
      if (op.write && (op.addr[15:2] == 14'(`DKD_SR_INTC_PEND_HI >> 2)))
        w1c[63:32] = op.data & mask;
    end
    for (int n = 0; n < num_src; n++) begin
      if (w1c[n] && m_cfg[n].edge_mode) clear_now[n] = 1'b1;
    end

    // model state for the next cycle
    pend = model_pend();
    for (int c = 0; c < num_ctx; c++) begin
      m_win_d2[c] = m_win_d1[c];
      m_win_d1[c] = model_best(c, pend);
      m_any_d1[c] = m_win_d1[c].valid;
      for (int n = 0; n < num_src; n++) begin
        if (pend[n] && m_cfg[n].en && m_cfg[n].target == c[1:0] && m_cfg[n].prio != 0
            && m_cfg[n].prio <= m_thresh[c])
          n_thresh_block++;
      end
    end
    for (int n = 0; n < num_src; n++) begin
      m_latched[n] = m_cfg[n].edge_mode & ((m_sample[n] & ~m_prev[n]) | (m_latched[n] & ~clear_now[n]));
    end
    m_clear_d2 = m_clear_d1;
    m_clear_d1 = clear_now;
    m_prev = m_sample;
    m_sample = src_next;
    if (op.valid && op.write) begin
      logic [15:0] word = {op.addr[15:2], 2'b00};
      if (word >= `DKD_SR_INTC_CFG0 && word < `DKD_SR_INTC_CFG0 + 16'h100) begin
        int n = int'(word[7:2]);
        if (op.strb[0]) begin
          m_cfg[n].prio = op.data[3:0];
          m_cfg[n].edge_mode = op.data[4];
          m_cfg[n].en = op.data[5];
        end
        if (op.strb[1]) m_cfg[n].target = op.data[9:8];
      end
      if (word >= `DKD_SR_INTC_THRESH0 && word < `DKD_SR_INTC_THRESH0 + 16 && op.strb[0]) begin
        m_thresh[word[3:2]] = op.data[3:0];
      end
    end
    step_count++;
  endtask

  localparam reg_op_t NoOp = '{valid: 1'b0, write: 1'b0, addr: '0, data: '0, strb: '0};

  function automatic reg_op_t write_op(logic [15:0] addr, logic [31:0] data);
    return '{valid: 1'b1, write: 1'b1, addr: addr, data: data, strb: 4'hF};
  endfunction

  function automatic logic [31:0] cfg_word(logic [3:0] prio, bit edge_mode, bit en, int target);
    return {22'd0, 2'(target), 2'd0, en, edge_mode, prio};
  endfunction

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    irq_src = '0;
    irq_ack = '0;
    rb_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // random configuration, sources, thresholds, levels and acknowledges
  task automatic random_phase(int cycles, int toggle_permille, int prio_max, int thresh_max);
    logic [63:0] src = irq_src;
    for (int n = 0; n < num_src; n++) begin
      step(src, 1'b0, write_op(
           `DKD_SR_INTC_CFG0 + 16'(4 * n),
           cfg_word(
               4'($urandom_range(
                   prio_max
               )),
               1'($urandom_range(
                   1
               )),
               $urandom_range(
                   9
               ) != 0,
               $urandom_range(
                   3))
           ));
    end
    for (int c = 0; c < num_ctx; c++) begin
      step(src, 1'b0, write_op(`DKD_SR_INTC_THRESH0 + 16'(4 * c), 32'($urandom_range(thresh_max))));
    end
    for (int i = 0; i < cycles; i++) begin
      for (int n = 0; n < num_src; n++) begin
        if ($urandom_range(999) < toggle_permille) src[n] = ~src[n];
      end
      shuffle_context = ($urandom_range(99) < 5);
      step(src, 1'b1, NoOp);
      shuffle_context = 1'b0;
    end
  endtask

  // latency from the cycle a source is sampled to irq_req, with other traffic around it
  int worst_latency = 0;

  task automatic latency_probe(int src_index, int ctx, bit edge_mode, bit busy_others);
    logic [63:0] src = '0;
    int start;
    int latency = -1;
    clear_context = 1'b1;
    for (int n = 0; n < num_src; n++) begin
      if (n == src_index)
        step(src, 1'b0, write_op(
             `DKD_SR_INTC_CFG0 + 16'(4 * n), cfg_word(4'd9, edge_mode, 1'b1, ctx)));
      else
        step(src, 1'b0, write_op(
             `DKD_SR_INTC_CFG0 + 16'(4 * n),
             cfg_word(
                 4'($urandom_range(
                     15
                 )),
                 1'($urandom_range(
                     1
                 )),
                 busy_others,
                 (ctx + 1 + $urandom_range(
                     2)) % NumCtx)
             ));
    end
    for (int c = 0; c < num_ctx; c++) begin
      step(src, 1'b0, write_op(`DKD_SR_INTC_THRESH0 + 16'(4 * c), 32'd0));
    end
    for (int i = 0; i < 8; i++) step(src, 1'b0, NoOp);
    src[src_index] = 1'b1;
    start = step_count;
    for (int i = 0; i < 12 && latency < 0; i++) begin
      for (int n = 0; n < num_src; n++) begin
        if (n != src_index && busy_others && $urandom_range(9) == 0) src[n] = ~src[n];
      end
      step(src, 1'b0, NoOp);
      if (seen_req[ctx]) latency = step_count - 1 - start;
    end
    if (latency != Latency) begin
      $fatal(1, "latency of source %0d to context %0d is %0d cycles, expected %0d", src_index, ctx,
             latency, Latency);
    end
    if (latency > worst_latency) worst_latency = latency;
    src = '0;
    for (int i = 0; i < 4; i++) step(src, 1'b1, NoOp);
  endtask

  // directed: an acknowledged edge source is not seen again, a second edge is
  task automatic ack_probe();
    logic [63:0] src = '0;
    int shown = 0;
    clear_context = 1'b1;
    for (int n = 0; n < num_src; n++)
      step(src, 1'b0, write_op(`DKD_SR_INTC_CFG0 + 16'(4 * n), 32'd0));
    step(src, 1'b0, write_op(`DKD_SR_INTC_CFG0 + 16'(4 * 5), cfg_word(4'd3, 1'b1, 1'b1, 2)));
    step(src, 1'b0, write_op(`DKD_SR_INTC_CFG0 + 16'(4 * 9), cfg_word(4'd3, 1'b0, 1'b1, 2)));
    src[5] = 1'b1;
    for (int i = 0; i < 6; i++) step(src, 1'b0, NoOp);
    if (!seen_req[2] || irq_code[2*7+:7] != 7'd21) $fatal(1, "edge source 5 not presented");
    ack_percent = 100;
    step(src, 1'b1, NoOp);
    ack_percent = 40;
    for (int i = 0; i < 6; i++) begin
      step(src, 1'b0, NoOp);
      if (seen_req[2]) shown++;
    end
    if (shown != 0) $fatal(1, "acknowledged edge source presented again");
    src[9] = 1'b1;
    for (int i = 0; i < 6; i++) step(src, 1'b0, NoOp);
    if (!seen_req[2] || irq_code[2*7+:7] != 7'd25) $fatal(1, "level source 9 not presented");
    ack_percent = 100;
    step(src, 1'b1, NoOp);
    ack_percent = 40;
    for (int i = 0; i < 6; i++) step(src, 1'b0, NoOp);
    if (!seen_req[2] || irq_code[2*7+:7] != 7'd25)
      $fatal(1, "level source 9 lost after acknowledge");
    src = '0;
    for (int i = 0; i < 6; i++) step(src, 1'b0, NoOp);
  endtask

  initial begin
    void'($urandom(32'h1a2b3c));
    do_reset();
    for (int i = 0; i < 10; i++) step('0, 1'b0, NoOp);

    ack_probe();

    for (int phase = 0; phase < 24; phase++) begin
      random_phase(3000, (phase % 3 == 0) ? 5 : (phase % 3 == 1) ? 30 : 150,
                   (phase % 4 == 0) ? 3 : 15, (phase % 2 != 0) ? 3 : 0);
      if (phase % 8 == 7) begin
        do_reset();
        for (int i = 0; i < 4; i++) step('0, 1'b0, NoOp);
      end
    end

    for (int c = 0; c < num_ctx; c++) begin
      for (int k = 0; k < 6; k++) begin
        latency_probe($urandom_range(NumSrc - 1), c, k % 2 != 0, k >= 2);
      end
    end

    $display("checks %0d, requests %0d, edge acks %0d, suppressed %0d, level-blocked %0d",
             n_checks, n_req, n_ack_edge, n_suppressed, n_level_block);
    $display("threshold-blocked %0d, register reads %0d, worst latency %0d cycles", n_thresh_block,
             n_reg_checks, worst_latency);
    if (n_req < 1000 || n_ack_edge < 100 || n_suppressed < 10 || n_level_block < 100
        || n_thresh_block < 100 || n_reg_checks < 1000) begin
      $fatal(1, "stimulus did not reach every case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
