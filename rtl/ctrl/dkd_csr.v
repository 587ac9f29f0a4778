`include "dkd_defs.vh"

module dkd_csr (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [           `DKD_CTX_W-1:0] rd_ctx,
    input  wire [                     11:0] rd_addr,
    input  wire [                      1:0] rd_priv,
    input  wire                             rd_write,
    output reg  [            `DKD_XLEN-1:0] rd_data,
    output reg                              rd_illegal,
    input  wire                             we,
    input  wire [           `DKD_CTX_W-1:0] wctx,
    input  wire [                     11:0] waddr,
    input  wire [            `DKD_XLEN-1:0] wdata,
    input  wire                             trap_valid,
    input  wire [           `DKD_CTX_W-1:0] trap_ctx,
    input  wire [         `DKD_CAUSE_W-1:0] trap_cause,
    // packet addresses, the low four bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            `DKD_XLEN-1:0] trap_epc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            `DKD_XLEN-1:0] trap_tval,
    input  wire [          `DKD_PRIO_W-1:0] trap_irq_level,
    output wire [            `DKD_XLEN-1:0] vector,
    input  wire                             mret_valid,
    input  wire [           `DKD_CTX_W-1:0] mret_ctx,
    input  wire [            `DKD_NCTX-1:0] thread_start,
    input  wire [`DKD_NCTX*`DKD_PRIO_W-1:0] thread_prio,
    input  wire [            `DKD_NCTX-1:0] thread_mmode,
    input  wire [            `DKD_NCTX-1:0] cnt_retire_pkt,
    input  wire [            `DKD_NCTX-1:0] irq_req,
    input  wire [            `DKD_NCTX-1:0] loc_sched,
    input  wire [            `DKD_NCTX-1:0] loc_buserr,
    input  wire [           `DKD_CTX_W-1:0] primary_ctx,
    input  wire [ `DKD_NCTX*`DKD_TID_W-1:0] ctx_tid,
    output wire [  `DKD_NCTX*`DKD_XLEN-1:0] mepc,
    output wire [  `DKD_NCTX*`DKD_XLEN-1:0] mtvec,
    output wire [            `DKD_NCTX-1:0] mstatus_mie,
    output wire [  `DKD_NCTX*`DKD_XLEN-1:0] mie,
    output wire [          `DKD_NCTX*2-1:0] priv,
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] prio,
    output wire [`DKD_NCTX*`DKD_PRIO_W-1:0] ctx_level,
    output wire [            `DKD_NCTX-1:0] ctx_irq_en,
    output wire                             csr_primary_we,
    output wire [           `DKD_CTX_W-1:0] csr_primary_wdata
);

  localparam integer NCtx = `DKD_NCTX;
  localparam integer XLen = `DKD_XLEN;
  localparam integer CntW = 2 * XLen;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer LevelW = 2 * PrioW;
  localparam integer TidW = `DKD_TID_W;
  localparam integer CodeW = 7;
  localparam integer VecShift = `DKD_VEC_SHIFT;

  // legality of the ex2 access
  reg known;
  reg user_ok;

  always @(*) begin
    known   = 1'b0;
    user_ok = 1'b0;
    case (rd_addr)
      `DKD_CSR_MSTATUS, `DKD_CSR_MISA, `DKD_CSR_MIE, `DKD_CSR_MTVEC, `DKD_CSR_MSCRATCH,
          `DKD_CSR_MEPC, `DKD_CSR_MCAUSE, `DKD_CSR_MTVAL, `DKD_CSR_MIP, `DKD_CSR_MCYCLE,
          `DKD_CSR_MCYCLEH, `DKD_CSR_MINSTRET, `DKD_CSR_MINSTRETH, `DKD_CSR_MHARTID,
          `DKD_CSR_PRIO, `DKD_CSR_PRIMARY, `DKD_CSR_LEVEL, `DKD_CSR_TID: begin
        known = 1'b1;
      end
      `DKD_CSR_CYCLE, `DKD_CSR_CYCLEH, `DKD_CSR_INSTRET, `DKD_CSR_INSTRETH: begin
        known   = 1'b1;
        user_ok = 1'b1;
      end
      default: ;
    endcase
  end

  wire read_only = (rd_addr[11:10] == 2'b11) | (rd_addr == `DKD_CSR_MISA) | (rd_addr == `DKD_CSR_MIP);
  wire user_mode = rd_priv != `DKD_PRIV_M;

  always @(*) begin
    rd_illegal = ~known | (user_mode & ~user_ok) | (rd_write & read_only);
  end

  // per-context registers
  wire [  NCtx*XLen-1:0] status_all;
  wire [  NCtx*XLen-1:0] mie_all;
  wire [  NCtx*XLen-1:0] mtvec_all;
  wire [  NCtx*XLen-1:0] scratch_all;
  wire [  NCtx*XLen-1:0] mepc_all;
  wire [  NCtx*XLen-1:0] cause_all;
  wire [  NCtx*XLen-1:0] tval_all;
  wire [  NCtx*XLen-1:0] mip_all;
  wire [  NCtx*CntW-1:0] cycle_all;
  wire [  NCtx*CntW-1:0] instret_all;
  wire [ NCtx*PrioW-1:0] prio_all;
  wire [NCtx*LevelW-1:0] level_all;

  genvar c;
  generate
    for (c = 0; c < NCtx; c = c + 1) begin : g_ctx
      reg m_mode_reg;
      reg status_mie_reg;
      reg status_mpie_reg;
      reg status_mpp_reg;
      reg ie_ext_reg;
      reg ie_sched_reg;
      reg ie_buserr_reg;
      reg [XLen-1:4] mtvec_base_reg;
      reg mtvec_mode_reg;
      reg [XLen-1:0] scratch_reg;
      reg [XLen-1:4] mepc_reg;
      reg [XLen-1:0] cause_reg;
      reg [XLen-1:0] tval_reg;
      reg [CntW-1:0] cycle_reg;
      reg [CntW-1:0] instret_reg;
      reg [PrioW-1:0] prio_reg;
      reg [LevelW-1:0] level_reg;

      wire write_here = we & (wctx == c);
      wire trap_here = trap_valid & (trap_ctx == c);
      wire mret_here = mret_valid & (mret_ctx == c);
      wire start_here = thread_start[c];
      wire trap_irq = trap_cause[XLen-1];

      // a csr write commits ahead of a trap or mret of the same cycle
      wire write_status = write_here & (waddr == `DKD_CSR_MSTATUS);
      wire write_level = write_here & (waddr == `DKD_CSR_LEVEL);
      wire status_mie_now = write_status ? wdata[`DKD_MSTATUS_MIE] : status_mie_reg;
      wire status_mpie_now = write_status ? wdata[`DKD_MSTATUS_MPIE] : status_mpie_reg;
      wire status_mpp_now = write_status ? (wdata[`DKD_MSTATUS_MPP] == `DKD_PRIV_M) : status_mpp_reg;
      wire [LevelW-1:0] level_now = write_level ? wdata[LevelW-1:0] : level_reg;

      // status, privilege and level, a started thread takes its creator's privilege
      always @(posedge clk) begin
        if (!rst_n) begin
          m_mode_reg      <= 1'b1;
          status_mie_reg  <= 1'b0;
          status_mpie_reg <= 1'b0;
          status_mpp_reg  <= 1'b0;
          level_reg       <= {LevelW{1'b0}};
        end else if (start_here) begin
          m_mode_reg      <= thread_mmode[c];
          status_mie_reg  <= 1'b0;
          status_mpie_reg <= 1'b0;
          status_mpp_reg  <= 1'b0;
          level_reg       <= {LevelW{1'b0}};
        end else if (trap_here) begin
          m_mode_reg      <= 1'b1;
          status_mie_reg  <= 1'b0;
          status_mpie_reg <= status_mie_now;
          status_mpp_reg  <= m_mode_reg;
          if (trap_irq) begin
            level_reg <= {level_now[PrioW-1:0], trap_irq_level};
          end else begin
            level_reg <= level_now;
          end
        end else if (mret_here) begin
          m_mode_reg      <= status_mpp_now;
          status_mie_reg  <= status_mpie_now;
          status_mpie_reg <= 1'b1;
          status_mpp_reg  <= 1'b0;
          level_reg       <= {level_now[LevelW-1:PrioW], level_now[LevelW-1:PrioW]};
        end else begin
          status_mie_reg  <= status_mie_now;
          status_mpie_reg <= status_mpie_now;
          status_mpp_reg  <= status_mpp_now;
          level_reg       <= level_now;
        end
      end

      // trap registers
      always @(posedge clk) begin
        if (!rst_n) begin
          mepc_reg  <= {(XLen - 4) {1'b0}};
          cause_reg <= {XLen{1'b0}};
          tval_reg  <= {XLen{1'b0}};
        end else if (trap_here) begin
          mepc_reg  <= trap_epc[XLen-1:4];
          cause_reg <= trap_cause;
          tval_reg  <= trap_tval;
        end else if (write_here) begin
          case (waddr)
            `DKD_CSR_MEPC:   mepc_reg <= wdata[XLen-1:4];
            `DKD_CSR_MCAUSE: cause_reg <= wdata;
            `DKD_CSR_MTVAL:  tval_reg <= wdata;
            default:         ;
          endcase
        end
      end

      // plain read-write registers
      always @(posedge clk) begin
        if (!rst_n) begin
          ie_ext_reg     <= 1'b0;
          ie_sched_reg   <= 1'b0;
          ie_buserr_reg  <= 1'b0;
          mtvec_base_reg <= {(XLen - 4) {1'b0}};
          mtvec_mode_reg <= 1'b0;
          scratch_reg    <= {XLen{1'b0}};
          prio_reg       <= {PrioW{1'b0}};
        end else if (start_here) begin
          prio_reg <= thread_prio[c*PrioW+:PrioW];
        end else if (write_here) begin
          case (waddr)
            `DKD_CSR_MIE: begin
              ie_ext_reg    <= wdata[`DKD_MIE_MEIE];
              ie_sched_reg  <= wdata[`DKD_MIE_SCHED];
              ie_buserr_reg <= wdata[`DKD_MIE_BUSERR];
            end
            `DKD_CSR_MTVEC: begin
              mtvec_base_reg <= wdata[XLen-1:4];
              mtvec_mode_reg <= wdata[1:0] == 2'b01;
            end
            `DKD_CSR_MSCRATCH: scratch_reg <= wdata;
            `DKD_CSR_PRIO:     prio_reg <= wdata[PrioW-1:0];
            default:           ;
          endcase
        end
      end

      // counters, a write replaces the count of that cycle
      always @(posedge clk) begin
        if (!rst_n) begin
          cycle_reg   <= {CntW{1'b0}};
          instret_reg <= {CntW{1'b0}};
        end else begin
          if (write_here & (waddr == `DKD_CSR_MCYCLE)) begin
            cycle_reg[XLen-1:0] <= wdata;
          end else if (write_here & (waddr == `DKD_CSR_MCYCLEH)) begin
            cycle_reg[CntW-1:XLen] <= wdata;
          end else begin
            cycle_reg <= cycle_reg + {{(CntW - 1) {1'b0}}, 1'b1};
          end
          if (write_here & (waddr == `DKD_CSR_MINSTRET)) begin
            instret_reg[XLen-1:0] <= wdata;
          end else if (write_here & (waddr == `DKD_CSR_MINSTRETH)) begin
            instret_reg[CntW-1:XLen] <= wdata;
          end else if (cnt_retire_pkt[c]) begin
            instret_reg <= instret_reg + {{(CntW - 1) {1'b0}}, 1'b1};
          end
        end
      end

      // read views
      wire [1:0] mpp_field = status_mpp_reg ? `DKD_PRIV_M : `DKD_PRIV_U;
      reg [XLen-1:0] status_word;
      reg [XLen-1:0] mie_word;
      reg [XLen-1:0] mip_word;

      always @(*) begin
        status_word = {XLen{1'b0}};
        status_word[`DKD_MSTATUS_MIE] = status_mie_reg;
        status_word[`DKD_MSTATUS_MPIE] = status_mpie_reg;
        status_word[`DKD_MSTATUS_MPP] = mpp_field;
        mie_word = {XLen{1'b0}};
        mie_word[`DKD_MIE_MEIE] = ie_ext_reg;
        mie_word[`DKD_MIE_SCHED] = ie_sched_reg;
        mie_word[`DKD_MIE_BUSERR] = ie_buserr_reg;
        mip_word = {XLen{1'b0}};
        mip_word[`DKD_MIE_MEIE] = irq_req[c];
        mip_word[`DKD_MIE_SCHED] = loc_sched[c];
        mip_word[`DKD_MIE_BUSERR] = loc_buserr[c];
      end

      assign status_all[c*XLen+:XLen] = status_word;
      assign mie_all[c*XLen+:XLen] = mie_word;
      assign mtvec_all[c*XLen+:XLen] = {mtvec_base_reg, 3'b000, mtvec_mode_reg};
      assign scratch_all[c*XLen+:XLen] = scratch_reg;
      assign mepc_all[c*XLen+:XLen] = {mepc_reg, 4'b0000};
      assign cause_all[c*XLen+:XLen] = cause_reg;
      assign tval_all[c*XLen+:XLen] = tval_reg;
      assign mip_all[c*XLen+:XLen] = mip_word;
      assign cycle_all[c*CntW+:CntW] = cycle_reg;
      assign instret_all[c*CntW+:CntW] = instret_reg;
      assign prio_all[c*PrioW+:PrioW] = prio_reg;
      assign level_all[c*LevelW+:LevelW] = level_reg;

      // per-context outputs
      assign mepc[c*XLen+:XLen] = {mepc_reg, 4'b0000};
      assign mtvec[c*XLen+:XLen] = {mtvec_base_reg, 3'b000, mtvec_mode_reg};
      assign mstatus_mie[c] = status_mie_reg;
      assign mie[c*XLen+:XLen] = mie_word;
      assign priv[c*2+:2] = m_mode_reg ? `DKD_PRIV_M : `DKD_PRIV_U;
      assign prio[c*PrioW+:PrioW] = prio_reg;
      assign ctx_level[c*PrioW+:PrioW] = level_reg[PrioW-1:0];

      // the trap unit applies mie and mstatus itself, so the controller presents every request
      // and mip shows it whatever the enables
      assign ctx_irq_en[c] = 1'b1;
    end
  endgenerate

  // ex2 read
  wire [CntW-1:0] rd_cycle = cycle_all[rd_ctx*CntW+:CntW];
  wire [CntW-1:0] rd_instret = instret_all[rd_ctx*CntW+:CntW];

  always @(*) begin
    case (rd_addr)
      `DKD_CSR_MSTATUS: rd_data = status_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MISA: rd_data = `DKD_MISA_VALUE;
      `DKD_CSR_MIE: rd_data = mie_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MTVEC: rd_data = mtvec_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MSCRATCH: rd_data = scratch_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MEPC: rd_data = mepc_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MCAUSE: rd_data = cause_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MTVAL: rd_data = tval_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MIP: rd_data = mip_all[rd_ctx*XLen+:XLen];
      `DKD_CSR_MCYCLE, `DKD_CSR_CYCLE: rd_data = rd_cycle[XLen-1:0];
      `DKD_CSR_MCYCLEH, `DKD_CSR_CYCLEH: rd_data = rd_cycle[CntW-1:XLen];
      `DKD_CSR_MINSTRET, `DKD_CSR_INSTRET: rd_data = rd_instret[XLen-1:0];
      `DKD_CSR_MINSTRETH, `DKD_CSR_INSTRETH: rd_data = rd_instret[CntW-1:XLen];
      `DKD_CSR_MHARTID: rd_data = {{(XLen - `DKD_CTX_W) {1'b0}}, rd_ctx};
      `DKD_CSR_PRIO: rd_data = {{(XLen - PrioW) {1'b0}}, prio_all[rd_ctx*PrioW+:PrioW]};
      `DKD_CSR_PRIMARY: rd_data = {{(XLen - `DKD_CTX_W) {1'b0}}, primary_ctx};
      `DKD_CSR_LEVEL: rd_data = {{(XLen - LevelW) {1'b0}}, level_all[rd_ctx*LevelW+:LevelW]};
      `DKD_CSR_TID: rd_data = {{(XLen - TidW) {1'b0}}, ctx_tid[rd_ctx*TidW+:TidW]};
      default: rd_data = {XLen{1'b0}};
    endcase
  end

  // trap vector, interrupts are spread by code in vectored mode
  wire [XLen-1:0] vec_base = mtvec_all[trap_ctx*XLen+:XLen] & ~{{(XLen - 4) {1'b0}}, 4'hF};
  wire vec_mode = mtvec_all[trap_ctx*XLen];
  wire [XLen-1:0] vec_offset = {
    {(XLen - CodeW - VecShift) {1'b0}}, trap_cause[CodeW-1:0], {VecShift{1'b0}}
  };

  assign vector = (vec_mode & trap_cause[XLen-1]) ? (vec_base + vec_offset) : vec_base;

  // primary select write to the scheduler
  assign csr_primary_we = we & (waddr == `DKD_CSR_PRIMARY);
  assign csr_primary_wdata = wdata[`DKD_CTX_W-1:0];

endmodule
