`include "dkd_defs.vh"

module dkd_sched (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [           `DKD_XLEN-1:0] boot_addr,
    input  wire                            boot_run,
    input  wire                            csr_primary_we,
    input  wire [          `DKD_CTX_W-1:0] csr_primary_wdata,
    input  wire                            apb_primary_we,
    input  wire [          `DKD_CTX_W-1:0] apb_primary_wdata,
    input  wire [           `DKD_NCTX-1:0] dbg_halt_req,
    input  wire [           `DKD_NCTX-1:0] dbg_resume,
    input  wire [           `DKD_NCTX-1:0] dbg_pc_we,
    input  wire [           `DKD_XLEN-1:0] dbg_pc_wdata,
    input  wire [           `DKD_NCTX-1:0] halt_done,
    input  wire [           `DKD_NCTX-1:0] wfi_sleep,
    input  wire [           `DKD_NCTX-1:0] irq_pending_any,
    input  wire [ `DKD_NCTX*`DKD_XLEN-1:0] ctx_pc,
    output wire [`DKD_NCTX*`DKD_CST_W-1:0] ctx_state,
    output wire [           `DKD_NCTX-1:0] ctx_fetch_en,
    output wire [           `DKD_NCTX-1:0] ctx_issue_en,
    output wire [          `DKD_CTX_W-1:0] primary_ctx,
    output wire                            primary_valid,
    output wire [           `DKD_NCTX-1:0] sched_start_valid,
    output wire [ `DKD_NCTX*`DKD_XLEN-1:0] sched_start_pc,
    output wire [`DKD_NCTX*`DKD_TID_W-1:0] ctx_tid,
    output wire [           `DKD_NCTX-1:0] halt_req,
    output wire [           `DKD_NCTX-1:0] wake,
    output wire [           `DKD_NCTX-1:0] loc_sched
);

  localparam integer NCtx = `DKD_NCTX;
  localparam integer XLen = `DKD_XLEN;
  localparam integer StW = `DKD_CST_W;
  localparam integer TidW = `DKD_TID_W;
  localparam [TidW-1:0] BootTid = 8'd1;

  // primary select, a csr write wins over apb in the same cycle
  reg [`DKD_CTX_W-1:0] primary_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      primary_reg <= {`DKD_CTX_W{1'b0}};
    end else if (csr_primary_we) begin
      primary_reg <= csr_primary_wdata;
    end else if (apb_primary_we) begin
      primary_reg <= apb_primary_wdata;
    end
  end

  assign primary_ctx   = primary_reg;
  assign primary_valid = ctx_state[primary_reg*StW+:StW] == `DKD_CST_RUN;

  // per-context state
  genvar c;
  generate
    for (c = 0; c < NCtx; c = c + 1) begin : g_ctx
      reg [StW-1:0] state_reg;
      reg [StW-1:0] state_next;
      reg start_reg;
      reg [XLen-1:0] start_pc_reg;
      reg pc_set_reg;
      reg [XLen-1:0] pc_reg;
      reg [TidW-1:0] tid_reg;

      wire running = state_reg == `DKD_CST_RUN;
      wire waiting = state_reg == `DKD_CST_WFI;
      wire halted = state_reg == `DKD_CST_HALT;
      wire resume = halted & dbg_resume[c];
      wire [XLen-1:0] resume_pc = pc_set_reg ? pc_reg : ctx_pc[c*XLen+:XLen];

      always @(*) begin
        state_next = state_reg;
        case (state_reg)
          `DKD_CST_RUN: begin
            if (halt_done[c]) begin
              state_next = `DKD_CST_HALT;
            end else if (wfi_sleep[c]) begin
              state_next = `DKD_CST_WFI;
            end
          end
          `DKD_CST_WFI: begin
            if (halt_done[c]) begin
              state_next = `DKD_CST_HALT;
            end else if (irq_pending_any[c]) begin
              state_next = `DKD_CST_RUN;
            end
          end
          `DKD_CST_HALT: begin
            if (dbg_resume[c]) begin
              state_next = `DKD_CST_RUN;
            end
          end
          // a free context has nothing in flight, so debug halts it at once and can start it
          `DKD_CST_FREE: begin
            if (dbg_halt_req[c]) begin
              state_next = `DKD_CST_HALT;
            end
          end
          default: ;
        endcase
      end

      // context 0 boots at boot_addr, running or halted
      always @(posedge clk) begin
        if (!rst_n) begin
          if (c == 0) begin
            state_reg    <= boot_run ? `DKD_CST_RUN : `DKD_CST_HALT;
            start_reg    <= boot_run;
            start_pc_reg <= boot_addr;
            pc_set_reg   <= ~boot_run;
            pc_reg       <= boot_addr;
            tid_reg      <= BootTid;
          end else begin
            state_reg    <= `DKD_CST_FREE;
            start_reg    <= 1'b0;
            start_pc_reg <= {XLen{1'b0}};
            pc_set_reg   <= 1'b0;
            pc_reg       <= {XLen{1'b0}};
            tid_reg      <= {TidW{1'b0}};
          end
        end else begin
          state_reg <= state_next;
          start_reg <= resume;
          if (resume) begin
            start_pc_reg <= resume_pc;
            pc_set_reg   <= 1'b0;
          end else if (halted & dbg_pc_we[c]) begin
            pc_set_reg <= 1'b1;
            pc_reg     <= dbg_pc_wdata;
          end
        end
      end

      assign ctx_state[c*StW+:StW] = state_reg;
      assign ctx_fetch_en[c] = running;
      assign ctx_issue_en[c] = running;
      assign sched_start_valid[c] = start_reg;
      assign sched_start_pc[c*XLen+:XLen] = start_pc_reg;
      assign ctx_tid[c*TidW+:TidW] = tid_reg;
      assign halt_req[c] = dbg_halt_req[c] & (running | waiting);
      assign wake[c] = waiting & irq_pending_any[c] & ~halt_done[c];

      // no scheduler interrupt source until create and join exist
      assign loc_sched[c] = 1'b0;
    end
  endgenerate

endmodule
