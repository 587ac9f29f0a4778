`include "dkd_defs.vh"

module dkd_pipe_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                      3:0] is_valid,
    input logic [                      7:0] is_ctx,
    input logic [                      7:0] is_pos,
    input logic [                     15:0] is_seq,
    input logic [                      3:0] rd_valid_reg,
    input logic [                      7:0] rd_ctx_reg,
    input logic [                     15:0] rd_seq_reg,
    input logic [                      3:0] ex1_valid_reg,
    input logic [                      7:0] ex1_ctx_reg,
    input logic [                     15:0] ex1_seq_reg,
    input logic [                      3:0] ex2_valid_reg,
    input logic [                      7:0] ex2_ctx_reg,
    input logic [                     15:0] ex2_seq_reg,
    input logic [`DKD_NSLOT*`DKD_UOP_W-1:0] ex2_uop_reg,
    input logic [                      3:0] wb_valid_reg,
    input logic [                      7:0] wb_ctx_reg,
    input logic [                     15:0] wb_seq_reg,
    input logic                             ls_ex2_valid,
    input logic                             ls_ex2_done,
    input logic                             ls_ex2_wait,
    input logic                             ls_ex2_fault,
    input logic [                      3:0] fl_kill_all,
    input logic [                      3:0] fl_kill_young,
    input logic [                      3:0] fe_redirect_valid,
    input logic [                    127:0] fe_redirect_pc,
    input logic                             trap_valid,
    input logic [                      1:0] trap_ctx,
    input logic [                     31:0] trap_vector,
    input logic [                      3:0] cm_valid,
    input logic [                      3:0] rt_trap,
    input logic                             br_valid_reg,
    input logic [                      1:0] br_ctx_reg,
    input logic                             br_redirect_reg
);

  localparam int NSlot = `DKD_NSLOT;
  localparam int NCtx = `DKD_NCTX;
  localparam int UopW = `DKD_UOP_W;

  // one packet of a context per stage
  function automatic logic one_packet(input logic [3:0] valid, input logic [7:0] ctx,
                                      input logic [15:0] seq);
    for (int first = 0; first < NSlot; first++) begin
      for (int second = first + 1; second < NSlot; second++) begin
        if (valid[first] && valid[second] && ctx[first*2+:2] == ctx[second*2+:2]
            && seq[first*4+:4] != seq[second*4+:4]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_mg_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n) one_packet(is_valid, is_ctx, is_seq));
  a_rd_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n) one_packet(
      rd_valid_reg, rd_ctx_reg, rd_seq_reg
  ));
  a_ex1_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n) one_packet(
      ex1_valid_reg, ex1_ctx_reg, ex1_seq_reg
  ));
  a_ex2_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n) one_packet(
      ex2_valid_reg, ex2_ctx_reg, ex2_seq_reg
  ));
  a_wb_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n) one_packet(
      wb_valid_reg, wb_ctx_reg, wb_seq_reg
  ));

  // positions 2 and 3 only travel on their own slots
  for (genvar slot = 2; slot < NSlot; slot++) begin : g_fixed_pos
    a_fixed_pos :
    assert property (@(posedge clk) disable iff (!rst_n)
        is_valid[slot] |-> (is_pos[slot*2+:2] == 2'(slot)));
  end

  // the lsu answers every slot 3 operation that reaches ex2
  wire [UopW-1:0] ex2_uop3 = ex2_uop_reg[3*UopW+:UopW];
  wire ex2_lsu = ex2_valid_reg[3] && (ex2_uop3[`DKD_UOP_FU] == `DKD_FU_LSU)
      && !ex2_uop3[`DKD_UOP_ILL];
  a_lsu_echo :
  assert property (@(posedge clk) disable iff (!rst_n) ex2_lsu |-> ls_ex2_valid);
  a_lsu_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex2_lsu |-> (ls_ex2_done || ls_ex2_wait || ls_ex2_fault));

  // flushes and redirects
  for (genvar ctx = 0; ctx < NCtx; ctx++) begin : g_ctx
    a_flush_redirect :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fl_kill_all[ctx] || fl_kill_young[ctx]) |-> fe_redirect_valid[ctx]);
    a_flush_kind :
    assert property (@(posedge clk) disable iff (!rst_n) !(fl_kill_all[ctx] && fl_kill_young[ctx]));
    a_commit_or_trap :
    assert property (@(posedge clk) disable iff (!rst_n) !(cm_valid[ctx] && rt_trap[ctx]));
  end

  // a mispredict leaves ex1 registered and redirects its context one cycle later
  a_mispredict_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
      (br_valid_reg && br_redirect_reg) |-> fe_redirect_valid[br_ctx_reg]);

  // the locally formed vector agrees with the csr file when the entry is granted at once
  a_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trap_valid && fl_kill_all[trap_ctx] && fe_redirect_valid[trap_ctx] && rt_trap[trap_ctx])
      |-> (fe_redirect_pc[trap_ctx*32+:32] == trap_vector));

endmodule

bind dkd_pipe dkd_pipe_chk u_pipe_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .is_valid         (is_valid),
    .is_ctx           (is_ctx),
    .is_pos           (is_pos),
    .is_seq           (is_seq),
    .rd_valid_reg     (rd_valid),
    .rd_ctx_reg       (rd_ctx),
    .rd_seq_reg       (rd_seq),
    .ex1_valid_reg    (ex1_valid),
    .ex1_ctx_reg      (ex1_ctx),
    .ex1_seq_reg      (ex1_seq),
    .ex2_valid_reg    (ex2_valid),
    .ex2_ctx_reg      (ex2_ctx),
    .ex2_seq_reg      (ex2_seq),
    .ex2_uop_reg      (ex2_uop),
    .wb_valid_reg     (wb_valid),
    .wb_ctx_reg       (wb_ctx),
    .wb_seq_reg       (wb_seq),
    .ls_ex2_valid     (ls_ex2_valid),
    .ls_ex2_done      (ls_ex2_done),
    .ls_ex2_wait      (ls_ex2_wait),
    .ls_ex2_fault     (ls_ex2_fault),
    .fl_kill_all      (fl_kill_all),
    .fl_kill_young    (fl_kill_young),
    .fe_redirect_valid(fe_redirect_valid),
    .fe_redirect_pc   (fe_redirect_pc),
    .trap_valid       (trap_valid),
    .trap_ctx         (trap_ctx),
    .trap_vector      (trap_vector),
    .cm_valid         (cm_valid),
    .rt_trap          (rt_trap),
    .br_valid_reg     (bp_upd_valid),
    .br_ctx_reg       (bp_upd_ctx),
    .br_redirect_reg  (br_redirect)
);
