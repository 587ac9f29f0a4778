`include "dkd_defs.vh"

module dkd_dcache_c2 (
    // request in c2 and the rows it read
    input wire [ `DKD_DC_LINE_W-1:0] c2_line,
    input wire [                1:0] c2_word,
    input wire [     `DKD_CTX_W-1:0] c2_ctx,
    input wire [   `DKD_DC_RQ_W-1:0] c2_kind,
    input wire [  `DKD_DC_WAY_W-1:0] c2_way,
    input wire [   `DKD_DC_WAYS-1:0] c2_valid,
    input wire [   `DKD_DC_WAYS-1:0] c2_dirty,
    input wire [              127:0] tag_rdata,
    input wire [`DKD_DC_WAYS*39-1:0] data_rdata,
    input wire [  `DKD_DC_WAY_W-1:0] repl,

    // drain data
    input wire [`DKD_NCTX*32-1:0] sd_data,
    input wire [ `DKD_NCTX*4-1:0] sd_strb,

    // mshr table and refill end
    input wire [               `DKD_DC_MSHRS-1:0] mshr_busy,
    input wire [`DKD_DC_MSHRS*`DKD_DC_LINE_W-1:0] mshr_line,
    input wire                                    fill_valid,
    input wire [              `DKD_DC_MSHR_W-1:0] fill_id,

    // hit
    output wire                     hit,
    output wire [`DKD_DC_WAY_W-1:0] hit_way,
    output wire [             31:0] hit_word,
    output wire                     hit_dirty,
    output wire [             31:0] merged,

    // miss: retry now, join the line's mshr or allocate one, else wait for any fill
    output wire                      line_busy,
    output wire [`DKD_DC_MSHR_W-1:0] line_mshr,
    output wire                      line_finishing,
    output wire                      miss_join,
    output wire                      miss_alloc,
    output wire                      miss_retry,
    output wire [`DKD_DC_MSHR_W-1:0] miss_mshr,
    output wire [ `DKD_DC_WAY_W-1:0] victim_way,
    output wire                      victim_valid,
    output wire [              63:0] victim_row,

    // cache operations
    output wire                     walk_none,
    output wire [`DKD_DC_TAG_W-1:0] walk_tag,
    output wire                     cmo_all,
    output wire [`DKD_DC_WAY_W-1:0] cmo_way,
    output wire                     cmo_dirty,
    output wire                     cmo_flush,

    // write-back read group
    output reg [127:0] group_data
);

  localparam integer Ways = `DKD_DC_WAYS;
  localparam integer WayW = `DKD_DC_WAY_W;
  localparam integer SetW = `DKD_DC_SET_W;
  localparam integer TagW = `DKD_DC_TAG_W;
  localparam integer LineW = `DKD_DC_LINE_W;
  localparam integer Mshrs = `DKD_DC_MSHRS;
  localparam integer MshrW = `DKD_DC_MSHR_W;

  function automatic [1:0] lane;
    input [1:0] a;
    input [1:0] b;
    begin
      lane = a + b;
    end
  endfunction

  function automatic [WayW-1:0] lowest;
    input [Ways-1:0] bits;
    integer k;
    begin
      lowest = {WayW{1'b0}};
      for (k = Ways - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          lowest = k[WayW-1:0];
        end
      end
    end
  endfunction

  // tag compare, with the valid and dirty bits of this cycle
  wire [SetW-1:0] c2_set = c2_line[SetW-1:0];
  wire [TagW-1:0] c2_tag = c2_line[SetW+:TagW];
  reg [Ways*TagW-1:0] c2_tags;
  reg [Ways-1:0] c2_match;
  integer w;

  always @* begin
    for (w = 0; w < Ways; w = w + 1) begin
      c2_tags[w*TagW+:TagW] = tag_rdata[(w/2)*64+(w%2)*32+:TagW];
      c2_match[w] = c2_valid[w] && (c2_tags[w*TagW+:TagW] == c2_tag);
    end
  end

  wire [1:0] hit_lane = lane(hit_way, c2_word);

  assign hit = |c2_match;
  assign hit_way = lowest(c2_match);
  assign hit_word = data_rdata[hit_lane*39+:32];
  assign hit_dirty = c2_dirty[hit_way];

  // mshr match of the line
  reg [Mshrs-1:0] line_match;
  reg [Mshrs-1:0] set_match;
  integer m;

  always @* begin
    for (m = 0; m < Mshrs; m = m + 1) begin
      line_match[m] = mshr_busy[m] && (mshr_line[m*LineW+:LineW] == c2_line);
      set_match[m]  = mshr_busy[m] && (mshr_line[m*LineW+:SetW] == c2_set);
    end
  end

  wire [MshrW-1:0] free_mshr = lowest(~mshr_busy);
  wire mshr_full = &mshr_busy;

  assign line_busy = |line_match;
  assign line_mshr = lowest(line_match);
  assign line_finishing = fill_valid && (fill_id == line_mshr);
  assign miss_join = line_busy && !line_finishing;
  assign miss_alloc = !line_busy && !(|set_match) && !mshr_full;
  assign miss_retry = (line_busy && line_finishing) || (!line_busy && !miss_alloc && fill_valid);
  assign miss_mshr = miss_join ? line_mshr : free_mshr;

  // victim: the lowest invalid way, else the counter
  assign victim_way = (&c2_valid) ? repl : lowest(~c2_valid);
  assign victim_valid = c2_valid[victim_way];
  assign victim_row = tag_rdata[victim_way[1]*64+:64];

  // walk of the whole-cache operations
  wire walk_flush = (c2_kind == `DKD_DC_RQ_FLUSHALL);
  wire [Ways-1:0] walk_want = walk_flush ? c2_valid : (c2_valid & c2_dirty);
  wire [WayW-1:0] walk_way = lowest(walk_want);

  assign walk_none = (walk_want == {Ways{1'b0}});
  assign walk_tag  = c2_tags[walk_way*TagW+:TagW];

  // cmo target
  assign cmo_all   = (c2_kind == `DKD_DC_RQ_CLEANALL) || (c2_kind == `DKD_DC_RQ_FLUSHALL);
  assign cmo_way   = cmo_all ? walk_way : hit_way;
  assign cmo_dirty = c2_dirty[cmo_way] & c2_valid[cmo_way];
  assign cmo_flush = (c2_kind == `DKD_DC_RQ_FLUSH) || (c2_kind == `DKD_DC_RQ_FLUSHALL);

  // merged drain word
  wire [31:0] drain_data = sd_data[c2_ctx*32+:32];
  wire [ 3:0] drain_strb = sd_strb[c2_ctx*4+:4];
  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_merge
      assign merged[b*8+:8] = drain_strb[b] ? drain_data[b*8+:8] : hit_word[b*8+:8];
    end
  endgenerate

  // group of a write-back read, word j of the group from ram (way + j) mod 4
  reg [1:0] group_lane;
  always @* begin
    group_data = 128'd0;
    group_lane = 2'd0;
    for (w = 0; w < Ways; w = w + 1) begin
      group_lane = lane(c2_way, w[1:0]);
      group_data[w*32+:32] = data_rdata[group_lane*39+:32];
    end
  end

endmodule
