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
    output wire [            31:0] ld_rdata_fixed,
    output wire                    ld_ecc_corr,
    output wire                    ld_ecc_uncorr,

    // load retried from wb
    input  wire                    rl_valid,
    input  wire                    rl_primary,
    input  wire [`DKD_DTCM_AW-1:2] rl_addr,
    output wire                    rl_gnt,
    output wire [            31:0] rl_rdata,
    output wire [            31:0] rl_rdata_fixed,
    output wire                    rl_ecc_corr,
    output wire                    rl_ecc_uncorr,

    // store drain and sc.w write, one port per context
    input  wire [                 `DKD_NCTX-1:0] wr_valid,
    input  wire [`DKD_NCTX*(`DKD_DTCM_AW-2)-1:0] wr_addr,
    input  wire [              `DKD_NCTX*32-1:0] wr_data,
    input  wire [               `DKD_NCTX*4-1:0] wr_strb,
    input  wire [               `DKD_NCTX*7-1:0] wr_check,
    output reg  [                 `DKD_NCTX-1:0] wr_done,
    output reg  [                 `DKD_NCTX-1:0] wr_drop,

    // dma port
    input  wire                    dtcm_dma_req,
    output wire                    dtcm_dma_gnt,
    input  wire                    dtcm_dma_we,
    input  wire [`DKD_DTCM_AW-1:2] dtcm_dma_addr,
    input  wire [            31:0] dtcm_dma_wdata,
    input  wire [             3:0] dtcm_dma_wstrb,
    output wire                    dtcm_dma_rvalid,
    output wire [            31:0] dtcm_dma_rdata,
    output wire                    dtcm_dma_rerr,
    output wire                    dtcm_dma_wdone,
    output wire                    dtcm_dma_werr,

    // dma write reaching its bank, for the reservations
    output wire                    dma_bank_write,
    output wire [`DKD_DTCM_AW-1:4] dma_bank_index,

    // error checking control and report
    input  wire                    ecc_en,
    input  wire                    inject_arm,
    input  wire                    inject_double,
    output wire                    inject_done,
    input  wire                    walk_start,
    output wire                    walk_busy,
    output wire [             2:0] ecc_corr_count,
    output wire                    ecc_uncorr,
    output wire [`DKD_DTCM_AW-1:2] ecc_addr
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer Banks = 4;
  localparam integer BankW = 2;
  localparam integer Tiles = 4;
  localparam integer TileW = 2;
  localparam integer WordW = `DKD_DTCM_AW - 2;
  localparam integer IndexW = WordW - BankW;
  localparam integer RowW = IndexW - TileW;
  localparam integer Rows = 1 << RowW;
  localparam integer DataW = 32;
  localparam integer CheckW = 7;
  localparam integer CodeW = DataW + CheckW;
  localparam integer CountW = 3;
  localparam [3:0] FullStrb = 4'hF;
  localparam [RowW-1:0] LastRow = {RowW{1'b1}};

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

  integer c;
  integer d;
  integer k;

  // walk state
  reg walk_busy_reg;
  reg [RowW-1:0] walk_row_reg;

  // requests are masked in reset because the registers are unknown until the
  // first clock edge, and a stray write would corrupt the ram
  wire run = rst_n & ~walk_busy_reg;

  // bank rams, four tiles a bank so that the walk writes every macro at once
  reg [Banks-1:0] ram_en;
  reg [Banks-1:0] ram_we;
  reg [Banks*IndexW-1:0] ram_addr;
  reg [Banks*CodeW-1:0] ram_wdata;
  reg [Banks*TileW-1:0] tile_sel_reg;
  wire [Banks*CodeW-1:0] bank_code;

  genvar b;
  genvar t;
  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_bank
      wire [Tiles*CodeW-1:0] tile_rdata;
      wire [TileW-1:0] tile = ram_addr[b*IndexW+RowW+:TileW];
      for (t = 0; t < Tiles; t = t + 1) begin : g_tile
        localparam [TileW-1:0] TileId = t;
        wire tile_en = walk_busy_reg | (ram_en[b] & (tile == TileId));
        dkd_ram_sp #(
            .DEPTH (Rows),
            .WIDTH (CodeW),
            .ADDR_W(RowW)
        ) u_ram (
            .clk  (clk),
            .en   (tile_en),
            .we   (walk_busy_reg | ram_we[b]),
            .addr (walk_busy_reg ? walk_row_reg : ram_addr[b*IndexW+:RowW]),
            .wdata(walk_busy_reg ? {CodeW{1'b0}} : ram_wdata[b*CodeW+:CodeW]),
            .rdata(tile_rdata[t*CodeW+:CodeW])
        );
      end
      assign bank_code[b*CodeW+:CodeW] = tile_rdata[tile_sel_reg[b*TileW+:TileW]*CodeW+:CodeW];
    end
  endgenerate

  // bank reads of the last cycle and their decode
  reg [Banks-1:0] rd_valid_reg;
  reg [Banks*IndexW-1:0] rd_index_reg;
  reg [Banks*Ctx-1:0] rd_drain_reg;
  reg [Banks-1:0] rd_dma_reg;
  wire [DataW-1:0] dma_wdata;
  wire [3:0] dma_wstrb;

  wire [Banks*DataW-1:0] bank_fixed;
  wire [Banks-1:0] bank_corr;
  wire [Banks-1:0] bank_uncorr;
  reg [Banks*DataW-1:0] bank_base;
  reg [Banks*DataW-1:0] bank_update;
  reg [Banks*4-1:0] bank_strb;
  reg [Banks*DataW-1:0] bank_merged;
  wire [Banks*CheckW-1:0] bank_check;
  reg [Banks*CodeW-1:0] bank_new_code;
  wire [Banks-1:0] bank_corr_seen = {Banks{ecc_en}} & rd_valid_reg & bank_corr;
  wire [Banks-1:0] bank_uncorr_seen = {Banks{ecc_en}} & rd_valid_reg & bank_uncorr;

  generate
    for (b = 0; b < Banks; b = b + 1) begin : g_code
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CheckW-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */
      dkd_ecc39_dec u_dec (
          .data         (bank_code[b*CodeW+:DataW]),
          .check        (bank_code[b*CodeW+DataW+:CheckW]),
          .syndrome     (syndrome),
          .correctable  (bank_corr[b]),
          .uncorrectable(bank_uncorr[b]),
          .data_fixed   (bank_fixed[b*DataW+:DataW])
      );
      dkd_ecc39_enc u_enc (
          .data (bank_merged[b*DataW+:DataW]),
          .check(bank_check[b*CheckW+:CheckW])
      );
    end
  endgenerate

  // correction and the merge of a read-modify-write, encoded into its
  // requester's register. A plain read merges nothing
  always @* begin
    for (k = 0; k < Banks; k = k + 1) begin
      bank_base[k*DataW+:DataW] = ecc_en ? bank_fixed[k*DataW+:DataW] : bank_code[k*CodeW+:DataW];
      bank_update[k*DataW+:DataW] = rd_dma_reg[k] ? dma_wdata : {DataW{1'b0}};
      bank_strb[k*4+:4] = rd_dma_reg[k] ? dma_wstrb : 4'h0;
      for (c = 0; c < Ctx; c = c + 1) begin
        if (rd_drain_reg[k*Ctx+c]) begin
          bank_update[k*DataW+:DataW] = wr_data[c*DataW+:DataW];
          bank_strb[k*4+:4] = wr_strb[c*4+:4];
        end
      end
      bank_merged[k*DataW+:DataW] =
          merge_bytes(bank_base[k*DataW+:DataW], bank_update[k*DataW+:DataW], bank_strb[k*4+:4]);
      bank_new_code[k*CodeW+:CodeW] = {bank_check[k*CheckW+:CheckW], bank_merged[k*DataW+:DataW]};
    end
  end

  // request decode
  wire [BankW-1:0] ld_bank = ld_addr[BankW+1:2];
  wire [IndexW-1:0] ld_index = ld_addr[`DKD_DTCM_AW-1:BankW+2];
  wire [BankW-1:0] rl_bank = rl_addr[BankW+1:2];
  wire [IndexW-1:0] rl_index = rl_addr[`DKD_DTCM_AW-1:BankW+2];

  // dma request register and skid register
  wire dma_valid;
  wire dma_we;
  wire dma_full;
  wire [Banks-1:0] dma_sel;
  wire [IndexW-1:0] dma_index;
  wire [CheckW-1:0] dma_check;
  wire dma_finish;
  wire dma_free = ~dma_valid | dma_finish;

  dkd_dtcm_dma u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .dtcm_dma_req  (dtcm_dma_req),
      .dtcm_dma_gnt  (dtcm_dma_gnt),
      .dtcm_dma_we   (dtcm_dma_we),
      .dtcm_dma_addr (dtcm_dma_addr),
      .dtcm_dma_wdata(dtcm_dma_wdata),
      .dtcm_dma_wstrb(dtcm_dma_wstrb),
      .dma_finish    (dma_finish),
      .dma_valid     (dma_valid),
      .dma_we        (dma_we),
      .dma_full      (dma_full),
      .dma_sel       (dma_sel),
      .dma_index     (dma_index),
      .dma_wdata     (dma_wdata),
      .dma_check     (dma_check),
      .dma_wstrb     (dma_wstrb)
  );

  wire [Ctx-1:0] primary_mask = primary_valid ? ({{(Ctx - 1) {1'b0}}, 1'b1} << primary_ctx) : {Ctx{1'b0}};

  // read-modify-write state of each drain and of dma. rdpend: the read is on
  // the ram output and is merged into the register. have: the register holds
  // the encoded word to write, or drop says the read was uncorrectable
  reg [Ctx-1:0] wr_have_reg;
  reg [Ctx-1:0] wr_rdpend_reg;
  reg [Ctx-1:0] wr_drop_reg;
  reg [Ctx-1:0] wr_restart_reg;
  reg [Ctx*CodeW-1:0] wr_word_reg;
  reg dma_have_reg;
  reg dma_rdpend_reg;
  reg dma_drop_reg;
  reg [CodeW-1:0] dma_word_reg;

  reg [Ctx*BankW-1:0] wr_bank;
  reg [Ctx*IndexW-1:0] wr_index;
  reg [Ctx-1:0] wr_full;
  reg [Ctx-1:0] wr_write_phase;
  reg [Ctx-1:0] wr_want;
  reg [Ctx*CodeW-1:0] wr_code;
  always @* begin
    for (c = 0; c < Ctx; c = c + 1) begin
      wr_bank[c*BankW+:BankW] = wr_addr[c*WordW+:BankW];
      wr_index[c*IndexW+:IndexW] = wr_addr[c*WordW+BankW+:IndexW];
      wr_full[c] = wr_strb[c*4+:4] == FullStrb;
      wr_write_phase[c] = wr_full[c] | (wr_have_reg[c] & ~wr_drop_reg[c]);
      wr_want[c] = wr_valid[c] & ~wr_rdpend_reg[c] & ~(wr_have_reg[c] & wr_drop_reg[c]);
      wr_code[c*CodeW+:CodeW] = wr_full[c] ?
          {wr_check[c*CheckW+:CheckW], wr_data[c*DataW+:DataW]} : wr_word_reg[c*CodeW+:CodeW];
    end
  end

  wire dma_write_phase = dma_we & (dma_full | (dma_have_reg & ~dma_drop_reg));
  wire dma_want = dma_valid & ~dma_rdpend_reg & ~(dma_have_reg & dma_drop_reg);
  wire [CodeW-1:0] dma_code = dma_full ? {dma_check, dma_wdata} : dma_word_reg;

  // Words are locked in the cycle between a read and its merge. No other
  // writer writes the word of the primary's read-modify-write then, so the
  // primary never restarts, and dma does not write the word of a secondary
  // read-modify-write that it restarted once already. A secondary drain does
  // not read a word while another drain holds a read of it, because that
  // drain's write would restart it, so at most one secondary read-modify-write
  // of a word is exposed to dma.
  reg [Ctx-1:0] wr_locked;
  reg [Ctx-1:0] wr_read_wait;
  reg dma_locked;
  always @* begin
    dma_locked = 1'b0;
    for (c = 0; c < Ctx; c = c + 1) begin
      wr_locked[c] = 1'b0;
      wr_read_wait[c] = 1'b0;
      for (d = 0; d < Ctx; d = d + 1) begin
        if (d != c && wr_valid[d] && wr_addr[d*WordW+:WordW] == wr_addr[c*WordW+:WordW]) begin
          if (wr_rdpend_reg[d] && primary_mask[d]) begin
            wr_locked[c] = 1'b1;
          end
          if ((wr_rdpend_reg[d] || wr_have_reg[d]) && !primary_mask[c]) begin
            wr_read_wait[c] = 1'b1;
          end
        end
      end
      if (wr_valid[c] && wr_rdpend_reg[c] && (primary_mask[c] || wr_restart_reg[c]) &&
          dma_sel[wr_bank[c*BankW+:BankW]] && dma_index == wr_index[c*IndexW+:IndexW]) begin
        dma_locked = 1'b1;
      end
    end
  end

  // scrub register
  reg scrub_valid_reg;
  reg [BankW-1:0] scrub_bank_reg;
  reg [IndexW-1:0] scrub_index_reg;
  reg [CodeW-1:0] scrub_code_reg;

  // bank arbitration
  reg [Banks-1:0] dma_turn_reg;
  reg [Banks-1:0] drain_turn_reg;
  reg [Banks*CtxW-1:0] rr_ptr_reg;

  reg [Banks-1:0] grant_ld;
  reg [Banks-1:0] grant_rl;
  reg [Banks-1:0] grant_dma;
  reg [Banks-1:0] grant_scrub;
  reg [Banks*Ctx-1:0] grant_wr;
  reg [Banks-1:0] contend;
  reg [Ctx-1:0] bank_wr_req;
  reg [Ctx-1:0] sec_wr_req;
  reg bank_ld_req;
  reg bank_rl_req;
  reg bank_dma_req;
  reg bank_scrub_req;
  reg sec_req;
  reg sec_load_req;
  reg [Banks-1:0] drain_contend;
  reg [Ctx-1:0] hold_wr_req;

  always @* begin
    grant_ld = {Banks{1'b0}};
    grant_rl = {Banks{1'b0}};
    grant_dma = {Banks{1'b0}};
    grant_scrub = {Banks{1'b0}};
    grant_wr = {(Banks * Ctx) {1'b0}};
    contend = {Banks{1'b0}};
    drain_contend = {Banks{1'b0}};
    for (k = 0; k < Banks; k = k + 1) begin
      for (c = 0; c < Ctx; c = c + 1) begin
        bank_wr_req[c] = run & wr_want[c] & ~(wr_write_phase[c] & wr_locked[c]) &
            ~(~wr_write_phase[c] & wr_read_wait[c]) &
            (wr_bank[c*BankW+:BankW] == k[BankW-1:0]);
      end
      sec_wr_req = bank_wr_req & ~primary_mask;
      bank_ld_req = run & ld_valid & (ld_bank == k[BankW-1:0]);
      bank_rl_req = run & rl_valid & (rl_bank == k[BankW-1:0]);
      bank_dma_req = run & dma_want & ~(dma_write_phase & dma_locked) & dma_sel[k];
      // the scrub takes the dma's place when dma does not want the bank
      bank_scrub_req = run & scrub_valid_reg & (scrub_bank_reg == k[BankW-1:0]) & ~bank_dma_req;
      // the primary's requests win first, so sec_req counts only secondaries
      sec_load_req = bank_rl_req | bank_ld_req;
      sec_req = sec_load_req | (sec_wr_req != {Ctx{1'b0}});
      // a drain that dma already restarted once writes ahead of a dma write to
      // its word, so a dma stream to one word cannot restart it again
      for (c = 0; c < Ctx; c = c + 1) begin
        hold_wr_req[c] = sec_wr_req[c] & wr_restart_reg[c] & wr_have_reg[c] & bank_dma_req &
            dma_write_phase & (dma_index == wr_index[c*IndexW+:IndexW]);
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
      end else if ((bank_dma_req || bank_scrub_req) && (dma_turn_reg[k] || !sec_req)) begin
        grant_dma[k]   = bank_dma_req;
        grant_scrub[k] = bank_scrub_req;
        contend[k]     = sec_req;
      end else if (sec_wr_req != {Ctx{1'b0}} && (drain_turn_reg[k] || !sec_load_req)) begin
        grant_wr[k*Ctx+:Ctx] = round_robin(sec_wr_req, rr_ptr_reg[k*CtxW+:CtxW]);
        contend[k] = bank_dma_req | bank_scrub_req;
        drain_contend[k] = sec_load_req;
      end else if (bank_rl_req) begin
        grant_rl[k] = 1'b1;
        contend[k] = bank_dma_req | bank_scrub_req;
        drain_contend[k] = (sec_wr_req != {Ctx{1'b0}});
      end else if (bank_ld_req) begin
        grant_ld[k] = 1'b1;
        contend[k] = bank_dma_req | bank_scrub_req;
        drain_contend[k] = (sec_wr_req != {Ctx{1'b0}});
      end
    end
  end

  // injection: the lowest bank written by a drain or dma takes it
  reg inject_taken_reg;
  reg inject_done_reg;
  reg [Banks-1:0] inject_take;
  wire inject_ready = inject_arm & ~inject_taken_reg;

  // ram controls
  always @* begin
    ram_en = {Banks{1'b0}};
    ram_we = {Banks{1'b0}};
    ram_addr = {(Banks * IndexW) {1'b0}};
    ram_wdata = {(Banks * CodeW) {1'b0}};
    inject_take = {Banks{1'b0}};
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
        ram_addr[k*IndexW+:IndexW] = dma_index;
        ram_wdata[k*CodeW+:CodeW] = dma_code;
      end else if (grant_scrub[k]) begin
        ram_en[k] = 1'b1;
        ram_we[k] = 1'b1;
        ram_addr[k*IndexW+:IndexW] = scrub_index_reg;
        ram_wdata[k*CodeW+:CodeW] = scrub_code_reg;
      end else begin
        for (c = 0; c < Ctx; c = c + 1) begin
          if (grant_wr[k*Ctx+c]) begin
            ram_en[k] = 1'b1;
            ram_we[k] = wr_write_phase[c];
            ram_addr[k*IndexW+:IndexW] = wr_index[c*IndexW+:IndexW];
            ram_wdata[k*CodeW+:CodeW] = wr_code[c*CodeW+:CodeW];
          end
        end
      end
      if (inject_ready && ram_we[k] && !grant_scrub[k] && inject_take == {Banks{1'b0}}) begin
        inject_take[k] = 1'b1;
        ram_wdata[k*CodeW+:2] = ram_wdata[k*CodeW+:2] ^ {inject_double, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_taken_reg <= 1'b0;
      inject_done_reg  <= 1'b0;
    end else begin
      inject_taken_reg <= inject_arm & (inject_taken_reg | (inject_take != {Banks{1'b0}}));
      inject_done_reg  <= inject_take != {Banks{1'b0}};
    end
  end

  assign inject_done = inject_done_reg;

  // writes that reach a word. A scrub writes the value that every reader
  // already gets, so it restarts no read-modify-write
  reg [Ctx-1:0] wr_granted;
  reg [Ctx-1:0] wr_clobber;
  reg [Ctx-1:0] wr_dma_clobber;
  reg [Ctx-1:0] wr_finish_drop;
  reg dma_clobber;
  reg [Banks-1:0] bank_store;

  always @* begin
    bank_store = ram_we & ~grant_scrub;
    for (c = 0; c < Ctx; c = c + 1) begin
      wr_granted[c] = grant_wr[wr_bank[c*BankW+:BankW]*Ctx+c];
      wr_finish_drop[c] = run & wr_valid[c] & wr_have_reg[c] & wr_drop_reg[c];
      wr_done[c] = (wr_granted[c] & wr_write_phase[c]) | wr_finish_drop[c];
      wr_drop[c] = wr_finish_drop[c];
      wr_clobber[c] = bank_store[wr_bank[c*BankW+:BankW]] &
          (ram_addr[wr_bank[c*BankW+:BankW]*IndexW+:IndexW] == wr_index[c*IndexW+:IndexW]);
      wr_dma_clobber[c] = wr_clobber[c] & grant_dma[wr_bank[c*BankW+:BankW]];
    end
    dma_clobber = 1'b0;
    for (k = 0; k < Banks; k = k + 1) begin
      if (dma_sel[k] && bank_store[k] && (ram_addr[k*IndexW+:IndexW] == dma_index)) begin
        dma_clobber = 1'b1;
      end
    end
  end

  wire dma_granted = grant_dma != {Banks{1'b0}};
  wire dma_finish_drop = run & dma_valid & dma_have_reg & dma_drop_reg;
  assign dma_finish = (dma_granted & (~dma_we | dma_write_phase)) | dma_finish_drop;
  assign dma_bank_write = dma_granted & dma_write_phase;
  assign dma_bank_index = dma_index;
  assign ld_gnt = grant_ld[ld_bank];
  assign rl_gnt = grant_rl[rl_bank];

  // the dma bank read in the last cycle, one-hot, for both the merge of a
  // partial write and the answer of a read
  reg [Banks-1:0] dma_read_sel_reg;
  reg [CodeW-1:0] dma_read_code;
  reg dma_read_uncorr;

  always @* begin
    dma_read_code   = {CodeW{1'b0}};
    dma_read_uncorr = 1'b0;
    for (k = 0; k < Banks; k = k + 1) begin
      if (dma_read_sel_reg[k]) begin
        dma_read_code   = dma_read_code | bank_new_code[k*CodeW+:CodeW];
        dma_read_uncorr = dma_read_uncorr | bank_uncorr_seen[k];
      end
    end
  end

  // read-modify-write tracking
  // a merged word is kept while higher-priority accesses take the bank, and
  // dropped when another writer stores to the same word. The walk writes
  // every word, so it restarts them all
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_have_reg <= {Ctx{1'b0}};
      wr_rdpend_reg <= {Ctx{1'b0}};
      wr_restart_reg <= {Ctx{1'b0}};
      dma_have_reg <= 1'b0;
      dma_rdpend_reg <= 1'b0;
    end else begin
      for (c = 0; c < Ctx; c = c + 1) begin
        if (!wr_valid[c] || wr_done[c] || walk_busy_reg) begin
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
      if (dma_free || walk_busy_reg) begin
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
        wr_word_reg[c*CodeW+:CodeW] <= bank_new_code[wr_bank[c*BankW+:BankW]*CodeW+:CodeW];
        wr_drop_reg[c] <= bank_uncorr_seen[wr_bank[c*BankW+:BankW]];
      end
    end
    if (dma_rdpend_reg) begin
      dma_word_reg <= dma_read_code;
      dma_drop_reg <= dma_read_uncorr;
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
          dma_turn_reg[k] <= ~(grant_dma[k] | grant_scrub[k]);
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

  // bank reads
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {Banks{1'b0}};
    end else begin
      rd_valid_reg <= ram_en & ~ram_we;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < Banks; k = k + 1) begin
      if (ram_en[k] && !ram_we[k]) begin
        tile_sel_reg[k*TileW+:TileW] <= ram_addr[k*IndexW+RowW+:TileW];
      end
      for (c = 0; c < Ctx; c = c + 1) begin
        rd_drain_reg[k*Ctx+c] <= grant_wr[k*Ctx+c] & ~wr_write_phase[c];
      end
    end
    rd_index_reg <= ram_addr;
    rd_dma_reg <= grant_dma & {Banks{dma_we & ~dma_write_phase}};
    dma_read_sel_reg <= grant_dma & {Banks{~dma_write_phase}};
  end

  // scrub: loaded by a plain read that finds a correctable error, cancelled
  // by any other write to its word. A read-modify-write writes its corrected
  // word itself, so its read loads nothing
  reg [Banks-1:0] scrub_load;
  reg [CodeW-1:0] scrub_load_code;
  reg [BankW-1:0] scrub_load_bank;
  reg [IndexW-1:0] scrub_load_index;
  reg scrub_cancel;

  always @* begin
    scrub_load = {Banks{1'b0}};
    scrub_load_code = {CodeW{1'b0}};
    scrub_load_bank = {BankW{1'b0}};
    scrub_load_index = {IndexW{1'b0}};
    for (k = Banks - 1; k >= 0; k = k - 1) begin
      if (bank_corr_seen[k] && !rd_dma_reg[k] && (rd_drain_reg[k*Ctx+:Ctx] == {Ctx{1'b0}}) &&
          !(bank_store[k] && ram_addr[k*IndexW+:IndexW] == rd_index_reg[k*IndexW+:IndexW])) begin
        scrub_load = {{(Banks - 1) {1'b0}}, 1'b1} << k;
        scrub_load_code = bank_new_code[k*CodeW+:CodeW];
        scrub_load_bank = k[BankW-1:0];
        scrub_load_index = rd_index_reg[k*IndexW+:IndexW];
      end
    end
    scrub_cancel = bank_store[scrub_bank_reg] &
        (ram_addr[scrub_bank_reg*IndexW+:IndexW] == scrub_index_reg);
  end

  always @(posedge clk) begin
    if (!rst_n || walk_busy_reg) begin
      scrub_valid_reg <= 1'b0;
    end else if (scrub_valid_reg) begin
      scrub_valid_reg <= ~scrub_cancel & (grant_scrub == {Banks{1'b0}});
    end else begin
      scrub_valid_reg <= scrub_load != {Banks{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!scrub_valid_reg) begin
      scrub_code_reg  <= scrub_load_code;
      scrub_bank_reg  <= scrub_load_bank;
      scrub_index_reg <= scrub_load_index;
    end
  end

  // report of the reads of the last cycle
  reg [CountW-1:0] count_next;
  reg [WordW-1:0] addr_next;
  reg [CountW-1:0] count_reg;
  reg uncorr_reg;
  reg [WordW-1:0] addr_reg;

  always @* begin
    count_next = {CountW{1'b0}};
    addr_next  = {WordW{1'b0}};
    for (k = Banks - 1; k >= 0; k = k - 1) begin
      count_next = count_next + {{(CountW - 1) {1'b0}}, bank_corr_seen[k]};
      if (bank_corr_seen[k]) begin
        addr_next = {rd_index_reg[k*IndexW+:IndexW], k[BankW-1:0]};
      end
    end
    for (k = Banks - 1; k >= 0; k = k - 1) begin
      if (bank_uncorr_seen[k]) begin
        addr_next = {rd_index_reg[k*IndexW+:IndexW], k[BankW-1:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg  <= {CountW{1'b0}};
      uncorr_reg <= 1'b0;
    end else begin
      count_reg  <= count_next;
      uncorr_reg <= bank_uncorr_seen != {Banks{1'b0}};
    end
    addr_reg <= addr_next;
  end

  assign ecc_corr_count = count_reg;
  assign ecc_uncorr = uncorr_reg;
  assign ecc_addr = addr_reg;

  // walk
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg <= 1'b0;
      walk_row_reg  <= {RowW{1'b0}};
    end else if (walk_busy_reg) begin
      walk_row_reg  <= walk_row_reg + 1'b1;
      walk_busy_reg <= walk_row_reg != LastRow;
    end else if (walk_start) begin
      walk_busy_reg <= 1'b1;
      walk_row_reg  <= {RowW{1'b0}};
    end
  end

  assign walk_busy = walk_busy_reg;

  // answers
  reg [BankW-1:0] ld_bank_reg;
  reg [BankW-1:0] rl_bank_reg;
  reg ld_read_reg;
  reg rl_read_reg;
  reg dma_rvalid_reg;
  reg dma_wdone_reg;
  reg dma_werr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_read_reg <= 1'b0;
      rl_read_reg <= 1'b0;
      dma_rvalid_reg <= 1'b0;
      dma_wdone_reg <= 1'b0;
      dma_werr_reg <= 1'b0;
    end else begin
      ld_read_reg <= ld_gnt;
      rl_read_reg <= rl_gnt;
      dma_rvalid_reg <= dma_finish & ~dma_we;
      dma_wdone_reg <= dma_finish & dma_we;
      dma_werr_reg <= dma_finish_drop;
    end
  end

  always @(posedge clk) begin
    ld_bank_reg <= ld_bank;
    rl_bank_reg <= rl_bank;
  end

  assign ld_rdata = bank_code[ld_bank_reg*CodeW+:DataW];
  assign ld_rdata_fixed = bank_base[ld_bank_reg*DataW+:DataW];
  assign ld_ecc_corr = ld_read_reg & bank_corr_seen[ld_bank_reg];
  assign ld_ecc_uncorr = ld_read_reg & bank_uncorr_seen[ld_bank_reg];
  assign rl_rdata = bank_code[rl_bank_reg*CodeW+:DataW];
  assign rl_rdata_fixed = bank_base[rl_bank_reg*DataW+:DataW];
  assign rl_ecc_corr = rl_read_reg & bank_corr_seen[rl_bank_reg];
  assign rl_ecc_uncorr = rl_read_reg & bank_uncorr_seen[rl_bank_reg];
  assign dtcm_dma_rvalid = dma_rvalid_reg;
  assign dtcm_dma_rdata = dma_read_code[DataW-1:0];
  assign dtcm_dma_rerr = dma_rvalid_reg & dma_read_uncorr;
  assign dtcm_dma_wdone = dma_wdone_reg;
  assign dtcm_dma_werr = dma_werr_reg;

endmodule
