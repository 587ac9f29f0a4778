`include "dkd_defs.vh"

module dkd_merge_wait_chk #(
    parameter int NCTX  = `DKD_NCTX,
    parameter int LIMIT = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       3:0] slot_free,
    input logic [2*NCTX-1:0] alu_req,
    input logic [4*NCTX-1:0] alu_gnt,
    input logic [  NCTX-1:0] mac_req,
    input logic [  NCTX-1:0] mac_gnt,
    input logic [  NCTX-1:0] ls_req,
    input logic [  NCTX-1:0] ls_gnt,
    input logic [  NCTX-1:0] irq_entry,
    input logic [  NCTX-1:0] boost,
    input logic [       3:0] is_valid,
    input logic [       7:0] is_ctx
);

  localparam int NReq = 4 * NCTX;

  // requesters in one list: alu positions, then mac, then load/store
  logic [NReq-1:0] req;
  logic [NReq-1:0] won;
  logic [NReq-1:0] free;
  logic [NReq-1:0] lost;

  always_comb begin
    for (int i = 0; i < 2 * NCTX; i++) begin
      req[i]  = alu_req[i];
      won[i]  = alu_gnt[i] | alu_gnt[2*NCTX+i];
      free[i] = slot_free[0] | slot_free[1];
    end
    for (int c = 0; c < NCTX; c++) begin
      req[2*NCTX+c]  = mac_req[c];
      won[2*NCTX+c]  = mac_gnt[c];
      free[2*NCTX+c] = slot_free[2];
      req[3*NCTX+c]  = ls_req[c];
      won[3*NCTX+c]  = ls_gnt[c];
      free[3*NCTX+c] = slot_free[3];
    end
    lost = req & ~won & free;
  end

  function automatic int kind_of(int i);
    return (i < 2 * NCTX) ? 0 : (i < 3 * NCTX) ? 1 : 2;
  endfunction

  // free cycles lost by each ready operation since it became ready
  int unsigned wait_free[NReq];
  int unsigned worst_wait[3];
  int unsigned issued_ops[3];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NReq; i++) begin
      if (!rst_n || !req[i]) begin
        wait_free[i] <= 0;
      end else if (won[i]) begin
        wait_free[i] <= 0;
        issued_ops[kind_of(i)] <= issued_ops[kind_of(i)] + 1;
        if (wait_free[i] > worst_wait[kind_of(i)]) worst_wait[kind_of(i)] <= wait_free[i];
      end else if (lost[i]) begin
        wait_free[i] <= wait_free[i] + 1;
      end
    end
  end

  initial begin
    for (int k = 0; k < 3; k++) begin
      worst_wait[k] = 0;
      issued_ops[k] = 0;
    end
  end

  for (genvar i = 0; i < NReq; i++) begin : g_wait
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n) wait_free[i] <= LIMIT);
  end

  // first issue after each interrupt entry, in cycles counted from time zero
  // like the testbench counter
  longint cycle = 0;
  logic [NCTX-1:0] entry_open;
  logic [NCTX-1:0] ctx_issued;
  longint first_issue_cycles[NCTX][$];
  bit first_issue_boosted[NCTX][$];

  always_comb begin
    ctx_issued = '0;
    for (int s = 0; s < 4; s++) if (is_valid[s]) ctx_issued[is_ctx[s*2+:2]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < NCTX; c++) begin
      if (!rst_n) begin
        entry_open[c] <= 1'b0;
      end else if (irq_entry[c]) begin
        entry_open[c] <= 1'b1;
      end else if (entry_open[c] && ctx_issued[c]) begin
        entry_open[c] <= 1'b0;
        first_issue_cycles[c].push_back(cycle);
        first_issue_boosted[c].push_back(boost[c]);
      end
    end
  end

endmodule

bind dkd_merge dkd_merge_wait_chk #(
    .NCTX(NCTX)
) u_merge_wait_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_free(slot_free),
    .alu_req  (alu_req),
    .alu_gnt  (alu_gnt),
    .mac_req  (mac_req),
    .mac_gnt  (mac_gnt),
    .ls_req   (ls_req),
    .ls_gnt   (ls_gnt),
    .irq_entry(irq_entry),
    .boost    (boost_reg),
    .is_valid (is_valid),
    .is_ctx   (is_ctx)
);
