`include "dkd_defs.vh"

module dkd_scoreboard_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [4*`DKD_UOP_W-1:0] head_uop,
    input logic [             3:0] issue_pos,
    input logic [  `DKD_SEQ_W-1:0] issue_seq,
    input logic                    kill_all,
    input logic                    kill_young,
    input logic [  `DKD_SEQ_W-1:0] kill_seq,
    input logic [   `DKD_XLEN-1:0] wb_busy,
    input logic                    ops_ready,
    input logic                    issued_prev,
    input logic [             1:0] store_recent,
    input logic                    div_recent
);

  localparam int U = `DKD_UOP_W;
  localparam int SeqW = `DKD_SEQ_W;

  localparam logic [3:0] FuMul = `DKD_FU_MUL;
  localparam logic [3:0] FuDiv = `DKD_FU_DIV;
  localparam logic [3:0] FuMac = `DKD_FU_MAC;
  localparam logic [3:0] FuLsu = `DKD_FU_LSU;
  localparam logic [3:0] FuBru = `DKD_FU_BRU;

  function automatic logic is_long(logic [3:0] fu, logic [4:0] op);
    if (fu == FuMul || fu == FuDiv) return 1'b1;
    if (fu == FuMac) return op == `DKD_MAC_ACCR || op == `DKD_MAC_ACCRH || op == `DKD_MAC_ACCEXT;
    if (fu == FuBru) return op == `DKD_BRU_JAL || op == `DKD_BRU_JALR;
    if (fu != FuLsu) return 1'b0;
    return op == `DKD_LSU_LB || op == `DKD_LSU_LH || op == `DKD_LSU_LW || op ==
    `DKD_LSU_LBU
    || op == `DKD_LSU_LHU || op == `DKD_LSU_LR;
  endfunction

  function automatic logic is_store(logic [3:0] fu, logic [4:0] op);
    return fu == FuLsu && (op == `DKD_LSU_SB || op == `DKD_LSU_SH || op == `DKD_LSU_SW);
  endfunction

  // registers each valid head op reads or writes
  logic [31:0] touched;
  logic [31:0] late_now;
  logic [31:0] div_now;
  logic store_now;
  logic div_op_now;

  always_comb begin
    touched = '0;
    late_now = '0;
    div_now = '0;
    store_now = 1'b0;
    div_op_now = 1'b0;
    for (int k = 0; k < 4; k++) begin
      logic [U-1:0] u;
      logic [3:0] fu;
      logic [4:0] op;
      logic late;
      u = head_uop[k*U+:U];
      fu = u[`DKD_UOP_FU];
      op = u[`DKD_UOP_OP];
      late = is_long(fu, op);
      if (u[`DKD_UOP_V]) begin
        if (u[`DKD_UOP_RS1_RE]) touched[u[`DKD_UOP_RS1]] = 1'b1;
        if (u[`DKD_UOP_RS2_RE]) touched[u[`DKD_UOP_RS2]] = 1'b1;
        if (u[`DKD_UOP_RD_WE]) touched[u[`DKD_UOP_RD]] = 1'b1;
      end
      if (issue_pos[k] && u[`DKD_UOP_V] && u[`DKD_UOP_RD_WE] && late)
        late_now[u[`DKD_UOP_RD]] = 1'b1;
      if (issue_pos[k] && u[`DKD_UOP_V] && u[`DKD_UOP_RD_WE] && fu == `DKD_FU_DIV)
        div_now[u[`DKD_UOP_RD]] = 1'b1;
      if (issue_pos[k] && u[`DKD_UOP_V] && is_store(fu, op)) store_now = 1'b1;
      if (issue_pos[k] && u[`DKD_UOP_V] && fu == `DKD_FU_DIV) div_op_now = 1'b1;
    end
    touched[0] = 1'b0;
  end

  // long-latency destinations of the last two cycles and their sequence numbers
  logic [31:0] late1_reg;
  logic [31:0] div1_reg;
  logic [31:0] div2_reg;
  logic [SeqW-1:0] seq1_reg;
  logic store1_reg;
  logic store2_reg;
  logic divop1_reg;
  logic divop2_reg;
  logic any1_reg;
  logic [SeqW-1:0] age1;
  logic killed1;

  assign age1 = seq1_reg - kill_seq;
  assign killed1 = kill_all || (kill_young && age1 >= 1 && age1 <= 8);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late1_reg  <= '0;
      div1_reg   <= '0;
      div2_reg   <= '0;
      seq1_reg   <= '0;
      store1_reg <= 1'b0;
      store2_reg <= 1'b0;
      divop1_reg <= 1'b0;
      divop2_reg <= 1'b0;
      any1_reg   <= 1'b0;
    end else begin
      late1_reg  <= late_now;
      div1_reg   <= div_now;
      div2_reg   <= killed1 ? '0 : div1_reg;
      seq1_reg   <= issue_seq;
      store1_reg <= store_now;
      store2_reg <= store1_reg;
      divop1_reg <= div_op_now;
      divop2_reg <= divop1_reg;
      any1_reg   <= issue_pos != 4'b0000;
    end
  end

  // a ready packet touches no pending long-latency destination
  a_wb_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ops_ready |-> (touched & wb_busy) == '0);
  a_late :
  assert property (@(posedge clk) disable iff (!rst_n) ops_ready |-> (touched & late1_reg) == '0);
  a_div :
  assert property (@(posedge clk) disable iff (!rst_n) ops_ready |-> (touched & div2_reg) == '0);

  // a packet that touches none of them is ready
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (touched & (wb_busy | late1_reg | div2_reg)) == '0 |-> ops_ready);

  // recent stores, divides and issues
  a_store_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(store_recent) == int'(store1_reg) + int'(store2_reg));
  a_div_recent :
  assert property (@(posedge clk) disable iff (!rst_n) div_recent == (divop1_reg | divop2_reg));
  a_issued_prev :
  assert property (@(posedge clk) disable iff (!rst_n) issued_prev == any1_reg);

endmodule

bind dkd_scoreboard dkd_scoreboard_chk u_scoreboard_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_uop    (head_uop),
    .issue_pos   (issue_pos),
    .issue_seq   (issue_seq),
    .kill_all    (kill_all),
    .kill_young  (kill_young),
    .kill_seq    (kill_seq),
    .wb_busy     (wb_busy),
    .ops_ready   (ops_ready),
    .issued_prev (issued_prev),
    .store_recent(store_recent),
    .div_recent  (div_recent)
);
