`include "dkd_defs.vh"

module dkd_lsu_resv (
    input wire clk,
    input wire rst_n,

    // bank read of an lr in ex1
    input wire                    lr_read,
    input wire [  `DKD_CTX_W-1:0] lr_ctx,
    input wire [`DKD_DTCM_AW-1:4] lr_index,

    // pending reservation set by the lr in ex2 or by a waiting lr
    input wire                            set_valid,
    input wire                            set_tcm,
    input wire [          `DKD_CTX_W-1:0] set_ctx,
    input wire [                    31:4] set_gran,
    input wire [          `DKD_SEQ_W-1:0] set_seq,
    input wire [           `DKD_NCTX-1:0] wait_set,
    input wire [           `DKD_NCTX-1:0] wait_late,
    input wire [           `DKD_NCTX-1:0] wait_clear,
    input wire [        `DKD_NCTX*28-1:0] wait_gran,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] wait_seq,

    // commit and flush
    input wire [           `DKD_NCTX-1:0] cm_valid,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] cm_seq,
    input wire [           `DKD_NCTX-1:0] fl_kill_all,
    input wire [           `DKD_NCTX-1:0] fl_kill_young,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,
    input wire [           `DKD_NCTX-1:0] resv_drop,

    // writes that clear a reservation
    input wire                                  dma_write,
    input wire [              `DKD_DTCM_AW-1:4] dma_index,
    input wire [                 `DKD_NCTX-1:0] wr_done,
    input wire [`DKD_NCTX*(`DKD_DTCM_AW-4)-1:0] wr_index,
    input wire                                  cw_valid,
    input wire [                `DKD_CTX_W-1:0] cw_ctx,
    input wire [                          31:4] cw_addr,

    // reservation held on the waiting operation's granule
    output wire [`DKD_NCTX-1:0] resv_ok
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer TcmAw = `DKD_DTCM_AW;
  localparam integer IndexW = TcmAw - 4;
  localparam integer GranW = 28;
  localparam [31:0] DtcmBase = `DKD_DTCM_BASE;

  `include "dkd_seq.vh"

  // reservations. an lr keeps its read's reservation in a pending copy
  // until its packet commits, so a flushed lr never leaves one behind
  reg [Ctx-1:0] resv_valid_reg;
  reg [Ctx*GranW-1:0] resv_gran_reg;
  reg [Ctx-1:0] pend_valid_reg;
  reg [Ctx-1:0] pend_ok_reg;
  reg [Ctx*GranW-1:0] pend_gran_reg;
  reg [Ctx*SeqW-1:0] pend_seq_reg;
  reg [Ctx-1:0] resv_set;
  reg [Ctx*GranW-1:0] resv_set_gran;
  reg [Ctx*SeqW-1:0] resv_set_seq;
  reg [Ctx-1:0] resv_set_kill;
  reg [Ctx-1:0] pend_commit;
  reg [Ctx-1:0] pend_kill;
  reg [Ctx-1:0] resv_hit_old;
  reg [Ctx-1:0] resv_hit_new;
  reg [Ctx-1:0] resv_hit_pend;
  integer i;
  integer d;

  wire [GranW-1:0] dma_gran = {DtcmBase[31:TcmAw], dma_index};

  // An lr reads its bank in ex1 but sets the pending reservation in ex2, after
  // its mpu check. A write to its granule in the cycle of the read is kept in
  // ex2_lr_hit_reg, because the ex2 compare sees only the writes of ex2.
  reg ex1_lr_hit;
  reg ex2_lr_hit_reg;

  always @* begin
    ex1_lr_hit = lr_read && dma_write && (dma_index == lr_index);
    for (d = 0; d < Ctx; d = d + 1) begin
      if (lr_read && wr_done[d] && (d[CtxW-1:0] != lr_ctx)
          && (wr_index[d*IndexW+:IndexW] == lr_index)) begin
        ex1_lr_hit = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    ex2_lr_hit_reg <= ex1_lr_hit;
  end

  // A waiting cacheable lr sets its pending reservation two cycles after its
  // c1 read, so the write of the cycle between is kept here. The context's
  // younger packets are flushed while it waits, so the compare is on its
  // waiting granule then.
  reg [Ctx-1:0] wait_hit_reg;

  always @(posedge clk) begin
    wait_hit_reg <= resv_hit_new;
  end

  always @* begin
    for (i = 0; i < Ctx; i = i + 1) begin
      resv_set[i] = (set_valid && (set_ctx == i[CtxW-1:0])) || wait_set[i];
      if (set_valid && (set_ctx == i[CtxW-1:0])) begin
        resv_set_gran[i*GranW+:GranW] = set_gran;
        resv_set_seq[i*SeqW+:SeqW] = set_seq;
      end else begin
        resv_set_gran[i*GranW+:GranW] = wait_gran[i*GranW+:GranW];
        resv_set_seq[i*SeqW+:SeqW] = wait_seq[i*SeqW+:SeqW];
      end
      resv_set_kill[i] = fl_kill_all[i] |
          (fl_kill_young[i] & younger(resv_set_seq[i*SeqW+:SeqW], fl_seq[i*SeqW+:SeqW]));
      pend_commit[i] = pend_valid_reg[i] & cm_valid[i] & (cm_seq[i*SeqW+:SeqW] == pend_seq_reg[i*SeqW+:SeqW]);
      pend_kill[i] = fl_kill_all[i] |
          (fl_kill_young[i] & younger(pend_seq_reg[i*SeqW+:SeqW], fl_seq[i*SeqW+:SeqW]));
      resv_hit_old[i] = dma_write && (dma_gran == resv_gran_reg[i*GranW+:GranW]);
      resv_hit_new[i] = dma_write && (dma_gran == resv_set_gran[i*GranW+:GranW]);
      resv_hit_pend[i] = dma_write && (dma_gran == pend_gran_reg[i*GranW+:GranW]);
      for (d = 0; d < Ctx; d = d + 1) begin
        if (d != i && wr_done[d]) begin
          if ({DtcmBase[31:TcmAw], wr_index[d*IndexW+:IndexW]} == resv_gran_reg[i*GranW+:GranW]) begin
            resv_hit_old[i] = 1'b1;
          end
          if ({DtcmBase[31:TcmAw], wr_index[d*IndexW+:IndexW]} == resv_set_gran[i*GranW+:GranW]) begin
            resv_hit_new[i] = 1'b1;
          end
          if ({DtcmBase[31:TcmAw], wr_index[d*IndexW+:IndexW]} == pend_gran_reg[i*GranW+:GranW]) begin
            resv_hit_pend[i] = 1'b1;
          end
        end
      end
      if (cw_valid && (cw_ctx != i[CtxW-1:0])) begin
        if (cw_addr[31:4] == resv_gran_reg[i*GranW+:GranW]) begin
          resv_hit_old[i] = 1'b1;
        end
        if (cw_addr[31:4] == resv_set_gran[i*GranW+:GranW]) begin
          resv_hit_new[i] = 1'b1;
        end
        if (cw_addr[31:4] == pend_gran_reg[i*GranW+:GranW]) begin
          resv_hit_pend[i] = 1'b1;
        end
      end
    end
  end

  // pending lr, a commit wins over a kill in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {Ctx{1'b0}};
    end else begin
      for (i = 0; i < Ctx; i = i + 1) begin
        if (resv_set[i] && !resv_set_kill[i]) begin
          pend_valid_reg[i] <= 1'b1;
        end else if (pend_commit[i] || pend_kill[i]) begin
          pend_valid_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < Ctx; i = i + 1) begin
      if (resv_set[i]) begin
        pend_ok_reg[i] <= ~resv_hit_new[i] &
            ~(set_valid & set_tcm & ex2_lr_hit_reg & (set_ctx == i[CtxW-1:0])) &
            ~(wait_set[i] & wait_late[i] & wait_hit_reg[i]);
        pend_gran_reg[i*GranW+:GranW] <= resv_set_gran[i*GranW+:GranW];
        pend_seq_reg[i*SeqW+:SeqW] <= resv_set_seq[i*SeqW+:SeqW];
      end else if (resv_hit_pend[i]) begin
        pend_ok_reg[i] <= 1'b0;
      end
    end
  end

  // committed reservation
  always @(posedge clk) begin
    if (!rst_n) begin
      resv_valid_reg <= {Ctx{1'b0}};
    end else begin
      for (i = 0; i < Ctx; i = i + 1) begin
        if (resv_drop[i]) begin
          resv_valid_reg[i] <= 1'b0;
        end else if (pend_commit[i]) begin
          resv_valid_reg[i] <= pend_ok_reg[i] & ~resv_hit_pend[i];
        end else if (resv_hit_old[i] || wait_clear[i]) begin
          resv_valid_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < Ctx; i = i + 1) begin
      if (pend_commit[i]) begin
        resv_gran_reg[i*GranW+:GranW] <= pend_gran_reg[i*GranW+:GranW];
      end
    end
  end

  genvar r;
  generate
    for (r = 0; r < Ctx; r = r + 1) begin : g_resv
      assign resv_ok[r] = resv_valid_reg[r] &&
          (resv_gran_reg[r*GranW+:GranW] == wait_gran[r*GranW+:GranW]);
    end
  endgenerate

endmodule
