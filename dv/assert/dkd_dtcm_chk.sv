module dkd_dtcm_chk #(
    parameter int CTX = 4,
    parameter int BANKS = 4,
    parameter int WORD_W = 15
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             1:0] primary_ctx,
    input logic                    primary_valid,
    input logic                    ld_valid,
    input logic                    ld_primary,
    input logic [             1:0] ld_bank,
    input logic                    ld_gnt,
    input logic                    rl_valid,
    input logic                    rl_primary,
    input logic [             1:0] rl_bank,
    input logic [         CTX-1:0] wr_valid,
    input logic [  CTX*WORD_W-1:0] wr_addr,
    input logic [         CTX-1:0] wr_granted,
    input logic [         CTX-1:0] wr_done,
    input logic [         CTX-1:0] wr_held,
    input logic [         CTX-1:0] wr_clobber,
    input logic                    dtcm_dma_req,
    input logic                    dtcm_dma_gnt,
    input logic                    dtcm_dma_we,
    input logic [      WORD_W-1:0] dtcm_dma_addr,
    input logic [            31:0] dtcm_dma_wdata,
    input logic [             3:0] dtcm_dma_wstrb,
    input logic                    dtcm_dma_rvalid,
    input logic                    dtcm_dma_wdone,
    input logic                    dma_valid,
    input logic                    dma_we,
    input logic [       BANKS-1:0] dma_sel,
    input logic [      WORD_W-3:0] dma_index,
    input logic                    dma_finish,
    input logic                    skid_valid,
    input logic                    dma_bank_write,
    input logic [      WORD_W-3:0] dma_bank_index,
    input logic [       BANKS-1:0] ram_we,
    input logic [       BANKS-1:0] grant_ld,
    input logic [       BANKS-1:0] grant_rl,
    input logic [       BANKS-1:0] grant_dma,
    input logic [   BANKS*CTX-1:0] grant_wr
);

  // one access per bank and cycle
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {grant_ld[b], grant_rl[b], grant_dma[b], grant_wr[b*CTX+:CTX]}
    ));
  end

  // the primary load never waits
  a_primary_load :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid && ld_primary |-> ld_gnt);

  // the primary drain waits only for the primary's own loads
  wire [1:0] pd_bank = wr_addr[primary_ctx*WORD_W+:2];
  wire pd_blocked = (ld_valid && ld_primary && ld_bank == pd_bank) ||
                    (rl_valid && rl_primary && rl_bank == pd_bank);
  a_primary_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      primary_valid && wr_valid[primary_ctx] && !pd_blocked |-> wr_granted[primary_ctx]);

  // dma access in the request register
  logic [1:0] dma_bank;
  always_comb begin
    dma_bank = 2'd0;
    for (int b = 0; b < BANKS; b++) if (dma_sel[b]) dma_bank = 2'(b);
  end
  wire dma_in_bank = (grant_dma & dma_sel) != '0;
  wire dma_read_done = dma_valid && !dma_we && dma_in_bank;
  wire dma_write_done = (grant_dma & ram_we) != '0;

  a_dma_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) dma_valid |-> $onehot(dma_sel));
  a_dma_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_dma != '0 |-> dma_valid && dma_in_bank);
  a_dma_finish :
  assert property (@(posedge clk) disable iff (!rst_n) dma_finish == (dma_read_done || dma_write_done));

  // the skid register only fills behind a waiting request register
  a_skid_behind :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> dma_valid);

  // dma loses a bank to the secondaries at most once in a row, and once more
  // to the write of a restarted read-modify-write of its word
  wire dma_primary_busy = (ld_valid && ld_primary && ld_bank == dma_bank) ||
                          (rl_valid && rl_primary && rl_bank == dma_bank) ||
                          (primary_valid && wr_valid[primary_ctx] && pd_bank == dma_bank);
  wire dma_lost = dma_valid && !dma_in_bank && !dma_primary_busy;
  a_dma_turn :
  assert property (@(posedge clk) disable iff (!rst_n) dma_lost ##1 dma_lost |=> !dma_lost);

  // dma restarts a secondary read-modify-write at most once
  for (genvar c = 0; c < CTX; c++) begin : g_restart
    logic [1:0] restarts;
    wire restart_now = wr_held[c] && dma_write_done && dma_sel[wr_addr[c*WORD_W+:2]] &&
        (dma_index == wr_addr[c*WORD_W+2+:WORD_W-2]);
    always_ff @(posedge clk) begin
      if (!rst_n || !wr_valid[c] || wr_done[c]) restarts <= 2'd0;
      else if (restart_now && restarts != 2'd3) restarts <= restarts + 2'd1;
    end
    a_dma_restart_once :
    assert property (@(posedge clk) disable iff (!rst_n) restarts <= 2'd1);
  end

  // the reservations see exactly the dma writes performed in a bank
  a_dma_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) dma_bank_write == dma_write_done);
  a_dma_bank_index :
  assert property (@(posedge clk) disable iff (!rst_n) dma_bank_write |-> dma_bank_index == dma_index);

  // completions only for live requests
  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_done & ~wr_valid) == '0);
  a_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_done & ~wr_granted) == '0);

  // the dma request is held until accepted
  a_dma_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dtcm_dma_req && !dtcm_dma_gnt |=> dtcm_dma_req && $stable(
      dtcm_dma_we
  ) && $stable(
      dtcm_dma_addr
  ) && $stable(
      dtcm_dma_wdata
  ) && $stable(
      dtcm_dma_wstrb
  ));
  a_dma_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) dtcm_dma_gnt |-> dtcm_dma_req);

  // acceptance depends only on the skid register
  a_dma_gnt_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      dtcm_dma_gnt == (dtcm_dma_req && !skid_valid));

  // answers one cycle after the access is performed in its bank
  a_dma_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) dma_read_done |=> dtcm_dma_rvalid);
  a_dma_rvalid_only :
  assert property (@(posedge clk) disable iff (!rst_n) dtcm_dma_rvalid |-> $past(
      dma_read_done
  ));
  a_dma_wdone :
  assert property (@(posedge clk) disable iff (!rst_n) dma_write_done |=> dtcm_dma_wdone);
  a_dma_wdone_only :
  assert property (@(posedge clk) disable iff (!rst_n) dtcm_dma_wdone |-> $past(
      dma_write_done
  ));
  a_dma_answer_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dtcm_dma_rvalid && dtcm_dma_wdone));

  // a read-modify-write loses its read word to another writer and reads again
  c_rmw_restart :
  cover property (@(posedge clk) disable iff (!rst_n) (wr_valid & wr_held & wr_clobber & ~wr_done) != '0);

  // the port takes a word while the request register waits for its bank
  c_dma_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid);

endmodule

bind dkd_dtcm dkd_dtcm_chk #(
    .CTX(Ctx),
    .BANKS(Banks),
    .WORD_W(WordW)
) u_dtcm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .primary_ctx(primary_ctx),
    .primary_valid(primary_valid),
    .ld_valid(ld_valid),
    .ld_primary(ld_primary),
    .ld_bank(ld_bank),
    .ld_gnt(ld_gnt),
    .rl_valid(rl_valid),
    .rl_primary(rl_primary),
    .rl_bank(rl_bank),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .wr_granted(wr_granted),
    .wr_done(wr_done),
    .wr_held(wr_have_reg | wr_rdpend_reg),
    .wr_clobber(wr_clobber),
    .dtcm_dma_req(dtcm_dma_req),
    .dtcm_dma_gnt(dtcm_dma_gnt),
    .dtcm_dma_we(dtcm_dma_we),
    .dtcm_dma_addr(dtcm_dma_addr),
    .dtcm_dma_wdata(dtcm_dma_wdata),
    .dtcm_dma_wstrb(dtcm_dma_wstrb),
    .dtcm_dma_rvalid(dtcm_dma_rvalid),
    .dtcm_dma_wdone(dtcm_dma_wdone),
    .dma_valid(dma_valid_reg),
    .dma_we(dma_we_reg),
    .dma_sel(dma_sel_reg),
    .dma_index(dma_index_reg),
    .dma_finish(dma_finish),
    .skid_valid(skid_valid_reg),
    .dma_bank_write(dma_bank_write),
    .dma_bank_index(dma_bank_index),
    .ram_we(ram_we),
    .grant_ld(grant_ld),
    .grant_rl(grant_rl),
    .grant_dma(grant_dma),
    .grant_wr(grant_wr)
);
