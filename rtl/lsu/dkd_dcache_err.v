`include "dkd_defs.vh"

module dkd_dcache_err (
    input wire clk,
    input wire rst_n,

    // dropped drains, each held until its report is taken
    input  wire [   `DKD_NCTX-1:0] drop_valid,
    input  wire [`DKD_NCTX*32-1:0] drop_addr,
    output wire [   `DKD_NCTX-1:0] drop_taken,

    // write-back errors of the eviction buffer
    input  wire                  wb_err_valid,
    input  wire [`DKD_CTX_W-1:0] wb_err_ctx,
    input  wire [          31:0] wb_err_addr,
    output wire                  wb_err_taken,

    // one report per cycle
    output wire                  err_valid,
    input  wire                  err_ready,
    output wire [`DKD_CTX_W-1:0] err_ctx,
    output wire [          31:0] err_addr
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Req = Ctx + 1;
  localparam integer ReqW = CtxW + 1;

  reg [ReqW-1:0] rr_reg;

  wire [Req-1:0] req = {wb_err_valid, drop_valid};

  // round robin: the first request at or above the pointer, else the lowest
  reg [ReqW-1:0] first;
  reg [ReqW-1:0] lowest;
  reg above;
  integer r;

  always @* begin
    first  = {ReqW{1'b0}};
    lowest = {ReqW{1'b0}};
    above  = 1'b0;
    for (r = Req - 1; r >= 0; r = r - 1) begin
      if (req[r]) begin
        lowest = r[ReqW-1:0];
        if (r[ReqW-1:0] >= rr_reg) begin
          first = r[ReqW-1:0];
          above = 1'b1;
        end
      end
    end
  end

  wire any = |req;
  wire [ReqW-1:0] pick = above ? first : lowest;
  wire pick_wb = (pick == Ctx[ReqW-1:0]);
  wire [CtxW-1:0] pick_ctx = pick[CtxW-1:0];
  wire fire = any & err_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {ReqW{1'b0}};
    end else if (fire) begin
      rr_reg <= pick + 1'b1;
    end
  end

  genvar g;
  generate
    for (g = 0; g < Ctx; g = g + 1) begin : g_taken
      assign drop_taken[g] = fire & ~pick_wb & (pick_ctx == g);
    end
  endgenerate

  assign wb_err_taken = fire & pick_wb;
  assign err_valid = any;
  assign err_ctx = pick_wb ? wb_err_ctx : pick_ctx;
  assign err_addr = pick_wb ? wb_err_addr : drop_addr[pick_ctx*32+:32];

endmodule
