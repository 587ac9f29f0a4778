`include "dkd_defs.vh"

module dkd_fetch_port #(
    parameter integer HALF      = 0,
    parameter integer PKT_AW    = 28,
    parameter integer HIST_W    = 10,
    parameter integer BTB_IDX_W = 7,
    parameter integer BTB_TAG_W = 6,
    parameter integer PTR_W     = 3,
    parameter integer REC_W     = 353
) (
    input wire clk,
    input wire rst_n,

    // f1 request for one context
    input  wire                  f1_valid,
    input  wire [`DKD_CTX_W-1:0] f1_ctx,
    // packet pcs are 16-byte aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          31:0] f1_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    PKT_AW-1:0] f1_seq_addr,
    input  wire                  f1_fault,
    input  wire [    HIST_W-1:0] f1_hist,
    input  wire [    PKT_AW-1:0] f1_ras_addr,
    input  wire [     PTR_W-1:0] f1_ras_ptr,
    output wire [          31:0] f1_next_pc,
    output wire [    HIST_W-1:0] f1_hist_next,
    output wire                  f1_ras_push,
    output wire                  f1_ras_pop,
    output wire [    PKT_AW-1:0] f1_ras_push_addr,

    // f2 data from the i-tcm or the i-cache, and an i-cache miss
    input  wire [  4*33-1:0] f2_rdata,
    input  wire [  4*33-1:0] f2_rdata_fixed,
    input  wire              f2_ecc_corr,
    input  wire              f2_ecc_uncorr,
    input  wire              f2_miss,
    input  wire              f2_mpu_fault,
    output wire [PKT_AW-1:0] f2_addr,

    // kills per context
    input wire [`DKD_NCTX-1:0] kill_young,
    input wire [`DKD_NCTX-1:0] kill_all,

    // predictor half update
    input wire              upd_valid,
    input wire [PKT_AW-1:0] upd_addr,
    input wire [HIST_W-1:0] upd_hist,
    input wire              upd_taken,
    input wire [       1:0] upd_counter,
    input wire [PKT_AW-1:0] upd_target,
    input wire              upd_is_cond,
    input wire              upd_is_call,
    input wire              upd_is_ret,

    // no f1 request while a corrected packet returns to f2, which it does only when allowed
    input  wire pb_back_ok,
    output wire f1_hold,

    // occupancy for the buffer credit
    output wire                  f2_busy,
    output wire [`DKD_CTX_W-1:0] f2_ctx,
    output wire                  pb_busy,
    output wire [`DKD_CTX_W-1:0] pb_ctx,

    // pb write, and a prediction drop or miss that refetches
    output wire              pb_push,
    output wire              pb_miss,
    output wire [ REC_W-1:0] pb_record,
    output wire              pb_fix,
    output wire [      31:0] pb_fix_pc,
    output wire [HIST_W-1:0] pb_fix_hist,
    output wire [ PTR_W-1:0] pb_fix_ptr
);

  localparam integer S = `DKD_NSLOT;
  localparam integer U = `DKD_UOP_W;
  localparam integer OpW = 33;
  localparam integer InfoHistLsb = 1;
  localparam integer InfoPtrLsb = InfoHistLsb + HIST_W;
  localparam integer InfoCounterLsb = InfoPtrLsb + PTR_W;
  localparam integer InfoUsed = InfoCounterLsb + 2;
  localparam [31:0] HalfWord = HALF;
  localparam [0:0] HalfBit = HalfWord[0:0];

  localparam [1:0] KindCond = 2'd0;
  localparam [1:0] KindCall = 2'd2;
  localparam [1:0] KindRet = 2'd3;

  // f1 prediction
  wire [PKT_AW-1:0] f1_addr = f1_pc[31:4];
  wire              btb_hit;
  wire [       1:0] btb_kind;
  wire [PKT_AW-1:0] btb_target;
  wire [       1:0] counter;
  wire              counter_taken = counter[1];

  dkd_bpred #(
      .PKT_AW   (PKT_AW),
      .HIST_W   (HIST_W),
      .BTB_IDX_W(BTB_IDX_W),
      .BTB_TAG_W(BTB_TAG_W)
  ) u_bpred (
      .clk        (clk),
      .rst_n      (rst_n),
      .lk_addr    (f1_addr),
      .lk_hist    (f1_hist),
      .lk_hit     (btb_hit),
      .lk_kind    (btb_kind),
      .lk_target  (btb_target),
      .lk_counter (counter),
      .upd_valid  (upd_valid),
      .upd_addr   (upd_addr),
      .upd_hist   (upd_hist),
      .upd_taken  (upd_taken),
      .upd_counter(upd_counter),
      .upd_target (upd_target),
      .upd_is_cond(upd_is_cond),
      .upd_is_call(upd_is_call),
      .upd_is_ret (upd_is_ret)
  );

  wire is_cond = btb_hit & (btb_kind == KindCond);
  wire f1_taken = btb_hit & ((btb_kind != KindCond) | counter_taken);
  wire [PKT_AW-1:0] f1_pred_addr = ~f1_taken ? f1_seq_addr : (btb_kind == KindRet) ? f1_ras_addr : btb_target;
  // info holds the half, the history and return stack pointer before this packet, and the counter
  wire [`DKD_PRED_W-1:0] f1_info;

  generate
    if (InfoUsed < `DKD_PRED_W) begin : g_info_pad
      assign f1_info = {{(`DKD_PRED_W - InfoUsed) {1'b0}}, counter, f1_ras_ptr, f1_hist, HalfBit};
    end else begin : g_info
      assign f1_info = {counter, f1_ras_ptr, f1_hist, HalfBit};
    end
  endgenerate

  assign f1_next_pc = {f1_pred_addr, 4'd0};
  assign f1_hist_next = is_cond ? {f1_hist[HIST_W-2:0], counter_taken} : f1_hist;
  assign f1_ras_push = f1_valid & btb_hit & (btb_kind == KindCall);
  assign f1_ras_pop = f1_valid & btb_hit & (btb_kind == KindRet);
  assign f1_ras_push_addr = f1_seq_addr;

  // history and return stack pointer after this packet, restored when it is corrected
  wire [PTR_W-1:0] f1_ptr_after = f1_ras_ptr + {{(PTR_W - 1) {1'b0}}, btb_hit & (btb_kind == KindCall)}
      - {{(PTR_W - 1) {1'b0}}, btb_hit & (btb_kind == KindRet)};

  // f2 stage
  reg f2_valid_reg;
  reg [`DKD_CTX_W-1:0] f2_ctx_reg;
  reg [PKT_AW-1:0] f2_addr_reg;
  reg f2_fault_reg;
  reg f2_taken_reg;
  reg [PKT_AW-1:0] f2_pred_addr_reg;
  reg [`DKD_PRED_W-1:0] f2_info_reg;
  reg [HIST_W-1:0] f2_hist_after_reg;
  reg [PTR_W-1:0] f2_ptr_after_reg;
  reg f2_redo_reg;
  reg [S*OpW-1:0] redo_data_reg;

  // a packet corrected in pb comes back to f2 with its corrected data
  wire redo;
  reg pb_valid_reg;
  reg [`DKD_CTX_W-1:0] pb_ctx_reg;
  reg [PKT_AW-1:0] pb_addr_reg;
  reg pb_taken_reg;
  reg [PKT_AW-1:0] pb_pred_addr_reg;
  reg [`DKD_PRED_W-1:0] pb_info_reg;
  reg [HIST_W-1:0] pb_hist_after_reg;
  reg [PTR_W-1:0] pb_ptr_after_reg;
  reg [S*OpW-1:0] pb_fixed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
      f2_redo_reg  <= 1'b0;
    end else begin
      f2_valid_reg <= redo | (f1_valid & ~kill_young[f1_ctx]);
      f2_redo_reg  <= redo;
    end
  end

  always @(posedge clk) begin
    if (redo) begin
      f2_ctx_reg <= pb_ctx_reg;
      f2_addr_reg <= pb_addr_reg;
      f2_fault_reg <= 1'b0;
      f2_taken_reg <= pb_taken_reg;
      f2_pred_addr_reg <= pb_pred_addr_reg;
      f2_info_reg <= pb_info_reg;
      f2_hist_after_reg <= pb_hist_after_reg;
      f2_ptr_after_reg <= pb_ptr_after_reg;
      redo_data_reg <= pb_fixed_reg;
    end else if (f1_valid) begin
      f2_ctx_reg <= f1_ctx;
      f2_addr_reg <= f1_addr;
      f2_fault_reg <= f1_fault;
      f2_taken_reg <= f1_taken;
      f2_pred_addr_reg <= f1_pred_addr;
      f2_info_reg <= f1_info;
      f2_hist_after_reg <= f1_hist_next;
      f2_ptr_after_reg <= f1_ptr_after;
    end
  end

  // predecode
  wire [      S*OpW-1:0] f2_data = f2_redo_reg ? redo_data_reg : f2_rdata;
  wire [S*`DKD_XLEN-1:0] f2_insn;
  wire [          S-1:0] f2_insn_valid;

  genvar pos;
  generate
    for (pos = 0; pos < S; pos = pos + 1) begin : g_split
      assign f2_insn[pos*`DKD_XLEN+:`DKD_XLEN] = f2_data[pos*OpW+:`DKD_XLEN];
      assign f2_insn_valid[pos] = f2_data[pos*OpW+`DKD_XLEN] & ~f2_fault_reg;
    end
  endgenerate

  wire [6:0] slot3_opcode = f2_insn[(S-1)*`DKD_XLEN+:7];
  wire f2_slot3_jump = f2_insn_valid[S-1] &
      ((slot3_opcode == `DKD_OPC_BRANCH) | (slot3_opcode == `DKD_OPC_JAL) | (slot3_opcode == `DKD_OPC_JALR));

  // pb stage
  reg pb_fault_reg;
  reg pb_corr_reg;
  reg pb_uncorr_reg;
  reg [S*`DKD_XLEN-1:0] pb_insn_reg;
  reg [S-1:0] pb_insn_valid_reg;
  reg pb_slot3_jump_reg;
  reg pb_miss_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pb_valid_reg <= 1'b0;
    end else begin
      pb_valid_reg <= f2_valid_reg & ~kill_young[f2_ctx_reg];
    end
  end

  always @(posedge clk) begin
    if (f2_valid_reg) begin
      pb_ctx_reg <= f2_ctx_reg;
      pb_addr_reg <= f2_addr_reg;
      pb_fault_reg <= f2_fault_reg | f2_mpu_fault;
      pb_taken_reg <= f2_taken_reg;
      pb_pred_addr_reg <= f2_pred_addr_reg;
      pb_info_reg <= f2_info_reg;
      pb_hist_after_reg <= f2_hist_after_reg;
      pb_ptr_after_reg <= f2_ptr_after_reg;
      pb_fixed_reg <= f2_rdata_fixed;
      pb_corr_reg <= f2_ecc_corr & ~f2_redo_reg;
      pb_uncorr_reg <= f2_ecc_uncorr & ~f2_redo_reg;
      pb_insn_reg <= f2_insn;
      pb_insn_valid_reg <= f2_insn_valid;
      pb_slot3_jump_reg <= f2_slot3_jump;
      pb_miss_reg <= f2_miss;
    end
  end

  // decode
  wire [S*U-1:0] pb_uop;
  wire [   31:0] pb_pc = {pb_addr_reg, 4'd0};

  /* verilator lint_off PINCONNECTEMPTY */
  // the trap flag is carried inside the uops
  dkd_pktdec u_pktdec (
      .pkt_fault     (pb_fault_reg | pb_uncorr_reg),
      .pkt_pc        (pb_pc),
      .pkt_insn      (pb_insn_reg),
      .pkt_insn_valid(pb_insn_valid_reg),
      .pkt_uop       (pb_uop),
      .pkt_trap      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // drop a taken prediction for a packet without a jump in position 3 and refetch the next packet,
  // because only branch operations check their prediction later. a missed packet is fetched again
  wire [PKT_AW-1:0] pb_seq_addr = pb_addr_reg + 1'b1;
  wire pb_live = pb_valid_reg & ~kill_all[pb_ctx_reg];
  wire drop = pb_taken_reg & ~pb_slot3_jump_reg;
  wire pb_taken = pb_taken_reg & ~drop;
  wire [PKT_AW-1:0] pb_pred_addr = drop ? pb_seq_addr : pb_pred_addr_reg;

  // A packet with a corrected error is not written. Its context continues after it as predicted,
  // and the corrected packet returns through f2, so it is written two cycles later. Where it may
  // not return, because port p has moved to another primary, the context fetches it again.
  wire pb_redo = pb_corr_reg & ~pb_fault_reg & ~pb_miss_reg;
  wire pb_back = pb_redo & pb_back_ok;

  assign redo = pb_live & pb_back;
  assign f1_hold = pb_valid_reg & pb_corr_reg & pb_back_ok;

  assign pb_push = pb_live & ~pb_miss_reg & ~pb_redo;
  assign pb_miss = pb_live & pb_miss_reg;
  assign pb_record = {pb_info_reg, pb_pred_addr, 4'd0, pb_taken, pb_uop, pb_pc};
  assign pb_fix = pb_live & (drop | pb_miss_reg | pb_redo);
  assign pb_fix_pc = pb_back ? {pb_pred_addr_reg, 4'd0} : (pb_miss_reg | pb_redo) ? pb_pc :
      {pb_seq_addr, 4'd0};
  assign pb_fix_hist = pb_back ? pb_hist_after_reg : pb_info_reg[InfoHistLsb+:HIST_W];
  assign pb_fix_ptr = pb_back ? pb_ptr_after_reg : pb_info_reg[InfoPtrLsb+:PTR_W];

  assign f2_addr = f2_addr_reg;
  assign f2_busy = f2_valid_reg;
  assign f2_ctx = f2_ctx_reg;
  assign pb_busy = pb_valid_reg;
  assign pb_ctx = pb_ctx_reg;

endmodule
