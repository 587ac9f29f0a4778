`include "dkd_defs.vh"

module dkd_itcm (
    input wire clk,
    input wire rst_n,

    // fetch port p, never refused
    input  wire                    p_req,
    input  wire [`DKD_ITCM_AW-1:4] p_addr,
    output wire [        4*33-1:0] p_rdata,
    output wire [        4*33-1:0] p_rdata_fixed,
    output wire                    p_ecc_corr,
    output wire                    p_ecc_uncorr,

    // fetch port s, refused on a bank conflict with port p
    input  wire                    s_req,
    input  wire [`DKD_ITCM_AW-1:4] s_addr,
    output wire                    s_gnt,
    output wire [        4*33-1:0] s_rdata,
    output wire [        4*33-1:0] s_rdata_fixed,
    output wire                    s_ecc_corr,
    output wire                    s_ecc_uncorr,
    output wire [             1:0] s_yield,

    // dma lane pair port, answers in grant order
    input  wire                    itcm_dma_req,
    output wire                    itcm_dma_gnt,
    input  wire                    itcm_dma_we,
    input  wire [`DKD_ITCM_AW-1:3] itcm_dma_addr,
    input  wire [            63:0] itcm_dma_wdata,
    input  wire [             7:0] itcm_dma_wstrb,
    output wire                    itcm_dma_rvalid,
    output wire [            63:0] itcm_dma_rdata,
    output wire                    itcm_dma_rerr,
    output wire                    itcm_dma_wdone,
    output wire                    itcm_dma_werr,

    // error checking control and report
    input  wire                    ecc_en,
    input  wire                    inject_arm,
    input  wire                    inject_double,
    output wire                    inject_done,
    input  wire                    walk_start,
    output wire                    walk_busy,
    output wire [             2:0] ecc_corr_count,
    output wire                    ecc_uncorr,
    output wire [`DKD_ITCM_AW-1:3] ecc_addr
);

  localparam integer Banks = 2;
  localparam integer Lanes = 4;
  localparam integer Pairs = 2;
  localparam integer RowW = `DKD_ITCM_AW - 5;
  localparam integer PairAw = `DKD_ITCM_AW - 3;
  localparam integer WordW = 39;
  localparam integer OpW = 33;
  localparam integer CodeW = 66;
  localparam integer CheckW = 8;
  localparam integer PairW = 2 * WordW;
  localparam [RowW-1:0] LastRow = {RowW{1'b1}};
  localparam [31:0] Nop = `DKD_NOP;

  localparam [2:0] RmwIdle = 3'd0;
  localparam [2:0] RmwRead = 3'd1;
  localparam [2:0] RmwFix = 3'd2;
  localparam [2:0] RmwMerge = 3'd3;
  localparam [2:0] RmwWrite = 3'd4;

  // lane pair words from a codeword and its check bits
  function automatic [PairW-1:0] pair_words;
    input [CodeW-1:0] code;
    input [CheckW-1:0] check;
    begin
      pair_words = {2'b00, check[7:4], code[65:33], 2'b00, check[3:0], code[32:0]};
    end
  endfunction

  function automatic [CodeW-1:0] pair_code;
    input [63:0] ops;
    begin
      pair_code = {ops[63:32] != Nop, ops[63:32], ops[31:0] != Nop, ops[31:0]};
    end
  endfunction

  // address fields
  wire             p_bank = p_addr[4];
  wire [ RowW-1:0] p_row = p_addr[`DKD_ITCM_AW-1:5];
  wire             s_bank = s_addr[4];
  wire [ RowW-1:0] s_row = s_addr[`DKD_ITCM_AW-1:5];

  // bank claims, port p first
  wire [Banks-1:0] p_use;
  wire [Banks-1:0] s_use;
  wire [Banks-1:0] fetch_use;

  assign s_gnt = s_req & ~(p_req & (p_bank == s_bank));

  genvar bank;
  genvar pair;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_use
      assign p_use[bank] = p_req & (p_bank == bank);
      assign s_use[bank] = s_gnt & (s_bank == bank);
      assign fetch_use[bank] = p_use[bank] | s_use[bank];
    end
  endgenerate

  // walk, one row of both banks in every cycle that no fetch port reads
  reg             walk_busy_reg;
  reg  [RowW-1:0] walk_row_reg;
  wire            walk_go = walk_busy_reg & ~(|fetch_use);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg <= 1'b0;
      walk_row_reg  <= {RowW{1'b0}};
    end else if (!walk_busy_reg) begin
      walk_busy_reg <= walk_start;
      walk_row_reg  <= {RowW{1'b0}};
    end else if (walk_go) begin
      walk_busy_reg <= (walk_row_reg != LastRow);
      walk_row_reg  <= walk_row_reg + 1'b1;
    end
  end

  wire [CheckW-1:0] walk_check;

  dkd_ecc74_enc u_walk_enc (
      .data ({1'b0, Nop, 1'b0, Nop}),
      .check(walk_check)
  );

  wire [ PairW-1:0] walk_words = pair_words({1'b0, Nop, 1'b0, Nop}, walk_check);

  // dma request register, encoded ahead of the bank
  reg               dreq_valid_reg;
  reg               dreq_we_reg;
  reg               dreq_full_reg;
  reg  [PairAw-1:0] dreq_addr_reg;
  reg  [ PairW-1:0] dreq_words_reg;
  reg  [       7:0] dreq_strb_reg;
  wire              dreq_go;

  wire [CheckW-1:0] dma_check;
  wire [ CodeW-1:0] dma_code = pair_code(itcm_dma_wdata);

  dkd_ecc74_enc u_dma_enc (
      .data (dma_code),
      .check(dma_check)
  );

  assign itcm_dma_gnt = rst_n & itcm_dma_req & (~dreq_valid_reg | dreq_go);

  always @(posedge clk) begin
    if (!rst_n) begin
      dreq_valid_reg <= 1'b0;
    end else if (itcm_dma_gnt) begin
      dreq_valid_reg <= 1'b1;
    end else if (dreq_go) begin
      dreq_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (itcm_dma_gnt) begin
      dreq_we_reg    <= itcm_dma_we;
      dreq_full_reg  <= (itcm_dma_wstrb == 8'hFF);
      dreq_addr_reg  <= itcm_dma_addr;
      dreq_words_reg <= pair_words(dma_code, dma_check);
      dreq_strb_reg  <= itcm_dma_wstrb;
    end
  end

  wire dreq_bank = dreq_addr_reg[1];
  wire dreq_write = dreq_we_reg & dreq_full_reg;
  wire dreq_rmw = dreq_we_reg & ~dreq_full_reg;

  // read-modify-write of a lane pair, one at a time
  reg [2:0] rmw_state_reg;
  reg [PairAw-1:0] rmw_addr_reg;
  reg [63:0] rmw_wdata_reg;
  reg [7:0] rmw_strb_reg;
  reg [CodeW-1:0] rmw_code_reg;
  reg rmw_bad_reg;
  reg [PairW-1:0] rmw_words_reg;

  wire rmw_bank = rmw_addr_reg[1];
  wire rmw_busy = (rmw_state_reg != RmwIdle);
  wire rmw_read_go = (rmw_state_reg == RmwRead) & ~walk_busy_reg & ~fetch_use[rmw_bank];
  wire rmw_write_go = (rmw_state_reg == RmwWrite) & ~walk_busy_reg & ~fetch_use[rmw_bank];
  wire rmw_drop = (rmw_state_reg == RmwMerge) & rmw_bad_reg & ~walk_busy_reg;

  // scrub register, written back at the dma's rank ahead of a new dma access
  reg scrub_valid_reg;
  reg [PairAw-1:0] scrub_addr_reg;
  reg [PairW-1:0] scrub_words_reg;

  wire scrub_bank = scrub_addr_reg[1];
  wire [Banks-1:0] scrub_go;

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_scrub_go
      assign scrub_go[bank] = scrub_valid_reg & (scrub_bank == bank) & ~walk_busy_reg &
          ~fetch_use[bank] & ~((rmw_read_go | rmw_write_go) & (rmw_bank == bank));
    end
  endgenerate

  assign dreq_go = dreq_valid_reg & ~rmw_busy & ~walk_busy_reg & ~fetch_use[dreq_bank] &
      ~scrub_go[dreq_bank];

  // injection at the pins of the next dma write
  reg inject_used_reg;
  reg inject_done_reg;
  wire inject_take = inject_arm & ~inject_used_reg & ((dreq_go & dreq_write) | rmw_write_go);
  wire [PairW-1:0] inject_mask = {{(PairW - 2) {1'b0}}, inject_double, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_used_reg <= 1'b0;
      inject_done_reg <= 1'b0;
    end else begin
      inject_used_reg <= inject_arm & (inject_used_reg | inject_take);
      inject_done_reg <= inject_take;
    end
  end

  // the flip is applied whenever a write is ready, and it is taken only when the write goes
  wire [PairW-1:0] inject_flip = (inject_arm & ~inject_used_reg) ? inject_mask : {PairW{1'b0}};

  // per-bank access other than fetch and walk
  wire [Banks-1:0] op_read;
  wire [Banks-1:0] op_write;
  wire [Banks*RowW-1:0] op_row;
  wire [Banks-1:0] op_pair;
  wire [Banks*PairW-1:0] op_words;

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_op
      wire dreq_here = dreq_go & (dreq_bank == bank);
      wire rmw_here = (rmw_read_go | rmw_write_go) & (rmw_bank == bank);
      // the bank bit is known here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PairAw-1:0] addr = rmw_here ? rmw_addr_reg : scrub_go[bank] ? scrub_addr_reg : dreq_addr_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      assign op_read[bank] = (dreq_here & ~dreq_write) | (rmw_read_go & (rmw_bank == bank));
      assign op_write[bank] = (dreq_here & dreq_write) | (rmw_write_go & (rmw_bank == bank)) |
          scrub_go[bank];
      assign op_row[bank*RowW+:RowW] = addr[PairAw-1:2];
      assign op_pair[bank] = addr[0];
      assign op_words[bank*PairW+:PairW] = rmw_here ? (rmw_words_reg ^ inject_flip) :
          scrub_go[bank] ? scrub_words_reg : (dreq_words_reg ^ inject_flip);
    end
  endgenerate

  // banks of operation lanes
  wire [Banks*Lanes*WordW-1:0] ram_rdata;

  genvar lane;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_bank
      wire [RowW-1:0] bank_row = p_use[bank] ? p_row : s_use[bank] ? s_row :
          walk_go ? walk_row_reg : op_row[bank*RowW+:RowW];
      wire [PairW-1:0] bank_words = walk_go ? walk_words : op_words[bank*PairW+:PairW];

      for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
        localparam integer Half = lane % 2;
        localparam [31:0] LanePairWord = lane / 2;
        localparam [0:0] LanePair = LanePairWord[0:0];
        wire op_hit = (op_read[bank] | op_write[bank]) & (op_pair[bank] == LanePair);

        dkd_ram_sp #(
            .DEPTH (1 << RowW),
            .WIDTH (WordW),
            .ADDR_W(RowW)
        ) u_ram (
            .clk  (clk),
            .en   (fetch_use[bank] | walk_go | op_hit),
            .we   (walk_go | (op_hit & op_write[bank])),
            .addr (bank_row),
            .wdata(bank_words[Half*WordW+:WordW]),
            .rdata(ram_rdata[(bank*Lanes+lane)*WordW+:WordW])
        );
      end
    end
  endgenerate

  // codewords read in the cycle before
  reg [Banks*Pairs-1:0] read_reg;
  reg [ Banks*RowW-1:0] read_row_reg;

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_read
      always @(posedge clk) begin
        if (!rst_n) begin
          read_reg[bank*Pairs+:Pairs] <= {Pairs{1'b0}};
        end else begin
          read_reg[bank*Pairs+:Pairs] <= {Pairs{fetch_use[bank]}} |
              ({Pairs{op_read[bank]}} & (op_pair[bank] ? 2'b10 : 2'b01));
        end
      end

      always @(posedge clk) begin
        if (fetch_use[bank] | op_read[bank]) begin
          read_row_reg[bank*RowW+:RowW] <= p_use[bank] ? p_row : s_use[bank] ? s_row :
              op_row[bank*RowW+:RowW];
        end
      end
    end
  endgenerate

  // one decoder per lane pair of each bank, flags gated by the checking enable
  wire [Banks*Pairs*CodeW-1:0] code_fixed;
  wire [Banks*Pairs*PairW-1:0] words_fixed;
  wire [      Banks*Pairs-1:0] code_corr;
  wire [      Banks*Pairs-1:0] code_uncorr;

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_check
      for (pair = 0; pair < Pairs; pair = pair + 1) begin : g_pair
        localparam integer Index = bank * Pairs + pair;
        // the two spare bits of each lane word are not read
        /* verilator lint_off UNUSEDSIGNAL */
        wire [WordW-1:0] low = ram_rdata[(bank*Lanes+2*pair)*WordW+:WordW];
        wire [WordW-1:0] high = ram_rdata[(bank*Lanes+2*pair+1)*WordW+:WordW];
        /* verilator lint_on UNUSEDSIGNAL */
        wire [CheckW-1:0] check = {high[36:33], low[36:33]};
        wire [CheckW-1:0] syndrome;
        wire correctable;
        wire uncorrectable;
        wire [CodeW-1:0] fixed;
        // a syndrome of weight one names a check bit
        wire check_error = (syndrome != {CheckW{1'b0}}) &
            ((syndrome & (syndrome - 1'b1)) == {CheckW{1'b0}});

        dkd_ecc74_dec u_dec (
            .data         ({high[32:0], low[32:0]}),
            .check        (check),
            .syndrome     (syndrome),
            .correctable  (correctable),
            .uncorrectable(uncorrectable),
            .data_fixed   (fixed)
        );

        assign code_fixed[Index*CodeW+:CodeW] = ecc_en ? fixed : {high[32:0], low[32:0]};
        assign words_fixed[Index*PairW+:PairW] = pair_words(
            fixed, check ^ (check_error ? syndrome : {CheckW{1'b0}})
        );
        assign code_corr[Index] = read_reg[Index] & ecc_en & correctable;
        assign code_uncorr[Index] = read_reg[Index] & ecc_en & uncorrectable;
      end
    end
  endgenerate

  // fetch data
  reg p_bank_reg;
  reg s_bank_reg;
  reg p_read_reg;
  reg s_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_read_reg <= 1'b0;
      s_read_reg <= 1'b0;
    end else begin
      p_read_reg <= p_req;
      s_read_reg <= s_gnt;
    end
  end

  always @(posedge clk) begin
    if (p_req) begin
      p_bank_reg <= p_bank;
    end
    if (s_gnt) begin
      s_bank_reg <= s_bank;
    end
  end

  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_out
      assign p_rdata[lane*OpW+:OpW] = ram_rdata[(p_bank_reg*Lanes+lane)*WordW+:OpW];
      assign s_rdata[lane*OpW+:OpW] = ram_rdata[(s_bank_reg*Lanes+lane)*WordW+:OpW];
    end
  endgenerate

  assign p_rdata_fixed = code_fixed[p_bank_reg*Pairs*CodeW+:Pairs*CodeW];
  assign s_rdata_fixed = code_fixed[s_bank_reg*Pairs*CodeW+:Pairs*CodeW];
  assign p_ecc_corr = p_read_reg & (|code_corr[p_bank_reg*Pairs+:Pairs]);
  assign p_ecc_uncorr = p_read_reg & (|code_uncorr[p_bank_reg*Pairs+:Pairs]);
  assign s_ecc_corr = s_read_reg & (|code_corr[s_bank_reg*Pairs+:Pairs]);
  assign s_ecc_uncorr = s_read_reg & (|code_uncorr[s_bank_reg*Pairs+:Pairs]);

  // pair addresses of the codewords read
  wire [Banks*Pairs*PairAw-1:0] code_addr;

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_addr
      for (pair = 0; pair < Pairs; pair = pair + 1) begin : g_pair
        localparam [0:0] BankBit = bank;
        localparam [0:0] PairBit = pair;
        assign code_addr[(bank*Pairs+pair)*PairAw+:PairAw] = {
          read_row_reg[bank*RowW+:RowW], BankBit, PairBit
        };
      end
    end
  endgenerate

  // first corrected and first uncorrectable codeword
  reg     [2:0] corr_sum;
  reg           corr_found;
  reg     [1:0] corr_index;
  reg           uncorr_found;
  reg     [1:0] uncorr_index;
  integer       code_index;

  always @(*) begin
    corr_sum = 3'd0;
    corr_found = 1'b0;
    corr_index = 2'd0;
    uncorr_found = 1'b0;
    uncorr_index = 2'd0;
    for (code_index = Banks * Pairs - 1; code_index >= 0; code_index = code_index - 1) begin
      corr_sum = corr_sum + {2'd0, code_corr[code_index]};
      if (code_corr[code_index]) begin
        corr_found = 1'b1;
        corr_index = code_index[1:0];
      end
      if (code_uncorr[code_index]) begin
        uncorr_found = 1'b1;
        uncorr_index = code_index[1:0];
      end
    end
  end

  // report
  reg [       2:0] corr_count_reg;
  reg              uncorr_reg;
  reg [PairAw-1:0] report_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_count_reg <= 3'd0;
      uncorr_reg <= 1'b0;
      report_addr_reg <= {PairAw{1'b0}};
    end else begin
      corr_count_reg <= corr_sum;
      uncorr_reg <= uncorr_found;
      if (uncorr_found) begin
        report_addr_reg <= code_addr[uncorr_index*PairAw+:PairAw];
      end else if (corr_found) begin
        report_addr_reg <= code_addr[corr_index*PairAw+:PairAw];
      end
    end
  end

  // writes that reach a pair in this cycle, the scrub's own excepted
  function automatic written;
    input [PairAw-1:0] addr;
    input walking;
    input dma_write;
    input [PairAw-1:0] dma_addr;
    input rmw_write;
    input [PairAw-1:0] rmw_addr;
    begin
      written = walking | (dma_write & (dma_addr == addr)) | (rmw_write & (rmw_addr == addr));
    end
  endfunction

  wire [PairAw-1:0] scrub_load_addr = code_addr[corr_index*PairAw+:PairAw];
  wire scrub_cancel = written(
      scrub_addr_reg, walk_busy_reg, dreq_go & dreq_write, dreq_addr_reg, rmw_write_go, rmw_addr_reg
  );
  wire scrub_load_cancel = written(
      scrub_load_addr,
      walk_busy_reg,
      dreq_go & dreq_write,
      dreq_addr_reg,
      rmw_write_go,
      rmw_addr_reg
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_valid_reg <= 1'b0;
    end else if (scrub_valid_reg) begin
      scrub_valid_reg <= ~scrub_go[scrub_bank] & ~scrub_cancel;
    end else begin
      scrub_valid_reg <= corr_found & ~scrub_load_cancel;
    end
  end

  always @(posedge clk) begin
    if (!scrub_valid_reg) begin
      scrub_addr_reg  <= scrub_load_addr;
      scrub_words_reg <= words_fixed[corr_index*PairW+:PairW];
    end
  end

  // read-modify-write sequence
  wire [ 2*OpW-1:0] rmw_merged;
  wire [ CodeW-1:0] rmw_code_next;
  wire [CheckW-1:0] rmw_check;
  wire [       1:0] rmw_rd_index = {rmw_bank, rmw_addr_reg[0]};

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_merge
      localparam integer Base = (byte_index / 4) * OpW + (byte_index % 4) * 8;
      assign rmw_merged[Base+:8] = rmw_strb_reg[byte_index] ? rmw_wdata_reg[byte_index*8+:8] :
          rmw_code_reg[Base+:8];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_valid
      wire [31:0] op = rmw_merged[pair*OpW+:32];
      assign rmw_merged[pair*OpW+32] = (|rmw_strb_reg[pair*4+:4]) ? (op != Nop) :
          rmw_code_reg[pair*OpW+32];
    end
  endgenerate

  assign rmw_code_next = rmw_merged;

  dkd_ecc74_enc u_rmw_enc (
      .data (rmw_code_next),
      .check(rmw_check)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_state_reg <= RmwIdle;
    end else begin
      case (rmw_state_reg)
        RmwIdle: begin
          if (dreq_go && dreq_rmw) begin
            rmw_state_reg <= RmwFix;
          end
        end
        RmwRead: begin
          if (rmw_read_go) begin
            rmw_state_reg <= RmwFix;
          end
        end
        RmwFix: rmw_state_reg <= walk_busy_reg ? RmwRead : RmwMerge;
        RmwMerge: begin
          if (walk_busy_reg) begin
            rmw_state_reg <= RmwRead;
          end else begin
            rmw_state_reg <= rmw_bad_reg ? RmwIdle : RmwWrite;
          end
        end
        default: begin
          if (walk_busy_reg) begin
            rmw_state_reg <= RmwRead;
          end else if (rmw_write_go) begin
            rmw_state_reg <= RmwIdle;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (dreq_go && dreq_rmw) begin
      rmw_addr_reg  <= dreq_addr_reg;
      rmw_wdata_reg <= {dreq_words_reg[WordW+:32], dreq_words_reg[31:0]};
      rmw_strb_reg  <= dreq_strb_reg;
    end
    if (rmw_state_reg == RmwFix) begin
      rmw_code_reg <= code_fixed[rmw_rd_index*CodeW+:CodeW];
      rmw_bad_reg  <= code_uncorr[rmw_rd_index];
    end
    if (rmw_state_reg == RmwMerge) begin
      rmw_words_reg <= pair_words(rmw_code_next, rmw_check);
    end
  end

  // dma answers, two cycles after the bank access
  reg              answer_read_reg;
  reg              answer_write_reg;
  reg  [      1:0] answer_index_reg;
  reg              rvalid_reg;
  reg  [     63:0] rdata_reg;
  reg              rerr_reg;
  reg              wdone_reg;
  reg              werr_reg;

  // the valid bits stay inside the i-tcm
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CodeW-1:0] answer_code = code_fixed[answer_index_reg*CodeW+:CodeW];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_read_reg <= 1'b0;
      answer_write_reg <= 1'b0;
      rvalid_reg <= 1'b0;
      rerr_reg <= 1'b0;
      wdone_reg <= 1'b0;
      werr_reg <= 1'b0;
    end else begin
      answer_read_reg <= dreq_go & ~dreq_we_reg;
      answer_write_reg <= dreq_go & dreq_write;
      rvalid_reg <= answer_read_reg;
      rerr_reg <= answer_read_reg & code_uncorr[answer_index_reg];
      wdone_reg <= answer_write_reg | rmw_write_go | rmw_drop;
      werr_reg <= rmw_drop;
    end
  end

  always @(posedge clk) begin
    if (dreq_go) begin
      answer_index_reg <= {dreq_bank, dreq_addr_reg[0]};
    end
    if (answer_read_reg) begin
      rdata_reg <= {answer_code[64:33], answer_code[31:0]};
    end
  end

  // port s leaves a bank to a dma, rmw or scrub access that waited for it, and every bank to
  // the walk
  reg  [Banks-1:0] wait_reg;
  wire [Banks-1:0] want;
  wire [Banks-1:0] served;

  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_wait
      assign want[bank] = ~walk_busy_reg & (
          (dreq_valid_reg & ~rmw_busy & (dreq_bank == bank)) |
          (((rmw_state_reg == RmwRead) | (rmw_state_reg == RmwWrite)) & (rmw_bank == bank)) |
          (scrub_valid_reg & (scrub_bank == bank)));
      assign served[bank] = op_read[bank] | op_write[bank];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {Banks{1'b0}};
    end else begin
      wait_reg <= want & ~served;
    end
  end

  assign s_yield = wait_reg | {Banks{walk_busy_reg}};

  assign itcm_dma_rvalid = rvalid_reg;
  assign itcm_dma_rdata = rdata_reg;
  assign itcm_dma_rerr = rerr_reg;
  assign itcm_dma_wdone = wdone_reg;
  assign itcm_dma_werr = werr_reg;
  assign inject_done = inject_done_reg;
  assign walk_busy = walk_busy_reg;
  assign ecc_corr_count = corr_count_reg;
  assign ecc_uncorr = uncorr_reg;
  assign ecc_addr = report_addr_reg;

endmodule
