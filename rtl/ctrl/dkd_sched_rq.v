`include "dkd_defs.vh"

module dkd_sched_rq (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                push,
    input  wire [               `DKD_XLEN-1:4] push_pc,
    input  wire [               `DKD_XLEN-1:0] push_arg,
    input  wire [             `DKD_PRIO_W-1:0] push_prio,
    input  wire [              `DKD_TID_W-1:0] push_tid,
    input  wire                                push_mmode,
    input  wire                                pop,
    output wire                                head_valid,
    output reg  [               `DKD_XLEN-1:4] head_pc,
    output reg  [               `DKD_XLEN-1:0] head_arg,
    output reg  [             `DKD_PRIO_W-1:0] head_prio,
    output reg  [              `DKD_TID_W-1:0] head_tid,
    output reg                                 head_mmode,
    output wire [           `DKD_RQ_CNT_W-1:0] count,
    output wire                                full,
    output wire [           `DKD_RQ_DEPTH-1:0] entry_valid,
    output wire [`DKD_RQ_DEPTH*`DKD_TID_W-1:0] entry_tid
);

  localparam integer Depth = `DKD_RQ_DEPTH;
  localparam integer CntW = `DKD_RQ_CNT_W;
  localparam integer XLen = `DKD_XLEN;
  localparam integer PcW = XLen - 4;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer TidW = `DKD_TID_W;
  localparam [31:0] DepthWord = Depth;
  localparam [CntW-1:0] DepthCount = DepthWord[CntW-1:0];

  reg [Depth-1:0] valid_reg;
  reg [PcW-1:0] pc_reg[0:Depth-1];
  reg [XLen-1:0] arg_reg[0:Depth-1];
  reg [PrioW-1:0] prio_reg[0:Depth-1];
  reg [TidW-1:0] tid_reg[0:Depth-1];
  reg [Depth-1:0] mmode_reg;
  reg [CntW-1:0] count_reg;

  // age matrix, upper triangle only: the bit of pair (i, j) with i < j is set when i is older
  localparam integer PairW = Depth * (Depth - 1) / 2;
  reg [PairW-1:0] older_reg;

  function automatic integer pair;
    input integer i;
    input integer j;
    begin
      pair = i * Depth - (i * (i + 1)) / 2 + (j - i - 1);
    end
  endfunction

  function automatic is_older;
    input [PairW-1:0] older;
    input integer i;
    input integer j;
    begin
      if (i < j) begin
        is_older = older[pair(i, j)];
      end else begin
        is_older = !older[pair(j, i)];
      end
    end
  endfunction

  // head select: the entry that beats every other valid entry
  reg [Depth-1:0] head_hot;
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < Depth; i = i + 1) begin
      head_hot[i] = valid_reg[i];
      for (j = 0; j < Depth; j = j + 1) begin
        if (j != i && valid_reg[j]) begin
          if (prio_reg[j] > prio_reg[i]) begin
            head_hot[i] = 1'b0;
          end else if (prio_reg[j] == prio_reg[i] && !is_older(older_reg, i, j)) begin
            head_hot[i] = 1'b0;
          end
        end
      end
    end
  end

  integer s;

  always @(*) begin
    head_pc = {PcW{1'b0}};
    head_arg = {XLen{1'b0}};
    head_prio = {PrioW{1'b0}};
    head_tid = {TidW{1'b0}};
    head_mmode = 1'b0;
    for (s = 0; s < Depth; s = s + 1) begin
      head_pc = head_pc | (pc_reg[s] & {PcW{head_hot[s]}});
      head_arg = head_arg | (arg_reg[s] & {XLen{head_hot[s]}});
      head_prio = head_prio | (prio_reg[s] & {PrioW{head_hot[s]}});
      head_tid = head_tid | (tid_reg[s] & {TidW{head_hot[s]}});
      head_mmode = head_mmode | (mmode_reg[s] & head_hot[s]);
    end
  end

  // push slot, the lowest free entry
  reg [Depth-1:0] free_hot;
  reg free_found;
  integer f;

  always @(*) begin
    free_hot   = {Depth{1'b0}};
    free_found = 1'b0;
    for (f = 0; f < Depth; f = f + 1) begin
      if (!valid_reg[f] && !free_found) begin
        free_hot[f] = 1'b1;
        free_found  = 1'b1;
      end
    end
  end

  wire [Depth-1:0] push_hot = free_hot & {Depth{push}};
  wire [Depth-1:0] pop_hot = head_hot & {Depth{pop}};

  // valid bits and count
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Depth{1'b0}};
      count_reg <= {CntW{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~pop_hot) | push_hot;
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // a pushed entry becomes the youngest
  integer a;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {PairW{1'b0}};
    end else begin
      for (a = 0; a < Depth; a = a + 1) begin
        for (b = a + 1; b < Depth; b = b + 1) begin
          if (push_hot[b]) begin
            older_reg[pair(a, b)] <= 1'b1;
          end else if (push_hot[a]) begin
            older_reg[pair(a, b)] <= 1'b0;
          end
        end
      end
    end
  end

  // entry payload
  integer w;

  always @(posedge clk) begin
    for (w = 0; w < Depth; w = w + 1) begin
      if (push_hot[w]) begin
        pc_reg[w]    <= push_pc;
        arg_reg[w]   <= push_arg;
        prio_reg[w]  <= push_prio;
        tid_reg[w]   <= push_tid;
        mmode_reg[w] <= push_mmode;
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < Depth; e = e + 1) begin : g_entry
      assign entry_tid[e*TidW+:TidW] = tid_reg[e];
    end
  endgenerate

  assign head_valid = |valid_reg;
  assign count = count_reg;
  assign full = count_reg == DepthCount;
  assign entry_valid = valid_reg;

endmodule
