`include "dkd_defs.vh"

module dkd_dcache_c1 (
    input wire clk,
    input wire rst_n,

    // ex1 lookup
    input wire        lk_valid,
    input wire [31:2] lk_addr,

    // queued requests
    input wire [              `DKD_NCTX-1:0] op_ask,
    input wire [              `DKD_NCTX-1:0] rq_valid,
    input wire [ `DKD_NCTX*`DKD_DC_RQ_W-1:0] rq_kind,
    input wire [           `DKD_NCTX*32-1:0] rq_addr,
    input wire [`DKD_NCTX*`DKD_DC_SET_W-1:0] op_set,
    input wire [              `DKD_NCTX-1:0] drain_idle,
    input wire [              `DKD_NCTX-1:0] sd_valid,
    input wire [           `DKD_NCTX*32-1:0] sd_addr,

    // refill beats
    input wire         line_beat_valid,
    input wire [  2:0] line_beat_id,
    input wire [  1:0] line_beat_index,
    input wire [127:0] line_beat_data,
    input wire         line_beat_last,
    input wire         fill_err,

    // mshr table and victims
    input wire [`DKD_DC_MSHRS*`DKD_DC_LINE_W-1:0] mshr_line,
    input wire [ `DKD_DC_MSHRS*`DKD_DC_WAY_W-1:0] mshr_way,
    input wire [            `DKD_DC_MSHRS*64-1:0] mshr_row,
    input wire [               `DKD_DC_MSHRS-1:0] victim_req,

    // cache state
    input wire [`DKD_DC_WAYS*(1<<`DKD_DC_SET_W)-1:0] valid,
    input wire [`DKD_DC_WAYS*(1<<`DKD_DC_SET_W)-1:0] dirty,
    input wire                                       pw_valid,
    input wire [                               12:2] pw_addr,
    input wire [                  `DKD_DC_WAY_W-1:0] pw_way,
    input wire [                               31:0] pw_data,
    input wire                                       job_valid,
    input wire [                  `DKD_DC_SET_W-1:0] job_set,
    input wire [                  `DKD_DC_WAY_W-1:0] job_way,
    input wire [                                1:0] job_group,
    input wire                                       store_in_flight,
    input wire                                       c2_cmo,
    input wire                                       eb_free_any,
    input wire                                       clash,

    // grants
    output wire c1_beat,
    output wire c1_write,
    output wire c1_load,
    output wire c1_job,
    output wire c1_victim,
    output wire c1_pick,

    // the granted queue request
    output wire                    pick_drain,
    output wire [  `DKD_CTX_W-1:0] pick_ctx,
    output wire [`DKD_DC_RQ_W-1:0] pick_kind,
    output wire [            31:2] look_addr,

    // the refill beat and the victim
    output wire [ `DKD_DC_SET_W-1:0] beat_set,
    output wire [ `DKD_DC_WAY_W-1:0] beat_way,
    output reg  [`DKD_DC_MSHR_W-1:0] victim_id,
    output wire [ `DKD_DC_SET_W-1:0] victim_set,
    output wire [ `DKD_DC_WAY_W-1:0] victim_slot,
    output wire [ `DKD_DC_TAG_W-1:0] victim_tag,
    output wire                      victim_dirty,

    // ram read data in c2
    output wire [`DKD_DC_WAYS*39-1:0] data_rdata,
    output wire [              127:0] tag_rdata
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Ways = `DKD_DC_WAYS;
  localparam integer WayW = `DKD_DC_WAY_W;
  localparam integer SetW = `DKD_DC_SET_W;
  localparam integer Sets = 1 << SetW;
  localparam integer TagW = `DKD_DC_TAG_W;
  localparam integer LineW = `DKD_DC_LINE_W;
  localparam integer Mshrs = `DKD_DC_MSHRS;
  localparam integer MshrW = `DKD_DC_MSHR_W;
  localparam integer RqW = `DKD_DC_RQ_W;
  localparam integer DataAw = SetW + 4;
  localparam integer Req = 2 * Ctx;
  localparam integer ReqW = CtxW + 1;

  function automatic [1:0] lane;
    input [1:0] a;
    input [1:0] b;
    begin
      lane = a + b;
    end
  endfunction

  function automatic [1:0] lane_back;
    input [1:0] a;
    input [1:0] b;
    begin
      lane_back = a - b;
    end
  endfunction

  // refill beat of a d-cache mshr, ids 4 and 5 belong to the i-cache
  wire beat_mine = line_beat_valid & ~line_beat_id[2];
  wire [MshrW-1:0] beat_mshr = line_beat_id[MshrW-1:0];
  wire [63:0] beat_row = mshr_row[beat_mshr*64+:64];
  wire [TagW-1:0] beat_tag = mshr_line[beat_mshr*LineW+SetW+:TagW];

  assign beat_set = mshr_line[beat_mshr*LineW+:SetW];
  assign beat_way = mshr_way[beat_mshr*WayW+:WayW];

  // the ex1 load yields c1 to the queue after it has kept it from a waiting
  // request for seven cycles in a row, so that misses and drains progress
  reg [2:0] starve_reg;
  reg [ReqW-1:0] rr_reg;
  reg victim_any;
  reg pick_any;
  wire queue_waiting = job_valid | victim_any | pick_any;
  wire load_yields = (starve_reg == 3'd7);
  wire c1_queue = ~c1_beat & ~pw_valid & (~lk_valid | load_yields);

  assign c1_beat  = beat_mine;
  assign c1_write = ~c1_beat & pw_valid;
  assign c1_load  = ~c1_beat & ~pw_valid & lk_valid & ~load_yields;
  assign c1_job   = c1_queue & job_valid;

  // victim start, never beside a cmo step in c2
  integer m;
  always @* begin
    victim_id  = {MshrW{1'b0}};
    victim_any = 1'b0;
    for (m = Mshrs - 1; m >= 0; m = m - 1) begin
      if (victim_req[m]) begin
        victim_id  = m[MshrW-1:0];
        victim_any = 1'b1;
      end
    end
  end

  wire [63:0] victim_row = mshr_row[victim_id*64+:64];

  assign victim_set = mshr_line[victim_id*LineW+:SetW];
  assign victim_slot = mshr_way[victim_id*WayW+:WayW];
  assign victim_tag = victim_row[victim_slot[0]*32+:TagW];
  assign victim_dirty = valid[{victim_set, victim_slot}] & dirty[{victim_set, victim_slot}];
  assign c1_victim = c1_queue & ~job_valid & victim_any & ~store_in_flight & ~c2_cmo &
                     (~victim_dirty | (eb_free_any & ~clash));

  // operations and drains, round robin. a store is not granted beside a cmo
  // in c2, because the cmo may start a write-back of the line it would hit
  reg [Req-1:0] req;
  integer c;
  always @* begin
    for (c = 0; c < Ctx; c = c + 1) begin
      req[c] = op_ask[c] && rq_valid[c] &&
          ((rq_kind[c*RqW+:RqW] == `DKD_DC_RQ_LOAD) || (!store_in_flight && !job_valid && !c2_cmo));
      req[Ctx+c] = drain_idle[c] && sd_valid[c] && !store_in_flight && !job_valid && !c2_cmo;
    end
  end

  reg [ReqW-1:0] pick;
  integer r;
  reg [ReqW-1:0] idx;
  always @* begin
    pick = {ReqW{1'b0}};
    pick_any = 1'b0;
    for (r = 0; r < Req; r = r + 1) begin
      idx = rr_reg + r[ReqW-1:0];
      if (!pick_any && req[idx]) begin
        pick = idx;
        pick_any = 1'b1;
      end
    end
  end

  wire pick_all = (pick_kind == `DKD_DC_RQ_CLEANALL) || (pick_kind == `DKD_DC_RQ_FLUSHALL);
  wire [31:2] pick_addr = pick_drain ? sd_addr[pick_ctx*32+2+:30] :
      pick_all ? {1'b1, 18'd0, op_set[pick_ctx*SetW+:SetW], 4'd0} : rq_addr[pick_ctx*32+2+:30];

  assign c1_pick = c1_queue & ~job_valid & ~c1_victim & pick_any;
  assign pick_drain = pick[CtxW];
  assign pick_ctx = pick[CtxW-1:0];
  assign pick_kind = rq_kind[pick_ctx*RqW+:RqW];
  assign look_addr = c1_load ? lk_addr : pick_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {ReqW{1'b0}};
      starve_reg <= 3'd0;
    end else begin
      if (c1_load && queue_waiting) begin
        starve_reg <= starve_reg + 1'b1;
      end else if (!c1_beat && !c1_write) begin
        starve_reg <= 3'd0;
      end
      if (c1_pick) begin
        rr_reg <= pick + 1'b1;
      end
    end
  end

  // ram port
  reg [Ways-1:0] data_en;
  reg [Ways-1:0] data_we;
  reg [Ways*DataAw-1:0] data_addr;
  reg [Ways*32-1:0] data_wdata;
  reg [1:0] tag_en;
  reg [1:0] tag_we;
  reg [SetW-1:0] tag_addr;
  reg [63:0] tag_wdata;
  reg [1:0] slot_word;
  wire [1:0] pw_lane = lane(pw_way, pw_addr[3:2]);
  integer w;

  always @* begin
    data_en = {Ways{1'b0}};
    data_we = {Ways{1'b0}};
    data_addr = {Ways * DataAw{1'b0}};
    data_wdata = {Ways * 32{1'b0}};
    tag_en = 2'b00;
    tag_we = 2'b00;
    tag_addr = look_addr[12:6];
    tag_wdata = 64'd0;
    slot_word = 2'd0;
    for (w = 0; w < Ways; w = w + 1) begin
      if (c1_beat) begin
        slot_word = lane_back(w[1:0], beat_way);
        data_en[w] = 1'b1;
        data_we[w] = 1'b1;
        data_addr[w*DataAw+:DataAw] = {beat_set, line_beat_index, slot_word};
        data_wdata[w*32+:32] = line_beat_data[slot_word*32+:32];
      end else if (c1_write) begin
        data_en[w] = (pw_lane == w[1:0]);
        data_we[w] = 1'b1;
        data_addr[w*DataAw+:DataAw] = pw_addr;
        data_wdata[w*32+:32] = pw_data;
      end else if (c1_job || c1_victim) begin
        slot_word = lane_back(w[1:0], c1_job ? job_way : victim_slot);
        data_en[w] = 1'b1;
        data_addr[w*DataAw+:DataAw] = c1_job ? {job_set, job_group, slot_word} :
                                               {victim_set, 2'd0, slot_word};
      end else if (c1_load || c1_pick) begin
        data_en[w] = 1'b1;
        data_addr[w*DataAw+:DataAw] = look_addr[12:2];
      end
    end
    if (c1_beat) begin
      tag_addr = beat_set;
      if (line_beat_last && !(fill_err)) begin
        tag_en[beat_way[1]] = 1'b1;
        tag_we[beat_way[1]] = 1'b1;
        tag_wdata = beat_row;
        tag_wdata[beat_way[0]*32+:32] = {{(32 - TagW) {1'b0}}, beat_tag};
      end
    end else if (c1_load || c1_pick) begin
      tag_en = 2'b11;
    end
  end

  // data in four word lanes, tags of two ways per ram
  genvar g;
  generate
    for (g = 0; g < Ways; g = g + 1) begin : g_data
      dkd_ram_sp #(
          .DEPTH (Sets * 16),
          .WIDTH (39),
          .ADDR_W(DataAw)
      ) u_data (
          .clk  (clk),
          .en   (data_en[g]),
          .we   (data_we[g]),
          .addr (data_addr[g*DataAw+:DataAw]),
          .wdata({7'd0, data_wdata[g*32+:32]}),
          .rdata(data_rdata[g*39+:39])
      );
    end
    for (g = 0; g < 2; g = g + 1) begin : g_tag
      dkd_ram_sp #(
          .DEPTH (Sets),
          .WIDTH (64),
          .ADDR_W(SetW)
      ) u_tag (
          .clk  (clk),
          .en   (tag_en[g]),
          .we   (tag_we[g]),
          .addr (tag_addr),
          .wdata(tag_wdata),
          .rdata(tag_rdata[g*64+:64])
      );
    end
  endgenerate

endmodule
