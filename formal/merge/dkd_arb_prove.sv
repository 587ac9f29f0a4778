module dkd_arb_prove #(
    parameter integer NREQ   = 4,
    parameter integer NGNT   = 1,
    parameter integer PRIO_W = 4,
    parameter integer AGE_W  = 5
) (
    input wire            clk,
    input wire            rst_n,
    input wire [NREQ-1:0] req,
    input wire [NREQ-1:0] boost,
    input wire [NGNT-1:0] free
);

  localparam integer Starve = 1 << PRIO_W;
  localparam integer Bound = Starve + NREQ - 1;
  localparam integer WaitW = AGE_W + 1;
  localparam [WaitW-1:0] WaitMax = {WaitW{1'b1}};

  // base priorities are static while they are compared
  (* anyconst *)reg  [NREQ*PRIO_W-1:0] prio;

  wire [  NGNT*NREQ-1:0] gnt;

  dkd_arb #(
      .NREQ  (NREQ),
      .NGNT  (NGNT),
      .PRIO_W(PRIO_W),
      .AGE_W (AGE_W)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .prio (prio),
      .boost(boost),
      .free (free),
      .gnt  (gnt)
  );

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // free cycles a requester has lost since it last issued or stopped asking,
  // boosted winners included
  reg  [WaitW-1:0] wait_reg     [0:NREQ-1];
  wire [ NREQ-1:0] won;

  genvar i;
  generate
    if (NGNT == 1) begin : g_one
      assign won = gnt;
    end else begin : g_two
      assign won = gnt[NREQ-1:0] | gnt[2*NREQ-1:NREQ];
    end
    for (i = 0; i < NREQ; i = i + 1) begin : g_wait
      always @(posedge clk) begin
        if (!rst_n || won[i] || !req[i]) begin
          wait_reg[i] <= {WaitW{1'b0}};
        end else if (|free && wait_reg[i] != WaitMax) begin
          wait_reg[i] <= wait_reg[i] + 1'b1;
        end
      end
`ifndef DKD_ARB_ORDER
      always @(posedge clk) begin
        if (!init_reg && rst_n) begin
          assert (wait_reg[i] <= Bound);
        end
      end
`endif
    end
  endgenerate

  // a requester without boost passes a boosted one only once it has starved, and
  // a boosted requester passes another boosted one only if it is at least as old
  reg [NREQ-1:0] boost_passed;
  reg [NREQ-1:0] age_passed;
  integer m;
  integer n;
  always @(*) begin
    for (m = 0; m < NREQ; m = m + 1) begin
      boost_passed[m] = won[m] && !boost[m] && |(req & boost & ~won) && (wait_reg[m] < Starve);
      age_passed[m] = 1'b0;
      for (n = 0; n < NREQ; n = n + 1) begin
        if (won[m] && boost[m] && req[n] && boost[n] && !won[n] && (wait_reg[m] < wait_reg[n])) begin
          age_passed[m] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      assert (boost_passed == {NREQ{1'b0}});
      assert (age_passed == {NREQ{1'b0}});
    end
  end

  // grants go only to requesters, one per free slot
  generate
    for (i = 0; i < NGNT; i = i + 1) begin : g_gnt
      always @(*) begin
        if (!init_reg) begin
          assert ((gnt[i*NREQ+:NREQ] & ~req) == {NREQ{1'b0}});
          assert ((gnt[i*NREQ+:NREQ] & (gnt[i*NREQ+:NREQ] - 1'b1)) == {NREQ{1'b0}});
          assert (free[i] || gnt[i*NREQ+:NREQ] == {NREQ{1'b0}});
        end
      end
    end
  endgenerate

`ifdef DKD_ARB_COVER
  // a requester reaches the wait at which it starves and outranks the others
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      cover (wait_reg[0] == Starve);
    end
  end
`endif

endmodule
