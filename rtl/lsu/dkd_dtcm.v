`include "dkd_defs.vh"

module dkd_dtcm (
    input wire clk,
    input wire rst_n,

    input wire [`DKD_CTX_W-1:0] primary_ctx,
    input wire                  primary_valid,

    // core load, requested in ex1
    input  wire                    ld_valid,
    input  wire                    ld_primary,
    input  wire [`DKD_DTCM_AW-1:2] ld_addr,
    output wire                    ld_gnt,
    output wire [            31:0] ld_rdata,

    // load retried from wb
    input  wire                    rl_valid,
    input  wire                    rl_primary,
    input  wire [`DKD_DTCM_AW-1:2] rl_addr,
    output wire                    rl_gnt,
    output wire [            31:0] rl_rdata,

    // store drain, one port per context
    input  wire [                 `DKD_NCTX-1:0] wr_valid,
    input  wire [`DKD_NCTX*(`DKD_DTCM_AW-2)-1:0] wr_addr,
    input  wire [              `DKD_NCTX*32-1:0] wr_data,
    input  wire [               `DKD_NCTX*4-1:0] wr_strb,
    output reg  [                 `DKD_NCTX-1:0] wr_done,

    // dma port
    input  wire                    dtcm_dma_req,
    output wire                    dtcm_dma_gnt,
    input  wire                    dtcm_dma_we,
    input  wire [`DKD_DTCM_AW-1:2] dtcm_dma_addr,
    input  wire [            31:0] dtcm_dma_wdata,
    input  wire [             3:0] dtcm_dma_wstrb,
    output wire                    dtcm_dma_rvalid,
    output wire [            31:0] dtcm_dma_rdata,
    output wire                    dtcm_dma_wdone,

    // dma write reaching its bank, for the reservations
    output wire                    dma_bank_write,
    output wire [`DKD_DTCM_AW-1:4] dma_bank_index
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Banks = 4;
  localparam integer BankW = 2;
  localparam integer WordW = `DKD_DTCM_AW - 2;
  localparam integer IndexW = WordW - BankW;
  localparam integer Depth = 1 << IndexW;
  localparam integer DataW = 32;
  localparam integer SpareW = 7;
  localparam integer RamW = DataW + SpareW;
  localparam [3:0] FullStrb = 4'hF;

  function automatic [DataW-1:0] merge_bytes;
    input [DataW-1:0] base;
    input [DataW-1:0] update;
    input [3:0] strb;
    integer k;
    begin
      for (k = 0; k < 4; k = k + 1) begin
        merge_bytes[k*8+:8] = strb[k] ? update[k*8+:8] : base[k*8+:8];
      end
    end
  endfunction

  // first requester at or after the pointer
  function automatic [Ctx-1:0] round_robin;
    input [Ctx-1:0] request;
    input [CtxW-1:0] pointer;
    integer k;
    reg [CtxW-1:0] index;
    reg found;
    begin
      round_robin = {Ctx{1'b0}};
      found = 1'b0;
      for (k = 0; k < Ctx; k = k + 1) begin
        index = pointer + k[CtxW-1:0];
        if (!found && request[index]) begin
          round_robin[index] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // bank rams
  reg  [   Banks-1:0] ram_en;
  reg  [   Banks-1:0] ram_we;
  reg  [Banks*IndexW-1:0] ram_addr;
  reg  [Banks*DataW-1:0] ram_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // spare bits are reserved for ecc and read back unused
  wire [Banks*RamW-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Banks*DataW-1:0] bank_word;

  genvar b;
  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_bank
      dkd_ram_sp #(
          .DEPTH (Depth),
          .WIDTH (RamW),
          .ADDR_W(IndexW)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[b]),
          .we   (ram_we[b]),
          .addr (ram_addr[b*IndexW+:IndexW]),
          .wdata({{SpareW{1'b0}}, ram_wdata[b*DataW+:DataW]}),
          .rdata(ram_rdata[b*RamW+:RamW])
      );
      assign bank_word[b*DataW+:DataW] = ram_rdata[b*RamW+:DataW];
    end
  endgenerate

  integer c;
  integer k;

  // request decode
  wire [BankW-1:0] ld_bank = ld_addr[BankW+1:2];
  wire [IndexW-1:0] ld_index = ld_addr[`DKD_DTCM_AW-1:BankW+2];
  wire [BankW-1:0] rl_bank = rl_addr[BankW+1:2];
  wire [IndexW-1:0] rl_index = rl_addr[`DKD_DTCM_AW-1:BankW+2];

  // dma request register and skid register
  // The dma request is registered before the bank arbitration, because the
  // slave's request path through the arbitration to the far bank macros did
  // not close at 400 MHz. The skid register keeps the grant off the arbitration
  // and still takes one word per cycle while the request register drains.
  reg dma_valid_reg;
  reg dma_we_reg;
  reg dma_full_reg;
  reg [Banks-1:0] dma_sel_reg;
  reg [IndexW-1:0] dma_index_reg;
  reg [DataW-1:0] dma_wdata_reg;
  reg [3:0] dma_wstrb_reg;
  reg skid_valid_reg;
  reg skid_we_reg;
  reg skid_full_reg;
  reg [Banks-1:0] skid_sel_reg;
  reg [IndexW-1:0] skid_index_reg;
  reg [DataW-1:0] skid_wdata_reg;
  reg [3:0] skid_wstrb_reg;

  wire [Banks-1:0] port_sel = {{(Banks - 1) {1'b0}}, 1'b1} << dtcm_dma_addr[BankW+1:2];
  wire port_full = dtcm_dma_wstrb == FullStrb;
  wire dma_finish;
  wire dma_free = ~dma_valid_reg | dma_finish;

  assign dtcm_dma_gnt = rst_n & dtcm_dma_req & ~skid_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (dma_free) begin
        dma_valid_reg <= skid_valid_reg | dtcm_dma_gnt;
      end
      skid_valid_reg <= ~dma_free & (skid_valid_reg | dtcm_dma_gnt);
    end
  end

  always @(posedge clk) begin
    if (dtcm_dma_gnt) begin
      skid_we_reg    <= dtcm_dma_we;
      skid_full_reg  <= port_full;
      skid_sel_reg   <= port_sel;
      skid_index_reg <= dtcm_dma_addr[`DKD_DTCM_AW-1:BankW+2];
      skid_wdata_reg <= dtcm_dma_wdata;
      skid_wstrb_reg <= dtcm_dma_wstrb;
    end
    if (dma_free && skid_valid_reg) begin
      dma_we_reg    <= skid_we_reg;
      dma_full_reg  <= skid_full_reg;
      dma_sel_reg   <= skid_sel_reg;
      dma_index_reg <= skid_index_reg;
      dma_wdata_reg <= skid_wdata_reg;
      dma_wstrb_reg <= skid_wstrb_reg;
    end else if (dma_free && dtcm_dma_gnt) begin
      dma_we_reg    <= dtcm_dma_we;
      dma_full_reg  <= port_full;
      dma_sel_reg   <= port_sel;
      dma_index_reg <= dtcm_dma_addr[`DKD_DTCM_AW-1:BankW+2];
      dma_wdata_reg <= dtcm_dma_wdata;
      dma_wstrb_reg <= dtcm_dma_wstrb;
    end
  end

  // word of the dma bank, one-hot select
  reg [DataW-1:0] dma_bank_word;

  always @* begin
    dma_bank_word = {DataW{1'b0}};
    for (k = 0; k < Banks; k = k + 1) begin
      if (dma_sel_reg[k]) begin
        dma_bank_word = dma_bank_word | bank_word[k*DataW+:DataW];
      end
    end
  end

  wire [Ctx-1:0] primary_mask = primary_valid ? ({{(Ctx - 1) {1'b0}}, 1'b1} << primary_ctx) : {Ctx{1'b0}};

  // read-modify-write state of each drain and of dma
  reg [Ctx-1:0] wr_have_reg;
  reg [Ctx-1:0] wr_rdpend_reg;
  reg [Ctx-1:0] wr_restart_reg;
  reg [Ctx*DataW-1:0] wr_word_reg;
  reg dma_have_reg;
  reg dma_rdpend_reg;
  reg [DataW-1:0] dma_word_reg;

  reg [Ctx*BankW-1:0] wr_bank;
  reg [Ctx*IndexW-1:0] wr_index;
  reg [Ctx-1:0] wr_write_phase;
  reg [Ctx*DataW-1:0] wr_merged;
  always @* begin
    for (c = 0; c < Ctx; c = c + 1) begin
      wr_bank[c*BankW+:BankW] = wr_addr[c*WordW+:BankW];
      wr_index[c*IndexW+:IndexW] = wr_addr[c*WordW+BankW+:IndexW];
      wr_write_phase[c] = (wr_strb[c*4+:4] == FullStrb) | wr_have_reg[c] | wr_rdpend_reg[c];
      // a write right after its read merges the ram output directly, which is
      // the longest path of the unit
      wr_merged[c*DataW+:DataW] = merge_bytes(
        wr_rdpend_reg[c] ? bank_word[wr_bank[c*BankW+:BankW]*DataW+:DataW] :
                             wr_word_reg[c*DataW+:DataW],
        wr_data[c*DataW+:DataW],
        wr_strb[c*4+:4]
      );
    end
  end

  wire dma_write_phase = dma_we_reg & (dma_full_reg | dma_have_reg | dma_rdpend_reg);
  wire [DataW-1:0] dma_merged = merge_bytes(
      dma_rdpend_reg ? dma_bank_word : dma_word_reg, dma_wdata_reg, dma_wstrb_reg
  );

  // bank arbitration
  // requests are masked in reset because the registers are unknown until the
  // first clock edge, and a stray write would corrupt the ram
  reg [Banks-1:0] dma_turn_reg;
  reg [Banks-1:0] drain_turn_reg;
  reg [Banks*CtxW-1:0] rr_ptr_reg;

  reg [Banks-1:0] grant_ld;
  reg [Banks-1:0] grant_rl;
  reg [Banks-1:0] grant_dma;
  reg [Banks*Ctx-1:0] grant_wr;
  reg [Banks-1:0] contend;
  reg [Ctx-1:0] bank_wr_req;
  reg [Ctx-1:0] sec_wr_req;
  reg bank_ld_req;
  reg bank_rl_req;
  reg bank_dma_req;
  reg sec_req;
  reg sec_load_req;
  reg [Banks-1:0] drain_contend;
  reg [Ctx-1:0] hold_wr_req;

  always @* begin
    grant_ld = {Banks{1'b0}};
    grant_rl = {Banks{1'b0}};
    grant_dma = {Banks{1'b0}};
    grant_wr = {(Banks * Ctx) {1'b0}};
    contend = {Banks{1'b0}};
    drain_contend = {Banks{1'b0}};
    for (k = 0; k < Banks; k = k + 1) begin
      for (c = 0; c < Ctx; c = c + 1) begin
        bank_wr_req[c] = rst_n & wr_valid[c] & (wr_bank[c*BankW+:BankW] == k[BankW-1:0]);
      end
      sec_wr_req = bank_wr_req & ~primary_mask;
      bank_ld_req = rst_n & ld_valid & (ld_bank == k[BankW-1:0]);
      bank_rl_req = rst_n & rl_valid & (rl_bank == k[BankW-1:0]);
      bank_dma_req = rst_n & dma_valid_reg & dma_sel_reg[k];
      // the primary's requests win first, so sec_req counts only secondaries
      sec_load_req = bank_rl_req | bank_ld_req;
      sec_req = sec_load_req | (sec_wr_req != {Ctx{1'b0}});
      // a drain that dma already restarted once writes ahead of a dma write to
      // its word, so a dma stream to one word cannot restart it again
      for (c = 0; c < Ctx; c = c + 1) begin
        hold_wr_req[c] = sec_wr_req[c] & wr_restart_reg[c] & (wr_have_reg[c] | wr_rdpend_reg[c]) &
            bank_dma_req & dma_we_reg & (dma_index_reg == wr_index[c*IndexW+:IndexW]);
      end

      if (bank_ld_req && ld_primary) begin
        grant_ld[k] = 1'b1;
      end else if (bank_rl_req && rl_primary) begin
        grant_rl[k] = 1'b1;
      end else if ((bank_wr_req & primary_mask) != {Ctx{1'b0}}) begin
        grant_wr[k*Ctx+:Ctx] = bank_wr_req & primary_mask;
      end else if (hold_wr_req != {Ctx{1'b0}}) begin
        grant_wr[k*Ctx+:Ctx] = round_robin(hold_wr_req, rr_ptr_reg[k*CtxW+:CtxW]);
        contend[k] = 1'b1;
      end else if (bank_dma_req && (dma_turn_reg[k] || !sec_req)) begin
        grant_dma[k] = 1'b1;
        contend[k]   = sec_req;
      end else if (sec_wr_req != {Ctx{1'b0}} && (drain_turn_reg[k] || !sec_load_req)) begin
        grant_wr[k*Ctx+:Ctx] = round_robin(sec_wr_req, rr_ptr_reg[k*CtxW+:CtxW]);
        contend[k] = bank_dma_req;
        drain_contend[k] = sec_load_req;
      end else if (bank_rl_req) begin
        grant_rl[k] = 1'b1;
        contend[k] = bank_dma_req;
        drain_contend[k] = (sec_wr_req != {Ctx{1'b0}});
      end else if (bank_ld_req) begin
        grant_ld[k] = 1'b1;
        contend[k] = bank_dma_req;
        drain_contend[k] = (sec_wr_req != {Ctx{1'b0}});
      end
    end
  end

  // ram controls
  always @* begin
    ram_en = {Banks{1'b0}};
    ram_we = {Banks{1'b0}};
    ram_addr = {(Banks * IndexW) {1'b0}};
    ram_wdata = {(Banks * DataW) {1'b0}};
    for (k = 0; k < Banks; k = k + 1) begin
      if (grant_ld[k]) begin
        ram_en[k] = 1'b1;
        ram_addr[k*IndexW+:IndexW] = ld_index;
      end else if (grant_rl[k]) begin
        ram_en[k] = 1'b1;
        ram_addr[k*IndexW+:IndexW] = rl_index;
      end else if (grant_dma[k]) begin
        ram_en[k] = 1'b1;
        ram_we[k] = dma_write_phase;
        ram_addr[k*IndexW+:IndexW] = dma_index_reg;
        ram_wdata[k*DataW+:DataW] = dma_merged;
      end else begin
        for (c = 0; c < Ctx; c = c + 1) begin
          if (grant_wr[k*Ctx+c]) begin
            ram_en[k] = 1'b1;
            ram_we[k] = wr_write_phase[c];
            ram_addr[k*IndexW+:IndexW] = wr_index[c*IndexW+:IndexW];
            ram_wdata[k*DataW+:DataW] = wr_merged[c*DataW+:DataW];
          end
        end
      end
    end
  end

  // grants back to the requesters
  reg [Ctx-1:0] wr_granted;
  reg [Ctx-1:0] wr_clobber;
  reg [Ctx-1:0] wr_dma_clobber;
  reg dma_clobber;

  always @* begin
    for (c = 0; c < Ctx; c = c + 1) begin
      wr_granted[c] = grant_wr[wr_bank[c*BankW+:BankW]*Ctx+c];
      wr_done[c] = wr_granted[c] & wr_write_phase[c];
      wr_clobber[c] = ram_we[wr_bank[c*BankW+:BankW]] &
          (ram_addr[wr_bank[c*BankW+:BankW]*IndexW+:IndexW] == wr_index[c*IndexW+:IndexW]);
      wr_dma_clobber[c] = wr_clobber[c] & grant_dma[wr_bank[c*BankW+:BankW]];
    end
    dma_clobber = 1'b0;
    for (k = 0; k < Banks; k = k + 1) begin
      if (dma_sel_reg[k] && ram_we[k] && (ram_addr[k*IndexW+:IndexW] == dma_index_reg)) begin
        dma_clobber = 1'b1;
      end
    end
  end

  wire dma_granted = |grant_dma;
  assign dma_finish = dma_granted & (~dma_we_reg | dma_write_phase);
  assign dma_bank_write = dma_finish & dma_we_reg;
  assign dma_bank_index = dma_index_reg;
  assign ld_gnt = grant_ld[ld_bank];
  assign rl_gnt = grant_rl[rl_bank];

  // read-modify-write tracking
  // a word read for a merge is kept while higher-priority accesses take the
  // bank, and dropped when another writer stores to the same word
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_have_reg <= {Ctx{1'b0}};
      wr_rdpend_reg <= {Ctx{1'b0}};
      wr_restart_reg <= {Ctx{1'b0}};
      dma_have_reg <= 1'b0;
      dma_rdpend_reg <= 1'b0;
    end else begin
      for (c = 0; c < Ctx; c = c + 1) begin
        if (!wr_valid[c] || wr_done[c]) begin
          wr_have_reg[c]    <= 1'b0;
          wr_rdpend_reg[c]  <= 1'b0;
          wr_restart_reg[c] <= 1'b0;
        end else begin
          wr_have_reg[c]   <= (wr_have_reg[c] | wr_rdpend_reg[c]) & ~wr_clobber[c];
          wr_rdpend_reg[c] <= wr_granted[c] & ~wr_write_phase[c];
          if ((wr_have_reg[c] | wr_rdpend_reg[c]) & wr_dma_clobber[c]) begin
            wr_restart_reg[c] <= 1'b1;
          end
        end
      end
      if (dma_free) begin
        dma_have_reg   <= 1'b0;
        dma_rdpend_reg <= 1'b0;
      end else begin
        dma_have_reg   <= (dma_have_reg | dma_rdpend_reg) & ~dma_clobber;
        dma_rdpend_reg <= dma_granted & ~dma_write_phase;
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < Ctx; c = c + 1) begin
      if (wr_rdpend_reg[c]) begin
        wr_word_reg[c*DataW+:DataW] <= bank_word[wr_bank[c*BankW+:BankW]*DataW+:DataW];
      end
    end
    if (dma_rdpend_reg) begin
      dma_word_reg <= dma_bank_word;
    end
  end

  // dma and the secondaries take turns on a bank they both want, and so do
  // secondary drains and secondary loads
  always @(posedge clk) begin
    if (!rst_n) begin
      dma_turn_reg <= {Banks{1'b1}};
      drain_turn_reg <= {Banks{1'b0}};
      rr_ptr_reg <= {(Banks * CtxW) {1'b0}};
    end else begin
      for (k = 0; k < Banks; k = k + 1) begin
        if (contend[k]) begin
          dma_turn_reg[k] <= ~grant_dma[k];
        end
        if (drain_contend[k]) begin
          drain_turn_reg[k] <= (grant_wr[k*Ctx+:Ctx] == {Ctx{1'b0}});
        end
        for (c = 0; c < Ctx; c = c + 1) begin
          if (grant_wr[k*Ctx+c] && !primary_mask[c]) begin
            rr_ptr_reg[k*CtxW+:CtxW] <= c[CtxW-1:0] + 1'b1;
          end
        end
      end
    end
  end

  // read data routing
  reg [BankW-1:0] ld_bank_reg;
  reg [BankW-1:0] rl_bank_reg;
  reg [Banks-1:0] dma_answer_sel_reg;
  reg dma_rvalid_reg;
  reg dma_wdone_reg;
  reg [DataW-1:0] dma_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_rvalid_reg <= 1'b0;
      dma_wdone_reg  <= 1'b0;
    end else begin
      dma_rvalid_reg <= dma_finish & ~dma_we_reg;
      dma_wdone_reg  <= dma_finish & dma_we_reg;
    end
  end

  always @(posedge clk) begin
    ld_bank_reg <= ld_bank;
    rl_bank_reg <= rl_bank;
    dma_answer_sel_reg <= dma_sel_reg;
  end

  always @* begin
    dma_rdata = {DataW{1'b0}};
    for (k = 0; k < Banks; k = k + 1) begin
      if (dma_answer_sel_reg[k]) begin
        dma_rdata = dma_rdata | bank_word[k*DataW+:DataW];
      end
    end
  end

  assign ld_rdata = bank_word[ld_bank_reg*DataW+:DataW];
  assign rl_rdata = bank_word[rl_bank_reg*DataW+:DataW];
  assign dtcm_dma_rvalid = dma_rvalid_reg;
  assign dtcm_dma_rdata = dma_rdata;
  assign dtcm_dma_wdone = dma_wdone_reg;

endmodule
