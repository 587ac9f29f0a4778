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

  // The entry write is held for a cycle in pend_*, which is read in its place, so that the
  // push decision of the predictor lookup reaches only the pointer and pend_valid_reg.
  reg pend_valid_reg;
  reg [PTR_W-1:0] pend_ptr_reg;
  reg [PKT_AW-1:0] pend_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {PTR_W{1'b0}};
      pend_valid_reg <= 1'b0;
    end else begin
      pend_valid_reg <= do_push;
      if (do_push) begin
        ptr_reg <= push_ptr;
      end else if (do_pop) begin
        ptr_reg <= pop_ptr;
      end else begin
        ptr_reg <= base_ptr;
      end
    end
  end

  always @(posedge clk) begin
    pend_ptr_reg  <= push_ptr;
    pend_addr_reg <= write_addr;
  end

  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < Entries; entry = entry + 1) begin
        entry_reg[entry] <= {PKT_AW{1'b0}};
      end
    end else if (pend_valid_reg) begin
      entry_reg[pend_ptr_reg] <= pend_addr_reg;
    end
  end

  wire pend_hit = pend_valid_reg && (pend_ptr_reg == ptr_reg);

  assign top_addr = pend_hit ? pend_addr_reg : entry_reg[ptr_reg];
  assign top_ptr  = ptr_reg;

endmodule
