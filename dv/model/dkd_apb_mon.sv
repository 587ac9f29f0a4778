`include "dkd_defs.vh"

module dkd_apb_mon (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_apb_psel,
    input logic                   s_apb_penable,
    input logic                   s_apb_pwrite,
    input logic [`DKD_SYS_AW-1:0] s_apb_paddr,
    input logic [           31:0] s_apb_pwdata,
    input logic [            3:0] s_apb_pstrb,
    input logic                   s_apb_pready,
    input logic [           31:0] s_apb_prdata
);

  localparam logic [15:0] DebugBase = 16'h2000;

  // a halt written to DBG_CTRL, by its access cycle
  always @(posedge clk) begin
    if (rst_n && dkd_tb_pkg::iss != null && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
        s_apb_paddr[15:10] == DebugBase[15:10] && s_apb_paddr[7:0] == 8'h00 && s_apb_pstrb[0] && s_apb_pwdata[0])
      dkd_tb_pkg::iss.halt_written(int'(s_apb_paddr[9:8]), dkd_tb_pkg::cycle);
  end

  // DBG_STATUS as read, against the cycle by which a requested halt is taken
  always @(posedge clk) begin
    string err;
    if (rst_n && dkd_tb_pkg::iss != null && dkd_tb_pkg::checking && s_apb_psel && s_apb_penable && s_apb_pready &&
        !s_apb_pwrite && s_apb_paddr[15:10] == DebugBase[15:10] && s_apb_paddr[7:0] == 8'h04) begin
      err = dkd_tb_pkg::iss.status_seen(int'(s_apb_paddr[9:8]), dkd_tb_pkg::cycle, s_apb_prdata);
      if (err != "") dkd_tb_pkg::fail($sformatf("ctx %0d halt:%s", s_apb_paddr[9:8], err));
    end
  end

  final begin
    if (dkd_tb_pkg::iss != null && dkd_tb_pkg::iss.halts_timed != 0)
      $display("model: %0d requested halts checked at their boundary", dkd_tb_pkg::iss.halts_timed);
    if (dkd_tb_pkg::iss != null && dkd_tb_pkg::iss.status_bounded != 0)
      $display("model: %0d DBG_STATUS reads showed a requested halt taken in time", dkd_tb_pkg::iss.status_bounded);
    if (dkd_tb_pkg::iss != null && dkd_tb_pkg::iss.irqs_bounded != 0)
      $display("model: %0d secondary interrupt entries timed against the bound", dkd_tb_pkg::iss.irqs_bounded);
  end

endmodule

bind dkd_top dkd_apb_mon u_apb_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata)
);
