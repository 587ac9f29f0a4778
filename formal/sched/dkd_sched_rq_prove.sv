`include "dkd_defs.vh"

// the ready queue at four entries with five-bit identifiers (dkd_sched_small.vh),
// against the order of its pushes as seen on its ports
module dkd_sched_rq_prove (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    push,
    input wire [`DKD_PRIO_W-1:0] push_prio,
    input wire [ `DKD_TID_W-1:0] push_tid,
    input wire                    pop
);

  localparam integer Depth = `DKD_RQ_DEPTH;
  localparam integer CntW = `DKD_RQ_CNT_W;
  localparam integer PrioW = `DKD_PRIO_W;
  localparam integer TidW = `DKD_TID_W;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  wire head_valid;
  wire [`DKD_XLEN-1:4] head_pc;
  wire [`DKD_XLEN-1:0] head_arg;
  wire [PrioW-1:0] head_prio;
  wire [TidW-1:0] head_tid;
  wire head_mmode;
  wire [CntW-1:0] count;
  wire full;
  wire [Depth-1:0] entry_valid;
  wire [Depth*TidW-1:0] entry_tid;

  dkd_sched_rq u_rq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_pc    ({(`DKD_XLEN - 4) {1'b0}}),
      .push_arg   ({`DKD_XLEN{1'b0}}),
      .push_prio  (push_prio),
      .push_tid   (push_tid),
      .push_mmode (1'b0),
      .pop        (pop),
      .head_valid (head_valid),
      .head_pc    (head_pc),
      .head_arg   (head_arg),
      .head_prio  (head_prio),
      .head_tid   (head_tid),
      .head_mmode (head_mmode),
      .count      (count),
      .full       (full),
      .entry_valid(entry_valid),
      .entry_tid  (entry_tid)
  );

  integer i;
  integer j;

  // the tid an entry holds, and whether it is already queued
  reg tid_queued;
  always @(*) begin
    tid_queued = 1'b0;
    for (i = 0; i < Depth; i = i + 1) begin
      if (entry_valid[i] && entry_tid[i*TidW+:TidW] == push_tid) tid_queued = 1'b1;
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      // a create queues only into a free entry, with an identifier that
      // nothing holds, and one thread operation is served per cycle
      if (push) assume (!full && !tid_queued && push_tid != {TidW{1'b0}} && !pop);
      // an exit takes the head only when the queue holds one
      if (pop) assume (head_valid);
    end
  end

  // entry state as seen on the ports: priority and push order per entry
  reg [Depth-1:0] valid_prev;
  reg [Depth*TidW-1:0] tid_prev;
  reg push_prev;
  reg pop_prev;
  reg [PrioW-1:0] push_prio_prev;
  reg [TidW-1:0] push_tid_prev;
  reg [TidW-1:0] head_tid_prev;
  reg [PrioW-1:0] prio_reg[0:Depth-1];
  reg [Depth*Depth-1:0] before_reg;
  reg [CntW:0] size_reg;

  wire [Depth-1:0] risen = entry_valid & ~valid_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_prev <= {Depth{1'b0}};
      push_prev  <= 1'b0;
      pop_prev   <= 1'b0;
      size_reg   <= {(CntW + 1) {1'b0}};
      before_reg <= {Depth * Depth{1'b0}};
    end else begin
      valid_prev <= entry_valid;
      push_prev  <= push;
      pop_prev   <= pop;
      size_reg   <= size_reg + {{CntW{1'b0}}, push} - {{CntW{1'b0}}, pop};
      for (i = 0; i < Depth; i = i + 1) begin
        for (j = 0; j < Depth; j = j + 1) begin
          if (risen[j] && entry_valid[i] && i != j) begin
            before_reg[i*Depth+j] <= 1'b1;
            before_reg[j*Depth+i] <= 1'b0;
          end
        end
      end
    end
    tid_prev <= entry_tid;
    push_prio_prev <= push_prio;
    push_tid_prev <= push_tid;
    head_tid_prev <= head_tid;
    for (i = 0; i < Depth; i = i + 1) begin
      if (risen[i]) prio_reg[i] <= push_prio_prev;
    end
  end

  // priority an entry was pushed with, valid in the cycle it rises
  function automatic [PrioW-1:0] entry_prio(input integer e);
    entry_prio = (entry_valid[e] && !valid_prev[e]) ? push_prio_prev : prio_reg[e];
  endfunction

  // the entry that holds the head identifier beats every other valid entry
  reg [Depth-1:0] head_hot;
  reg head_wrong;
  reg moved;
  reg [2:0] risen_count;
  reg [2:0] valid_count;

  always @(*) begin
    head_wrong = 1'b0;
    moved = 1'b0;
    risen_count = 3'd0;
    valid_count = 3'd0;
    for (i = 0; i < Depth; i = i + 1) begin
      head_hot[i] = entry_valid[i] && entry_tid[i*TidW+:TidW] == head_tid;
      valid_count = valid_count + {2'b00, entry_valid[i]};
      risen_count = risen_count + {2'b00, risen[i]};
      // a rising entry holds the pushed identifier, a popped one falls, and
      // every other entry keeps its identifier
      if (risen[i] && entry_tid[i*TidW+:TidW] != push_tid_prev) moved = 1'b1;
      if (valid_prev[i] && !entry_valid[i] &&
          !(pop_prev && tid_prev[i*TidW+:TidW] == head_tid_prev)) moved = 1'b1;
      if (valid_prev[i] && entry_valid[i] && entry_tid[i*TidW+:TidW] != tid_prev[i*TidW+:TidW]) moved = 1'b1;
    end
    for (i = 0; i < Depth; i = i + 1) begin
      if (head_hot[i]) begin
        if (entry_prio(i) != head_prio) head_wrong = 1'b1;
        for (j = 0; j < Depth; j = j + 1) begin
          if (j != i && entry_valid[j]) begin
            if (entry_prio(j) > entry_prio(i)) head_wrong = 1'b1;
            if (entry_prio(j) == entry_prio(i) && !before_reg[i*Depth+j] && !risen[j]) head_wrong = 1'b1;
          end
        end
      end
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      assert (head_valid == (entry_valid != {Depth{1'b0}}));
      assert (!head_valid || head_hot != {Depth{1'b0}});
      assert (!head_wrong);
      // every push adds one entry, every pop removes the head and nothing else
      assert (!moved);
      assert (risen_count == {2'b00, push_prev});
      assert ({1'b0, count} == size_reg && {1'b0, valid_count} == size_reg);
      assert (full == (size_reg == Depth));
    end
  end

`ifdef DKD_RQ_COVER
  // a full queue, and a head that is not the oldest entry
  always @(*) begin
    if (!init_reg && rst_n) begin
      cover (full && pop);
      cover (pop && head_hot != {Depth{1'b0}} && head_hot != 4'b0001 && valid_count == 3'd4);
    end
  end
`endif

endmodule
