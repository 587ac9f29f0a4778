`include "dkd_defs.vh"

module dkd_lsu_io (
    input wire clk,
    input wire rst_n,

    input wire [`DKD_CTX_W-1:0] primary_ctx,
    input wire                  primary_valid,

    // requests per context
    input wire [   `DKD_NCTX-1:0] dev_rd_req,
    input wire [   `DKD_NCTX-1:0] sys_rd_req,
    input wire [   `DKD_NCTX-1:0] dev_wr_req,
    input wire [   `DKD_NCTX-1:0] sys_wr_req,
    input wire [`DKD_NCTX*32-1:0] wait_addr,
    input wire [`DKD_NCTX*`DKD_OP_W-1:0] wait_op,
    input wire [`DKD_NCTX*32-1:0] head_addr,
    input wire [`DKD_NCTX*32-1:0] head_data,
    input wire [ `DKD_NCTX*4-1:0] head_strb,
    input wire [ `DKD_NCTX*2-1:0] head_size,

    // back to the waiting operations and store buffers
    output wire [   `DKD_NCTX-1:0] io_pick,
    output wire [   `DKD_NCTX-1:0] io_accept,
    output wire [   `DKD_NCTX-1:0] io_resp,
    output wire [`DKD_NCTX*32-1:0] io_rdata,
    output wire [   `DKD_NCTX-1:0] io_err,
    output wire [   `DKD_NCTX-1:0] io_pop,
    output wire [   `DKD_NCTX-1:0] dev_wr_idle,

    // device reads
    output wire                  dr_valid,
    input  wire                  dr_ready,
    output wire [`DKD_CTX_W-1:0] dr_ctx,
    output wire                  dr_primary,
    output wire [          31:0] dr_addr,
    output wire [           1:0] dr_size,
    input  wire                  drr_valid,
    input  wire [`DKD_CTX_W-1:0] drr_ctx,
    input  wire [          31:0] drr_data,
    input  wire                  drr_err,

    // device writes
    output wire                  dw_valid,
    input  wire                  dw_ready,
    output wire [`DKD_CTX_W-1:0] dw_ctx,
    output wire [          31:0] dw_addr,
    output wire [           1:0] dw_size,
    output wire [          31:0] dw_data,
    output wire [           3:0] dw_strb,
    input  wire                  dwr_valid,
    input  wire [`DKD_CTX_W-1:0] dwr_ctx,
    input  wire                  dwr_err,

    // system registers
    output wire                   sr_valid,
    input  wire                   sr_ready,
    output wire                   sr_write,
    output wire [`DKD_SYS_AW-1:0] sr_addr,
    output wire [           31:0] sr_wdata,
    output wire [            3:0] sr_strb,
    input  wire                   sr_rvalid,
    input  wire [           31:0] sr_rdata,
    input  wire                   sr_err,

    // bus write error
    output wire                  buserr_set,
    output wire [`DKD_CTX_W-1:0] buserr_ctx,
    output wire [          31:0] buserr_addr
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer DevWrMax = 4;
  localparam integer DevCntW = 3;
  localparam integer ErrFifoW = CtxW + 32;
  localparam [1:0] SizeWord = 2'd2;

  `include "dkd_ctx_pick.vh"

  wire [Ctx-1:0] primary_mask = primary_valid ? ({{(Ctx - 1) {1'b0}}, 1'b1} << primary_ctx) : {Ctx{1'b0}};
  reg [Ctx*DevCntW-1:0] dev_cnt_reg;
  integer i;

  // device read port
  reg dr_busy_reg;
  reg [CtxW-1:0] dr_owner_reg;
  reg dr_primary_reg;
  reg [CtxW-1:0] dr_ptr_reg;

  wire [Ctx-1:0] dr_pick = dr_busy_reg ? {Ctx{1'b0}} : pick(dev_rd_req, primary_mask, dr_ptr_reg);
  wire dr_hs = dr_busy_reg & dr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      dr_busy_reg <= 1'b0;
      dr_owner_reg <= {CtxW{1'b0}};
      dr_primary_reg <= 1'b0;
      dr_ptr_reg <= {CtxW{1'b0}};
    end else if (dr_pick != {Ctx{1'b0}}) begin
      dr_busy_reg <= 1'b1;
      dr_owner_reg <= encode(dr_pick);
      dr_primary_reg <= |(dr_pick & primary_mask);
      dr_ptr_reg <= encode(dr_pick) + 1'b1;
    end else if (dr_hs) begin
      dr_busy_reg <= 1'b0;
    end
  end

  // bus requests stay low through reset, including its first cycle
  assign dr_valid = dr_busy_reg & rst_n;
  assign dr_ctx = dr_owner_reg;
  assign dr_primary = dr_primary_reg;
  assign dr_addr = wait_addr[dr_owner_reg*32+:32];
  assign dr_size = (wait_op[dr_owner_reg*`DKD_OP_W+:`DKD_OP_W] == `DKD_LSU_LR) ? SizeWord :
                   wait_op[dr_owner_reg*`DKD_OP_W+:2];

  // system register port, one access at a time
  // every access is answered, a store's answer is dropped
  reg sr_busy_reg;
  reg sr_resp_wait_reg;
  reg sr_write_reg;
  reg [CtxW-1:0] sr_owner_reg;
  reg [CtxW-1:0] sr_ptr_reg;

  wire sr_free = ~sr_busy_reg & ~sr_resp_wait_reg;
  wire [Ctx-1:0] sr_pick = sr_free ? pick(
      sys_wr_req | sys_rd_req, primary_mask, sr_ptr_reg
  ) : {Ctx{1'b0}};
  wire sr_pick_write = |(sr_pick & sys_wr_req);
  wire sr_hs = sr_busy_reg & sr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      sr_busy_reg <= 1'b0;
      sr_resp_wait_reg <= 1'b0;
      sr_write_reg <= 1'b0;
      sr_owner_reg <= {CtxW{1'b0}};
      sr_ptr_reg <= {CtxW{1'b0}};
    end else begin
      if (sr_pick != {Ctx{1'b0}}) begin
        sr_busy_reg  <= 1'b1;
        sr_write_reg <= sr_pick_write;
        sr_owner_reg <= encode(sr_pick);
        sr_ptr_reg   <= encode(sr_pick) + 1'b1;
      end else if (sr_hs) begin
        sr_busy_reg <= 1'b0;
      end
      if (sr_hs) begin
        sr_resp_wait_reg <= 1'b1;
      end else if (sr_rvalid) begin
        sr_resp_wait_reg <= 1'b0;
      end
    end
  end

  assign sr_valid = sr_busy_reg & rst_n;
  assign sr_write = sr_write_reg;
  assign sr_addr = sr_write_reg ? head_addr[sr_owner_reg*32+:`DKD_SYS_AW] :
                                  wait_addr[sr_owner_reg*32+:`DKD_SYS_AW];
  assign sr_wdata = head_data[sr_owner_reg*32+:32];
  assign sr_strb = sr_write_reg ? head_strb[sr_owner_reg*4+:4] : 4'd0;

  // device write port
  reg dw_busy_reg;
  reg [CtxW-1:0] dw_owner_reg;
  reg [CtxW-1:0] dw_ptr_reg;
  wire err_fifo_ready;
  wire err_fifo_valid;
  wire [ErrFifoW-1:0] err_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is covered by the fifo checker
  wire [2:0] err_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [Ctx-1:0] dw_pick = (dw_busy_reg | ~err_fifo_ready) ? {Ctx{1'b0}} : pick(
      dev_wr_req, primary_mask, dw_ptr_reg
  );
  wire dw_hs = dw_busy_reg & dw_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      dw_busy_reg  <= 1'b0;
      dw_owner_reg <= {CtxW{1'b0}};
      dw_ptr_reg   <= {CtxW{1'b0}};
    end else if (dw_pick != {Ctx{1'b0}}) begin
      dw_busy_reg  <= 1'b1;
      dw_owner_reg <= encode(dw_pick);
      dw_ptr_reg   <= encode(dw_pick) + 1'b1;
    end else if (dw_hs) begin
      dw_busy_reg <= 1'b0;
    end
  end

  assign dw_valid = dw_busy_reg & rst_n;
  assign dw_ctx   = dw_owner_reg;
  assign dw_addr  = head_addr[dw_owner_reg*32+:32];
  assign dw_size  = head_size[dw_owner_reg*2+:2];
  assign dw_data  = head_data[dw_owner_reg*32+:32];
  assign dw_strb  = head_strb[dw_owner_reg*4+:4];

  // write responses come back in order on one id, so a fifo of the
  // outstanding addresses names the failed write
  dkd_fifo #(
      .WIDTH  (ErrFifoW),
      .DEPTH  (DevWrMax),
      .COUNT_W(3)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dw_hs),
      .in_ready (err_fifo_ready),
      .in_data  ({dw_ctx, dw_addr}),
      .out_valid(err_fifo_valid),
      .out_ready(dwr_valid),
      .out_data (err_fifo_data),
      .count    (err_fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      dev_cnt_reg <= {(Ctx * DevCntW) {1'b0}};
    end else begin
      for (i = 0; i < Ctx; i = i + 1) begin
        if ((dw_hs && (dw_ctx == i[CtxW-1:0])) && !(dwr_valid && (dwr_ctx == i[CtxW-1:0]))) begin
          dev_cnt_reg[i*DevCntW+:DevCntW] <= dev_cnt_reg[i*DevCntW+:DevCntW] + 1'b1;
        end else if (!(dw_hs && (dw_ctx == i[CtxW-1:0])) && (dwr_valid && (dwr_ctx == i[CtxW-1:0]))) begin
          dev_cnt_reg[i*DevCntW+:DevCntW] <= dev_cnt_reg[i*DevCntW+:DevCntW] - 1'b1;
        end
      end
    end
  end

  reg buserr_set_reg;
  reg [CtxW-1:0] buserr_ctx_reg;
  reg [31:0] buserr_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buserr_set_reg  <= 1'b0;
      buserr_ctx_reg  <= {CtxW{1'b0}};
      buserr_addr_reg <= 32'd0;
    end else begin
      buserr_set_reg <= dwr_valid & dwr_err & err_fifo_valid;
      if (dwr_valid && dwr_err) begin
        buserr_ctx_reg  <= err_fifo_data[ErrFifoW-1:32];
        buserr_addr_reg <= err_fifo_data[31:0];
      end
    end
  end

  assign buserr_set  = buserr_set_reg;
  assign buserr_ctx  = buserr_ctx_reg;
  assign buserr_addr = buserr_addr_reg;

  // read handshakes and responses per context
  genvar p;
  generate
    for (p = 0; p < Ctx; p = p + 1) begin : g_io
      wire sr_mine = (sr_owner_reg == p);
      wire drr_mine = drr_valid && (drr_ctx == p);
      assign io_pick[p] = dr_pick[p] | (sr_pick[p] & ~sys_wr_req[p]);
      assign io_accept[p] = (dr_hs && (dr_owner_reg == p)) || (sr_hs && !sr_write_reg && sr_mine);
      assign io_resp[p] = drr_mine || (sr_rvalid && sr_resp_wait_reg && !sr_write_reg && sr_mine);
      assign io_rdata[p*32+:32] = drr_mine ? drr_data : sr_rdata;
      assign io_err[p] = drr_mine ? drr_err : sr_err;
      assign io_pop[p] = (dw_hs && (dw_owner_reg == p)) || (sr_hs && sr_write_reg && sr_mine);
      assign dev_wr_idle[p] = (dev_cnt_reg[p*DevCntW+:DevCntW] == {DevCntW{1'b0}});
    end
  endgenerate


endmodule
