module dkd_bpred #(
    parameter integer PKT_AW = 28,
    parameter integer HIST_W = 10,
    parameter integer BTB_IDX_W = 7
) (
    input wire clk,
    input wire rst_n,

    // lookup in f1
    input  wire [PKT_AW-1:0] lk_addr,
    input  wire [HIST_W-1:0] lk_hist,
    output wire              lk_hit,
    output wire [       1:0] lk_kind,
    output wire [PKT_AW-1:0] lk_target,
    output wire              lk_taken,

    // resolved branch
    input wire              upd_valid,
    input wire [PKT_AW-1:0] upd_addr,
    input wire [HIST_W-1:0] upd_hist,
    input wire              upd_taken,
    input wire [PKT_AW-1:0] upd_target,
    input wire              upd_is_cond,
    input wire              upd_is_call,
    input wire              upd_is_ret
);

  localparam integer Counters = 1 << HIST_W;
  localparam integer BtbEntries = 1 << BTB_IDX_W;
  localparam integer TagW = PKT_AW - BTB_IDX_W;

  localparam [1:0] KindCond = 2'd0;
  localparam [1:0] KindJump = 2'd1;
  localparam [1:0] KindCall = 2'd2;
  localparam [1:0] KindRet = 2'd3;
  localparam [1:0] CounterReset = 2'b01;

  reg [1:0] counter_reg[0:Counters-1];
  reg btb_valid_reg[0:BtbEntries-1];
  reg [TagW+1:0] btb_tag_reg[0:BtbEntries-1];
  reg [PKT_AW-1:0] btb_target_reg[0:BtbEntries-1];

  // lookup
  wire [HIST_W-1:0] lk_index = lk_addr[HIST_W-1:0] ^ lk_hist;
  wire [BTB_IDX_W-1:0] lk_slot = lk_addr[BTB_IDX_W-1:0];
  wire [TagW+1:0] lk_entry = btb_tag_reg[lk_slot];

  assign lk_hit = btb_valid_reg[lk_slot] & (lk_entry[TagW-1:0] == lk_addr[PKT_AW-1:BTB_IDX_W]);
  assign lk_kind = lk_entry[TagW+1:TagW];
  assign lk_target = btb_target_reg[lk_slot];
  assign lk_taken = counter_reg[lk_index][1];

  // update
  wire [HIST_W-1:0] upd_index = upd_addr[HIST_W-1:0] ^ upd_hist;
  wire [BTB_IDX_W-1:0] upd_slot = upd_addr[BTB_IDX_W-1:0];
  wire [1:0] upd_counter = counter_reg[upd_index];
  wire [1:0] upd_kind = upd_is_ret ? KindRet : upd_is_call ? KindCall : upd_is_cond ? KindCond : KindJump;
  wire counter_we = upd_valid & upd_is_cond;
  wire btb_we = upd_valid & upd_taken;

  reg [1:0] counter_next;

  always @(*) begin
    counter_next = upd_counter;
    if (upd_taken && upd_counter != 2'b11) begin
      counter_next = upd_counter + 2'd1;
    end else if (!upd_taken && upd_counter != 2'b00) begin
      counter_next = upd_counter - 2'd1;
    end
  end

  integer counter_index;
  integer btb_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (counter_index = 0; counter_index < Counters; counter_index = counter_index + 1) begin
        counter_reg[counter_index] <= CounterReset;
      end
    end else if (counter_we) begin
      counter_reg[upd_index] <= counter_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (btb_index = 0; btb_index < BtbEntries; btb_index = btb_index + 1) begin
        btb_valid_reg[btb_index] <= 1'b0;
      end
    end else if (btb_we) begin
      btb_valid_reg[upd_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (btb_we) begin
      btb_tag_reg[upd_slot] <= {upd_kind, upd_addr[PKT_AW-1:BTB_IDX_W]};
      btb_target_reg[upd_slot] <= upd_target;
    end
  end

endmodule
