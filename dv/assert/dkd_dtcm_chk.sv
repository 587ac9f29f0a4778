module dkd_dtcm_chk #(
    parameter int CTX = 4,
    parameter int BANKS = 4,
    parameter int WORD_W = 15,
    parameter int INDEX_W = 13,
    parameter int CODE_W = 39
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
    input logic [   BANKS*CTX-1:0] grant_wr,
    input logic [       BANKS-1:0] grant_scrub,
    input logic [       BANKS-1:0] ram_en,
    input logic [ BANKS*INDEX_W-1:0] ram_addr,
    input logic [ BANKS*CODE_W-1:0] ram_wdata,
    input logic [         CTX-1:0] wr_want,
    input logic [         CTX-1:0] wr_full,
    input logic [         CTX-1:0] wr_drop,
    input logic                    dma_want,
    input logic                    dma_write_phase,
    input logic                    dma_locked,
    input logic                    dma_full,
    input logic                    dma_finish_drop,
    input logic                    dtcm_dma_rerr,
    input logic                    dtcm_dma_werr,
    input logic                    scrub_valid,
    input logic [             1:0] scrub_bank,
    input logic [     INDEX_W-1:0] scrub_index,
    input logic [      CODE_W-1:0] scrub_code,
    input logic                    inject_arm,
    input logic [       BANKS-1:0] inject_take,
    input logic                    inject_done,
    input logic                    walk_start,
    input logic                    walk_busy
);

  // one access per bank and cycle
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {grant_ld[b], grant_rl[b], grant_dma[b], grant_wr[b*CTX+:CTX]}
    ));
  end

  // the primary load waits only for the walk
  a_primary_load :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid && ld_primary && !walk_busy |-> ld_gnt);

  // the primary drain waits only for the primary's own loads
  wire [1:0] pd_bank = wr_addr[primary_ctx*WORD_W+:2];
  wire pd_blocked = (ld_valid && ld_primary && ld_bank == pd_bank) ||
                    (rl_valid && rl_primary && rl_bank == pd_bank);
  a_primary_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      primary_valid && wr_want[primary_ctx] && !pd_blocked && !walk_busy |-> wr_granted[primary_ctx]);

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
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_finish == (dma_read_done || dma_write_done || dma_finish_drop));

  // the skid register only fills behind a waiting request register
  a_skid_behind :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> dma_valid);

  // dma loses a bank to the secondaries at most once in a row, and once more
  // to the write of a restarted read-modify-write of its word
  wire dma_primary_busy = (ld_valid && ld_primary && ld_bank == dma_bank) ||
                          (rl_valid && rl_primary && rl_bank == dma_bank) ||
                          (primary_valid && wr_valid[primary_ctx] && pd_bank == dma_bank);
  wire dma_lost = dma_want && !dma_in_bank && !dma_primary_busy && !walk_busy;
  a_dma_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_lost ##1 dma_lost ##1 dma_lost |=> !dma_lost);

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
  assert property (@(posedge clk) disable iff (!rst_n) (wr_done & ~wr_granted & ~wr_drop) == '0);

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
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_write_done || dma_finish_drop |=> dtcm_dma_wdone);
  a_dma_wdone_only :
  assert property (@(posedge clk) disable iff (!rst_n) dtcm_dma_wdone |-> $past(
      dma_write_done || dma_finish_drop
  ));
  a_dma_werr_drop :
  assert property (@(posedge clk) disable iff (!rst_n) dtcm_dma_werr == $past(dma_finish_drop));
  a_dma_answer_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dtcm_dma_rvalid && dtcm_dma_wdone));
  a_dma_rerr :
  assert property (@(posedge clk) disable iff (!rst_n) dtcm_dma_rerr |-> dtcm_dma_rvalid);
  a_dma_werr :
  assert property (@(posedge clk) disable iff (!rst_n) dtcm_dma_werr |-> dtcm_dma_wdone);
  a_drop_done :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_drop & ~wr_done) == '0);

  // word of each bank access
  function automatic logic [WORD_W-1:0] bank_word(int k);
    return {ram_addr[k*INDEX_W+:INDEX_W], 2'(k)};
  endfunction

  // stores: ram writes other than scrubs
  wire [BANKS-1:0] store = ram_we & ~grant_scrub;

  // read-modify-write order, kept apart from the design's own state: a
  // partial write goes to the ram only from a read at least two cycles old
  // after which no other store and no walk reached its word
  for (genvar c = 0; c < CTX; c++) begin : g_order
    wire [1:0] bank = wr_addr[c*WORD_W+:2];
    wire [WORD_W-1:0] word = wr_addr[c*WORD_W+:WORD_W];
    wire read_now = grant_wr[bank*CTX+c] && !ram_we[bank];
    wire write_now = grant_wr[bank*CTX+c] && ram_we[bank];
    logic read_ok;
    logic [1:0] age;
    logic [WORD_W-1:0] read_word;
    logic other_store;
    always_comb begin
      other_store = 1'b0;
      for (int k = 0; k < BANKS; k++)
        if (store[k] && bank_word(k) == read_word && !grant_wr[k*CTX+c]) other_store = 1'b1;
    end
    always_ff @(posedge clk) begin
      if (!rst_n || !wr_valid[c] || wr_done[c] || walk_busy) begin
        read_ok <= 1'b0;
      end else if (read_now) begin
        read_ok <= 1'b1;
        read_word <= word;
        age <= 2'd0;
      end else begin
        if (other_store) read_ok <= 1'b0;
        if (age != 2'd3) age <= age + 2'd1;
      end
    end
    a_rmw_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_now && !wr_full[c] |-> read_ok && read_word == word && age >= 2'd1);
    a_drop_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_drop[c] |-> read_ok && read_word == word && age >= 2'd1);
  end

  logic dma_read_ok;
  logic [1:0] dma_age;
  logic [WORD_W-1:0] dma_word;
  logic dma_other_store;
  always_comb begin
    dma_other_store = 1'b0;
    for (int k = 0; k < BANKS; k++)
      if (store[k] && bank_word(k) == {dma_index, dma_bank} && !grant_dma[k]) dma_other_store = 1'b1;
  end
  always_ff @(posedge clk) begin
    if (!rst_n || dma_finish || walk_busy) begin
      dma_read_ok <= 1'b0;
    end else if (dma_in_bank && !dma_write_done) begin
      dma_read_ok <= 1'b1;
      dma_age <= 2'd0;
    end else begin
      if (dma_other_store) dma_read_ok <= 1'b0;
      if (dma_age != 2'd3) dma_age <= dma_age + 2'd1;
    end
  end
  a_dma_rmw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_write_done && !dma_full |-> dma_read_ok && dma_age >= 2'd1);
  a_dma_drop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_finish_drop |-> dma_read_ok && dma_age >= 2'd1);

  // the scrub: never written after a store reached its word, never a dma
  // write for the reservations, never injected
  logic scrub_stale;
  wire scrub_store = store[scrub_bank] && ram_addr[scrub_bank*INDEX_W+:INDEX_W] == scrub_index;
  always_ff @(posedge clk) begin
    if (!rst_n || !scrub_valid) scrub_stale <= 1'b0;
    else if (scrub_store) scrub_stale <= 1'b1;
  end
  a_scrub_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) grant_scrub != '0 |-> !scrub_stale);
  a_scrub_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_valid && scrub_store |=> !scrub_valid);
  a_scrub_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_scrub != '0 |-> grant_scrub == (BANKS'(1) << scrub_bank) && scrub_valid &&
      ram_we[scrub_bank] && ram_addr[scrub_bank*INDEX_W+:INDEX_W] == scrub_index &&
      ram_wdata[scrub_bank*CODE_W+:CODE_W] == scrub_code);
  a_scrub_behind_dma :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_scrub != '0 |-> !dma_valid || !dma_want || (dma_sel & grant_scrub) == '0 ||
      (dma_write_phase && dma_locked));
  a_scrub_not_dma :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_scrub & grant_dma) == '0);
  a_scrub_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid && $past(scrub_valid) && $past(rst_n) |-> $stable(scrub_code) && $stable(
      scrub_index) && $stable(scrub_bank));

  // injection: one write, never a scrub, only while armed
  a_inject_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inject_take));
  a_inject_store :
  assert property (@(posedge clk) disable iff (!rst_n) (inject_take & ~store) == '0);
  a_inject_armed :
  assert property (@(posedge clk) disable iff (!rst_n) inject_take != '0 |-> inject_arm);
  a_inject_done :
  assert property (@(posedge clk) disable iff (!rst_n) inject_done |-> $past(inject_take != '0));
  a_inject_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_take != '0 |-> ((inject_take - 1'b1) & store) == '0);

  // the walk: nothing else reaches a bank, and it runs for 2048 cycles
  a_walk_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_busy |-> ram_en == '0 && wr_done == '0 && !dtcm_dma_rvalid && grant_scrub == '0);
  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walk_busy && walk_start |=> walk_busy [* 2048] ##1 !walk_busy);

  // a read-modify-write loses its read word to another writer and reads again
  c_rmw_restart :
  cover property (@(posedge clk) disable iff (!rst_n) (wr_valid & wr_held & wr_clobber & ~wr_done) != '0);

  // the port takes a word while the request register waits for its bank
  c_dma_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid);
  c_scrub_write :
  cover property (@(posedge clk) disable iff (!rst_n) grant_scrub != '0);
  c_scrub_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_valid && scrub_store);
  c_drain_drop :
  cover property (@(posedge clk) disable iff (!rst_n) wr_drop != '0);
  c_dma_drop :
  cover property (@(posedge clk) disable iff (!rst_n) dma_finish_drop);

endmodule

bind dkd_dtcm dkd_dtcm_chk #(
    .CTX(Ctx),
    .BANKS(Banks),
    .WORD_W(WordW),
    .INDEX_W(IndexW),
    .CODE_W(CodeW)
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
    .dma_valid(dma_valid),
    .dma_we(dma_we),
    .dma_sel(dma_sel),
    .dma_index(dma_index),
    .dma_finish(dma_finish),
    .skid_valid(u_dma.skid_valid_reg),
    .dma_bank_write(dma_bank_write),
    .dma_bank_index(dma_bank_index),
    .ram_we(ram_we),
    .grant_ld(grant_ld),
    .grant_rl(grant_rl),
    .grant_dma(grant_dma),
    .grant_wr(grant_wr),
    .grant_scrub(grant_scrub),
    .ram_en(ram_en),
    .ram_addr(ram_addr),
    .ram_wdata(ram_wdata),
    .wr_want(wr_want),
    .wr_full(wr_full),
    .wr_drop(wr_drop),
    .dma_want(dma_want),
    .dma_write_phase(dma_write_phase),
    .dma_locked(dma_locked),
    .dma_full(dma_full),
    .dma_finish_drop(dma_finish_drop),
    .dtcm_dma_rerr(dtcm_dma_rerr),
    .dtcm_dma_werr(dtcm_dma_werr),
    .scrub_valid(scrub_valid_reg),
    .scrub_bank(scrub_bank_reg),
    .scrub_index(scrub_index_reg),
    .scrub_code(scrub_code_reg),
    .inject_arm(inject_arm),
    .inject_take(inject_take),
    .inject_done(inject_done),
    .walk_start(walk_start),
    .walk_busy(walk_busy_reg)
);
