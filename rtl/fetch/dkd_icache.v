`include "dkd_defs.vh"

module dkd_icache (
    input wire clk,
    input wire rst_n,

    // f1 lookup, at most one port per cycle
    input  wire        lk_valid,
    input  wire [31:4] lk_addr,
    output wire        fill_write,

    // f2 result of the lookup
    output wire            f2_hit,
    output wire [4*33-1:0] f2_rdata,

    // miss of a live packet at pb
    input wire                  miss_valid,
    input wire [`DKD_CTX_W-1:0] miss_ctx,
    input wire [          31:6] miss_line,

    // contexts waiting for a fill, and those whose fill failed
    input  wire [`DKD_NCTX-1:0] ctx_kill,
    input  wire [`DKD_NCTX-1:0] err_taken,
    output wire [`DKD_NCTX-1:0] ctx_wait,
    output wire [`DKD_NCTX-1:0] ctx_err,

    // invalidate every line
    input wire inval,

    // line reads on the axi master
    output wire         ic_rd_valid,
    input  wire         ic_rd_ready,
    output wire         ic_rd_slot,
    output wire [ 31:0] ic_rd_addr,
    input  wire         line_beat_valid,
    input  wire [  2:0] line_beat_id,
    input  wire [  1:0] line_beat_index,
    input  wire [127:0] line_beat_data,
    input  wire         line_beat_err,
    input  wire         line_beat_last
);

  localparam integer C = `DKD_NCTX;
  localparam integer Xlen = `DKD_XLEN;
  localparam integer OpW = Xlen + 1;
  localparam integer Ways = 2;
  localparam integer Slots = 2;
  localparam integer SetW = 8;
  localparam integer Sets = 1 << SetW;
  localparam integer TagW = 18;
  localparam integer PreW = 16;
  localparam integer TagRamW = TagW + PreW;
  localparam integer RowW = 256;
  localparam integer BeatW = 128;
  localparam integer LineW = 26;
  localparam [31:0] NopWord = `DKD_NOP;
  localparam [2:0] IdFill0 = `DKD_RID_IFILL0;

  // lookup address fields
  wire [ SetW-1:0] lk_set = lk_addr[13:6];
  wire             lk_half = lk_addr[5];

  // fill beats of this cache
  wire             beat_here = line_beat_valid & (line_beat_id[2:1] == IdFill0[2:1]);
  wire             beat_slot = line_beat_id[0];
  wire             beat_odd = line_beat_index[0];
  wire             beat_half = line_beat_index[1];

  // fill slots
  reg  [Slots-1:0] slot_busy_reg;
  reg  [Slots-1:0] slot_req_reg;
  reg  [Slots-1:0] slot_done_reg;
  reg  [Slots-1:0] slot_err_reg;
  reg  [Slots-1:0] slot_drop_reg;
  reg  [Slots-1:0] slot_way_reg;
  reg  [LineW-1:0] slot_line_reg                                                     [0:Slots-1];
  reg  [BeatW-1:0] slot_beat_reg                                                     [0:Slots-1];
  reg  [ PreW-1:0] slot_pre_reg                                                      [0:Slots-1];

  // predecode of the arriving beat, one valid bit per operation
  wire [      3:0] beat_pre;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_pre
      assign beat_pre[lane] = (line_beat_data[lane*Xlen+:Xlen] != NopWord);
    end
  endgenerate

  // array writes: an odd beat writes one row, the last one also the tag
  wire fill_row = beat_here & beat_odd;
  wire fill_tag = fill_row & beat_half;
  wire [SetW-1:0] fill_set = slot_line_reg[beat_slot][SetW-1:0];
  wire fill_way = slot_way_reg[beat_slot];
  wire [PreW-1:0] fill_pre = {beat_pre, slot_pre_reg[beat_slot][11:0]};
  wire [TagW-1:0] fill_tag_value = slot_line_reg[beat_slot][LineW-1:SetW];
  wire fill_bad = slot_err_reg[beat_slot] | line_beat_err | slot_drop_reg[beat_slot] | inval;

  assign fill_write = fill_row;

  // data macros: way w keeps packets 0 and 1 of a line in macro 2w, 2 and 3 in 2w+1
  wire [RowW-1:0] data_rdata[0:2*Ways-1];
  wire [TagRamW-1:0] tag_rdata[0:Ways-1];

  genvar way;
  genvar half;
  generate
    for (way = 0; way < Ways; way = way + 1) begin : g_way
      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire write = fill_row & (fill_way == way) & (beat_half == half);
        wire read = lk_valid & ~fill_row & (lk_half == half);

        dkd_ram_sp #(
            .DEPTH (Sets),
            .WIDTH (RowW),
            .ADDR_W(SetW)
        ) u_data (
            .clk  (clk),
            .en   (write | read),
            .we   (write),
            .addr (write ? fill_set : lk_set),
            .wdata({line_beat_data, slot_beat_reg[beat_slot]}),
            .rdata(data_rdata[2*way+half])
        );
      end

      wire tag_write = fill_tag & (fill_way == way);

      dkd_ram_sp #(
          .DEPTH (Sets),
          .WIDTH (TagRamW),
          .ADDR_W(SetW)
      ) u_tag (
          .clk  (clk),
          .en   (tag_write | (lk_valid & ~fill_row)),
          .we   (tag_write),
          .addr (tag_write ? fill_set : lk_set),
          .wdata({fill_tag_value, fill_pre}),
          .rdata(tag_rdata[way])
      );
    end
  endgenerate

  // valid bits and the way used last, per set
  reg [Ways*Sets-1:0] valid_reg;
  reg [     Sets-1:0] last_way_reg;

  // f2 stage
  reg                 f2_valid_reg;
  reg [         31:4] f2_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= lk_valid & ~fill_row;
    end
  end

  always @(posedge clk) begin
    if (lk_valid) begin
      f2_addr_reg <= lk_addr;
    end
  end

  wire [ SetW-1:0] f2_set = f2_addr_reg[13:6];
  wire [ TagW-1:0] f2_tag = f2_addr_reg[31:14];
  wire             f2_half = f2_addr_reg[5];
  wire             f2_second = f2_addr_reg[4];
  wire [      1:0] f2_packet = f2_addr_reg[5:4];
  wire [ Ways-1:0] f2_way_hit;
  wire [4*OpW-1:0] f2_way_rdata                 [0:Ways-1];

  generate
    for (way = 0; way < Ways; way = way + 1) begin : g_hit
      localparam [0:0] WayBit = way;
      wire [RowW-1:0] row = data_rdata[2*way+f2_half];
      wire [BeatW-1:0] packet = f2_second ? row[RowW-1:BeatW] : row[BeatW-1:0];
      wire [3:0] pre = tag_rdata[way][f2_packet*4+:4];

      assign f2_way_hit[way] = valid_reg[{WayBit, f2_set}] & (tag_rdata[way][TagRamW-1:PreW] == f2_tag);

      for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
        assign f2_way_rdata[way][lane*OpW+:OpW] = {pre[lane], packet[lane*Xlen+:Xlen]};
      end
    end
  endgenerate

  assign f2_hit   = f2_valid_reg & (|f2_way_hit);
  assign f2_rdata = f2_way_hit[1] ? f2_way_rdata[1] : f2_way_rdata[0];

  // miss allocation: join a fill of the same line, else take a free slot.
  // a slot is free again in the cycle after its tag write
  wire [Slots-1:0] slot_match;
  wire [Slots-1:0] slot_free = ~slot_busy_reg | slot_done_reg;

  genvar slot;
  generate
    for (slot = 0; slot < Slots; slot = slot + 1) begin : g_match
      assign slot_match[slot] = slot_busy_reg[slot] & (slot_line_reg[slot] == miss_line);
    end
  endgenerate

  wire miss_landed = |(slot_match & slot_done_reg);
  wire miss_join = (|slot_match) & ~miss_landed;
  wire miss_alloc = miss_valid & ~(|slot_match) & (|slot_free);
  wire alloc_slot = ~slot_free[0];
  wire [SetW-1:0] miss_set = miss_line[SetW+5:6];
  wire             other_same_set = slot_busy_reg[~alloc_slot] & ~slot_done_reg[~alloc_slot] &
      (slot_line_reg[~alloc_slot][SetW-1:0] == miss_set);

  // victim: the way the other fill of this set leaves, an empty way, or the way not used last
  wire             victim = other_same_set ? ~slot_way_reg[~alloc_slot] :
                            ~valid_reg[{1'b0, miss_set}] ? 1'b0 :
                            ~valid_reg[{1'b1, miss_set}] ? 1'b1 : ~last_way_reg[miss_set];

  wire [Slots-1:0] wait_mask = miss_join ? slot_match : miss_alloc ? (alloc_slot ? 2'b10 : 2'b01) : 2'b11;
  wire wait_own = miss_join | miss_alloc;

  // address requests, slot 0 first, a presented request held until taken
  reg req_hold_reg;
  reg req_hold_slot_reg;
  wire req_slot = req_hold_reg ? req_hold_slot_reg : ~slot_req_reg[0];
  wire req_take = ic_rd_valid & ic_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_hold_reg <= 1'b0;
    end else begin
      req_hold_reg <= ic_rd_valid & ~ic_rd_ready;
    end
  end

  always @(posedge clk) begin
    req_hold_slot_reg <= req_slot;
  end

  assign ic_rd_valid = |slot_req_reg;
  assign ic_rd_slot  = req_slot;
  assign ic_rd_addr  = {slot_line_reg[req_slot], 6'd0};

  generate
    for (slot = 0; slot < Slots; slot = slot + 1) begin : g_slot
      wire alloc_here = miss_alloc & (alloc_slot == slot);
      wire beat_mine = beat_here & (beat_slot == slot);

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_busy_reg[slot] <= 1'b0;
          slot_req_reg[slot]  <= 1'b0;
          slot_done_reg[slot] <= 1'b0;
          slot_err_reg[slot]  <= 1'b0;
          slot_drop_reg[slot] <= 1'b0;
        end else begin
          if (alloc_here) begin
            slot_busy_reg[slot] <= 1'b1;
            slot_req_reg[slot]  <= 1'b1;
          end else if (slot_done_reg[slot]) begin
            slot_busy_reg[slot] <= 1'b0;
          end
          if (req_take & (req_slot == slot)) begin
            slot_req_reg[slot] <= 1'b0;
          end
          slot_done_reg[slot] <= beat_mine & line_beat_last;
          if (alloc_here) begin
            slot_err_reg[slot] <= 1'b0;
          end else if (beat_mine & line_beat_err) begin
            slot_err_reg[slot] <= 1'b1;
          end
          if (alloc_here) begin
            slot_drop_reg[slot] <= inval;
          end else if (inval) begin
            slot_drop_reg[slot] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (alloc_here) begin
          slot_line_reg[slot] <= miss_line;
          slot_way_reg[slot]  <= victim;
        end
        if (beat_mine & ~beat_odd) begin
          slot_beat_reg[slot] <= line_beat_data;
        end
        if (beat_mine) begin
          slot_pre_reg[slot][line_beat_index*4+:4] <= beat_pre;
        end
      end
    end
  endgenerate

  // valid bits: cleared for the victim at allocation and by an invalidation,
  // set by a fill that ends without an error
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= {Ways * Sets{1'b0}};
      last_way_reg <= {Sets{1'b0}};
    end else begin
      if (inval) begin
        valid_reg <= {Ways * Sets{1'b0}};
      end else begin
        if (miss_alloc) begin
          valid_reg[{victim, miss_set}] <= 1'b0;
        end
        if (fill_tag & ~fill_bad) begin
          valid_reg[{fill_way, fill_set}] <= 1'b1;
        end
      end
      if (f2_hit) begin
        last_way_reg[f2_set] <= f2_way_hit[1];
      end else if (fill_tag & ~fill_bad) begin
        last_way_reg[fill_set] <= fill_way;
      end
    end
  end

  // contexts waiting for fills
  reg [C-1:0] wait_reg;
  reg [C-1:0] wait_own_reg;
  reg [C-1:0] err_reg;
  reg [Slots-1:0] wait_slot_reg[0:C-1];

  genvar ctx;
  generate
    for (ctx = 0; ctx < C; ctx = ctx + 1) begin : g_ctx
      wire missed = miss_valid & (miss_ctx == ctx) & ~miss_landed & ~ctx_kill[ctx];
      wire [Slots-1:0] woken = wait_slot_reg[ctx] & slot_done_reg;
      wire failed = |(woken & slot_err_reg & ~slot_drop_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg[ctx] <= 1'b0;
          wait_own_reg[ctx] <= 1'b0;
          err_reg[ctx] <= 1'b0;
        end else if (ctx_kill[ctx]) begin
          wait_reg[ctx] <= 1'b0;
          err_reg[ctx]  <= 1'b0;
        end else if (missed) begin
          wait_reg[ctx] <= 1'b1;
          wait_own_reg[ctx] <= wait_own;
        end else if (wait_reg[ctx] & (|woken)) begin
          wait_reg[ctx] <= 1'b0;
          err_reg[ctx]  <= wait_own_reg[ctx] & failed;
        end else if (err_taken[ctx]) begin
          err_reg[ctx] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (missed) begin
          wait_slot_reg[ctx] <= wait_mask;
        end
      end
    end
  endgenerate

  assign ctx_wait = wait_reg;
  assign ctx_err  = err_reg;

endmodule
