module dkd_arb #(
    parameter integer NREQ   = 4,
    parameter integer NGNT   = 1,
    parameter integer PRIO_W = 4,
    parameter integer AGE_W  = 5
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [       NREQ-1:0] req,
    input  wire [NREQ*PRIO_W-1:0] prio,
    input  wire [       NREQ-1:0] boost,
    input  wire [       NGNT-1:0] free,
    output wire [  NGNT*NREQ-1:0] gnt
);

  localparam integer IdxW = (NREQ > 1) ? $clog2(NREQ) : 1;
  localparam integer EffW = ((PRIO_W > AGE_W) ? PRIO_W : AGE_W) + 1;
  localparam integer KeyW = 2 + EffW + IdxW + 1;
  localparam [AGE_W-1:0] AgeMax = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] StarveAge = 1 << PRIO_W;
  localparam [31:0] NreqInt = NREQ;
  localparam [IdxW:0] NreqWord = NreqInt[IdxW:0];

  reg  [AGE_W-1:0] age_reg          [0:NREQ-1];
  reg  [ IdxW-1:0] rr_reg;

  wire [ KeyW-1:0] key              [0:NREQ-1];
  wire [ NREQ-1:0] beaten_by        [0:NREQ-1];
  wire [ NREQ-1:0] rank0;
  /* verilator lint_off UNUSEDSIGNAL */
  // second rank is read by the two-grant form only
  wire [ NREQ-1:0] rank1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ NREQ-1:0] won;
  wire             any_free = |free;

  // ordering key: starved first, then boosted by age, then the others by
  // effective priority, ties to the first one after the pointer
  genvar i;
  genvar j;
  generate
    for (i = 0; i < NREQ; i = i + 1) begin : g_key
      wire [IdxW:0] index = i;
      wire [IdxW:0] rr_wide = {1'b0, rr_reg};
      wire [IdxW:0] distance = (index >= rr_wide) ? index - rr_wide : index + NreqWord - rr_wide;
      wire [EffW-1:0] age_wide = {{(EffW - AGE_W) {1'b0}}, age_reg[i]};
      wire [EffW-1:0] eff = {{(EffW - PRIO_W) {1'b0}}, prio[i*PRIO_W+:PRIO_W]} + age_wide;
      wire starved = (age_reg[i] >= StarveAge);
      assign key[i] = {starved, boost[i], boost[i] ? age_wide : eff, ~distance};
    end

    for (i = 0; i < NREQ; i = i + 1) begin : g_rank
      for (j = 0; j < NREQ; j = j + 1) begin : g_pair
        if (i == j) begin : g_self
          assign beaten_by[i][j] = 1'b0;
        end else begin : g_other
          assign beaten_by[i][j] = req[j] & (key[j] > key[i]);
        end
      end
      assign rank0[i] = req[i] & (beaten_by[i] == {NREQ{1'b0}});
      assign rank1[i] = req[i] & (beaten_by[i] != {NREQ{1'b0}})
                      & ((beaten_by[i] & (beaten_by[i] - 1'b1)) == {NREQ{1'b0}});
    end

    // map ranks onto the free grant slots in order
    if (NGNT == 1) begin : g_one
      assign gnt = free[0] ? rank0 : {NREQ{1'b0}};
      assign won = gnt;
    end else begin : g_two
      wire [NREQ-1:0] gnt_first = free[0] ? rank0 : {NREQ{1'b0}};
      wire [NREQ-1:0] gnt_second = free[0] ? (free[1] ? rank1 : {NREQ{1'b0}})
                                           : (free[1] ? rank0 : {NREQ{1'b0}});
      assign gnt = {gnt_second, gnt_first};
      assign won = gnt_first | gnt_second;
    end
  endgenerate

  // round-robin pointer moves past the top winner
  reg     [IdxW-1:0] top_index;
  wire               top_valid = |(rank0 & won);
  integer            k;

  always @* begin
    top_index = {IdxW{1'b0}};
    for (k = 0; k < NREQ; k = k + 1) begin
      if (rank0[k]) begin
        top_index = top_index | k[IdxW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {IdxW{1'b0}};
    end else if (top_valid) begin
      rr_reg <= ({1'b0, top_index} == NreqWord - 1'b1) ? {IdxW{1'b0}} : top_index + 1'b1;
    end
  end

  // aging, cleared by a grant or a dropped request. A requester that has lost
  // 2**PRIO_W free cycles ranks above every other one that has not, so it loses
  // at most NREQ - 1 more, boosted requesters included. AGE_W must hold
  // 2**PRIO_W + NREQ - 1 without saturating.
  integer n;
  always @(posedge clk) begin
    for (n = 0; n < NREQ; n = n + 1) begin
      if (!rst_n) begin
        age_reg[n] <= {AGE_W{1'b0}};
      end else if (won[n] || !req[n]) begin
        age_reg[n] <= {AGE_W{1'b0}};
      end else if (any_free && age_reg[n] != AgeMax) begin
        age_reg[n] <= age_reg[n] + 1'b1;
      end
    end
  end

endmodule
