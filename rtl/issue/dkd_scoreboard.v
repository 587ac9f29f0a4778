`include "dkd_defs.vh"

module dkd_scoreboard (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [4*`DKD_UOP_W-1:0] head_uop,
    input  wire [   `DKD_XLEN-1:0] head_rmask,
    input  wire [             3:0] issue_pos,
    input  wire [  `DKD_SEQ_W-1:0] issue_seq,
    input  wire                    kill_all,
    input  wire                    kill_young,
    input  wire [  `DKD_SEQ_W-1:0] kill_seq,
    input  wire [   `DKD_XLEN-1:0] wb_busy,
    output wire                    ops_ready,
    output wire                    has_store,
    output wire                    has_div,
    output wire                    issued_prev,
    output wire [             1:0] store_recent,
    output wire                    div_recent
);

  localparam integer U = `DKD_UOP_W;
  localparam integer NReg = `DKD_XLEN;
  localparam [`DKD_SEQ_W-1:0] YoungSpan = 4'd8;

  // ops of this context issued one and two cycles ago. A divide destination is held
  // here for two cycles, after which wb_busy must carry it until the result is written.
  reg rd_valid_reg;
  reg [`DKD_SEQ_W-1:0] rd_seq_reg;
  reg [NReg-1:0] rd_late_reg;
  reg [NReg-1:0] rd_div_dst_reg;
  reg rd_store_reg;
  reg rd_div_reg;
  reg [NReg-1:0] ex1_div_dst_reg;
  reg ex1_store_reg;
  reg ex1_div_reg;

  // decode of the head positions
  wire [3:0] op_valid;
  wire [3:0] op_late;
  wire [3:0] op_div;
  wire [3:0] op_store;
  wire [NReg-1:0] pos_late_mask[0:3];
  wire [NReg-1:0] pos_div_mask[0:3];
  wire [NReg-1:0] busy = (rd_late_reg | ex1_div_dst_reg | wb_busy) & ~{{(NReg - 1) {1'b0}}, 1'b1};

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_pos
      // source, immediate, acc and serial fields do not matter here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [U-1:0] uop = head_uop[k*U+:U];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`DKD_FU_W-1:0] fu = uop[`DKD_UOP_FU];
      wire [`DKD_OP_W-1:0] op = uop[`DKD_UOP_OP];
      wire [4:0] rd = uop[`DKD_UOP_RD];
      wire rd_we = uop[`DKD_UOP_RD_WE];
      wire is_load = (fu == `DKD_FU_LSU) && (op == `DKD_LSU_LB || op ==
      `DKD_LSU_LH
      || op == `DKD_LSU_LW || op == `DKD_LSU_LBU || op == `DKD_LSU_LHU || op == `DKD_LSU_LR);
      // every mac-unit op that writes rd does so from ex2, the halved accext included
      wire is_acc_read = (fu == `DKD_FU_MAC);
      // The link of JAL and JALR is a slot-3 result, which the ex2 bypass does not
      // carry, so its destination is held here for one cycle like a load's.
      wire is_link = (fu == `DKD_FU_BRU);
      wire [NReg-1:0] rd_onehot = {{(NReg - 1) {1'b0}}, 1'b1} << rd;

      assign op_valid[k] = uop[`DKD_UOP_V];
      assign op_div[k] = op_valid[k] && (fu == `DKD_FU_DIV);
      assign op_late[k] = op_valid[k] && rd_we
                        && (fu == `DKD_FU_MUL || fu == `DKD_FU_DIV || is_load || is_acc_read
                        || is_link);
      assign op_store[k] = op_valid[k] && (fu == `DKD_FU_LSU)
                         && (op == `DKD_LSU_SB || op == `DKD_LSU_SH || op == `DKD_LSU_SW);
      assign pos_late_mask[k] = (issue_pos[k] && op_late[k]) ? rd_onehot : {NReg{1'b0}};
      assign pos_div_mask[k] = (issue_pos[k] && op_div[k] && rd_we) ? rd_onehot : {NReg{1'b0}};
    end
  endgenerate

  // The head packet's register-use mask is registered in fetch, which keeps the register
  // lookups out of the issue cycle.
  assign ops_ready = ~|(busy & head_rmask);
  assign has_store = |op_store;
  assign has_div = |op_div;
  assign issued_prev = rd_valid_reg;
  assign store_recent = {1'b0, rd_store_reg} + {1'b0, ex1_store_reg};
  assign div_recent = rd_div_reg | ex1_div_reg;

  // records of killed ops are dropped, the store and divide counts are not
  wire [`DKD_SEQ_W-1:0] rd_age = rd_seq_reg - kill_seq;
  wire rd_young = (rd_age != {`DKD_SEQ_W{1'b0}}) && (rd_age <= YoungSpan);
  wire rd_killed = kill_all || (kill_young && rd_young);
  wire issue_any = (issue_pos != 4'b0000);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg    <= 1'b0;
      rd_seq_reg      <= {`DKD_SEQ_W{1'b0}};
      rd_late_reg     <= {NReg{1'b0}};
      rd_div_dst_reg  <= {NReg{1'b0}};
      rd_store_reg    <= 1'b0;
      rd_div_reg      <= 1'b0;
      ex1_div_dst_reg <= {NReg{1'b0}};
      ex1_store_reg   <= 1'b0;
      ex1_div_reg     <= 1'b0;
    end else begin
      rd_valid_reg    <= issue_any;
      rd_seq_reg      <= issue_seq;
      rd_late_reg     <= pos_late_mask[0] | pos_late_mask[1] | pos_late_mask[2] | pos_late_mask[3];
      rd_div_dst_reg  <= pos_div_mask[0] | pos_div_mask[1] | pos_div_mask[2] | pos_div_mask[3];
      rd_store_reg    <= |(issue_pos & op_store);
      rd_div_reg      <= |(issue_pos & op_div);
      ex1_div_dst_reg <= rd_killed ? {NReg{1'b0}} : rd_div_dst_reg;
      ex1_store_reg   <= rd_store_reg;
      ex1_div_reg     <= rd_div_reg;
    end
  end

endmodule
