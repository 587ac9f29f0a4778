module dkd_arb_chk #(
    parameter int NREQ   = 4,
    parameter int NGNT   = 1,
    parameter int PRIO_W = 4,
    parameter int AGE_W  = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [       NREQ-1:0] req,
    input logic [NREQ*PRIO_W-1:0] prio,
    input logic [       NREQ-1:0] boost,
    input logic [       NGNT-1:0] free,
    input logic [  NGNT*NREQ-1:0] gnt
);

  localparam int Starve = 1 << PRIO_W;
  localparam int Bound = Starve + NREQ - 1;

  logic [NREQ-1:0] won;
  int granted;
  int free_cnt;
  int req_cnt;

  always_comb begin
    won = '0;
    granted = 0;
    for (int g = 0; g < NGNT; g++) begin
      won |= gnt[g*NREQ+:NREQ];
      granted += $countones(gnt[g*NREQ+:NREQ]);
    end
    free_cnt = $countones(free);
    req_cnt  = $countones(req);
  end

  // free cycles lost since the last grant, also while the base priorities change
  logic [7:0] wait_reg[NREQ];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NREQ; i++) begin
      if (!rst_n || won[i] || !req[i]) wait_reg[i] <= 8'd0;
      else if (free != '0 && !won[i] && wait_reg[i] != 8'hFF) wait_reg[i] <= wait_reg[i] + 8'd1;
    end
  end

  // grants: one per free slot, only to requesters, each requester at most once
  a_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted == ((free_cnt < req_cnt) ? free_cnt : req_cnt));
  a_one_each :
  assert property (@(posedge clk) disable iff (!rst_n) granted == $countones(won));
  a_to_req :
  assert property (@(posedge clk) disable iff (!rst_n) (won & ~req) == '0);

  // a requester without boost passes a boosted one only once it has starved,
  // and boosted requesters are served oldest first
  logic boost_passed;
  logic age_order;
  always_comb begin
    boost_passed = 1'b0;
    age_order = 1'b1;
    for (int i = 0; i < NREQ; i++) begin
      if (won[i] && !boost[i] && (req & boost & ~won) != '0 && wait_reg[i] < Starve) boost_passed = 1'b1;
      for (int j = 0; j < NREQ; j++)
        if (won[i] && boost[i] && req[j] && boost[j] && !won[j] && wait_reg[i] < wait_reg[j]) age_order = 1'b0;
    end
  end
  a_boost_first :
  assert property (@(posedge clk) disable iff (!rst_n) !boost_passed);
  a_boost_age :
  assert property (@(posedge clk) disable iff (!rst_n) age_order);

  generate
    for (genvar g = 0; g < NGNT; g++) begin : g_gnt
      a_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt[g*NREQ+:NREQ]));
      a_free :
      assert property (@(posedge clk) disable iff (!rst_n) !free[g] |-> gnt[g*NREQ+:NREQ] == '0);
    end
    for (genvar i = 0; i < NREQ; i++) begin : g_req
      a_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_reg[i] <= Bound);
    end
  endgenerate

endmodule

bind dkd_arb dkd_arb_chk #(
    .NREQ  (NREQ),
    .NGNT  (NGNT),
    .PRIO_W(PRIO_W),
    .AGE_W (AGE_W)
) u_arb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .prio (prio),
    .boost(boost),
    .free (free),
    .gnt  (gnt)
);
