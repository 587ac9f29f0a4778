module dkd_icache_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lk_valid,
    input logic        fill_row,
    input logic        f2_valid_reg,
    input logic [ 1:0] f2_way_hit,
    input logic        ic_rd_valid,
    input logic        ic_rd_ready,
    input logic        ic_rd_slot,
    input logic [31:0] ic_rd_addr,
    input logic        beat_here,
    input logic        beat_slot,
    input logic [ 1:0] slot_busy_reg,
    input logic [ 1:0] slot_req_reg,
    input logic [ 1:0] slot_done_reg,
    input logic [ 1:0] slot_way_reg,
    input logic [25:0] slot_line0,
    input logic [25:0] slot_line1,
    input logic        inval,
    input logic [ 1:0] slot_drop_reg
);

  // the arrays are never read while a fill writes them
  a_no_lookup_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> !fill_row);

  // a line is never in both ways
  a_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) f2_valid_reg |-> f2_way_hit != 2'b11);

  // a line read stays presented until taken, and only for a busy slot
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_rd_valid && !ic_rd_ready |=> ic_rd_valid && $stable(ic_rd_slot) && $stable(ic_rd_addr));
  a_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ic_rd_valid |-> slot_busy_reg[ic_rd_slot]);

  // beats arrive only for a slot whose read has gone out
  a_beat_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_here |-> slot_busy_reg[beat_slot] && !slot_req_reg[beat_slot] && !slot_done_reg[beat_slot]);

  // two fills never fetch one line, and two fills of one set use both ways
  a_slot_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy_reg == 2'b11 && slot_done_reg == 2'b00 |-> slot_line0 != slot_line1);
  a_slot_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy_reg == 2'b11 && slot_done_reg == 2'b00 && slot_line0[7:0] == slot_line1[7:0]
      |-> slot_way_reg[0] != slot_way_reg[1]);

  // an invalidation marks every fill in flight
  a_inval_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      inval |=> (slot_busy_reg & ~slot_done_reg & ~slot_drop_reg) == 2'b00);

  c_two_fills :
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy_reg == 2'b11 && slot_req_reg == 2'b00);
  c_miss_in_inval :
  cover property (@(posedge clk) disable iff (!rst_n) inval && slot_busy_reg != 2'b00);

endmodule

bind dkd_icache dkd_icache_chk u_icache_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lk_valid     (lk_valid),
    .fill_row     (fill_row),
    .f2_valid_reg (f2_valid_reg),
    .f2_way_hit   (f2_way_hit),
    .ic_rd_valid  (ic_rd_valid),
    .ic_rd_ready  (ic_rd_ready),
    .ic_rd_slot   (ic_rd_slot),
    .ic_rd_addr   (ic_rd_addr),
    .beat_here    (beat_here),
    .beat_slot    (beat_slot),
    .slot_busy_reg(slot_busy_reg),
    .slot_req_reg (slot_req_reg),
    .slot_done_reg(slot_done_reg),
    .slot_way_reg (slot_way_reg),
    .slot_line0   (slot_line_reg[0]),
    .slot_line1   (slot_line_reg[1]),
    .inval        (inval),
    .slot_drop_reg(slot_drop_reg)
);
