`include "dkd_defs.vh"

module dkd_div (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            start_valid,
    input  wire [          `DKD_CTX_W-1:0] start_ctx,
    input  wire [          `DKD_SEQ_W-1:0] start_seq,
    input  wire [           `DKD_OP_W-1:0] start_op,
    input  wire [           `DKD_XLEN-1:0] start_a,
    input  wire [           `DKD_XLEN-1:0] start_b,
    input  wire [                     4:0] start_rd,
    input  wire                            start_primary,
    input  wire [           `DKD_NCTX-1:0] fl_kill_all,
    input  wire [           `DKD_NCTX-1:0] fl_kill_young,
    input  wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    input  wire [           `DKD_NCTX-1:0] cm_valid,
    input  wire [`DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq,
    input  wire [           `DKD_NCTX-1:0] cancel,
    output wire [           `DKD_NCTX-1:0] res_valid,
    output wire [ `DKD_NCTX*`DKD_XLEN-1:0] res_data,
    output wire [         `DKD_NCTX*5-1:0] res_rd,
    input  wire [           `DKD_NCTX-1:0] res_ack,
    output wire [           `DKD_NCTX-1:0] div_busy
);

  localparam integer NCtx = `DKD_NCTX;
  localparam integer XLen = `DKD_XLEN;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer RdW = 5;
  localparam integer WideW = XLen + 4;
  localparam integer DivSteps = XLen / 2;
  localparam [31:0] LastStepWord = DivSteps - 1;
  localparam [3:0] LastStep = LastStepWord[3:0];

  // start to result cycles of an undisturbed divide, checked by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam integer DivLat = DivSteps + 2;
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] StIdle = 2'd0;
  localparam [1:0] StIter = 2'd1;
  localparam [1:0] StFix = 2'd2;
  localparam [1:0] StDone = 2'd3;

  `include "dkd_seq.vh"

  // per-context state, flattened for the shared datapath
  wire [NCtx-1:0] iter;
  wire [NCtx-1:0] fixing;
  wire [NCtx-1:0] primary_all;
  wire [NCtx-1:0] last_step;
  wire [NCtx-1:0] kill;
  wire [NCtx*XLen-1:0] rem_all;
  wire [NCtx*XLen-1:0] quotient_all;
  wire [NCtx*XLen-1:0] divisor_all;
  wire [NCtx-1:0] rem_op_all;
  wire [NCtx-1:0] q_neg_all;
  wire [NCtx-1:0] r_neg_all;

  // start operands
  wire [SeqW-1:0] start_fl_seq = fl_seq[start_ctx*SeqW+:SeqW];
  wire start_killed = fl_kill_all[start_ctx] | (fl_kill_young[start_ctx] & younger(
      start_seq, start_fl_seq
  ));
  wire start_go = start_valid & ~start_killed;
  wire [NCtx-1:0] start_hot = {{(NCtx - 1) {1'b0}}, 1'b1} << start_ctx;
  wire start_signed = (start_op == `DKD_DIV_DIV) | (start_op == `DKD_DIV_REM);
  wire start_rem = (start_op == `DKD_DIV_REM) | (start_op == `DKD_DIV_REMU);
  wire a_neg = start_signed & start_a[XLen-1];
  wire b_neg = start_signed & start_b[XLen-1];
  wire [XLen-1:0] a_mag = a_neg ? ({XLen{1'b0}} - start_a) : start_a;
  wire [XLen-1:0] b_mag = b_neg ? ({XLen{1'b0}} - start_b) : start_b;

  // division by zero keeps the all-ones quotient unsigned, the remainder follows the dividend
  wire start_q_neg = (a_neg ^ b_neg) & (start_b != {XLen{1'b0}});

  // arbitration runs one cycle ahead on next-state values so the step starts from a register
  reg [NCtx*NCtx-1:0] older_reg;
  reg [NCtx*NCtx-1:0] older_next;
  reg [NCtx-1:0] owner_reg;
  reg [NCtx-1:0] owner_next;
  reg [NCtx-1:0] grant;
  reg [NCtx-1:0] grant_next;
  reg [NCtx-1:0] oldest;
  wire [NCtx-1:0] iter_next;
  wire [NCtx-1:0] primary_next;
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < NCtx; i = i + 1) begin
      oldest[i] = iter_next[i];
      for (j = 0; j < NCtx; j = j + 1) begin
        if (j != i && iter_next[j] && older_next[j*NCtx+i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
    if ((iter_next & primary_next) != {NCtx{1'b0}}) begin
      grant_next = iter_next & primary_next;
    end else if ((iter_next & owner_next) != {NCtx{1'b0}}) begin
      grant_next = iter_next & owner_next;
    end else begin
      grant_next = oldest;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grant <= {NCtx{1'b0}};
    end else begin
      grant <= grant_next;
    end
  end

  // shared radix-4 step
  reg [XLen-1:0] step_rem_in;
  reg [XLen-1:0] step_quotient_in;
  reg [XLen-1:0] step_divisor_in;
  integer k;

  always @(*) begin
    step_rem_in = {XLen{1'b0}};
    step_quotient_in = {XLen{1'b0}};
    step_divisor_in = {XLen{1'b0}};
    for (k = 0; k < NCtx; k = k + 1) begin
      step_rem_in = step_rem_in | (rem_all[k*XLen+:XLen] & {XLen{grant[k]}});
      step_quotient_in = step_quotient_in | (quotient_all[k*XLen+:XLen] & {XLen{grant[k]}});
      step_divisor_in = step_divisor_in | (divisor_all[k*XLen+:XLen] & {XLen{grant[k]}});
    end
  end

  wire [WideW-1:0] partial = {2'b00, step_rem_in, step_quotient_in[XLen-1:XLen-2]};
  wire [WideW-1:0] divisor_one = {4'b0000, step_divisor_in};
  wire [WideW-1:0] divisor_two = {3'b000, step_divisor_in, 1'b0};
  wire [WideW-1:0] diff_one = partial - divisor_one;
  wire [WideW-1:0] diff_two = partial - divisor_two;
  wire [WideW-1:0] diff_three = partial - divisor_one - divisor_two;
  reg [1:0] digit;
  reg [XLen-1:0] step_rem;

  always @(*) begin
    if (!diff_three[WideW-1]) begin
      digit = 2'd3;
      step_rem = diff_three[XLen-1:0];
    end else if (!diff_two[WideW-1]) begin
      digit = 2'd2;
      step_rem = diff_two[XLen-1:0];
    end else if (!diff_one[WideW-1]) begin
      digit = 2'd1;
      step_rem = diff_one[XLen-1:0];
    end else begin
      digit = 2'd0;
      step_rem = partial[XLen-1:0];
    end
  end

  wire [XLen-1:0] step_quotient = {step_quotient_in[XLen-3:0], digit};

  // shared sign fix, at most one context leaves its last step per cycle
  reg [XLen-1:0] fix_rem;
  reg [XLen-1:0] fix_quotient;
  reg fix_rem_op;
  reg fix_q_neg;
  reg fix_r_neg;
  integer m;

  always @(*) begin
    fix_rem = {XLen{1'b0}};
    fix_quotient = {XLen{1'b0}};
    fix_rem_op = 1'b0;
    fix_q_neg = 1'b0;
    fix_r_neg = 1'b0;
    for (m = 0; m < NCtx; m = m + 1) begin
      fix_rem = fix_rem | (rem_all[m*XLen+:XLen] & {XLen{fixing[m]}});
      fix_quotient = fix_quotient | (quotient_all[m*XLen+:XLen] & {XLen{fixing[m]}});
      fix_rem_op = fix_rem_op | (rem_op_all[m] & fixing[m]);
      fix_q_neg = fix_q_neg | (q_neg_all[m] & fixing[m]);
      fix_r_neg = fix_r_neg | (r_neg_all[m] & fixing[m]);
    end
  end

  wire [XLen-1:0] fix_value = fix_rem_op ? fix_rem : fix_quotient;
  wire fix_negate = fix_rem_op ? fix_r_neg : fix_q_neg;
  wire [XLen-1:0] fix_result = fix_negate ? ({XLen{1'b0}} - fix_value) : fix_value;

  // per-context divide state
  genvar c;
  generate
    for (c = 0; c < NCtx; c = c + 1) begin : g_ctx
      reg [1:0] state_reg;
      reg [3:0] count_reg;
      reg committed_reg;
      reg primary_reg;
      reg rem_op_reg;
      reg q_neg_reg;
      reg r_neg_reg;
      reg [SeqW-1:0] seq_reg;
      reg [RdW-1:0] rd_reg;
      reg [XLen-1:0] rem_reg;
      reg [XLen-1:0] quotient_reg;
      reg [XLen-1:0] divisor_reg;

      wire start_here = start_go & (start_ctx == c);
      wire active = state_reg != StIdle;
      wire commit_here = cm_valid[c] & (cm_seq[c*SeqW+:SeqW] == seq_reg);
      wire committed_now = committed_reg | commit_here;
      wire flush_here = fl_kill_all[c] | (fl_kill_young[c] & younger(
          seq_reg, fl_seq[c*SeqW+:SeqW]
      ));
      // an exit cancels the divide even when its packet has committed
      wire kill_here = active & (cancel[c] | (~committed_now & flush_here));
      wire demote = start_go & start_primary & (start_ctx != c);

      reg [1:0] state_next;
      reg [3:0] count_next;
      reg committed_next;
      reg primary_reg_next;

      // control
      always @(*) begin
        state_next = state_reg;
        count_next = count_reg;
        committed_next = committed_reg;
        primary_reg_next = primary_reg;
        if (start_here) begin
          state_next = StIter;
          count_next = 4'd0;
          committed_next = 1'b0;
          primary_reg_next = start_primary;
        end else if (kill_here) begin
          state_next = StIdle;
          committed_next = 1'b0;
          primary_reg_next = 1'b0;
        end else begin
          if (active) begin
            committed_next = committed_now;
          end
          if (demote) begin
            primary_reg_next = 1'b0;
          end
          case (state_reg)
            StIter: begin
              if (grant[c]) begin
                count_next = count_reg + 4'd1;
                if (count_reg == LastStep) begin
                  state_next = StFix;
                  primary_reg_next = 1'b0;
                end
              end
            end
            StFix: begin
              state_next = StDone;
            end
            StDone: begin
              if (committed_reg & res_ack[c]) begin
                state_next = StIdle;
                committed_next = 1'b0;
              end
            end
            default: begin
              state_next = StIdle;
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg     <= StIdle;
          count_reg     <= 4'd0;
          committed_reg <= 1'b0;
          primary_reg   <= 1'b0;
        end else begin
          state_reg     <= state_next;
          count_reg     <= count_next;
          committed_reg <= committed_next;
          primary_reg   <= primary_reg_next;
        end
      end

      // operands, partial remainder and quotient
      always @(posedge clk) begin
        if (start_here) begin
          seq_reg      <= start_seq;
          rd_reg       <= start_rd;
          rem_op_reg   <= start_rem;
          q_neg_reg    <= start_q_neg;
          r_neg_reg    <= a_neg;
          rem_reg      <= {XLen{1'b0}};
          quotient_reg <= a_mag;
          divisor_reg  <= b_mag;
        end else if ((state_reg == StIter) & grant[c]) begin
          rem_reg <= step_rem;
          quotient_reg <= step_quotient;
        end else if (state_reg == StFix) begin
          quotient_reg <= fix_result;
        end
      end

      assign iter[c] = state_reg == StIter;
      assign fixing[c] = state_reg == StFix;
      assign primary_all[c] = primary_reg;
      assign iter_next[c] = state_next == StIter;
      assign primary_next[c] = primary_reg_next;
      assign last_step[c] = count_reg == LastStep;
      assign kill[c] = kill_here;
      assign rem_all[c*XLen+:XLen] = rem_reg;
      assign quotient_all[c*XLen+:XLen] = quotient_reg;
      assign divisor_all[c*XLen+:XLen] = divisor_reg;
      assign rem_op_all[c] = rem_op_reg;
      assign q_neg_all[c] = q_neg_reg;
      assign r_neg_all[c] = r_neg_reg;

      assign res_valid[c] = (state_reg == StDone) & committed_reg;
      assign res_data[c*XLen+:XLen] = quotient_reg;
      assign res_rd[c*RdW+:RdW] = rd_reg;
      assign div_busy[c] = active;
    end
  endgenerate

  // age order and the current secondary owner
  integer n;
  integer p;

  always @(*) begin
    owner_next = owner_reg;
    older_next = older_reg;
    for (n = 0; n < NCtx; n = n + 1) begin
      if (kill[n] | (grant[n] & last_step[n])) begin
        owner_next[n] = 1'b0;
      end else if (grant[n] & ~primary_all[n]) begin
        owner_next[n] = 1'b1;
      end else if (iter[n] & primary_all[n] & start_go & start_primary & ~start_hot[n] &
                   ((owner_reg & iter) == {NCtx{1'b0}})) begin
        // a primary divide displaced by a newer primary resumes first
        owner_next[n] = 1'b1;
      end
    end
    if (start_go) begin
      for (p = 0; p < NCtx; p = p + 1) begin
        if (start_hot[p]) begin
          older_next[p*NCtx+:NCtx] = {NCtx{1'b0}};
        end else begin
          older_next[p*NCtx+:NCtx] = older_reg[p*NCtx+:NCtx] | start_hot;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {(NCtx * NCtx) {1'b0}};
      owner_reg <= {NCtx{1'b0}};
    end else begin
      older_reg <= older_next;
      owner_reg <= owner_next;
    end
  end

endmodule
