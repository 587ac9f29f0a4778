module dkd_mpu_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        m_mode,
    input logic        we,
    input logic [ 4:0] windex,
    input logic [15:0] enable_reg,
    input logic [15:0] lock_reg,
    input logic [31:0] rdata,
    input logic [ 4:0] rindex,
    input logic        fetch_fault,
    input logic        load_fault,
    input logic        store_fault
);

  // a locked region keeps both words until reset
  a_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n) we && lock_reg[windex[3:0]] |=> $stable(
      lock_reg
  ));
  for (genvar n = 0; n < 16; n++) begin : g_region
    a_lock_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) lock_reg[n] |=> lock_reg[n]);
  end
  a_locked_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      we && lock_reg[windex[3:0]] && (rindex == windex) |=> $stable(rdata) || !$stable(rindex));

  // with no region in force, u mode reaches nothing and m mode everything
  a_user_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_mode && (enable_reg == 16'd0) |-> fetch_fault && load_fault && store_fault);
  a_machine_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mode && ((enable_reg & lock_reg) == 16'd0) |-> !fetch_fault && !load_fault && !store_fault);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({fetch_fault, load_fault, store_fault}));

endmodule

bind dkd_mpu dkd_mpu_chk u_mpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .m_mode     (m_mode),
    .we         (we),
    .windex     (windex),
    .enable_reg (enable_reg),
    .lock_reg   (lock_reg),
    .rdata      (rdata),
    .rindex     (rindex),
    .fetch_fault(fetch_fault),
    .load_fault (load_fault),
    .store_fault(store_fault)
);
