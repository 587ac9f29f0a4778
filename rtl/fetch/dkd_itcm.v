`include "dkd_defs.vh"

module dkd_itcm (
    input wire clk,
    input wire rst_n,

    // fetch port p, never refused
    input  wire                    p_req,
    input  wire [`DKD_ITCM_AW-1:4] p_addr,
    output wire [        4*33-1:0] p_rdata,

    // fetch port s, refused on a bank conflict with port p
    input  wire                    s_req,
    input  wire [`DKD_ITCM_AW-1:4] s_addr,
    output wire                    s_gnt,
    output wire [        4*33-1:0] s_rdata,
    output wire [             1:0] s_yield,

    // dma word port
    input  wire                    itcm_dma_req,
    output wire                    itcm_dma_gnt,
    input  wire                    itcm_dma_we,
    input  wire [`DKD_ITCM_AW-1:2] itcm_dma_addr,
    input  wire [            31:0] itcm_dma_wdata,
    input  wire [             3:0] itcm_dma_wstrb,
    output wire                    itcm_dma_rvalid,
    output wire [            31:0] itcm_dma_rdata
);

  localparam integer Banks = 2;
  localparam integer Lanes = 4;
  localparam integer RowW = `DKD_ITCM_AW - 5;
  localparam integer WordW = 39;
  localparam integer OpW = 33;
  localparam [5:0] Spare = 6'd0;

  localparam [1:0] RmwIdle = 2'd0;
  localparam [1:0] RmwMerge = 2'd1;
  localparam [1:0] RmwWrite = 2'd2;

  // address fields
  wire             p_bank = p_addr[4];
  wire [ RowW-1:0] p_row = p_addr[`DKD_ITCM_AW-1:5];
  wire             s_bank = s_addr[4];
  wire [ RowW-1:0] s_row = s_addr[`DKD_ITCM_AW-1:5];
  wire             dma_bank = itcm_dma_addr[4];
  wire [      1:0] dma_lane = itcm_dma_addr[3:2];
  wire [ RowW-1:0] dma_row = itcm_dma_addr[`DKD_ITCM_AW-1:5];

  // bank claims, port p first
  wire [Banks-1:0] p_use;
  wire [Banks-1:0] s_use;
  wire [Banks-1:0] fetch_use;

  assign s_gnt = s_req & ~(p_req & (p_bank == s_bank));

  genvar bank;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_use
      assign p_use[bank] = p_req & (p_bank == bank);
      assign s_use[bank] = s_gnt & (s_bank == bank);
      assign fetch_use[bank] = p_use[bank] | s_use[bank];
    end
  endgenerate

  // dma takes only a bank that neither fetch port claims
  reg  [      1:0] rmw_state_reg;
  reg              rmw_bank_reg;
  reg  [      1:0] rmw_lane_reg;
  reg  [ RowW-1:0] rmw_row_reg;
  reg  [     31:0] rmw_wdata_reg;
  reg  [      3:0] rmw_strb_reg;
  reg  [WordW-1:0] rmw_word_reg;
  reg              dma_read_reg;
  reg              dma_bank_reg;
  reg  [      1:0] dma_lane_reg;

  wire             dma_full = itcm_dma_we & (itcm_dma_wstrb == 4'hF);
  wire             rmw_write_go = (rmw_state_reg == RmwWrite) & ~fetch_use[rmw_bank_reg];

  assign itcm_dma_gnt = rst_n & itcm_dma_req & (rmw_state_reg == RmwIdle) & ~fetch_use[dma_bank];

  // ram outputs
  wire    [Banks*Lanes*WordW-1:0] ram_rdata;

  // byte merge of a partial write
  wire    [                  2:0] rmw_sel = {rmw_bank_reg, rmw_lane_reg};
  wire    [            WordW-1:0] rmw_old = ram_rdata[rmw_sel*WordW+:WordW];
  reg     [                 31:0] rmw_merged;
  integer                         byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
      rmw_merged[byte_index*8+:8] = rmw_strb_reg[byte_index] ? rmw_wdata_reg[byte_index*8+:8] :
          rmw_old[byte_index*8+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_state_reg <= RmwIdle;
      dma_read_reg  <= 1'b0;
    end else begin
      dma_read_reg <= itcm_dma_gnt & ~itcm_dma_we;
      case (rmw_state_reg)
        RmwIdle: begin
          if (itcm_dma_gnt && itcm_dma_we && !dma_full) begin
            rmw_state_reg <= RmwMerge;
          end
        end
        RmwMerge: rmw_state_reg <= RmwWrite;
        default: begin
          if (rmw_write_go) begin
            rmw_state_reg <= RmwIdle;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (itcm_dma_gnt) begin
      rmw_bank_reg  <= dma_bank;
      rmw_lane_reg  <= dma_lane;
      rmw_row_reg   <= dma_row;
      rmw_wdata_reg <= itcm_dma_wdata;
      rmw_strb_reg  <= itcm_dma_wstrb;
      dma_bank_reg  <= dma_bank;
      dma_lane_reg  <= dma_lane;
    end
    if (rmw_state_reg == RmwMerge) begin
      rmw_word_reg <= {Spare, rmw_merged != `DKD_NOP, rmw_merged};
    end
  end

  // a bank that dma waited for is left to it by port s in the next cycle
  reg  [Banks-1:0] dma_wait_reg;
  wire [Banks-1:0] dma_want;
  wire [Banks-1:0] dma_served;

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_wait
      assign dma_want[bank] = (itcm_dma_req & (rmw_state_reg == RmwIdle) & (dma_bank == bank)) |
          ((rmw_state_reg == RmwWrite) & (rmw_bank_reg == bank));
      assign dma_served[bank] = (itcm_dma_gnt & (dma_bank == bank)) | (rmw_write_go & (rmw_bank_reg == bank));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_wait_reg <= {Banks{1'b0}};
    end else begin
      dma_wait_reg <= dma_want & ~dma_served;
    end
  end

  assign s_yield = dma_wait_reg;

  // full-word dma write data
  wire [WordW-1:0] dma_word = {Spare, itcm_dma_wdata != `DKD_NOP, itcm_dma_wdata};

  // banks of operation lanes
  genvar lane;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_bank
      wire dma_here = itcm_dma_gnt & (dma_bank == bank);
      wire rmw_here = rmw_write_go & (rmw_bank_reg == bank);
      wire [RowW-1:0] bank_row = p_use[bank] ? p_row : s_use[bank] ? s_row : dma_here ? dma_row : rmw_row_reg;

      for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
        wire dma_lane_hit = dma_here & (dma_lane == lane);
        wire rmw_lane_hit = rmw_here & (rmw_lane_reg == lane);

        dkd_ram_sp #(
            .DEPTH (1 << RowW),
            .WIDTH (WordW),
            .ADDR_W(RowW)
        ) u_ram (
            .clk  (clk),
            .en   (fetch_use[bank] | dma_lane_hit | rmw_lane_hit),
            .we   ((dma_lane_hit & dma_full) | rmw_lane_hit),
            .addr (bank_row),
            .wdata(dma_lane_hit ? dma_word : rmw_word_reg),
            .rdata(ram_rdata[(bank*Lanes+lane)*WordW+:WordW])
        );
      end
    end
  endgenerate

  // read data steering
  reg p_bank_reg;
  reg s_bank_reg;

  always @(posedge clk) begin
    if (p_req) begin
      p_bank_reg <= p_bank;
    end
    if (s_gnt) begin
      s_bank_reg <= s_bank;
    end
  end

  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_out
      assign p_rdata[lane*OpW+:OpW] = ram_rdata[(p_bank_reg*Lanes+lane)*WordW+:OpW];
      assign s_rdata[lane*OpW+:OpW] = ram_rdata[(s_bank_reg*Lanes+lane)*WordW+:OpW];
    end
  endgenerate

  assign itcm_dma_rvalid = dma_read_reg;
  wire [2:0] dma_sel = {dma_bank_reg, dma_lane_reg};

  assign itcm_dma_rdata = ram_rdata[dma_sel*WordW+:32];

endmodule
