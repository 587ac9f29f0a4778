`include "dkd_defs.vh"

module tb_csr;

  localparam int NCtx = `DKD_NCTX;
  localparam int RandomCycles = 40000;
  localparam logic [1:0] PrivM = 2'b11;
  localparam logic [1:0] PrivU = 2'b00;
  localparam logic [31:0] MisaValue = 32'h4000_1100;
  localparam logic [31:0] MieMask = 32'h0003_0800;

  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [        1:0] rd_ctx;
  logic [       11:0] rd_addr;
  logic [        1:0] rd_priv;
  logic               rd_write;
  logic [       31:0] rd_data;
  logic               rd_illegal;
  logic               we;
  logic [        1:0] wctx;
  logic [       11:0] waddr;
  logic [       31:0] wdata;
  logic               trap_valid;
  logic [        1:0] trap_ctx;
  logic [       31:0] trap_cause;
  logic [       31:0] trap_epc;
  logic [       31:0] trap_tval;
  logic [        3:0] trap_irq_level;
  logic [       31:0] vector;
  logic               mret_valid;
  logic [        1:0] mret_ctx;
  logic [   NCtx-1:0] thread_start;
  logic [ NCtx*4-1:0] thread_prio;
  logic [   NCtx-1:0] thread_mmode;
  logic [   NCtx-1:0] cnt_retire_pkt;
  logic [   NCtx-1:0] irq_req;
  logic [   NCtx-1:0] loc_sched;
  logic [   NCtx-1:0] loc_buserr;
  logic [        1:0] primary_ctx;
  logic [ NCtx*8-1:0] ctx_tid;
  logic [NCtx*32-1:0] mepc;
  logic [NCtx*32-1:0] mtvec;
  logic [   NCtx-1:0] mstatus_mie;
  logic [NCtx*32-1:0] mie;
  logic [ NCtx*2-1:0] priv;
  logic [ NCtx*4-1:0] prio;
  logic [ NCtx*4-1:0] ctx_level;
  logic [   NCtx-1:0] ctx_irq_en;
  logic               csr_primary_we;
  logic [        1:0] csr_primary_wdata;

  dkd_csr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ctx(rd_ctx),
      .rd_addr(rd_addr),
      .rd_priv(rd_priv),
      .rd_write(rd_write),
      .rd_data(rd_data),
      .rd_illegal(rd_illegal),
      .we(we),
      .wctx(wctx),
      .waddr(waddr),
      .wdata(wdata),
      .trap_valid(trap_valid),
      .trap_ctx(trap_ctx),
      .trap_cause(trap_cause),
      .trap_epc(trap_epc),
      .trap_tval(trap_tval),
      .trap_irq_level(trap_irq_level),
      .vector(vector),
      .mret_valid(mret_valid),
      .mret_ctx(mret_ctx),
      .thread_start(thread_start),
      .thread_prio(thread_prio),
      .thread_mmode(thread_mmode),
      .cnt_retire_pkt(cnt_retire_pkt),
      .irq_req(irq_req),
      .loc_sched(loc_sched),
      .loc_buserr(loc_buserr),
      .primary_ctx(primary_ctx),
      .ctx_tid(ctx_tid),
      .mepc(mepc),
      .mtvec(mtvec),
      .mstatus_mie(mstatus_mie),
      .mie(mie),
      .priv(priv),
      .prio(prio),
      .ctx_level(ctx_level),
      .ctx_irq_en(ctx_irq_en),
      .csr_primary_we(csr_primary_we),
      .csr_primary_wdata(csr_primary_wdata)
  );

  // csr table of the instruction set
  typedef enum int {
    KindRw,
    KindRo,
    KindUser,
    KindNone
  } kind_e;

  localparam int NumCsr = 25;
  localparam logic [11:0] CsrList[NumCsr] = '{
      12'h300,
      12'h301,
      12'h304,
      12'h305,
      12'h340,
      12'h341,
      12'h342,
      12'h343,
      12'h344,
      12'hB00,
      12'hB80,
      12'hB02,
      12'hB82,
      12'hC00,
      12'hC80,
      12'hC02,
      12'hC82,
      12'hF14,
      12'h7C0,
      12'h7C1,
      12'h7C2,
      12'hFC0,
      12'h7D0,
      12'h7EF,
      12'h7C3
  };

  function automatic kind_e csr_kind(input logic [11:0] n);
    case (n)
      12'h300, 12'h304, 12'h305, 12'h340, 12'h341, 12'h342, 12'h343, 12'hB00, 12'hB80, 12'hB02,
          12'hB82, 12'h7C0, 12'h7C1, 12'h7C2:
      return KindRw;
      12'h301, 12'h344, 12'hF14, 12'hFC0: return KindRo;
      12'hC00, 12'hC80, 12'hC02, 12'hC82: return KindUser;
      default: return KindNone;
    endcase
  endfunction

  function automatic logic access_legal(input logic [11:0] n, input logic [1:0] mode,
                                        input logic writes);
    kind_e kind;
    kind = csr_kind(n);
    if (kind == KindNone) return 1'b0;
    if (mode == PrivU && kind != KindUser) return 1'b0;
    if (writes && kind != KindRw) return 1'b0;
    return 1'b1;
  endfunction

  // architectural state of each context
  typedef struct {
    logic [1:0]  mode;
    logic        status_mie;
    logic        status_mpie;
    logic [1:0]  status_mpp;
    logic [31:0] ie;
    logic [31:0] tvec;
    logic [31:0] scratch;
    logic [31:0] epc;
    logic [31:0] cause;
    logic [31:0] tval;
    logic [63:0] cycles;
    logic [63:0] instret;
    logic [3:0]  base_prio;
    logic [7:0]  level;
  } ctx_t;

  ctx_t model[NCtx];

  function automatic void model_reset();
    for (int c = 0; c < NCtx; c++) begin
      model[c] = '{
          mode: PrivM,
          status_mie: 1'b0,
          status_mpie: 1'b0,
          status_mpp: PrivU,
          ie: 32'h0,
          tvec: 32'h0,
          scratch: 32'h0,
          epc: 32'h0,
          cause: 32'h0,
          tval: 32'h0,
          cycles: 64'h0,
          instret: 64'h0,
          base_prio: 4'h0,
          level: 8'h0
      };
    end
  endfunction

  function automatic logic [31:0] model_read(input int c, input logic [11:0] n);
    case (n)
      12'h300:
      return {
        19'd0, model[c].status_mpp, 3'd0, model[c].status_mpie, 3'd0, model[c].status_mie, 3'd0
      };
      12'h301: return MisaValue;
      12'h304: return model[c].ie;
      12'h305: return model[c].tvec;
      12'h340: return model[c].scratch;
      12'h341: return model[c].epc;
      12'h342: return model[c].cause;
      12'h343: return model[c].tval;
      12'h344: return {14'd0, loc_buserr[c], loc_sched[c], 4'd0, irq_req[c], 11'd0};
      12'hB00, 12'hC00: return model[c].cycles[31:0];
      12'hB80, 12'hC80: return model[c].cycles[63:32];
      12'hB02, 12'hC02: return model[c].instret[31:0];
      12'hB82, 12'hC82: return model[c].instret[63:32];
      12'hF14: return 32'(c);
      12'h7C0: return {28'd0, model[c].base_prio};
      12'h7C1: return {30'd0, primary_ctx};
      12'h7C2: return {24'd0, model[c].level};
      12'hFC0: return {24'd0, ctx_tid[c*8+:8]};
      default: return 32'h0;
    endcase
  endfunction

  // a write as the instruction set defines each field
  function automatic void model_write(input int c, input logic [11:0] n, input logic [31:0] v);
    case (n)
      12'h300: begin
        model[c].status_mie  = v[3];
        model[c].status_mpie = v[7];
        model[c].status_mpp  = v[12:11];
      end
      12'h304: model[c].ie = v & MieMask;
      12'h305: model[c].tvec = {v[31:4], 2'b00, (v[1:0] == 2'd1) ? 2'd1 : 2'd0};
      12'h340: model[c].scratch = v;
      12'h341: model[c].epc = {v[31:4], 4'h0};
      12'h342: model[c].cause = v;
      12'h343: model[c].tval = v;
      12'hB00: model[c].cycles[31:0] = v;
      12'hB80: model[c].cycles[63:32] = v;
      12'hB02: model[c].instret[31:0] = v;
      12'hB82: model[c].instret[63:32] = v;
      12'h7C0: model[c].base_prio = v[3:0];
      12'h7C2: model[c].level = v[7:0];
      default: ;
    endcase
  endfunction

  function automatic void model_trap(input int c, input logic [31:0] cause, input logic [31:0] epc,
                                     input logic [31:0] tval, input logic [3:0] irq_level);
    model[c].status_mpie = model[c].status_mie;
    model[c].status_mie = 1'b0;
    model[c].status_mpp = model[c].mode;
    model[c].mode = PrivM;
    model[c].epc = {epc[31:4], 4'h0};
    model[c].cause = cause;
    model[c].tval = tval;
    if (cause[31]) model[c].level = {model[c].level[3:0], irq_level};
  endfunction

  function automatic void model_mret(input int c);
    model[c].mode = model[c].status_mpp;
    model[c].status_mie = model[c].status_mpie;
    model[c].status_mpie = 1'b1;
    model[c].status_mpp = PrivU;
    model[c].level[3:0] = model[c].level[7:4];
  endfunction

  // a started thread: its priority, its creator's privilege, status and level cleared
  function automatic void model_start(input int c, input logic [3:0] thread_base,
                                      input logic m_mode);
    model[c].mode = m_mode ? PrivM : PrivU;
    model[c].status_mie = 1'b0;
    model[c].status_mpie = 1'b0;
    model[c].status_mpp = PrivU;
    model[c].level = 8'h0;
    model[c].base_prio = thread_base;
  endfunction

  function automatic logic [31:0] model_vector(input int c, input logic [31:0] cause);
    logic [31:0] base;
    base = {model[c].tvec[31:4], 4'h0};
    if (model[c].tvec[1:0] == 2'd1 && cause[31]) return base + 64 * {1'b0, cause[30:0]};
    return base;
  endfunction

  int cycle;
  int errors;
  int reads_checked;
  int illegal_checked;
  int writes_done;
  int traps_done;
  int mrets_done;
  int user_reads;
  int vectors_checked;
  int starts_done;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  task automatic idle_inputs();
    rd_ctx = '0;
    rd_addr = 12'h300;
    rd_priv = PrivM;
    rd_write = 1'b0;
    we = 1'b0;
    wctx = '0;
    waddr = '0;
    wdata = '0;
    trap_valid = 1'b0;
    trap_ctx = '0;
    trap_cause = '0;
    trap_epc = '0;
    trap_tval = '0;
    trap_irq_level = '0;
    mret_valid = 1'b0;
    mret_ctx = '0;
    thread_start = '0;
    thread_prio = '0;
    thread_mmode = '0;
    cnt_retire_pkt = '0;
  endtask

  // outputs that follow the state of every context
  task automatic check_state();
    for (int c = 0; c < NCtx; c++) begin
      if (priv[c*2+:2] !== model[c].mode)
        fail($sformatf("ctx %0d privilege %b, expected %b", c, priv[c*2+:2], model[c].mode));
      if (mstatus_mie[c] !== model[c].status_mie)
        fail($sformatf("ctx %0d mstatus_mie %b, expected %b", c, mstatus_mie[c], model[c].status_mie
             ));
      if (mepc[c*32+:32] !== model[c].epc)
        fail($sformatf("ctx %0d mepc %08x, expected %08x", c, mepc[c*32+:32], model[c].epc));
      if (mtvec[c*32+:32] !== model[c].tvec)
        fail($sformatf("ctx %0d mtvec %08x, expected %08x", c, mtvec[c*32+:32], model[c].tvec));
      if (mie[c*32+:32] !== model[c].ie)
        fail($sformatf("ctx %0d mie %08x, expected %08x", c, mie[c*32+:32], model[c].ie));
      if (prio[c*4+:4] !== model[c].base_prio)
        fail($sformatf("ctx %0d prio %0d, expected %0d", c, prio[c*4+:4], model[c].base_prio));
      if (ctx_level[c*4+:4] !== model[c].level[3:0])
        fail($sformatf("ctx %0d level %0d, expected %0d", c, ctx_level[c*4+:4], model[c].level[3:0]
             ));
    end
  endtask

  // one access on the ex2 read port, compared with the model
  task automatic check_access(input int c, input logic [11:0] n, input logic [1:0] mode,
                              input logic writes);
    logic legal;
    logic [31:0] expected;
    rd_ctx   = 2'(c);
    rd_addr  = n;
    rd_priv  = mode;
    rd_write = writes;
    #1;
    legal = access_legal(n, mode, writes);
    illegal_checked++;
    if (rd_illegal !== !legal)
      fail($sformatf(
           "ctx %0d csr %03x priv %b write %b: illegal %b, expected %b",
           c,
           n,
           mode,
           writes,
           rd_illegal,
           !legal
           ));
    if (legal) begin
      expected = model_read(c, n);
      reads_checked++;
      if (mode == PrivU) user_reads++;
      if (rd_data !== expected)
        fail($sformatf("ctx %0d csr %03x: read %08x, expected %08x", c, n, rd_data, expected));
    end
  endtask

  // the model advances at every edge, in commit order: csr write, then trap or mret, then counters
  task automatic model_edge();
    logic [63:0] before_cycles[NCtx];
    logic [63:0] before_instret[NCtx];
    logic [NCtx-1:0] write_hit;
    if (csr_primary_we !== (we && waddr == 12'h7C1))
      fail($sformatf("csr_primary_we %b for write %b to %03x", csr_primary_we, we, waddr));
    if (we && waddr == 12'h7C1 && csr_primary_wdata !== wdata[1:0])
      fail($sformatf("csr_primary_wdata %0d, written %08x", csr_primary_wdata, wdata));
    if (trap_valid) begin
      vectors_checked++;
      if (vector !== model_vector(int'(trap_ctx), trap_cause))
        fail($sformatf(
             "ctx %0d cause %08x: vector %08x, expected %08x",
             trap_ctx,
             trap_cause,
             vector,
             model_vector(
                 int'(trap_ctx), trap_cause
             )
             ));
    end
    for (int c = 0; c < NCtx; c++) begin
      before_cycles[c]  = model[c].cycles;
      before_instret[c] = model[c].instret;
    end
    write_hit = '0;
    if (we) begin
      model_write(int'(wctx), waddr, wdata);
      writes_done++;
      write_hit[wctx] = 1'b1;
    end
    if (trap_valid) begin
      model_trap(int'(trap_ctx), trap_cause, trap_epc, trap_tval, trap_irq_level);
      traps_done++;
    end
    if (mret_valid) begin
      model_mret(int'(mret_ctx));
      mrets_done++;
    end
    for (int c = 0; c < NCtx; c++) begin
      if (thread_start[c]) begin
        model_start(c, thread_prio[c*4+:4], thread_mmode[c]);
        starts_done++;
      end
    end

    // a write of either half replaces the count of that cycle
    for (int c = 0; c < NCtx; c++) begin
      if (!(write_hit[c] && (waddr == 12'hB00 || waddr == 12'hB80)))
        model[c].cycles = before_cycles[c] + 64'd1;
      if (!(write_hit[c] && (waddr == 12'hB02 || waddr == 12'hB82)) && cnt_retire_pkt[c])
        model[c].instret = before_instret[c] + 64'd1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_edge();
  end

  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
    check_state();
  endtask

  // source value for csrrw, csrrs and csrrc, keeping mstatus.mpp at u or m
  function automatic logic [31:0] pick_value(input logic [11:0] n);
    logic [31:0] v;
    case ($urandom_range(
        0, 5
    ))
      0: v = 32'h0;
      1: v = 32'hFFFF_FFFF;
      2: v = 32'h1 << $urandom_range(0, 31);
      3: v = $urandom_range(0, 3);
      default: v = $urandom();
    endcase
    if (n == 12'h300) v[12:11] = {2{v[12]}};
    return v;
  endfunction

  // one csr instruction: read at ex2, write at commit, as the pipeline drives the ports
  task automatic csr_instruction(input int c, input logic [11:0] n, input int op,
                                 input logic [31:0] source, input logic source_zero);
    logic writes;
    logic legal;
    logic [31:0] old;
    logic [31:0] value;
    writes = !(op != 0 && source_zero);
    check_access(c, n, model[c].mode, writes);
    legal = access_legal(n, model[c].mode, writes);
    if (!legal || !writes) return;
    old = model_read(c, n);
    case (op)
      0: value = source;
      1: value = old | source;
      default: value = old & ~source;
    endcase
    we = 1'b1;
    wctx = 2'(c);
    waddr = n;
    wdata = value;
  endtask

  function automatic logic [31:0] pick_cause(input logic irq);
    if (irq) begin
      case ($urandom_range(
          0, 2
      ))
        0: return 32'h8000_0050;
        1: return 32'h8000_0051;
        default: return 32'h8000_0000 | (32'd16 + $urandom_range(0, 63));
      endcase
    end
    case ($urandom_range(
        0, 9
    ))
      0: return 32'd0;
      1: return 32'd1;
      2: return 32'd2;
      3: return 32'd3;
      4: return 32'd4;
      5: return 32'd5;
      6: return 32'd6;
      7: return 32'd7;
      8: return 32'd8;
      default: return 32'd11;
    endcase
  endfunction

  task automatic drive_trap(input int c, input logic irq);
    trap_valid = 1'b1;
    trap_ctx = 2'(c);
    trap_cause = pick_cause(irq);
    trap_epc = $urandom();
    trap_tval = $urandom();
    trap_irq_level = 4'($urandom_range(1, 15));
  endtask

  task automatic drive_mret(input int c);
    mret_valid = 1'b1;
    mret_ctx   = 2'(c);
  endtask

  task automatic do_reset();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    check_state();
  endtask

  // every number, both modes, with and without a write
  task automatic access_sweep();
    for (int n = 0; n < 4096; n++) begin
      for (int c = 0; c < NCtx; c++) begin
        check_access(c, 12'(n), PrivM, 1'b0);
        check_access(c, 12'(n), PrivM, 1'b1);
        check_access(c, 12'(n), PrivU, 1'b0);
        check_access(c, 12'(n), PrivU, 1'b1);
      end
    end
    idle_inputs();
  endtask

  // reset values, with the cycle counters read in the first cycles after reset
  task automatic reset_values();
    for (int i = 0; i < NumCsr; i++) begin
      for (int c = 0; c < NCtx; c++) check_access(c, CsrList[i], PrivM, 1'b0);
      step();
    end
  endtask

  // u mode through mret with mpp clear, back to m through a trap
  task automatic user_round(input int c);
    if (model[c].mode != PrivM) return;
    we = 1'b1;
    wctx = 2'(c);
    waddr = 12'h300;
    wdata = 32'h0000_0088;
    step();
    drive_mret(c);
    step();
    for (int i = 0; i < NumCsr; i++) begin
      check_access(c, CsrList[i], PrivU, 1'b0);
      check_access(c, CsrList[i], PrivU, 1'b1);
    end
    step();
    drive_trap(c, 1'($urandom_range(0, 1)));
    step();
    check_access(c, 12'h300, PrivM, 1'b0);
    drive_mret(c);
    step();
    drive_trap(c, 1'b0);
    step();
  endtask

  // mtvec fields and the vector of every interrupt code in both modes
  task automatic vector_sweep();
    logic [31:0] patterns[6] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_0002,
        32'h0000_0003,
        32'hFFFF_FFFF,
        32'h1234_567D
    };
    foreach (patterns[i]) begin
      for (int c = 0; c < NCtx; c++) begin
        csr_instruction(c, 12'h305, 0, patterns[i] ^ (32'h100 * c), 1'b0);
        step();
        check_access(c, 12'h305, PrivM, 1'b0);
      end
      for (int code = 0; code < 82; code++) begin
        for (int c = 0; c < NCtx; c++) begin
          trap_ctx   = 2'(c);
          trap_cause = (code >= 16) ? (32'h8000_0000 | code) : 32'(code % 12);
          #1;
          if (vector !== model_vector(c, trap_cause))
            fail($sformatf(
                 "ctx %0d mtvec %08x cause %08x: vector %08x, expected %08x",
                 c,
                 model[c].tvec,
                 trap_cause,
                 vector,
                 model_vector(
                     c, trap_cause
                 )
                 ));
        end
      end
      idle_inputs();
    end
  endtask

  // random instructions, traps, returns and retirements on all contexts
  task automatic random_phase(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      int c;
      irq_req = NCtx'($urandom());
      loc_sched = NCtx'($urandom());
      loc_buserr = NCtx'($urandom());
      if ($urandom_range(0, 99) < 3) primary_ctx = 2'($urandom());
      cnt_retire_pkt = NCtx'($urandom());
      c = $urandom_range(0, NCtx - 1);
      if ($urandom_range(0, 99) < 70) begin
        logic [11:0] n;
        int op;
        logic [31:0] source;
        n = ($urandom_range(0, 19) == 0) ? 12'($urandom()) : CsrList[$urandom_range(0, NumCsr-1)];
        op = $urandom_range(0, 2);
        source = pick_value(n);
        csr_instruction(c, n, op, source, (source == 0) || ($urandom_range(0, 3) == 0));
      end
      if ($urandom_range(0, 99) < 8)
        drive_trap($urandom_range(0, NCtx - 1), 1'($urandom_range(0, 1)));
      else if ($urandom_range(0, 99) < 8) drive_mret($urandom_range(0, NCtx - 1));

      // a thread starts only in a context with no other csr update in that cycle
      for (int t = 0; t < NCtx; t++) begin
        if (!(we && wctx == t) && !(trap_valid && trap_ctx == t) && !(mret_valid && mret_ctx == t)
            && $urandom_range(
                0, 99
            ) < 3) begin
          thread_start[t] = 1'b1;
          thread_prio[t*4+:4] = 4'($urandom());
          thread_mmode[t] = 1'($urandom());
        end
      end
      step();
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    reads_checked = 0;
    illegal_checked = 0;
    writes_done = 0;
    traps_done = 0;
    mrets_done = 0;
    user_reads = 0;
    vectors_checked = 0;
    starts_done = 0;
    irq_req = '0;
    loc_sched = '0;
    loc_buserr = '0;
    primary_ctx = 2'd0;
    for (int c = 0; c < NCtx; c++) ctx_tid[c*8+:8] = (c == 0) ? 8'd1 : 8'd0;
    model_reset();
    do_reset();

    reset_values();
    access_sweep();
    for (int c = 0; c < NCtx; c++) user_round(c);
    vector_sweep();

    // mip follows its sources whatever mie and mstatus hold
    for (int pattern = 0; pattern < 8; pattern++) begin
      irq_req = {NCtx{pattern[0]}};
      loc_sched = {NCtx{pattern[1]}};
      loc_buserr = {NCtx{pattern[2]}};
      for (int c = 0; c < NCtx; c++) check_access(c, 12'h344, PrivM, 1'b0);
      step();
    end

    // counters: write both halves, carry into the high word, then count
    for (int c = 0; c < NCtx; c++) begin
      csr_instruction(c, 12'hB00, 0, 32'hFFFF_FFFD, 1'b0);
      step();
      csr_instruction(c, 12'hB02, 0, 32'hFFFF_FFFF, 1'b0);
      step();
      cnt_retire_pkt[c] = 1'b1;
      repeat (4) begin
        check_access(c, 12'hB00, PrivM, 1'b0);
        check_access(c, 12'hB80, PrivM, 1'b0);
        check_access(c, 12'hB02, PrivM, 1'b0);
        check_access(c, 12'hB82, PrivM, 1'b0);
        cnt_retire_pkt[c] = 1'b1;
        step();
      end
      csr_instruction(c, 12'hB82, 0, 32'h8000_0000, 1'b0);
      cnt_retire_pkt[c] = 1'b1;
      step();
      check_access(c, 12'hB82, PrivM, 1'b0);
      check_access(c, 12'hC82, PrivM, 1'b0);
    end

    random_phase(RandomCycles);

    // reset in the middle of traffic, then an access in the first cycle after it
    random_phase(20);
    do_reset();
    for (int c = 0; c < NCtx; c++) check_access(c, 12'h300, PrivM, 1'b0);
    csr_instruction(1, 12'h340, 0, 32'hCAFE_F00D, 1'b0);
    step();
    check_access(1, 12'h340, PrivM, 1'b0);
    reset_values();

    $display(
        "csr: %0d reads, %0d legality checks (%0d u-mode reads), %0d writes, %0d traps, %0d vectors, %0d returns, %0d thread starts",
        reads_checked, illegal_checked, user_reads, writes_done, traps_done, vectors_checked,
        mrets_done, starts_done);
    if (traps_done < 100 || mrets_done < 100 || writes_done < 1000 || starts_done < 100)
      fail("random phase too thin");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "watchdog");
  end

endmodule
