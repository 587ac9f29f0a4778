module dkd_ras #(
    parameter integer PKT_AW = 28,
    parameter integer PTR_W  = 3
) (
    input wire clk,
    input wire rst_n,

    // speculative use in f1
    input wire              push,
    input wire              pop,
    input wire [PKT_AW-1:0] push_addr,

    // restore after a mispredict or a prediction dropped in pb
    input wire              repair,
    input wire [ PTR_W-1:0] repair_ptr,
    input wire              repair_push,
    input wire              repair_pop,
    input wire [PKT_AW-1:0] repair_addr,

    output wire [PKT_AW-1:0] top_addr,
    output wire [ PTR_W-1:0] top_ptr
);

  localparam integer Entries = 1 << PTR_W;

  reg [PKT_AW-1:0] entry_reg[0:Entries-1];
  reg [PTR_W-1:0] ptr_reg;

  // a repair replays the resolved packet on the saved pointer
  wire [PTR_W-1:0] base_ptr = repair ? repair_ptr : ptr_reg;
  wire do_push = repair ? repair_push : push;
  wire do_pop = repair ? repair_pop : pop;
  wire [PKT_AW-1:0] write_addr = repair ? repair_addr : push_addr;
  wire [PTR_W-1:0] push_ptr = base_ptr + 1'b1;
  wire [PTR_W-1:0] pop_ptr = base_ptr - 1'b1;

  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {PTR_W{1'b0}};
      for (entry = 0; entry < Entries; entry = entry + 1) begin
        entry_reg[entry] <= {PKT_AW{1'b0}};
      end
    end else begin
      if (do_push) begin
        ptr_reg <= push_ptr;
        entry_reg[push_ptr] <= write_addr;
      end else if (do_pop) begin
        ptr_reg <= pop_ptr;
      end else begin
        ptr_reg <= base_ptr;
      end
    end
  end

  assign top_addr = entry_reg[ptr_reg];
  assign top_ptr  = ptr_reg;

endmodule
