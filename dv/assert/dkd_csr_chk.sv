module dkd_csr_chk #(
    parameter int NCTX = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [       11:0] rd_addr,
    input logic [        1:0] rd_priv,
    input logic               rd_illegal,
    input logic               we,
    input logic               trap_valid,
    input logic [        1:0] trap_ctx,
    // only the alignment bits of the vector and mepc are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [       31:0] vector,
    input logic               mret_valid,
    input logic [        1:0] mret_ctx,
    input logic [NCTX*32-1:0] mepc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [   NCTX-1:0] mstatus_mie,
    input logic [ NCTX*2-1:0] priv,
    input logic               csr_primary_we,
    input logic               dbg_we
);

  localparam logic [1:0] PrivM = 2'b11;
  localparam logic [1:0] PrivU = 2'b00;

  // one trap or return per context and cycle
  a_trap_mret :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trap_valid && mret_valid && trap_ctx == mret_ctx));
  a_vector_align :
  assert property (@(posedge clk) disable iff (!rst_n) vector[3:0] == 4'd0);
  a_primary_we :
  assert property (@(posedge clk) disable iff (!rst_n) csr_primary_we |-> we || dbg_we);

  // the mpu numbers are m-mode read-write, and u mode reaches only the counter shadows
  a_mpu_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_priv == PrivM && rd_addr >= 12'h7D0 && rd_addr <= 12'h7EF |-> !rd_illegal);
  a_user_illegal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_priv == PrivU && rd_addr[11:8] != 4'hC |-> rd_illegal);

  // trap entry lands in m mode with interrupts off
  a_trap_entry :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid |=> priv[$past(
      trap_ctx
  )*2+:2] == PrivM && !mstatus_mie[$past(
      trap_ctx
  )]);

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_priv_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        priv[c*2+:2] == PrivM || priv[c*2+:2] == PrivU);
    a_mepc_align :
    assert property (@(posedge clk) disable iff (!rst_n) mepc[c*32+:4] == 4'd0);
  end

endmodule

bind dkd_csr dkd_csr_chk #(
    .NCTX(NCtx)
) u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_addr(rd_addr),
    .rd_priv(rd_priv),
    .rd_illegal(rd_illegal),
    .we(we),
    .trap_valid(trap_valid),
    .trap_ctx(trap_ctx),
    .vector(vector),
    .mret_valid(mret_valid),
    .mret_ctx(mret_ctx),
    .mepc(mepc),
    .mstatus_mie(mstatus_mie),
    .priv(priv),
    .csr_primary_we(csr_primary_we),
    .dbg_we(dbg_we)
);
