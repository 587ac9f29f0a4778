`include "dkd_defs.vh"

module dkd_mshr (
    input wire clk,
    input wire rst_n,

    // allocation from the c2 stage
    input wire                      alloc_valid,
    input wire [`DKD_DC_MSHR_W-1:0] alloc_id,
    input wire [`DKD_DC_LINE_W-1:0] alloc_line,
    input wire [ `DKD_DC_WAY_W-1:0] alloc_way,
    input wire [    `DKD_CTX_W-1:0] alloc_ctx,
    input wire                      alloc_victim,
    input wire [              63:0] alloc_row,

    // mshr table
    output wire [               `DKD_DC_MSHRS-1:0] mshr_busy,
    output wire [`DKD_DC_MSHRS*`DKD_DC_LINE_W-1:0] mshr_line,
    output wire [ `DKD_DC_MSHRS*`DKD_DC_WAY_W-1:0] mshr_way,
    output wire [            `DKD_DC_MSHRS*64-1:0] mshr_row,
    output wire [    `DKD_DC_MSHRS*`DKD_CTX_W-1:0] mshr_ctx,

    // victim handling by the cache
    output wire [`DKD_DC_MSHRS-1:0] victim_req,
    input  wire [`DKD_DC_MSHRS-1:0] victim_start,
    input  wire [`DKD_DC_MSHRS-1:0] victim_done,

    // refill end
    output wire                      fill_valid,
    output wire [`DKD_DC_MSHR_W-1:0] fill_id,
    output wire                      fill_err,

    // eviction buffer
    output wire                      eb_free_any,
    output wire [  `DKD_DC_EB_W-1:0] eb_free_id,
    input  wire                      eb_alloc,
    input  wire [`DKD_DC_LINE_W-1:0] eb_alloc_line,
    input  wire [ `DKD_DC_SET_W-1:0] eb_alloc_set,
    input  wire [ `DKD_DC_WAY_W-1:0] eb_alloc_way,
    input  wire [    `DKD_CTX_W-1:0] eb_alloc_ctx,
    input  wire                      eb_alloc_cmo,
    input  wire                      eb_fill,
    input  wire [  `DKD_DC_EB_W-1:0] eb_fill_id,
    input  wire [               1:0] eb_fill_group,
    input  wire [             127:0] eb_fill_data,
    input  wire [ `DKD_DC_SET_W-1:0] clash_set,
    input  wire [ `DKD_DC_WAY_W-1:0] clash_way,
    output wire                      clash,
    input  wire [`DKD_DC_LINE_W-1:0] cmo_line,
    output wire                      cmo_line_in_eb,
    output wire [     `DKD_NCTX-1:0] wb_busy,

    // axi master
    output wire         dc_rd_valid,
    input  wire         dc_rd_ready,
    output wire [  1:0] dc_rd_mshr,
    output wire [ 31:0] dc_rd_addr,
    input  wire         line_beat_valid,
    input  wire [  2:0] line_beat_id,
    input  wire         line_beat_err,
    input  wire         line_beat_last,
    output wire         dc_wb_valid,
    input  wire         dc_wb_ready,
    output wire [  1:0] dc_wb_tag,
    output wire [ 31:0] dc_wb_addr,
    output wire [511:0] dc_wb_data,
    input  wire         dc_wb_resp_valid,
    input  wire [  1:0] dc_wb_resp_tag,
    input  wire         dc_wb_resp_err,

    // write-back errors, held until taken
    output wire                  err_valid,
    input  wire                  err_taken,
    output wire [`DKD_CTX_W-1:0] err_ctx,
    output wire [          31:0] err_addr
);

  localparam integer Mshrs = `DKD_DC_MSHRS;
  localparam integer MshrW = `DKD_DC_MSHR_W;
  localparam integer Ebs = `DKD_DC_EBS;
  localparam integer EbW = `DKD_DC_EB_W;
  localparam integer LineW = `DKD_DC_LINE_W;
  localparam integer SetW = `DKD_DC_SET_W;
  localparam integer WayW = `DKD_DC_WAY_W;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Ctx = `DKD_NCTX;

  localparam [2:0] MsFree = 3'd0;
  localparam [2:0] MsVictim = 3'd1;
  localparam [2:0] MsEvict = 3'd2;
  localparam [2:0] MsHold = 3'd3;
  localparam [2:0] MsRead = 3'd4;

  localparam [1:0] EbFree = 2'd0;
  localparam [1:0] EbFill = 2'd1;
  localparam [1:0] EbSend = 2'd2;
  localparam [1:0] EbResp = 2'd3;

  // mshr and eviction buffer state
  reg [Mshrs*3-1:0] ms_state_reg;
  reg [Mshrs*LineW-1:0] ms_line_reg;
  reg [Mshrs*WayW-1:0] ms_way_reg;
  reg [Mshrs*64-1:0] ms_row_reg;
  reg [Mshrs*CtxW-1:0] ms_ctx_reg;
  reg [Mshrs-1:0] ms_err_reg;

  reg [Ebs*2-1:0] eb_state_reg;
  reg [Ebs*LineW-1:0] eb_line_reg;
  reg [Ebs*SetW-1:0] eb_set_reg;
  reg [Ebs*WayW-1:0] eb_way_reg;
  reg [Ebs*CtxW-1:0] eb_ctx_reg;
  reg [Ebs-1:0] eb_cmo_reg;
  reg [Ebs-1:0] eb_err_reg;
  reg [Ebs*512-1:0] eb_data_reg;

  integer i;
  integer k;

  // line held by the eviction buffer or waiting for its write response
  reg [Mshrs-1:0] line_in_eb;
  always @* begin
    for (i = 0; i < Mshrs; i = i + 1) begin
      line_in_eb[i] = 1'b0;
      for (k = 0; k < Ebs; k = k + 1) begin
        if (eb_state_reg[k*2+:2] != EbFree && eb_line_reg[k*LineW+:LineW] == ms_line_reg[i*LineW+:LineW]) begin
          line_in_eb[i] = 1'b1;
        end
      end
    end
  end

  // read address, lowest mshr first, held until taken
  reg ar_lock_reg;
  reg [MshrW-1:0] ar_lock_id_reg;
  reg [MshrW-1:0] ar_id;
  reg ar_any;
  always @* begin
    ar_id  = ar_lock_id_reg;
    ar_any = ar_lock_reg;
    for (i = Mshrs - 1; i >= 0; i = i - 1) begin
      if (!ar_lock_reg && ms_state_reg[i*3+:3] == MsHold && !line_in_eb[i]) begin
        ar_id  = i[MshrW-1:0];
        ar_any = 1'b1;
      end
    end
  end

  assign dc_rd_valid = ar_any;
  assign dc_rd_mshr  = ar_id;
  assign dc_rd_addr  = {ms_line_reg[ar_id*LineW+:LineW], 6'd0};
  wire ar_fire = ar_any & dc_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_lock_reg <= 1'b0;
    end else begin
      ar_lock_reg <= ar_any & ~dc_rd_ready;
    end
  end

  always @(posedge clk) begin
    ar_lock_id_reg <= ar_id;
  end

  // beats of ids 4 and 5 belong to the i-cache
  wire beat_mine = line_beat_valid & ~line_beat_id[2];
  wire [MshrW-1:0] beat_id = line_beat_id[MshrW-1:0];
  wire beat_end = beat_mine & line_beat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      ms_state_reg <= {Mshrs * 3{1'b0}};
      ms_err_reg   <= {Mshrs{1'b0}};
    end else begin
      for (i = 0; i < Mshrs; i = i + 1) begin
        case (ms_state_reg[i*3+:3])
          MsFree: begin
            if (alloc_valid && alloc_id == i[MshrW-1:0]) begin
              ms_state_reg[i*3+:3] <= alloc_victim ? MsVictim : MsHold;
              ms_err_reg[i] <= 1'b0;
            end
          end
          MsVictim: begin
            if (victim_done[i]) begin
              ms_state_reg[i*3+:3] <= MsHold;
            end else if (victim_start[i]) begin
              ms_state_reg[i*3+:3] <= MsEvict;
            end
          end
          MsEvict: begin
            if (victim_done[i]) begin
              ms_state_reg[i*3+:3] <= MsHold;
            end
          end
          MsHold: begin
            if (ar_fire && ar_id == i[MshrW-1:0]) begin
              ms_state_reg[i*3+:3] <= MsRead;
            end
          end
          MsRead: begin
            if (beat_mine && beat_id == i[MshrW-1:0]) begin
              ms_err_reg[i] <= ms_err_reg[i] | line_beat_err;
              if (line_beat_last) begin
                ms_state_reg[i*3+:3] <= MsFree;
              end
            end
          end
          default: begin
            ms_state_reg[i*3+:3] <= MsFree;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      ms_line_reg[alloc_id*LineW+:LineW] <= alloc_line;
      ms_way_reg[alloc_id*WayW+:WayW] <= alloc_way;
      ms_row_reg[alloc_id*64+:64] <= alloc_row;
      ms_ctx_reg[alloc_id*CtxW+:CtxW] <= alloc_ctx;
    end
  end

  genvar m;
  generate
    for (m = 0; m < Mshrs; m = m + 1) begin : g_mshr
      assign mshr_busy[m]  = ms_state_reg[m*3+:3] != MsFree;
      assign victim_req[m] = ms_state_reg[m*3+:3] == MsVictim;
    end
  endgenerate

  assign mshr_line  = ms_line_reg;
  assign mshr_way   = ms_way_reg;
  assign mshr_row   = ms_row_reg;
  assign mshr_ctx   = ms_ctx_reg;
  assign fill_valid = beat_end;
  assign fill_id    = beat_id;
  assign fill_err   = ms_err_reg[beat_id] | line_beat_err;

  // eviction buffer allocation, lowest free entry
  reg [EbW-1:0] free_id;
  reg free_any;
  always @* begin
    free_id  = {EbW{1'b0}};
    free_any = 1'b0;
    for (i = Ebs - 1; i >= 0; i = i - 1) begin
      if (eb_state_reg[i*2+:2] == EbFree) begin
        free_id  = i[EbW-1:0];
        free_any = 1'b1;
      end
    end
  end

  assign eb_free_any = free_any;
  assign eb_free_id  = free_id;

  // an unanswered write-back from the same set and way
  reg clash_any;
  reg [Ctx-1:0] busy_ctx;
  always @* begin
    clash_any = 1'b0;
    busy_ctx  = {Ctx{1'b0}};
    for (i = 0; i < Ebs; i = i + 1) begin
      if (eb_state_reg[i*2+:2] != EbFree) begin
        if (eb_set_reg[i*SetW+:SetW] == clash_set && eb_way_reg[i*WayW+:WayW] == clash_way) begin
          clash_any = 1'b1;
        end
        if (eb_cmo_reg[i]) begin
          busy_ctx[eb_ctx_reg[i*CtxW+:CtxW]] = 1'b1;
        end
      end
    end
  end

  assign clash   = clash_any;
  assign wb_busy = busy_ctx;

  // line of a cmo by address with an unanswered write-back
  reg cmo_hold;
  always @* begin
    cmo_hold = 1'b0;
    for (i = 0; i < Ebs; i = i + 1) begin
      if (eb_state_reg[i*2+:2] != EbFree && eb_line_reg[i*LineW+:LineW] == cmo_line) begin
        cmo_hold = 1'b1;
      end
    end
  end

  assign cmo_line_in_eb = cmo_hold;

  // write-back send, lowest entry first, held until taken
  reg send_lock_reg;
  reg [EbW-1:0] send_lock_id_reg;
  reg [EbW-1:0] send_id;
  reg send_any;
  always @* begin
    send_id  = send_lock_id_reg;
    send_any = send_lock_reg;
    for (i = Ebs - 1; i >= 0; i = i - 1) begin
      if (!send_lock_reg && eb_state_reg[i*2+:2] == EbSend) begin
        send_id  = i[EbW-1:0];
        send_any = 1'b1;
      end
    end
  end

  assign dc_wb_valid = send_any;
  assign dc_wb_tag   = send_id;
  assign dc_wb_addr  = {eb_line_reg[send_id*LineW+:LineW], 6'd0};
  assign dc_wb_data  = eb_data_reg[send_id*512+:512];
  wire send_fire = send_any & dc_wb_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_lock_reg <= 1'b0;
    end else begin
      send_lock_reg <= send_any & ~dc_wb_ready;
    end
  end

  always @(posedge clk) begin
    send_lock_id_reg <= send_id;
  end

  // error report, lowest entry first
  reg [EbW-1:0] err_id;
  always @* begin
    err_id = {EbW{1'b0}};
    for (i = Ebs - 1; i >= 0; i = i - 1) begin
      if (eb_err_reg[i]) begin
        err_id = i[EbW-1:0];
      end
    end
  end

  // an entry answered with an error stays taken until its error is reported,
  // so that a fence of its context waits for the report
  always @(posedge clk) begin
    if (!rst_n) begin
      eb_state_reg <= {Ebs * 2{1'b0}};
      eb_err_reg   <= {Ebs{1'b0}};
    end else begin
      for (i = 0; i < Ebs; i = i + 1) begin
        case (eb_state_reg[i*2+:2])
          EbFree: begin
            if (eb_alloc && free_id == i[EbW-1:0]) begin
              eb_state_reg[i*2+:2] <= EbFill;
            end
          end
          EbFill: begin
            if (eb_fill && eb_fill_id == i[EbW-1:0] && eb_fill_group == 2'd3) begin
              eb_state_reg[i*2+:2] <= EbSend;
            end
          end
          EbSend: begin
            if (send_fire && send_id == i[EbW-1:0]) begin
              eb_state_reg[i*2+:2] <= EbResp;
            end
          end
          default: begin
            if (eb_err_reg[i]) begin
              if (err_taken && err_id == i[EbW-1:0]) begin
                eb_err_reg[i] <= 1'b0;
                eb_state_reg[i*2+:2] <= EbFree;
              end
            end else if (dc_wb_resp_valid && dc_wb_resp_tag == i[EbW-1:0]) begin
              if (dc_wb_resp_err) begin
                eb_err_reg[i] <= 1'b1;
              end else begin
                eb_state_reg[i*2+:2] <= EbFree;
              end
            end
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (eb_alloc) begin
      eb_line_reg[free_id*LineW+:LineW] <= eb_alloc_line;
      eb_set_reg[free_id*SetW+:SetW] <= eb_alloc_set;
      eb_way_reg[free_id*WayW+:WayW] <= eb_alloc_way;
      eb_ctx_reg[free_id*CtxW+:CtxW] <= eb_alloc_ctx;
      eb_cmo_reg[free_id] <= eb_alloc_cmo;
    end
    if (eb_fill) begin
      eb_data_reg[eb_fill_id*512+eb_fill_group*128+:128] <= eb_fill_data;
    end
  end

  assign err_valid = |eb_err_reg;
  assign err_ctx   = eb_ctx_reg[err_id*CtxW+:CtxW];
  assign err_addr  = {eb_line_reg[err_id*LineW+:LineW], 6'd0};

endmodule
