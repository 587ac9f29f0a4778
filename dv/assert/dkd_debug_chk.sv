module dkd_debug_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] halted,
    input logic [3:0] halt_write,
    input logic [3:0] resume_write,
    input logic [3:0] dbg_halt_req,
    input logic [3:0] dbg_resume,
    input logic [3:0] dbg_pc_we
);

  for (genvar c = 0; c < 4; c++) begin : g_ctx
    // a halt request is held until the context is halted or the request is withdrawn
    a_halt_held :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $fell(
        dbg_halt_req[c]
    ) |-> $past(
        halted[c] || resume_write[c]
    ));
    a_halt_set :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $rose(
        dbg_halt_req[c]
    ) |-> $past(
        halt_write[c]
    ));

    // resume and pc writes only reach a halted context
    a_resume_halted :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_resume[c] |-> $past(
        halted[c] && resume_write[c]
    ));
    a_pc_halted :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_pc_we[c] |-> $past(halted[c]));
  end

endmodule

bind dkd_debug dkd_debug_chk u_debug_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .halted      (halted),
    .halt_write  (halt_write),
    .resume_write(resume_write),
    .dbg_halt_req(dbg_halt_req),
    .dbg_resume  (dbg_resume),
    .dbg_pc_we   (dbg_pc_we)
);
