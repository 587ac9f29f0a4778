module dkd_axi_slave_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axi_awready,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic        s_axi_arready,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic        s_axi_rvalid,
    input logic        itcm_dma_req,
    input logic        itcm_dma_gnt,
    input logic        itcm_dma_we,
    input logic [13:0] itcm_dma_addr,
    input logic [31:0] itcm_dma_wdata,
    input logic [ 3:0] itcm_dma_wstrb,
    input logic        itcm_dma_rvalid,
    input logic        dtcm_dma_req,
    input logic        dtcm_dma_gnt,
    input logic        dtcm_dma_we,
    input logic [14:0] dtcm_dma_addr,
    input logic [31:0] dtcm_dma_wdata,
    input logic [ 3:0] dtcm_dma_wstrb,
    input logic        dtcm_dma_rvalid,
    input logic        dtcm_dma_wdone,
    input logic        dtcm_dbg,
    input logic        itcm_dbg,
    input logic        dbg_gnt,
    input logic        dbg_done,
    input logic        wr_busy_reg,
    input logic        wr_resp_reg,
    input logic        wr_accept_done_reg,
    input logic        wr_beat_done,
    input logic        wq_last,
    input logic        ret_fast_reg,
    input logic        ret_itcm_reg,
    input logic        ret_decerr_reg,
    input logic        dtcm_burst_rvalid,
    input logic        dtcm_burst_wdone,
    input logic        ans_in_ready,
    input logic        ans_valid,
    input logic [ 2:0] ans_count,
    input logic [ 1:0] rd_dtcm_open_reg,
    input logic [ 1:0] wr_dtcm_open_reg,
    input logic        rq_push,
    input logic        rq_in_ready,
    input logic [ 2:0] rq_count,
    input logic [ 2:0] rd_pending_reg
);

  // nothing moves while reset is asserted
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid
                 && !itcm_dma_req && !dtcm_dma_req);

  // a tcm request is held unchanged until it is granted, write data only for writes
  a_itcm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      itcm_dma_req && !itcm_dma_gnt |=> itcm_dma_req && $stable(
      itcm_dma_we
  ) && $stable(
      itcm_dma_addr
  ) && (!itcm_dma_we || ($stable(
      itcm_dma_wdata
  ) && $stable(
      itcm_dma_wstrb
  ))));
  a_dtcm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dtcm_dma_req && !dtcm_dma_gnt |=> dtcm_dma_req && $stable(
      dtcm_dma_we
  ) && $stable(
      dtcm_dma_addr
  ) && (!dtcm_dma_we || ($stable(
      dtcm_dma_wdata
  ) && $stable(
      dtcm_dma_wstrb
  ))));

  // i-tcm read data arrives one cycle after the grant
  a_itcm_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_fast_reg && !ret_decerr_reg && ret_itcm_reg |-> itcm_dma_rvalid);

  // d-tcm accesses open in the order the port accepted them
  typedef struct packed {
    logic debug;
    logic write;
  } access_t;

  access_t dtcm_open[$];
  int burst_reads_open;
  int burst_writes_open;
  bit dbg_open;
  bit dbg_on_dtcm;
  bit dbg_answer;

  always @(posedge clk) begin
    if (!rst_n) begin
      dtcm_open.delete();
      dbg_open = 1'b0;
    end else begin
      dbg_answer = 1'b0;
      burst_reads_open = 0;
      burst_writes_open = 0;
      foreach (dtcm_open[i]) begin
        if (!dtcm_open[i].debug && !dtcm_open[i].write) burst_reads_open++;
        if (!dtcm_open[i].debug && dtcm_open[i].write) burst_writes_open++;
      end

      // the slave keeps its own counts of what the d-tcm owes the bursts
      a_read_count :
      assert (int'(rd_dtcm_open_reg) == burst_reads_open)
      else $error("%0d burst reads open, slave counts %0d", burst_reads_open, rd_dtcm_open_reg);
      a_write_count :
      assert (int'(wr_dtcm_open_reg) == burst_writes_open)
      else $error("%0d burst writes open, slave counts %0d", burst_writes_open, wr_dtcm_open_reg);
      a_record_count :
      assert (int'(ans_count) == dtcm_open.size())
      else $error("%0d d-tcm accesses open, record holds %0d", dtcm_open.size(), ans_count);

      // one answer a cycle, each to the access accepted first
      a_answer_single :
      assert (!(dtcm_dma_rvalid && dtcm_dma_wdone))
      else $error("d-tcm rvalid and wdone in one cycle");
      if (dtcm_dma_rvalid || dtcm_dma_wdone) begin
        a_answer_open :
        assert (dtcm_open.size() != 0 && ans_valid)
        else $error("d-tcm answer with no access open");
        if (dtcm_open.size() != 0) begin
          a_answer_kind :
          assert (dtcm_open[0].write == dtcm_dma_wdone)
          else $error("d-tcm answer %s for a %s", dtcm_dma_wdone ? "wdone" : "rvalid",
                      dtcm_open[0].write ? "write" : "read");
          dbg_answer = dtcm_open[0].debug;
          a_answer_route :
          assert ((dbg_done || !dtcm_open[0].debug)
                  && dtcm_burst_rvalid == (!dtcm_open[0].debug && dtcm_dma_rvalid)
                  && dtcm_burst_wdone == (!dtcm_open[0].debug && dtcm_dma_wdone))
          else $error("d-tcm answer given to the wrong requester");
          void'(dtcm_open.pop_front());
        end
      end else begin
        a_burst_answer_quiet :
        assert (!dtcm_burst_rvalid && !dtcm_burst_wdone)
        else $error("burst answer without a d-tcm answer");
      end

      // a fast word never passes a d-tcm word, and never comes back with one
      if (ret_fast_reg) begin
        a_fast_order :
        assert (burst_reads_open == 0 && !dtcm_burst_rvalid)
        else $error("i-tcm or decerr word returned with a d-tcm read open");
      end

      // the write response waits for every d-tcm write of its burst
      if (s_axi_bvalid) begin
        a_b_after_wdone :
        assert (burst_writes_open == 0)
        else $error("write response with %0d d-tcm writes open", burst_writes_open);
      end

      // one debug access at a time, done exactly once
      if (dbg_done) begin
        a_dbg_done_open :
        assert (dbg_open && (dbg_answer || !dbg_on_dtcm))
        else $error("debug done with no debug access answered");
        dbg_open = 1'b0;
      end
      if (dbg_gnt) begin
        a_dbg_single :
        assert (!dbg_open)
        else $error("debug grant with a debug access open");
        dbg_open = 1'b1;
        dbg_on_dtcm = dtcm_dbg;
      end

      if (dtcm_dma_gnt) begin
        a_record_room :
        assert (ans_in_ready)
        else $error("d-tcm record full at a grant");
        dtcm_open.push_back('{debug: dtcm_dbg, write: dtcm_dma_we});
      end
      a_dtcm_open_max :
      assert (dtcm_open.size() <= 3)
      else $error("%0d d-tcm accesses open", dtcm_open.size());
    end
  end

  // i-tcm debug accesses are done one cycle after their grant
  a_dbg_itcm_done :
  assert property (@(posedge clk) disable iff (!rst_n) itcm_dbg && itcm_dma_gnt |=> dbg_done);

  // response queue credit
  a_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rq_push |-> rq_in_ready);
  a_rq_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, rq_count} + {1'b0, rd_pending_reg}) <= 4'd4);

  // write beats belong to an accepted burst, the response follows the last one
  a_w_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready |-> wr_busy_reg && !wr_accept_done_reg);
  a_last_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_beat_done && wq_last |-> wr_accept_done_reg);
  a_busy_or_resp :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_busy_reg && wr_resp_reg));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid);

endmodule

bind dkd_axi_slave dkd_axi_slave_chk u_axi_slave_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axi_awready     (s_axi_awready),
    .s_axi_wvalid      (s_axi_wvalid),
    .s_axi_wready      (s_axi_wready),
    .s_axi_arready     (s_axi_arready),
    .s_axi_bvalid      (s_axi_bvalid),
    .s_axi_bready      (s_axi_bready),
    .s_axi_rvalid      (s_axi_rvalid),
    .itcm_dma_req      (itcm_dma_req),
    .itcm_dma_gnt      (itcm_dma_gnt),
    .itcm_dma_we       (itcm_dma_we),
    .itcm_dma_addr     (itcm_dma_addr),
    .itcm_dma_wdata    (itcm_dma_wdata),
    .itcm_dma_wstrb    (itcm_dma_wstrb),
    .itcm_dma_rvalid   (itcm_dma_rvalid),
    .dtcm_dma_req      (dtcm_dma_req),
    .dtcm_dma_gnt      (dtcm_dma_gnt),
    .dtcm_dma_we       (dtcm_dma_we),
    .dtcm_dma_addr     (dtcm_dma_addr),
    .dtcm_dma_wdata    (dtcm_dma_wdata),
    .dtcm_dma_wstrb    (dtcm_dma_wstrb),
    .dtcm_dma_rvalid   (dtcm_dma_rvalid),
    .dtcm_dma_wdone    (dtcm_dma_wdone),
    .dtcm_dbg          (dtcm_dbg),
    .itcm_dbg          (itcm_dbg),
    .dbg_gnt           (dbg_gnt),
    .dbg_done          (dbg_done),
    .wr_busy_reg       (wr_busy_reg),
    .wr_resp_reg       (wr_resp_reg),
    .wr_accept_done_reg(wr_accept_done_reg),
    .wr_beat_done      (wr_beat_done),
    .wq_last           (wq_last),
    .ret_fast_reg      (ret_fast_reg),
    .ret_itcm_reg      (ret_itcm_reg),
    .ret_decerr_reg    (ret_decerr_reg),
    .dtcm_burst_rvalid (dtcm_burst_rvalid),
    .dtcm_burst_wdone  (dtcm_burst_wdone),
    .ans_in_ready      (ans_in_ready),
    .ans_valid         (ans_valid),
    .ans_count         (ans_count),
    .rd_dtcm_open_reg  (rd_dtcm_open_reg),
    .wr_dtcm_open_reg  (wr_dtcm_open_reg),
    .rq_push           (rq_push),
    .rq_in_ready       (rq_in_ready),
    .rq_count          (rq_count),
    .rd_pending_reg    (rd_pending_reg)
);
