module dkd_regbank_chk #(
    parameter int NREAD  = 8,
    parameter int NWRITE = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  NREAD*5-1:0] rd_addr,
    input logic [ NREAD*32-1:0] rd_data,
    input logic [   NWRITE-1:0] wr_en,
    input logic [ NWRITE*5-1:0] wr_addr,
    input logic [NWRITE*32-1:0] wr_data
);

  // write ports never meet on one register
  for (genvar first = 0; first < NWRITE; first++) begin : g_first
    for (genvar second = first + 1; second < NWRITE; second++) begin : g_second
      a_one_writer :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(wr_en[first] && wr_en[second] && (wr_addr[first*5+:5] != 5'd0)
            && (wr_addr[first*5+:5] == wr_addr[second*5+:5])));
    end
  end

  // x0 and write-through
  for (genvar port = 0; port < NREAD; port++) begin : g_read
    a_x0_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_addr[port*5+:5] == 5'd0) |-> (rd_data[port*32+:32] == 32'd0));
    for (genvar wport = 0; wport < NWRITE; wport++) begin : g_through
      a_write_through :
      assert property (@(posedge clk) disable iff (!rst_n)
          (wr_en[wport] && (rd_addr[port*5+:5] != 5'd0) && (wr_addr[wport*5+:5] == rd_addr[port*5+:5]))
          |-> (rd_data[port*32+:32] == wr_data[wport*32+:32]));
    end
  end

endmodule

bind dkd_regbank dkd_regbank_chk #(
    .NREAD (NREAD),
    .NWRITE(NWRITE)
) u_regbank_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
