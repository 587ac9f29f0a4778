`include "dkd_defs.vh"

module dkd_debug_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] halted,
    input logic [ 3:0] ready,
    input logic [ 3:0] halt_write,
    input logic [ 3:0] resume_write,
    input logic [ 3:0] dbg_halt_req,
    input logic [ 3:0] dbg_resume,
    input logic [ 3:0] dbg_step,
    input logic [ 3:0] dbg_pc_we,
    input logic [ 3:0] halt_event,
    input logic [11:0] halt_code,
    input logic        rb_apb,
    input logic        rb_long,
    input logic [ 2:0] op_reg,
    input logic        long_done,
    input logic [31:0] long_rdata,
    input logic        item_valid,
    input logic        item_write,
    input logic [ 1:0] item_ctx,
    input logic        tcm_req,
    input logic        tcm_gnt,
    input logic        tcm_done,
    input logic [14:0] tcm_addr,
    input logic        tcm_we,
    input logic        bus_req,
    input logic        bus_accept,
    input logic [31:0] bus_addr,
    input logic        bus_done
);

  localparam logic [2:0] OpIdle = 3'd0;
  localparam logic [2:0] OpTcmData = 3'd4;
  localparam logic [2:0] OpDone = 3'd7;
  localparam logic [2:0] OpBusWait = 3'd6;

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

    // resume, step and pc writes only reach a halted context
    a_resume_halted :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_resume[c] |-> $past(
        halted[c] && resume_write[c]
    ));
    a_step_resume :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_step[c] |-> dbg_resume[c]);
    a_pc_halted :
    assert property (@(posedge clk) disable iff (!rst_n) dbg_pc_we[c] |-> $past(halted[c]));
  end

  // items reach only a halted and quiet context, a write follows its read
  a_item_ready :
  assert property (@(posedge clk) disable iff (!rst_n) item_write |-> ready[item_ctx]);
  a_item_halted :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> halted[item_ctx]);
  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n) item_write |-> $past(
      item_valid && !item_write
  ));

  // long accesses start from apb and only when idle, and answer once
  a_long_apb :
  assert property (@(posedge clk) disable iff (!rst_n) rb_long |-> rb_apb);
  a_long_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rb_long |-> op_reg == OpIdle);
  a_long_once :
  assert property (@(posedge clk) disable iff (!rst_n) long_done |=> !long_done);
  a_long_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !long_done |-> long_rdata == 32'd0);

  // memory requests are held stable until taken
  a_tcm_held :
  assert property (@(posedge clk) disable iff (!rst_n) tcm_req && !tcm_gnt |=> tcm_req && $stable(
      tcm_addr
  ) && $stable(
      tcm_we
  ));
  // a tcm word answers only once it is read or written
  a_tcm_done :
  assert property (@(posedge clk) disable iff (!rst_n) tcm_done |-> op_reg == OpTcmData);
  a_tcm_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_reg == OpTcmData && !tcm_done |=> op_reg == OpTcmData);
  a_tcm_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_reg == OpTcmData && tcm_done |=> op_reg == OpDone);
  a_bus_held :
  assert property (@(posedge clk) disable iff (!rst_n) bus_req && !bus_accept |=> bus_req && $stable(
      bus_addr
  ));
  a_bus_done :
  assert property (@(posedge clk) disable iff (!rst_n) bus_done |-> op_reg == OpBusWait);
  a_bus_single :
  assert property (@(posedge clk) disable iff (!rst_n) bus_accept |-> bus_req);

  function automatic logic halted_by(input logic [3:0] event_bits, input logic [11:0] codes,
                                     input logic [2:0] cause);
    halted_by = 1'b0;
    for (int c = 0; c < 4; c++) if (event_bits[c] && codes[c*3+:3] == cause) halted_by = 1'b1;
  endfunction

  c_watch_halt :
  cover property (@(posedge clk) disable iff (!rst_n)
      halted_by(halt_event, halt_code, 3'(`DKD_DBG_CAUSE_WP)));
  c_step :
  cover property (@(posedge clk) disable iff (!rst_n) dbg_step != 4'b0000);

endmodule

bind dkd_debug dkd_debug_chk u_debug_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .halted      (halted),
    .ready       (ready),
    .halt_write  (halt_write),
    .resume_write(resume_write),
    .dbg_halt_req(dbg_halt_req),
    .dbg_resume  (dbg_resume),
    .dbg_step    (dbg_step),
    .dbg_pc_we   (dbg_pc_we),
    .halt_event  (halt_event),
    .halt_code   (halt_code),
    .rb_apb      (rb_apb),
    .rb_long     (rb_long),
    .op_reg      (op_reg),
    .long_done   (long_done),
    .long_rdata  (long_rdata),
    .item_valid  (item_valid),
    .item_write  (item_write),
    .item_ctx    (item_ctx),
    .tcm_req     (tcm_req),
    .tcm_gnt     (tcm_gnt),
    .tcm_done    (tcm_done),
    .tcm_addr    (tcm_addr),
    .tcm_we      (tcm_we),
    .bus_req     (bus_req),
    .bus_accept  (bus_accept),
    .bus_addr    (bus_addr),
    .bus_done    (bus_done)
);
