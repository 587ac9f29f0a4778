`include "dkd_defs.vh"

module dkd_trap (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`DKD_XLEN-1:0] boot_addr,

    // issue bundle in mg
    input wire [           `DKD_NSLOT-1:0] is_valid,
    input wire [`DKD_NSLOT*`DKD_CTX_W-1:0] is_ctx,
    input wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq,
    input wire [           `DKD_NSLOT-1:0] is_first,
    input wire [           `DKD_NSLOT-1:0] is_last,
    input wire                             is_div_valid,
    input wire [                      4:0] is_div_rd,

    // wb stage
    input wire [           `DKD_NSLOT-1:0] wb_valid,
    input wire [`DKD_NSLOT*`DKD_CTX_W-1:0] wb_ctx,
    input wire [         `DKD_NSLOT*2-1:0] wb_pos,
    input wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] wb_seq,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_pc,
    input wire [           `DKD_NSLOT-1:0] wb_last,
    input wire [         `DKD_NSLOT*3-1:0] wb_npos,
    input wire [         `DKD_NSLOT*5-1:0] wb_rd,
    input wire [           `DKD_NSLOT-1:0] wb_rd_we,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_data,
    input wire                             wb_acc_we,
    input wire [    $clog2(`DKD_NACC)-1:0] wb_acc,
    input wire [           `DKD_ACC_W-1:0] wb_acc_data,
    input wire                             wb_exc,
    input wire [         `DKD_CAUSE_W-1:0] wb_cause,
    input wire [            `DKD_XLEN-1:0] wb_tval,
    input wire                             wb_wait,
    input wire [                      4:0] wb_wait_rd,
    input wire                             wb_wait_we,
    input wire [            `DKD_XLEN-1:0] wb_next_pc,
    input wire                             wb_mret,
    input wire                             wb_wfi,
    input wire                             wb_fencei,
    input wire                             wb_csr_we,
    input wire [                     11:0] wb_csr_addr,
    input wire [            `DKD_XLEN-1:0] wb_csr_wdata,

    // branch resolved in ex1
    input wire                  br_valid,
    input wire [`DKD_CTX_W-1:0] br_ctx,
    input wire [`DKD_SEQ_W-1:0] br_seq,
    input wire                  br_mispredict,
    input wire [ `DKD_XLEN-1:0] br_next_pc,

    // lsu completion and commit
    input  wire [             `DKD_NCTX-1:0] ls_wb_done,
    input  wire [   `DKD_NCTX*`DKD_XLEN-1:0] ls_wb_rdata,
    input  wire [             `DKD_NCTX-1:0] ls_wb_fault,
    input  wire [`DKD_NCTX*`DKD_CAUSE_W-1:0] ls_wb_cause,
    input  wire [   `DKD_NCTX*`DKD_XLEN-1:0] ls_wb_tval,
    input  wire [             `DKD_NCTX-1:0] ls_wb_irrevocable,
    output wire [             `DKD_NCTX-1:0] ls_wb_go,
    output wire [             `DKD_NCTX-1:0] cm_valid,
    output wire [  `DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq,

    // divide results
    input  wire [          `DKD_NCTX-1:0] res_valid,
    input  wire [`DKD_NCTX*`DKD_XLEN-1:0] res_data,
    input  wire [        `DKD_NCTX*5-1:0] res_rd,
    output wire [          `DKD_NCTX-1:0] res_ack,

    // interrupts
    input  wire [            `DKD_NCTX-1:0] irq_req,
    input  wire [          `DKD_NCTX*7-1:0] irq_code,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] irq_prio,
    input  wire [            `DKD_NCTX-1:0] loc_buserr,
    input  wire [            `DKD_NCTX-1:0] loc_sched,
    output wire [            `DKD_NCTX-1:0] irq_ack,
    output wire [            `DKD_NCTX-1:0] irq_entry,
    output wire [            `DKD_NCTX-1:0] irq_hold,

    // scheduler
    input  wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    input  wire [           `DKD_NCTX-1:0] halt_req,
    input  wire [           `DKD_NCTX-1:0] wake,
    input  wire [           `DKD_NCTX-1:0] sched_start_valid,
    input  wire [ `DKD_NCTX*`DKD_XLEN-1:0] sched_start_pc,
    input  wire [          `DKD_CTX_W-1:0] primary_ctx,
    input  wire                            primary_valid,
    output wire [           `DKD_NCTX-1:0] halt_done,
    output wire [           `DKD_NCTX-1:0] wfi_sleep,
    output wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,

    // csr file
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] mepc,
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] mtvec,
    input  wire [            `DKD_NCTX-1:0] mstatus_mie,
    input  wire [  `DKD_NCTX*`DKD_XLEN-1:0] mie,
    input  wire [          `DKD_NCTX*2-1:0] priv,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level,
    output reg                              csr_we,
    output reg  [           `DKD_CTX_W-1:0] csr_wctx,
    output reg  [                     11:0] csr_waddr,
    output reg  [            `DKD_XLEN-1:0] csr_wdata,
    output reg                              trap_valid,
    output reg  [           `DKD_CTX_W-1:0] trap_ctx,
    output reg  [         `DKD_CAUSE_W-1:0] trap_cause,
    output reg  [            `DKD_XLEN-1:0] trap_epc,
    output reg  [            `DKD_XLEN-1:0] trap_tval,
    output reg  [          `DKD_PRIO_W-1:0] trap_irq_level,
    output reg                              mret_valid,
    output reg  [           `DKD_CTX_W-1:0] mret_ctx,

    // register and accumulator writes
    output wire [          `DKD_NCTX*`DKD_NSLOT-1:0] bank_we,
    output wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] bank_waddr,
    output wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] bank_wdata,
    output wire [                     `DKD_NCTX-1:0] acc_we,
    output wire [   `DKD_NCTX*$clog2(`DKD_NACC)-1:0] acc_waddr,
    output wire [          `DKD_NCTX*`DKD_ACC_W-1:0] acc_wdata,

    // hold registers
    output wire [          `DKD_NCTX*`DKD_NSLOT-1:0] hold_valid,
    output wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] hold_rd,
    output wire [          `DKD_NCTX*`DKD_SEQ_W-1:0] hold_seq,
    output wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] hold_data,
    output wire [                     `DKD_NCTX-1:0] hold_acc_valid,
    output wire [   `DKD_NCTX*$clog2(`DKD_NACC)-1:0] hold_acc,
    output wire [          `DKD_NCTX*`DKD_ACC_W-1:0] hold_acc_data,

    // flush and redirect
    output wire [           `DKD_NCTX-1:0] fl_kill_all,
    output wire [           `DKD_NCTX-1:0] fl_kill_young,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    output wire [           `DKD_NCTX-1:0] fe_redirect_valid,
    output wire [ `DKD_NCTX*`DKD_XLEN-1:0] fe_redirect_pc,
    output wire [           `DKD_NCTX-1:0] wb_kill_all,
    output wire [           `DKD_NCTX-1:0] wb_kill_young,
    output wire [`DKD_NCTX*`DKD_SEQ_W-1:0] wb_kill_seq,

    // busy
    output wire [`DKD_NCTX*32-1:0] wb_busy,
    output wire [   `DKD_NCTX-1:0] trap_busy,

    // counters
    output wire [  `DKD_NCTX-1:0] cnt_retire_pkt,
    output wire [`DKD_NCTX*3-1:0] cnt_retire_ops,

    // retire probe
    output wire [                     `DKD_NCTX-1:0] rt_valid,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_pc,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_next_pc,
    output wire [                     `DKD_NCTX-1:0] rt_trap,
    output wire [        `DKD_NCTX*`DKD_CAUSE_W-1:0] rt_cause,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_tval,
    output wire [          `DKD_NCTX*`DKD_NSLOT-1:0] rt_we,
    output wire [        `DKD_NCTX*`DKD_NSLOT*5-1:0] rt_rd,
    output wire [`DKD_NCTX*`DKD_NSLOT*`DKD_XLEN-1:0] rt_wdata,
    output wire [                     `DKD_NCTX-1:0] rt_acc_we,
    output wire [   `DKD_NCTX*$clog2(`DKD_NACC)-1:0] rt_acc,
    output wire [          `DKD_NCTX*`DKD_ACC_W-1:0] rt_acc_data,
    output wire [                     `DKD_NCTX-1:0] rt_irq,
    output wire [                     `DKD_NCTX-1:0] rt_div_we,
    output wire [                   `DKD_NCTX*5-1:0] rt_div_rd,
    output wire [           `DKD_NCTX*`DKD_XLEN-1:0] rt_div_data
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NCtx = `DKD_NCTX;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer CauseW = `DKD_CAUSE_W;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer AccW = `DKD_ACC_W;
  localparam integer AccIdxW = $clog2(`DKD_NACC);
  localparam integer CstW = `DKD_CST_W;
  localparam integer RegW = 5;
  localparam integer PosW = 2;
  localparam integer NposW = 3;
  localparam integer CodeW = 7;
  localparam integer NReg = 32;
  localparam integer CsrNumW = 12;
  localparam integer AlignW = $clog2(`DKD_PKT_BYTES);
  localparam integer DivPort = 2;
  localparam integer LsPort = 3;
  localparam [SeqW-1:0] YoungSpan = 4'd8;
  localparam [XLen-1:0] PktBytes = `DKD_PKT_BYTES;
  localparam [CodeW-1:0] CodeSched = `DKD_IRQ_CODE_SCHED;
  localparam [CodeW-1:0] CodeBuserr = `DKD_IRQ_CODE_BUSERR;

  // seq is younger than ref when (seq - ref) mod 16 lies in 1..8
  function automatic younger;
    input [SeqW-1:0] seq;
    input [SeqW-1:0] ref_seq;
    reg [SeqW-1:0] distance;
    begin
      distance = seq - ref_seq;
      younger  = (distance != {SeqW{1'b0}}) && (distance <= YoungSpan);
    end
  endfunction

  // per-context results gathered for the shared csr ports
  wire [NCtx-1:0] trap_req_new;
  wire [NCtx*CauseW-1:0] trap_req_cause;
  wire [NCtx*XLen-1:0] trap_req_epc;
  wire [NCtx*XLen-1:0] trap_req_tval;
  wire [NCtx*PrioW-1:0] trap_req_level;
  wire [NCtx-1:0] csrw_req_new;
  wire [NCtx*CsrNumW-1:0] csrw_req_addr;
  wire [NCtx*XLen-1:0] csrw_req_data;
  wire [NCtx-1:0] mret_req_new;

  reg [NCtx-1:0] trap_pend_reg;
  reg [CauseW-1:0] trap_pend_cause_reg[0:NCtx-1];
  reg [XLen-1:0] trap_pend_epc_reg[0:NCtx-1];
  reg [XLen-1:0] trap_pend_tval_reg[0:NCtx-1];
  reg [PrioW-1:0] trap_pend_level_reg[0:NCtx-1];
  reg [NCtx-1:0] csrw_pend_reg;
  reg [CsrNumW-1:0] csrw_pend_addr_reg[0:NCtx-1];
  reg [XLen-1:0] csrw_pend_data_reg[0:NCtx-1];
  reg [NCtx-1:0] mret_pend_reg;

  wire [NCtx-1:0] csr_pend_any = trap_pend_reg | csrw_pend_reg | mret_pend_reg;

  genvar ctx;
  genvar slot;
  generate
    for (ctx = 0; ctx < NCtx; ctx = ctx + 1) begin : g_ctx
      localparam [CtxW-1:0] Id = ctx;

      // this context's csr state
      /* verilator lint_off UNUSEDSIGNAL */
      // mepc and mtvec low bits read as zero, and only three mie bits are defined
      wire [XLen-1:0] ctx_mepc = mepc[ctx*XLen+:XLen];
      wire [XLen-1:0] ctx_mtvec = mtvec[ctx*XLen+:XLen];
      wire [XLen-1:0] ctx_mie = mie[ctx*XLen+:XLen];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [1:0] ctx_priv = priv[ctx*2+:2];
      wire [CstW-1:0] state = ctx_state[ctx*CstW+:CstW];

      // commit state
      reg hold_pkt_reg;
      reg [SeqW-1:0] hold_seq_reg;
      reg [XLen-1:0] hold_pc_reg;
      reg [NposW-1:0] hold_npos_reg;
      reg hold_last_reg;
      reg [NSlot-1:0] hold_we_reg;
      reg [RegW-1:0] hold_rd_reg[0:NSlot-1];
      reg [XLen-1:0] hold_data_reg[0:NSlot-1];
      reg hold_acc_we_reg;
      reg [AccIdxW-1:0] hold_acc_reg;
      reg [AccW-1:0] hold_acc_data_reg;
      reg hold_s3_reg;
      reg [XLen-1:0] hold_next_pc_reg;
      reg hold_mret_reg;
      reg hold_wfi_reg;
      reg hold_fencei_reg;
      reg hold_csr_we_reg;
      reg [CsrNumW-1:0] hold_csr_addr_reg;
      reg [XLen-1:0] hold_csr_wdata_reg;
      reg wait_reg;
      reg [RegW-1:0] wait_rd_reg;
      reg wait_we_reg;
      reg [XLen-1:0] ctx_pc_reg;
      reg stopped_reg;
      reg take_reg;
      reg split_open_reg;
      reg [SeqW-1:0] split_seq_reg;
      reg div_valid_reg;
      reg div_committed_reg;
      reg [RegW-1:0] div_rd_reg;
      reg [SeqW-1:0] div_seq_reg;

      // wb slots of this context, all of one packet
      wire [NSlot-1:0] slot_hit;
      for (slot = 0; slot < NSlot; slot = slot + 1) begin : g_hit
        assign slot_hit[slot] = wb_valid[slot] && (wb_ctx[slot*CtxW+:CtxW] == Id);
      end
      wire wb_any = |slot_hit;
      wire s3_hit = slot_hit[LsPort];
      wire s2_hit = slot_hit[DivPort];

      reg [SeqW-1:0] pkt_seq;
      reg [XLen-1:0] pkt_pc;
      reg [NposW-1:0] pkt_npos;
      reg pkt_last;
      reg [NSlot-1:0] port_wb_we;
      reg [NSlot*RegW-1:0] port_wb_rd;
      reg [NSlot*XLen-1:0] port_wb_data;
      integer src;
      integer pos;

      always @(*) begin
        pos = 0;
        pkt_seq = {SeqW{1'b0}};
        pkt_pc = {XLen{1'b0}};
        pkt_npos = {NposW{1'b0}};
        pkt_last = 1'b0;
        port_wb_we = {NSlot{1'b0}};
        port_wb_rd = {NSlot * RegW{1'b0}};
        port_wb_data = {NSlot * XLen{1'b0}};
        for (src = 0; src < NSlot; src = src + 1) begin
          if (slot_hit[src]) begin
            pkt_seq  = pkt_seq | wb_seq[src*SeqW+:SeqW];
            pkt_pc   = pkt_pc | wb_pc[src*XLen+:XLen];
            pkt_npos = pkt_npos | wb_npos[src*NposW+:NposW];
            pkt_last = pkt_last | wb_last[src];
            if (wb_rd_we[src]) begin
              for (pos = 0; pos < NSlot; pos = pos + 1) begin
                if (wb_pos[src*PosW+:PosW] == pos[PosW-1:0]) begin
                  port_wb_we[pos] = 1'b1;
                  port_wb_rd[pos*RegW+:RegW] = wb_rd[src*RegW+:RegW];
                  port_wb_data[pos*XLen+:XLen] = wb_data[src*XLen+:XLen];
                end
              end
            end
          end
        end
      end

      // interrupt conditions
      wire global_en = (ctx_priv == `DKD_PRIV_U) || mstatus_mie[ctx];
      wire take_sched = loc_sched[ctx] && ctx_mie[`DKD_MIE_SCHED];
      wire take_buserr = loc_buserr[ctx] && ctx_mie[`DKD_MIE_BUSERR];
      wire take_ext = irq_req[ctx] && ctx_mie[`DKD_MIE_MEIE];
      wire want_irq = global_en && (take_sched || take_buserr || take_ext);
      wire running = (state == `DKD_CST_RUN) && !stopped_reg;
      wire want_irq_run = want_irq && running;
      // a context asleep in wfi has nothing in flight, so its halt is taken like a running one
      wire want_halt = halt_req[ctx] && ((state == `DKD_CST_RUN) || (state == `DKD_CST_WFI));
      wire hold_req = want_irq_run || want_halt;
      wire local_irq = take_sched || take_buserr;
      wire [CodeW-1:0] code = take_sched ? CodeSched
          : take_buserr ? CodeBuserr : irq_code[ctx*CodeW+:CodeW];
      wire [PrioW-1:0] irq_level = local_irq ? ctx_level[ctx*PrioW+:PrioW]
          : irq_prio[ctx*PrioW+:PrioW];
      wire [CauseW-1:0] irq_cause = `DKD_IRQ_FLAG | {{(CauseW - CodeW) {1'b0}}, code};

      // vectors
      wire [XLen-1:0] vec_base = {ctx_mtvec[XLen-1:AlignW], {AlignW{1'b0}}};
      wire vector_mode = ctx_mtvec[1:0] == 2'b01;
      wire [XLen-1:0] irq_vector = vector_mode ?
          vec_base + ({{(XLen - CodeW) {1'b0}}, code} << `DKD_VEC_SHIFT) : vec_base;

      // irrevocable waits and pending csr updates hold off a boundary
      wire blocked = csr_pend_any[ctx] || (wait_reg && ls_wb_irrevocable[ctx]);
      wire take_now = take_reg && !blocked && (want_irq_run || want_halt);

      // wb events
      wire exc_wb = s3_hit && wb_exc;
      wire exc_wait = wait_reg && ls_wb_fault[ctx];
      wire exc_now = exc_wb || exc_wait;
      wire wait_new = s3_hit && wb_wait && !wb_exc;
      wire done_now = wait_reg && ls_wb_done[ctx] && !ls_wb_fault[ctx];
      wire last_seen = pkt_last || hold_last_reg;
      wire wait_after = wait_new || (wait_reg && !done_now);
      wire complete = (wb_any || done_now) && last_seen && !wait_after && !exc_now;

      // one event per cycle, in this order
      wire ev_start = sched_start_valid[ctx];
      wire ev_irq = !ev_start && ((take_now && want_irq_run) || (wake[ctx] && want_irq));
      wire ev_halt = !ev_start && take_now && !want_irq_run;
      wire ev_wake = !ev_start && wake[ctx] && !want_irq;
      wire quiet = !ev_start && !take_now && !wake[ctx];
      wire ev_trap = quiet && exc_now;
      wire ev_commit = quiet && complete;
      wire ev_wait = quiet && wait_new && !exc_now;
      wire kill_ctx = ev_start || ev_irq || ev_halt || ev_wake || ev_trap;

      // committed packet
      wire [SeqW-1:0] cm_pkt_seq = wb_any ? pkt_seq : hold_seq_reg;
      wire [XLen-1:0] cm_pkt_pc = wb_any ? pkt_pc : hold_pc_reg;
      wire [NposW-1:0] cm_pkt_npos = wb_any ? pkt_npos : hold_npos_reg;
      wire eff_mret = s3_hit ? wb_mret : hold_s3_reg && hold_mret_reg;
      wire eff_wfi = s3_hit ? wb_wfi : hold_s3_reg && hold_wfi_reg;
      wire eff_fencei = s3_hit ? wb_fencei : hold_s3_reg && hold_fencei_reg;
      wire eff_csr_we = s3_hit ? wb_csr_we : hold_s3_reg && hold_csr_we_reg;
      wire [CsrNumW-1:0] eff_csr_addr = s3_hit ? wb_csr_addr : hold_csr_addr_reg;
      wire [XLen-1:0] eff_csr_wdata = s3_hit ? wb_csr_wdata : hold_csr_wdata_reg;
      wire [XLen-1:0] eff_next_pc = s3_hit ? wb_next_pc
          : hold_s3_reg ? hold_next_pc_reg : cm_pkt_pc + PktBytes;
      wire [XLen-1:0] cm_next_pc = eff_mret ? {ctx_mepc[XLen-1:AlignW], {AlignW{1'b0}}} : eff_next_pc;

      // trap entry
      wire [CauseW-1:0] exc_cause = exc_wb ? wb_cause : ls_wb_cause[ctx*CauseW+:CauseW];
      wire [XLen-1:0] exc_tval = exc_wb ? wb_tval : ls_wb_tval[ctx*XLen+:XLen];
      wire [XLen-1:0] exc_pc = wb_any ? pkt_pc : hold_pc_reg;
      wire [XLen-1:0] entry_vector = ev_irq ? irq_vector : vec_base;

      // register writes by position
      reg [NSlot-1:0] port_we;
      reg [NSlot*RegW-1:0] port_rd;
      reg [NSlot*XLen-1:0] port_data;
      integer port;

      always @(*) begin
        for (port = 0; port < NSlot; port = port + 1) begin
          if (port_wb_we[port]) begin
            port_we[port] = 1'b1;
            port_rd[port*RegW+:RegW] = port_wb_rd[port*RegW+:RegW];
            port_data[port*XLen+:XLen] = port_wb_data[port*XLen+:XLen];
          end else if ((port == LsPort) && done_now && wait_we_reg) begin
            port_we[port] = 1'b1;
            port_rd[port*RegW+:RegW] = wait_rd_reg;
            port_data[port*XLen+:XLen] = ls_wb_rdata[ctx*XLen+:XLen];
          end else begin
            port_we[port] = hold_we_reg[port];
            port_rd[port*RegW+:RegW] = hold_rd_reg[port];
            port_data[port*XLen+:XLen] = hold_data_reg[port];
          end
        end
      end

      wire [NSlot-1:0] commit_we = {NSlot{ev_commit}} & port_we;
      wire cm_acc_we = ev_commit && ((s2_hit && wb_acc_we) || hold_acc_we_reg);
      wire [AccIdxW-1:0] cm_acc = (s2_hit && wb_acc_we) ? wb_acc : hold_acc_reg;
      wire [AccW-1:0] cm_acc_data = (s2_hit && wb_acc_we) ? wb_acc_data : hold_acc_data_reg;

      // a finished divide takes port 2 only when the commit leaves it idle
      wire div_write = res_valid[ctx] && !commit_we[DivPort];

      reg [NSlot-1:0] bank_we_ctx;
      reg [NSlot*RegW-1:0] bank_waddr_ctx;
      reg [NSlot*XLen-1:0] bank_wdata_ctx;

      always @(*) begin
        bank_we_ctx = commit_we;
        bank_waddr_ctx = port_rd;
        bank_wdata_ctx = port_data;
        if (div_write) begin
          bank_we_ctx[DivPort] = 1'b1;
          bank_waddr_ctx[DivPort*RegW+:RegW] = res_rd[ctx*RegW+:RegW];
          bank_wdata_ctx[DivPort*XLen+:XLen] = res_data[ctx*XLen+:XLen];
        end
      end

      assign bank_we[ctx*NSlot+:NSlot] = bank_we_ctx;
      assign bank_waddr[ctx*NSlot*RegW+:NSlot*RegW] = bank_waddr_ctx;
      assign bank_wdata[ctx*NSlot*XLen+:NSlot*XLen] = bank_wdata_ctx;
      assign acc_we[ctx] = cm_acc_we;
      assign acc_waddr[ctx*AccIdxW+:AccIdxW] = cm_acc;
      assign acc_wdata[ctx*AccW+:AccW] = cm_acc_data;
      assign res_ack[ctx] = div_write;

      // flush and redirect
      wire wb_young = ev_wait || (ev_commit && (eff_mret || eff_fencei));
      wire wb_flush = kill_ctx || wb_young;
      wire br_flush = !wb_flush && br_valid && (br_ctx == Id) && br_mispredict;
      reg [XLen-1:0] redirect_pc;

      always @(*) begin
        if (ev_start) begin
          redirect_pc = sched_start_pc[ctx*XLen+:XLen];
        end else if (ev_irq || ev_trap) begin
          redirect_pc = entry_vector;
        end else if (ev_halt || ev_wake) begin
          redirect_pc = ctx_pc_reg;
        end else if (ev_wait) begin
          redirect_pc = pkt_pc + PktBytes;
        end else if (ev_commit && eff_mret) begin
          redirect_pc = cm_next_pc;
        end else if (ev_commit && eff_fencei) begin
          redirect_pc = cm_pkt_pc + PktBytes;
        end else begin
          redirect_pc = br_next_pc;
        end
      end

      assign wb_kill_all[ctx] = kill_ctx;
      assign wb_kill_young[ctx] = wb_young;
      assign wb_kill_seq[ctx*SeqW+:SeqW] = ev_wait ? pkt_seq : cm_pkt_seq;
      assign fl_kill_all[ctx] = kill_ctx;
      assign fl_kill_young[ctx] = !kill_ctx && (wb_young || br_flush);
      assign fl_seq[ctx*SeqW+:SeqW] = wb_young ? wb_kill_seq[ctx*SeqW+:SeqW] : br_seq;
      assign fe_redirect_valid[ctx] = wb_flush || br_flush;
      assign fe_redirect_pc[ctx*XLen+:XLen] = redirect_pc;

      wire kill_young_any = fl_kill_young[ctx];
      wire [SeqW-1:0] kill_seq = fl_seq[ctx*SeqW+:SeqW];

      // csr port requests
      assign trap_req_new[ctx] = ev_irq || ev_trap;
      assign trap_req_cause[ctx*CauseW+:CauseW] = ev_irq ? irq_cause : exc_cause;
      assign trap_req_epc[ctx*XLen+:XLen] = ev_irq ? ctx_pc_reg : exc_pc;
      assign trap_req_tval[ctx*XLen+:XLen] = ev_irq ? {XLen{1'b0}} : exc_tval;
      assign trap_req_level[ctx*PrioW+:PrioW] = irq_level;
      assign csrw_req_new[ctx] = ev_commit && eff_csr_we;
      assign csrw_req_addr[ctx*CsrNumW+:CsrNumW] = eff_csr_addr;
      assign csrw_req_data[ctx*XLen+:XLen] = eff_csr_wdata;
      assign mret_req_new[ctx] = ev_commit && eff_mret;

      // split packet still issuing in mg
      reg issue_ctx;
      reg issue_first;
      reg issue_last;
      reg [SeqW-1:0] issue_seq;
      integer lane;

      always @(*) begin
        issue_ctx   = 1'b0;
        issue_first = 1'b0;
        issue_last  = 1'b0;
        issue_seq   = {SeqW{1'b0}};
        for (lane = 0; lane < NSlot; lane = lane + 1) begin
          if (is_valid[lane] && (is_ctx[lane*CtxW+:CtxW] == Id)) begin
            issue_ctx   = 1'b1;
            issue_first = issue_first | is_first[lane];
            issue_last  = issue_last | is_last[lane];
            issue_seq   = issue_seq | is_seq[lane*SeqW+:SeqW];
          end
        end
      end

      wire split_open_next = issue_ctx ? !issue_last : split_open_reg;
      wire split_killed = kill_ctx || (kill_young_any && younger(split_seq_reg, kill_seq));
      wire issue_killed = kill_ctx || (kill_young_any && younger(issue_seq, kill_seq));

      // the boundary is decided one cycle ahead and checked again when taken
      wire decide = (want_irq_run || want_halt) && !split_open_next && !blocked
          && !take_reg && !kill_ctx && !wb_young;

      always @(posedge clk) begin
        if (!rst_n) begin
          take_reg <= 1'b0;
          split_open_reg <= 1'b0;
          split_seq_reg <= {SeqW{1'b0}};
          stopped_reg <= 1'b0;
          ctx_pc_reg <= (ctx == 0) ? boot_addr : {XLen{1'b0}};
        end else begin
          take_reg <= decide;
          if (issue_ctx && !issue_killed) begin
            split_open_reg <= !issue_last;
            if (issue_first) begin
              split_seq_reg <= issue_seq;
            end
          end else if (split_killed) begin
            split_open_reg <= 1'b0;
          end
          if (ev_start || wake[ctx]) begin
            stopped_reg <= 1'b0;
          end else if (ev_halt || (ev_commit && eff_wfi)) begin
            stopped_reg <= 1'b1;
          end
          if (ev_start) begin
            ctx_pc_reg <= sched_start_pc[ctx*XLen+:XLen];
          end else if (ev_irq || ev_trap) begin
            ctx_pc_reg <= entry_vector;
          end else if (ev_commit) begin
            ctx_pc_reg <= cm_next_pc;
          end
        end
      end

      // hold registers and the waiting load
      integer entry;

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_pkt_reg <= 1'b0;
          hold_last_reg <= 1'b0;
          hold_we_reg <= {NSlot{1'b0}};
          hold_acc_we_reg <= 1'b0;
          hold_s3_reg <= 1'b0;
          hold_mret_reg <= 1'b0;
          hold_wfi_reg <= 1'b0;
          hold_fencei_reg <= 1'b0;
          hold_csr_we_reg <= 1'b0;
          hold_seq_reg <= {SeqW{1'b0}};
          hold_pc_reg <= {XLen{1'b0}};
          hold_npos_reg <= {NposW{1'b0}};
          wait_reg <= 1'b0;
          wait_we_reg <= 1'b0;
          wait_rd_reg <= {RegW{1'b0}};
        end else if (kill_ctx || ev_commit) begin
          hold_pkt_reg <= 1'b0;
          hold_last_reg <= 1'b0;
          hold_we_reg <= {NSlot{1'b0}};
          hold_acc_we_reg <= 1'b0;
          hold_s3_reg <= 1'b0;
          wait_reg <= 1'b0;
        end else begin
          if (wb_any) begin
            hold_pkt_reg  <= 1'b1;
            hold_seq_reg  <= pkt_seq;
            hold_pc_reg   <= pkt_pc;
            hold_npos_reg <= pkt_npos;
            if (pkt_last) begin
              hold_last_reg <= 1'b1;
            end
            for (entry = 0; entry < NSlot; entry = entry + 1) begin
              if (port_wb_we[entry]) begin
                hold_we_reg[entry] <= 1'b1;
              end
            end
            if (s2_hit && wb_acc_we) begin
              hold_acc_we_reg <= 1'b1;
            end
            if (s3_hit) begin
              hold_s3_reg <= 1'b1;
              hold_next_pc_reg <= wb_next_pc;
              hold_mret_reg <= wb_mret;
              hold_wfi_reg <= wb_wfi;
              hold_fencei_reg <= wb_fencei;
              hold_csr_we_reg <= wb_csr_we;
            end
          end
          if (wait_new) begin
            wait_reg <= 1'b1;
            wait_rd_reg <= wb_wait_rd;
            wait_we_reg <= wb_wait_we;
          end else if (done_now) begin
            wait_reg <= 1'b0;
            if (wait_we_reg) begin
              hold_we_reg[LsPort] <= 1'b1;
            end
          end
        end
      end

      // held values, written only while their valid bit is being set
      integer held;

      always @(posedge clk) begin
        if (!kill_ctx && !ev_commit) begin
          for (held = 0; held < NSlot; held = held + 1) begin
            if (wb_any && port_wb_we[held]) begin
              hold_rd_reg[held]   <= port_wb_rd[held*RegW+:RegW];
              hold_data_reg[held] <= port_wb_data[held*XLen+:XLen];
            end
          end
          if (done_now && wait_we_reg) begin
            hold_rd_reg[LsPort]   <= wait_rd_reg;
            hold_data_reg[LsPort] <= ls_wb_rdata[ctx*XLen+:XLen];
          end
          if (s2_hit && wb_acc_we) begin
            hold_acc_reg <= wb_acc;
            hold_acc_data_reg <= wb_acc_data;
          end
          if (s3_hit) begin
            hold_csr_addr_reg  <= wb_csr_addr;
            hold_csr_wdata_reg <= wb_csr_wdata;
          end
        end
      end

      // divide destination, busy from issue until written
      wire div_cm = ev_commit && (cm_pkt_seq == div_seq_reg);
      wire div_killed = !div_committed_reg && !div_cm && (kill_ctx || (kill_young_any && younger(
          div_seq_reg, kill_seq
      )));
      wire div_issue = is_div_valid && (is_ctx[DivPort*CtxW+:CtxW] == Id) && !issue_killed;

      always @(posedge clk) begin
        if (!rst_n) begin
          div_valid_reg <= 1'b0;
          div_committed_reg <= 1'b0;
          div_rd_reg <= {RegW{1'b0}};
          div_seq_reg <= {SeqW{1'b0}};
        end else if (div_issue) begin
          div_valid_reg <= 1'b1;
          div_committed_reg <= 1'b0;
          div_rd_reg <= is_div_rd;
          div_seq_reg <= is_seq[DivPort*SeqW+:SeqW];
        end else if (div_write || div_killed) begin
          div_valid_reg <= 1'b0;
          div_committed_reg <= 1'b0;
        end else if (div_valid_reg && div_cm) begin
          div_committed_reg <= 1'b1;
        end
      end

      reg [NReg-1:0] busy_bits;
      integer bit_index;

      always @(*) begin
        for (bit_index = 0; bit_index < NReg; bit_index = bit_index + 1) begin
          busy_bits[bit_index] =
              (div_valid_reg && (div_rd_reg == bit_index[RegW-1:0]))
              || (wait_reg && wait_we_reg && (wait_rd_reg == bit_index[RegW-1:0]));
        end
        busy_bits[0] = 1'b0;
      end

      assign wb_busy[ctx*NReg+:NReg] = busy_bits;
      assign trap_busy[ctx] = hold_pkt_reg || wait_reg || csr_pend_any[ctx];

      // hold outputs
      for (slot = 0; slot < NSlot; slot = slot + 1) begin : g_hold
        assign hold_valid[ctx*NSlot+slot] = hold_we_reg[slot];
        assign hold_rd[(ctx*NSlot+slot)*RegW+:RegW] = hold_rd_reg[slot];
        assign hold_data[(ctx*NSlot+slot)*XLen+:XLen] = hold_data_reg[slot];
      end
      assign hold_seq[ctx*SeqW+:SeqW] = hold_seq_reg;
      assign hold_acc_valid[ctx] = hold_acc_we_reg;
      assign hold_acc[ctx*AccIdxW+:AccIdxW] = hold_acc_reg;
      assign hold_acc_data[ctx*AccW+:AccW] = hold_acc_data_reg;

      // lsu, scheduler and interrupt controller
      assign ls_wb_go[ctx] = wait_reg && !hold_req;
      assign cm_valid[ctx] = ev_commit;
      assign cm_seq[ctx*SeqW+:SeqW] = cm_pkt_seq;
      assign irq_ack[ctx] = ev_irq && !local_irq;
      assign irq_entry[ctx] = ev_irq;
      assign irq_hold[ctx] = hold_req || stopped_reg || wait_reg;
      assign halt_done[ctx] = ev_halt;
      assign wfi_sleep[ctx] = ev_commit && eff_wfi;
      assign ctx_pc[ctx*XLen+:XLen] = ctx_pc_reg;
      assign cnt_retire_pkt[ctx] = ev_commit;
      assign cnt_retire_ops[ctx*NposW+:NposW] = ev_commit ? cm_pkt_npos : {NposW{1'b0}};

      // retire probe
      assign rt_valid[ctx] = ev_commit || ev_trap || ev_irq;
      assign rt_pc[ctx*XLen+:XLen] = ev_irq ? ctx_pc_reg : cm_pkt_pc;
      assign rt_next_pc[ctx*XLen+:XLen] = ev_commit ? cm_next_pc : entry_vector;
      assign rt_trap[ctx] = ev_trap || ev_irq;
      assign rt_cause[ctx*CauseW+:CauseW] = trap_req_cause[ctx*CauseW+:CauseW];
      assign rt_tval[ctx*XLen+:XLen] = trap_req_tval[ctx*XLen+:XLen];
      assign rt_we[ctx*NSlot+:NSlot] = commit_we;
      assign rt_rd[ctx*NSlot*RegW+:NSlot*RegW] = port_rd;
      assign rt_wdata[ctx*NSlot*XLen+:NSlot*XLen] = port_data;
      assign rt_acc_we[ctx] = cm_acc_we;
      assign rt_acc[ctx*AccIdxW+:AccIdxW] = cm_acc;
      assign rt_acc_data[ctx*AccW+:AccW] = cm_acc_data;
      assign rt_irq[ctx] = ev_irq;
      assign rt_div_we[ctx] = div_write;
      assign rt_div_rd[ctx*RegW+:RegW] = res_rd[ctx*RegW+:RegW];
      assign rt_div_data[ctx*XLen+:XLen] = res_data[ctx*XLen+:XLen];
    end
  endgenerate

  // shared csr ports, the primary first and then the lowest context
  wire [NCtx-1:0] trap_req = trap_req_new | trap_pend_reg;
  wire [NCtx-1:0] csrw_req = csrw_req_new | csrw_pend_reg;
  wire [NCtx-1:0] mret_req = mret_req_new | mret_pend_reg;

  function automatic [NCtx-1:0] grant_one;
    input [NCtx-1:0] req;
    input [CtxW-1:0] prim;
    input prim_valid;
    integer index;
    reg found;
    begin
      grant_one = {NCtx{1'b0}};
      found = 1'b0;
      if (prim_valid && req[prim]) begin
        grant_one[prim] = 1'b1;
        found = 1'b1;
      end
      for (index = 0; index < NCtx; index = index + 1) begin
        if (!found && req[index]) begin
          grant_one[index] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  wire [NCtx-1:0] trap_grant = grant_one(trap_req, primary_ctx, primary_valid);
  wire [NCtx-1:0] csrw_grant = grant_one(csrw_req, primary_ctx, primary_valid);
  wire [NCtx-1:0] mret_grant = grant_one(mret_req, primary_ctx, primary_valid);

  integer sel;

  always @(*) begin
    trap_valid = 1'b0;
    trap_ctx = {CtxW{1'b0}};
    trap_cause = {CauseW{1'b0}};
    trap_epc = {XLen{1'b0}};
    trap_tval = {XLen{1'b0}};
    trap_irq_level = {PrioW{1'b0}};
    csr_we = 1'b0;
    csr_wctx = {CtxW{1'b0}};
    csr_waddr = {CsrNumW{1'b0}};
    csr_wdata = {XLen{1'b0}};
    mret_valid = 1'b0;
    mret_ctx = {CtxW{1'b0}};
    for (sel = 0; sel < NCtx; sel = sel + 1) begin
      if (trap_grant[sel]) begin
        trap_valid = 1'b1;
        trap_ctx   = sel[CtxW-1:0];
        if (trap_pend_reg[sel]) begin
          trap_cause = trap_pend_cause_reg[sel];
          trap_epc = trap_pend_epc_reg[sel];
          trap_tval = trap_pend_tval_reg[sel];
          trap_irq_level = trap_pend_level_reg[sel];
        end else begin
          trap_cause = trap_req_cause[sel*CauseW+:CauseW];
          trap_epc = trap_req_epc[sel*XLen+:XLen];
          trap_tval = trap_req_tval[sel*XLen+:XLen];
          trap_irq_level = trap_req_level[sel*PrioW+:PrioW];
        end
      end
      if (csrw_grant[sel]) begin
        csr_we = 1'b1;
        csr_wctx = sel[CtxW-1:0];
        csr_waddr = csrw_pend_reg[sel] ? csrw_pend_addr_reg[sel] : csrw_req_addr[sel*CsrNumW+:CsrNumW];
        csr_wdata = csrw_pend_reg[sel] ? csrw_pend_data_reg[sel] : csrw_req_data[sel*XLen+:XLen];
      end
      if (mret_grant[sel]) begin
        mret_valid = 1'b1;
        mret_ctx   = sel[CtxW-1:0];
      end
    end
  end

  // requests that lose wait in their context's pending registers
  always @(posedge clk) begin
    if (!rst_n) begin
      trap_pend_reg <= {NCtx{1'b0}};
      csrw_pend_reg <= {NCtx{1'b0}};
      mret_pend_reg <= {NCtx{1'b0}};
    end else begin
      trap_pend_reg <= trap_req & ~trap_grant;
      csrw_pend_reg <= csrw_req & ~csrw_grant;
      mret_pend_reg <= mret_req & ~mret_grant;
    end
  end

  integer queued;

  always @(posedge clk) begin
    for (queued = 0; queued < NCtx; queued = queued + 1) begin
      if (trap_req_new[queued] && !trap_pend_reg[queued]) begin
        trap_pend_cause_reg[queued] <= trap_req_cause[queued*CauseW+:CauseW];
        trap_pend_epc_reg[queued]   <= trap_req_epc[queued*XLen+:XLen];
        trap_pend_tval_reg[queued]  <= trap_req_tval[queued*XLen+:XLen];
        trap_pend_level_reg[queued] <= trap_req_level[queued*PrioW+:PrioW];
      end
      if (csrw_req_new[queued] && !csrw_pend_reg[queued]) begin
        csrw_pend_addr_reg[queued] <= csrw_req_addr[queued*CsrNumW+:CsrNumW];
        csrw_pend_data_reg[queued] <= csrw_req_data[queued*XLen+:XLen];
      end
    end
  end

endmodule
