module dkd_bpred #(
    parameter integer PKT_AW = 28,
    parameter integer HIST_W = 10,
    parameter integer BTB_IDX_W = 7,
    parameter integer BTB_TAG_W = 6
) (
    input wire clk,
    input wire rst_n,

    // lookup in f1
    input  wire [PKT_AW-1:0] lk_addr,
    input  wire [HIST_W-1:0] lk_hist,
    output wire              lk_hit,
    output wire [       1:0] lk_kind,
    output wire [PKT_AW-1:0] lk_target,
    output wire [       1:0] lk_counter,

    // resolved branch
    input wire              upd_valid,
    input wire [PKT_AW-1:0] upd_addr,
    input wire [HIST_W-1:0] upd_hist,
    input wire              upd_taken,
    input wire [       1:0] upd_counter,
    input wire [PKT_AW-1:0] upd_target,
    input wire              upd_is_cond,
    input wire              upd_is_call,
    input wire              upd_is_ret
);

  localparam integer Counters = 1 << HIST_W;
  localparam integer BtbEntries = 1 << BTB_IDX_W;
  localparam integer TagW = BTB_TAG_W;
  localparam integer TagLowW = BTB_TAG_W - 1;

  localparam [1:0] KindCond = 2'd0;
  localparam [1:0] KindJump = 2'd1;
  localparam [1:0] KindCall = 2'd2;
  localparam [1:0] KindRet = 2'd3;
  localparam [1:0] CounterReset = 2'b01;

  reg [1:0] counter_reg[0:Counters-1];
  reg btb_valid_reg[0:BtbEntries-1];
  reg [TagW+1:0] btb_tag_reg[0:BtbEntries-1];
  reg [PKT_AW-1:0] btb_target_reg[0:BtbEntries-1];

  // A tag holds the top address bit, which tells the I-TCM from the cacheable region, and the
  // address bits above the index up to the top of the I-TCM. Packets of the cacheable region
  // whose addresses differ only above those bits share a tag, and a false hit is dropped in PB
  // or corrected as a mispredict.
  function automatic [TagW-1:0] tag_of;
    input [PKT_AW-1:0] addr;
    begin
      tag_of = {addr[PKT_AW-1], addr[BTB_IDX_W+:TagLowW]};
    end
  endfunction

  // lookup
  wire [HIST_W-1:0] lk_index = lk_addr[HIST_W-1:0] ^ lk_hist;
  wire [BTB_IDX_W-1:0] lk_slot = lk_addr[BTB_IDX_W-1:0];
  wire [TagW+1:0] lk_entry = btb_tag_reg[lk_slot];

  assign lk_hit = btb_valid_reg[lk_slot] & (lk_entry[TagW-1:0] == tag_of(lk_addr));
  assign lk_kind = lk_entry[TagW+1:TagW];
  assign lk_target = btb_target_reg[lk_slot];
  assign lk_counter = counter_reg[lk_index];

  // The update counts from the value read at the lookup, carried with the packet, instead of
  // reading the table a second time. An update between the two is lost.
  wire [HIST_W-1:0] upd_index = upd_addr[HIST_W-1:0] ^ upd_hist;
  wire [BTB_IDX_W-1:0] upd_slot = upd_addr[BTB_IDX_W-1:0];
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
      btb_tag_reg[upd_slot] <= {upd_kind, tag_of(upd_addr)};
      btb_target_reg[upd_slot] <= upd_target;
    end
  end

endmodule
