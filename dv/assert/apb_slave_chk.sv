module apb_slave_chk #(
    parameter int ADDR_W = 16,
    parameter string NAME = "apb"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic              pready,
    input logic [      31:0] prdata,
    input logic              pslverr
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;
  wire in_reset = !rst_n && reset_seen;

  // reset
  a_pready_reset: assert property (@(posedge clk) in_reset |-> !pready)
    else $error("%s: pready in reset", NAME);
  a_psel_reset: assert property (@(posedge clk) in_reset |-> !psel)
    else $error("%s: psel in reset", NAME);

  // setup then access
  a_enable_sel: assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
    else $error("%s: penable without psel", NAME);
  a_setup_access: assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
    else $error("%s: setup phase not followed by access", NAME);
  a_setup_stable: assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> $stable({pwrite, paddr, pwdata, pstrb}))
    else $error("%s: request changed between setup and access", NAME);

  // access held until pready
  a_wait_hold: assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable({pwrite, paddr, pwdata, pstrb}))
    else $error("%s: access changed during wait states", NAME);
  a_read_strobe: assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
    else $error("%s: pstrb set on a read", NAME);

endmodule
