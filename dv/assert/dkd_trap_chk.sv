`include "dkd_defs.vh"

module dkd_trap_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic [           `DKD_NSLOT-1:0] wb_valid,
    input logic [`DKD_NSLOT*`DKD_CTX_W-1:0] wb_ctx,
    input logic [           `DKD_NSLOT-1:0] is_valid,
    input logic [`DKD_NSLOT*`DKD_CTX_W-1:0] is_ctx,
    input logic [`DKD_NSLOT*`DKD_SEQ_W-1:0] is_seq,
    input logic [           `DKD_NSLOT-1:0] is_first,
    input logic [`DKD_NSLOT*`DKD_SEQ_W-1:0] wb_seq,
    input logic [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_pc,
    input logic [            `DKD_NCTX-1:0] fl_kill_all,
    input logic [            `DKD_NCTX-1:0] fl_kill_young,
    input logic [ `DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    input logic [            `DKD_NCTX-1:0] trap_req_new,
    input logic [            `DKD_NCTX-1:0] trap_pend_reg,
    input logic [            `DKD_NCTX-1:0] csrw_req_new,
    input logic [            `DKD_NCTX-1:0] csrw_pend_reg,
    input logic [            `DKD_NCTX-1:0] mret_req_new,
    input logic [            `DKD_NCTX-1:0] mret_pend_reg,
    input logic [            `DKD_NCTX-1:0] res_valid,
    input logic [            `DKD_NCTX-1:0] res_ack,
    input logic [            `DKD_NCTX-1:0] ls_wb_done,
    input logic [            `DKD_NCTX-1:0] ls_wb_fault,
    input logic [            `DKD_NCTX-1:0] cm_valid,
    input logic [            `DKD_NCTX-1:0] halt_done,
    input logic [            `DKD_NCTX-1:0] wfi_sleep,
    input logic [            `DKD_NCTX-1:0] irq_ack,
    input logic [            `DKD_NCTX-1:0] rt_irq
);

  localparam int NSlot = `DKD_NSLOT;
  localparam int NCtx = `DKD_NCTX;
  localparam int XLen = `DKD_XLEN;
  localparam int SeqW = `DKD_SEQ_W;
  localparam int MaxPend = NCtx;
  localparam int IssueToWb = 4;
  localparam int Flight = 8;

  for (genvar ctx = 0; ctx < NCtx; ctx++) begin : g_ctx

    // packets in flight, oldest first, with the cycle their first operation issued
    logic [SeqW-1:0] flight_seq[Flight];
    longint flight_cycle[Flight];
    int flight_count;
    logic wb_open;
    logic [SeqW-1:0] wb_seq_open;
    longint now;
    longint arrivals = 0;

    always @(posedge clk) begin
      logic arrived;
      logic [SeqW-1:0] arrived_seq;
      logic issued;
      logic [SeqW-1:0] issued_seq;
      logic [XLen-1:0] arrived_pc;
      int keep;
      if (!rst_n) begin
        flight_count = 0;
        wb_open = 1'b0;
        now = 0;
      end else begin
        arrived = 1'b0;
        arrived_seq = '0;
        arrived_pc = '0;
        issued = 1'b0;
        issued_seq = '0;
        for (int slot = 0; slot < NSlot; slot++) begin
          if (wb_valid[slot] && wb_ctx[slot*2+:2] == 2'(ctx)) begin
            arrived = 1'b1;
            arrived_seq = wb_seq[slot*SeqW+:SeqW];
            arrived_pc = wb_pc[slot*XLen+:XLen];
          end
          if (is_valid[slot] && is_ctx[slot*2+:2] == 2'(ctx) && is_first[slot]) begin
            issued = 1'b1;
            issued_seq = is_seq[slot*SeqW+:SeqW];
          end
        end

        // arrival in wb: the oldest packet in flight, or more of the open one
        if (arrived) begin
          if (flight_count != 0 && flight_seq[0] == arrived_seq && flight_cycle[0] + IssueToWb == now) begin
            for (int i = 0; i + 1 < Flight; i++) begin
              flight_seq[i] = flight_seq[i+1];
              flight_cycle[i] = flight_cycle[i+1];
            end
            flight_count--;
            arrivals++;
            wb_open = 1'b1;
            wb_seq_open = arrived_seq;
          end else begin
            a_wb_in_order :
            assert (wb_open && wb_seq_open == arrived_seq)
            else $error("context %0d: packet %08x (sequence %0d) reached wb out of issue order", ctx, arrived_pc,
                        arrived_seq);
          end
        end
        a_wb_on_time :
        assert (flight_count == 0 || flight_cycle[0] + IssueToWb >= now)
        else $error("context %0d: packet %0d issued in cycle %0d was not in wb four cycles later", ctx, flight_seq[0],
                    flight_cycle[0]);

        if (issued && flight_count < Flight) begin
          flight_seq[flight_count] = issued_seq;
          flight_cycle[flight_count] = now;
          flight_count++;
        end

        // a flush also drops what the merge unit issues in the same cycle
        if (fl_kill_all[ctx]) begin
          flight_count = 0;
          wb_open = 1'b0;
        end else if (fl_kill_young[ctx]) begin
          keep = 0;
          for (int i = 0; i < Flight; i++)
            if (i < flight_count && flight_seq[i] == fl_seq[ctx*SeqW+:SeqW]) keep = i + 1;
          flight_count = keep;
        end
        now++;
      end
    end

    final
      if (arrivals != 0) $display("trap checker: %0d packets of context %0d reached wb in issue order", arrivals, ctx);

    a_flight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) flight_count < Flight);

    // a context queues at most one update per csr port
    a_trap_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(trap_req_new[ctx] && trap_pend_reg[ctx]));
    a_csrw_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(csrw_req_new[ctx] && csrw_pend_reg[ctx]));
    a_mret_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(mret_req_new[ctx] && mret_pend_reg[ctx]));

    // queued updates drain before the context can reach wb again
    int pend_cycles;
    always_ff @(posedge clk) begin
      if (!rst_n || !(trap_pend_reg[ctx] || csrw_pend_reg[ctx] || mret_pend_reg[ctx])) begin
        pend_cycles <= 0;
      end else begin
        pend_cycles <= pend_cycles + 1;
      end
    end
    a_pend_bound :
    assert property (@(posedge clk) disable iff (!rst_n) pend_cycles < MaxPend);

    // handshakes
    a_res_ack :
    assert property (@(posedge clk) disable iff (!rst_n) res_ack[ctx] |-> res_valid[ctx]);
    a_fault_is_done :
    assert property (@(posedge clk) disable iff (!rst_n) ls_wb_fault[ctx] |-> ls_wb_done[ctx]);
    a_ack_is_entry :
    assert property (@(posedge clk) disable iff (!rst_n) irq_ack[ctx] |-> rt_irq[ctx]);
    a_stop_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(halt_done[ctx] && (cm_valid[ctx] || rt_irq[ctx])));
    a_sleep_commits :
    assert property (@(posedge clk) disable iff (!rst_n) wfi_sleep[ctx] |-> cm_valid[ctx]);
  end

endmodule

bind dkd_trap dkd_trap_chk u_trap_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .wb_valid     (wb_valid),
    .wb_ctx       (wb_ctx),
    .is_valid     (is_valid),
    .is_ctx       (is_ctx),
    .is_seq       (is_seq),
    .is_first     (is_first),
    .wb_seq       (wb_seq),
    .wb_pc        (wb_pc),
    .fl_kill_all  (fl_kill_all),
    .fl_kill_young(fl_kill_young),
    .fl_seq       (fl_seq),
    .trap_req_new (trap_req_new),
    .trap_pend_reg(trap_pend_reg),
    .csrw_req_new (csrw_req_new),
    .csrw_pend_reg(csrw_pend_reg),
    .mret_req_new (mret_req_new),
    .mret_pend_reg(mret_pend_reg),
    .res_valid    (res_valid),
    .res_ack      (res_ack),
    .ls_wb_done   (ls_wb_done),
    .ls_wb_fault  (ls_wb_fault),
    .cm_valid     (cm_valid),
    .halt_done    (halt_done),
    .wfi_sleep    (wfi_sleep),
    .irq_ack      (irq_ack),
    .rt_irq       (rt_irq)
);

module dkd_trap_commit_chk #(
    parameter int CTX_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input logic load_wait,
    input logic ls_wb_done,
    input logic ls_wb_fault,
    input logic ev_commit,
    input logic kill_ctx
);

  logic wait_done;
  assign wait_done = load_wait && ls_wb_done && !ls_wb_fault;

  // A waiting operation issues last in its packet, so the packet is complete when the wait
  // ends. It must commit in that cycle unless the context is flushed.
  a_wait_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n) wait_done |-> ev_commit || kill_ctx)
  else $error("context %0d: a wait ended at wb with neither a commit nor a flush", CTX_ID);

  // completions seen
  longint done_commit = 0;
  longint done_kill = 0;

  always @(posedge clk) begin
    if (rst_n && wait_done && ev_commit) done_commit++;
    if (rst_n && wait_done && kill_ctx) done_kill++;
  end

  final
    if (done_commit + done_kill != 0)
      $display(
          "trap checker: %0d waits of context %0d ended at wb, %0d committed and %0d flushed",
          done_commit + done_kill,
          CTX_ID,
          done_commit,
          done_kill
      );

endmodule

bind dkd_trap_commit dkd_trap_commit_chk #(
    .CTX_ID(CTX_ID)
) u_trap_commit_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .load_wait  (wait_reg),
    .ls_wb_done (ls_wb_done),
    .ls_wb_fault(ls_wb_fault),
    .ev_commit  (ev_commit),
    .kill_ctx   (kill_ctx)
);
