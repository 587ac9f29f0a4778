`include "dkd_defs.vh"

module dkd_itcm_chk #(
    parameter int AW = `DKD_ITCM_AW - 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    p_req,
    input logic [`DKD_ITCM_AW-1:4] p_addr,
    input logic                    s_req,
    input logic [`DKD_ITCM_AW-1:4] s_addr,
    input logic                    s_gnt,
    input logic                    itcm_dma_req,
    input logic                    itcm_dma_gnt,
    input logic                    itcm_dma_we,
    input logic                    itcm_dma_rvalid,
    input logic                    itcm_dma_wdone,
    input logic                    itcm_dma_rerr,
    input logic                    itcm_dma_werr,
    input logic                    inject_done,
    input logic                    walk_start,
    input logic [             2:0] ecc_corr_count,
    input logic [             1:0] fetch_use,
    input logic [             1:0] op_read,
    input logic [             1:0] op_write,
    input logic [             1:0] scrub_go,
    input logic                    walk_go,
    input logic                    walk_busy_reg,
    input logic                    dreq_go,
    input logic                    dreq_write,
    input logic                    dreq_rmw,
    input logic [          AW-1:0] dreq_addr_reg,
    input logic [             2:0] rmw_state_reg,
    input logic                    rmw_read_go,
    input logic                    rmw_write_go,
    input logic [          AW-1:0] rmw_addr_reg,
    input logic                    scrub_valid_reg,
    input logic [          AW-1:0] scrub_addr_reg
);

  // port s only asks for a free bank
  a_s_granted :
  assert property (@(posedge clk) disable iff (!rst_n) s_req |-> s_gnt);
  a_s_bank :
  assert property (@(posedge clk) disable iff (!rst_n) s_gnt && p_req |-> s_addr[4] != p_addr[4]);

  // every other access takes a bank that no fetch port uses, and nothing but the walk while it runs
  a_op_free :
  assert property (@(posedge clk) disable iff (!rst_n) ((op_read | op_write) & fetch_use) == 2'b00);
  a_walk_free :
  assert property (@(posedge clk) disable iff (!rst_n) walk_go |-> fetch_use == 2'b00);
  a_walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n) walk_busy_reg |-> (op_read | op_write) == 2'b00);
  a_dma_req :
  assert property (@(posedge clk) disable iff (!rst_n) itcm_dma_gnt |-> itcm_dma_req);
  a_dreq_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) dreq_go |-> rmw_state_reg == 3'd0);
  a_rmw_state :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_state_reg <= 3'd4);

  // answers in grant order, one per cycle, errors only with their answer
  bit answer_we[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_we.delete();
    end else begin
      if (itcm_dma_rvalid || itcm_dma_wdone) begin
        assert (answer_we.size() > 0)
        else $error("i-tcm dma answer without a grant");
        if (answer_we.size() > 0) begin
          assert (answer_we[0] == itcm_dma_wdone)
          else $error("i-tcm dma answer out of grant order");
          void'(answer_we.pop_front());
        end
      end
      if (itcm_dma_gnt) answer_we.push_back(itcm_dma_we);
    end
  end

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(itcm_dma_rvalid && itcm_dma_wdone));
  a_rerr :
  assert property (@(posedge clk) disable iff (!rst_n) itcm_dma_rerr |-> itcm_dma_rvalid);
  a_werr :
  assert property (@(posedge clk) disable iff (!rst_n) itcm_dma_werr |-> itcm_dma_wdone);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_corr_count <= 3'd4);

  // the walk writes 2048 rows, one in each free cycle, and its start is ignored while it runs
  int walk_rows;

  always @(posedge clk) begin
    if (!rst_n || (!walk_busy_reg && walk_start)) walk_rows <= 0;
    else if (walk_go) walk_rows <= walk_rows + 1;
  end

  a_walk_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_busy_reg && !$past(walk_busy_reg) |-> walk_rows == 0);
  a_walk_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walk_busy_reg && $past(walk_busy_reg) && $past(rst_n) |-> walk_rows == 2048);

  // the write of a read-modify-write follows a read made after every other write to its pair
  bit rmw_stale;
  bit scrub_stale;

  wire other_write_rmw = walk_go || (dreq_go && dreq_write && dreq_addr_reg == rmw_addr_reg);
  wire other_write_scrub = walk_go || (dreq_go && dreq_write && dreq_addr_reg == scrub_addr_reg) ||
      (rmw_write_go && rmw_addr_reg == scrub_addr_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_stale   <= 1'b0;
      scrub_stale <= 1'b0;
    end else begin
      if ((dreq_go && dreq_rmw) || rmw_read_go) rmw_stale <= 1'b0;
      else if (other_write_rmw && rmw_state_reg != 3'd0) rmw_stale <= 1'b1;
      if (!scrub_valid_reg) scrub_stale <= 1'b0;
      else if (other_write_scrub) scrub_stale <= 1'b1;
    end
  end

  a_rmw_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_write_go |-> !rmw_stale);
  a_scrub_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) (|scrub_go) |-> !scrub_stale && !other_write_scrub);
  a_rmw_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_write_go |-> $past(rmw_state_reg) == 3'd3 || $past(rmw_state_reg) == 3'd4);

  // the injection goes to a dma write, never to a scrub or the walk
  a_inject :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_done |-> $past(dreq_go && dreq_write || rmw_write_go));

  c_rmw_write :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_write_go);
  c_rmw_restart :
  cover property (@(posedge clk) disable iff (!rst_n) rmw_read_go);
  c_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) |scrub_go);
  c_scrub_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_valid_reg && other_write_scrub);

endmodule

bind dkd_itcm dkd_itcm_chk u_itcm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .p_req          (p_req),
    .p_addr         (p_addr),
    .s_req          (s_req),
    .s_addr         (s_addr),
    .s_gnt          (s_gnt),
    .itcm_dma_req   (itcm_dma_req),
    .itcm_dma_gnt   (itcm_dma_gnt),
    .itcm_dma_we    (itcm_dma_we),
    .itcm_dma_rvalid(itcm_dma_rvalid),
    .itcm_dma_wdone (itcm_dma_wdone),
    .itcm_dma_rerr  (itcm_dma_rerr),
    .itcm_dma_werr  (itcm_dma_werr),
    .inject_done    (inject_done),
    .walk_start     (walk_start),
    .ecc_corr_count (ecc_corr_count),
    .fetch_use      (fetch_use),
    .op_read        (op_read),
    .op_write       (op_write),
    .scrub_go       (scrub_go),
    .walk_go        (walk_go),
    .walk_busy_reg  (walk_busy_reg),
    .dreq_go        (dreq_go),
    .dreq_write     (dreq_write),
    .dreq_rmw       (dreq_rmw),
    .dreq_addr_reg  (dreq_addr_reg),
    .rmw_state_reg  (rmw_state_reg),
    .rmw_read_go    (rmw_read_go),
    .rmw_write_go   (rmw_write_go),
    .rmw_addr_reg   (rmw_addr_reg),
    .scrub_valid_reg(scrub_valid_reg),
    .scrub_addr_reg (scrub_addr_reg)
);
