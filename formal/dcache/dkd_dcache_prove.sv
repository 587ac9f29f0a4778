`include "dkd_defs.vh"

// the D-cache with its MSHRs and eviction buffer, on two sets (address bit 6)
// and eight tags (address bits 15:13), with the RAM model of this folder
module dkd_dcache_prove (
    input wire         clk,
    input wire         rst_n,
    input wire         lk_valid,
    input wire [  1:0] lk_ctx,
    input wire [  5:0] lk_pick,
    input wire [  3:0] rq_valid,
    input wire [ 11:0] rq_kind,
    input wire [ 23:0] rq_pick,
    input wire [127:0] rq_wdata,
    input wire [  3:0] rq_resv,
    input wire [  3:0] sd_valid,
    input wire [ 23:0] sd_pick,
    input wire [127:0] sd_data,
    input wire [ 15:0] sd_strb,
    input wire         dc_rd_ready,
    input wire         line_beat_valid,
    input wire [  2:0] line_beat_id,
    input wire [127:0] line_beat_data,
    input wire         line_beat_err,
    input wire         dc_wb_ready,
    input wire         dc_wb_resp_valid,
    input wire [  1:0] dc_wb_resp_tag,
    input wire         dc_wb_resp_err
);

  localparam integer Mshrs = `DKD_DC_MSHRS;
  localparam integer Ebs = `DKD_DC_EBS;
  localparam integer LineW = `DKD_DC_LINE_W;

  // reset in the first cycle only
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) assume (rst_n == !init_reg);

  // word address from six free bits: tag bits 15:13, set bit 6, word bits 3:2
  function automatic [31:0] small_addr(input [5:0] pick);
    small_addr = {1'b1, 15'd0, pick[5:3], 6'd0, pick[2], 2'b00, pick[1:0], 2'b00};
  endfunction

  wire [31:2] lk_addr = small_addr(lk_pick) >> 2;
  reg [127:0] rq_addr;
  reg [127:0] sd_addr;
  integer c;
  integer r;
  integer k;
  integer q;
  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      rq_addr[c*32+:32] = small_addr(rq_pick[c*6+:6]);
      sd_addr[c*32+:32] = small_addr(sd_pick[c*6+:6]);
    end
  end

  wire lk_gnt;
  wire lk_hit;
  wire [31:0] lk_rdata;
  wire [3:0] rq_done;
  wire [127:0] rq_rdata;
  wire [3:0] rq_fault;
  wire [3:0] sd_done;
  wire [3:0] sd_drop;
  wire cw_valid;
  wire [1:0] cw_ctx;
  wire [31:4] cw_addr;
  wire [3:0] wb_busy;
  wire err_valid;
  wire [1:0] err_ctx;
  wire [31:0] err_addr;
  wire dc_rd_valid;
  wire [1:0] dc_rd_mshr;
  wire [31:0] dc_rd_addr;
  wire dc_wb_valid;
  wire [1:0] dc_wb_tag;
  wire [31:0] dc_wb_addr;
  wire [511:0] dc_wb_data;

  // beats of each mshr read as the AXI master passes them on, in index order
  reg [3:0] read_sent_reg;
  reg [1:0] beat_count_reg[0:3];
  wire [1:0] beat_index = beat_count_reg[line_beat_id[1:0]];
  wire beat_mine = line_beat_valid && !line_beat_id[2];
  wire beat_last = beat_index == 2'd3;

  dkd_dcache u_dcache (
      .clk             (clk),
      .rst_n           (rst_n),
      .lk_valid        (lk_valid),
      .lk_ctx          (lk_ctx),
      .lk_addr         (lk_addr),
      .lk_gnt          (lk_gnt),
      .lk_hit          (lk_hit),
      .lk_rdata        (lk_rdata),
      .rq_valid        (rq_valid),
      .rq_kind         (rq_kind),
      .rq_addr         (rq_addr),
      .rq_wdata        (rq_wdata),
      .rq_resv         (rq_resv),
      .rq_done         (rq_done),
      .rq_rdata        (rq_rdata),
      .rq_fault        (rq_fault),
      .sd_valid        (sd_valid),
      .sd_addr         (sd_addr),
      .sd_data         (sd_data),
      .sd_strb         (sd_strb),
      .sd_done         (sd_done),
      .sd_drop         (sd_drop),
      .cw_valid        (cw_valid),
      .cw_ctx          (cw_ctx),
      .cw_addr         (cw_addr),
      .wb_busy         (wb_busy),
      .err_valid       (err_valid),
      .err_ready       (1'b1),
      .err_ctx         (err_ctx),
      .err_addr        (err_addr),
      .dc_rd_valid     (dc_rd_valid),
      .dc_rd_ready     (dc_rd_ready),
      .dc_rd_mshr      (dc_rd_mshr),
      .dc_rd_addr      (dc_rd_addr),
      .line_beat_valid (line_beat_valid),
      .line_beat_id    (line_beat_id),
      .line_beat_index (beat_index),
      .line_beat_data  (line_beat_data),
      .line_beat_err   (line_beat_err),
      .line_beat_last  (beat_last),
      .dc_wb_valid     (dc_wb_valid),
      .dc_wb_ready     (dc_wb_ready),
      .dc_wb_tag       (dc_wb_tag),
      .dc_wb_addr      (dc_wb_addr),
      .dc_wb_data      (dc_wb_data),
      .dc_wb_resp_valid(dc_wb_resp_valid),
      .dc_wb_resp_tag  (dc_wb_resp_tag),
      .dc_wb_resp_err  (dc_wb_resp_err)
  );

  // mshr and eviction buffer state, connected by the script to the wires of
  // dkd_mshr and dkd_dcache after flattening
  wire [Mshrs*3-1:0] ms_state;
  wire [Mshrs*LineW-1:0] ms_line;
  wire [Ebs*2-1:0] eb_state;
  wire [Ebs*LineW-1:0] eb_line;
  wire alloc_valid;
  wire [1:0] alloc_id;
  wire [1:0] alloc_way;
  wire [LineW-1:0] alloc_line;
  wire [3:0] data_we;
  wire [43:0] data_addr;
  wire [1:0] tag_we;
  wire [63:0] tag_wdata;
  wire [511:0] valid_bits;

  // requests of the load/store unit and the answers of the AXI master
  reg [3:0] wb_sent_reg;
  reg [3:0] rq_open_reg;
  reg [3:0] sd_open_reg;
  reg [11:0] rq_kind_prev;
  reg [23:0] rq_pick_prev;
  reg [23:0] sd_pick_prev;
  reg [127:0] sd_data_prev;
  reg [15:0] sd_strb_prev;
  reg [127:0] rq_wdata_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sent_reg <= 4'd0;
      wb_sent_reg <= 4'd0;
      rq_open_reg <= 4'd0;
      sd_open_reg <= 4'd0;
      for (r = 0; r < 4; r = r + 1) beat_count_reg[r] <= 2'd0;
    end else begin
      if (dc_rd_valid && dc_rd_ready) read_sent_reg[dc_rd_mshr] <= 1'b1;
      if (beat_mine) begin
        beat_count_reg[line_beat_id[1:0]] <= beat_index + 1'b1;
        if (beat_last) read_sent_reg[line_beat_id[1:0]] <= 1'b0;
      end
      if (dc_wb_valid && dc_wb_ready) wb_sent_reg[dc_wb_tag] <= 1'b1;
      if (dc_wb_resp_valid) wb_sent_reg[dc_wb_resp_tag] <= 1'b0;
      rq_open_reg <= rq_valid & ~rq_done;
      sd_open_reg <= sd_valid & ~sd_done & ~sd_drop;
    end
    rq_kind_prev <= rq_kind;
    rq_pick_prev <= rq_pick;
    rq_wdata_prev <= rq_wdata;
    sd_pick_prev <= sd_pick;
    sd_data_prev <= sd_data;
    sd_strb_prev <= sd_strb;
  end

  always @(*) begin
    q = 0;
    if (!init_reg && rst_n) begin
      for (q = 0; q < 4; q = q + 1) begin
        // a waiting operation keeps its kind, address and data until it is
        // done, and an SC.W is not withdrawn once it has asked
        if (rq_open_reg[q]) begin
          assume (!rq_valid[q] || (rq_kind[q*3+:3] == rq_kind_prev[q*3+:3] &&
                                    rq_pick[q*6+:6] == rq_pick_prev[q*6+:6] &&
                                    rq_wdata[q*32+:32] == rq_wdata_prev[q*32+:32]));
          if (rq_kind_prev[q*3+:3] == `DKD_DC_RQ_SC) assume (rq_valid[q]);
        end
        // the store-buffer head stays until it is written or dropped
        if (sd_open_reg[q]) begin
          assume (sd_valid[q] && sd_pick[q*6+:6] == sd_pick_prev[q*6+:6] &&
                  sd_data[q*32+:32] == sd_data_prev[q*32+:32] && sd_strb[q*4+:4] == sd_strb_prev[q*4+:4]);
        end
      end
      // beats come only for reads the master took, and responses only for
      // write-backs it took
      if (beat_mine) assume (read_sent_reg[line_beat_id[1:0]]);
      if (dc_wb_resp_valid) assume (wb_sent_reg[dc_wb_resp_tag]);
    end
  end

  // whole-cache walks visit every set and are left out at this size
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      assume (rq_kind[k*3+:3] != `DKD_DC_RQ_CLEANALL && rq_kind[k*3+:3] != `DKD_DC_RQ_FLUSHALL);
    end
  end

  // way and line each mshr was given at allocation, and the errors of its
  // beats so far
  reg [1:0] way_reg[0:3];
  reg [LineW-1:0] line_reg[0:3];
  reg [3:0] beat_err_reg;
  always @(posedge clk) begin
    if (alloc_valid) begin
      way_reg[alloc_id]  <= alloc_way;
      line_reg[alloc_id] <= alloc_line;
      beat_err_reg[alloc_id] <= 1'b0;
    end
    if (beat_mine && line_beat_err) beat_err_reg[line_beat_id[1:0]] <= 1'b1;
  end

  // at most one mshr per line and per set, and one write-back per line
  reg mshr_twice;
  reg set_twice;
  reg eb_twice;
  integer a;
  integer b;
  always @(*) begin
    mshr_twice = 1'b0;
    set_twice = 1'b0;
    eb_twice = 1'b0;
    for (a = 0; a < 4; a = a + 1) begin
      for (b = a + 1; b < 4; b = b + 1) begin
        if (ms_state[a*3+:3] != 3'd0 && ms_state[b*3+:3] != 3'd0) begin
          if (ms_line[a*LineW+:LineW] == ms_line[b*LineW+:LineW]) mshr_twice = 1'b1;
          if (ms_line[a*LineW+:7] == ms_line[b*LineW+:7]) set_twice = 1'b1;
        end
        if (eb_state[a*2+:2] != 2'd0 && eb_state[b*2+:2] != 2'd0 &&
            eb_line[a*LineW+:LineW] == eb_line[b*LineW+:LineW]) begin
          eb_twice = 1'b1;
        end
      end
    end
  end

  // a refill beat writes word w of the reserved way into RAM (way + w) mod 4,
  // in the row of the reserved line's set, and the last beat writes the tag
  // and the valid bit of that way
  wire [1:0] fill_id = line_beat_id[1:0];
  wire [1:0] fill_way = way_reg[fill_id];
  wire [6:0] fill_set = line_reg[fill_id][6:0];
  wire fill_err = beat_err_reg[fill_id] || line_beat_err;
  reg fill_wrong;
  integer w;
  always @(*) begin
    fill_wrong = 1'b0;
    w = 0;
    if (beat_mine && data_we != 4'b0000) begin
      for (w = 0; w < 4; w = w + 1) begin
        if (!data_we[w] || data_addr[w*11+:11] != {fill_set, beat_index, w[1:0] - fill_way}) begin
          fill_wrong = 1'b1;
        end
      end
      if (beat_last && !fill_err && tag_we != (fill_way[1] ? 2'b10 : 2'b01)) fill_wrong = 1'b1;
      if (beat_last && tag_we != 2'b00 &&
          tag_wdata[fill_way[0]*32+:18] != line_reg[fill_id][LineW-2:7]) begin
        fill_wrong = 1'b1;
      end
    end
  end

  reg fill_end_reg;
  reg fill_err_reg;
  reg [8:0] fill_bit_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_end_reg <= 1'b0;
    end else begin
      fill_end_reg <= beat_mine && beat_last;
    end
    fill_err_reg <= fill_err;
    fill_bit_reg <= {fill_set, fill_way};
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      assert (!mshr_twice && !set_twice);
      assert (!eb_twice);
      // every beat of a reading mshr is written in the cycle it arrives
      if (beat_mine) assert (data_we == 4'b1111 && ms_state[fill_id*3+:3] == 3'd4);
      assert (!fill_wrong);
      if (fill_end_reg) assert (valid_bits[fill_bit_reg] == !fill_err_reg);
    end
  end

`ifdef DKD_DCACHE_REACH
  // A refill ends without error. The task expects this assertion to fail,
  // because ABC finds the trace much faster than a cover with the SMT engine.
  always @(*) begin
    if (!init_reg && rst_n) begin
      assert (!(fill_end_reg && !fill_err_reg));
    end
  end
`endif

endmodule
