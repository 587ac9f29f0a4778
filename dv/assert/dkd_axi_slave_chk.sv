`include "dkd_defs.vh"

module dkd_axi_slave_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axi_awready,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic        s_axi_arready,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_rvalid,
    input logic [ 1:0] s_axi_rresp,
    input logic        itcm_dma_req,
    input logic        itcm_dma_gnt,
    input logic        itcm_dma_we,
    input logic [12:0] itcm_dma_addr,
    input logic [63:0] itcm_dma_wdata,
    input logic [ 7:0] itcm_dma_wstrb,
    input logic        itcm_dma_rvalid,
    input logic        itcm_dma_wdone,
    input logic        itcm_dma_werr,
    input logic        dtcm_dma_req,
    input logic        dtcm_dma_gnt,
    input logic        dtcm_dma_we,
    input logic [14:0] dtcm_dma_addr,
    input logic [31:0] dtcm_dma_wdata,
    input logic [ 3:0] dtcm_dma_wstrb,
    input logic        dtcm_dma_rvalid,
    input logic        dtcm_dma_wdone,
    input logic        dtcm_dma_werr,
    input logic        dtcm_dbg,
    input logic        itcm_dbg,
    input logic        dbg_gnt,
    input logic        dbg_done,
    input logic        dbg_err,
    input logic        aw_go,
    input logic        wr_to_tcm,
    input logic        wr_busy_reg,
    input logic        wr_resp_reg,
    input logic        wr_accept_done_reg,
    input logic        wr_beat_done,
    input logic        wq_last,
    input logic        ret_fast_reg,
    input logic        dtcm_burst_rvalid,
    input logic        dtcm_burst_wdone,
    input logic        itcm_burst_rvalid,
    input logic        itcm_burst_wdone,
    input logic        dtcm_room,
    input logic        dtcm_ans_valid,
    input logic [ 2:0] dtcm_ans_count,
    input logic        itcm_room,
    input logic        itcm_ans_valid,
    input logic [ 2:0] itcm_ans_count,
    input logic [ 2:0] rd_dtcm_open_reg,
    input logic [ 2:0] wr_dtcm_open_reg,
    input logic [ 2:0] rd_itcm_open_reg,
    input logic [ 2:0] wr_itcm_open_reg,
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

  // each tcm answers its accesses in the order its port accepted them
  typedef struct packed {
    logic debug;
    logic write;
  } access_t;

  localparam int AnsDepth = 4;

  access_t dtcm_open[$];
  access_t itcm_open[$];
  int dtcm_reads_open;
  int dtcm_writes_open;
  int itcm_reads_open;
  int itcm_writes_open;
  bit dbg_open;
  bit dbg_answer;
  bit werr_seen;

  function automatic void count_open(const ref access_t queue[$], output int reads,
                                     output int writes);
    reads  = 0;
    writes = 0;
    foreach (queue[i]) begin
      if (!queue[i].debug && !queue[i].write) reads++;
      if (!queue[i].debug && queue[i].write) writes++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dtcm_open.delete();
      itcm_open.delete();
      dbg_open  = 1'b0;
      werr_seen = 1'b0;
    end else begin
      dbg_answer = 1'b0;
      count_open(dtcm_open, dtcm_reads_open, dtcm_writes_open);
      count_open(itcm_open, itcm_reads_open, itcm_writes_open);

      // the slave keeps its own counts of what each tcm owes the bursts
      a_read_count :
      assert (int'(rd_dtcm_open_reg) == dtcm_reads_open && int'(rd_itcm_open_reg) == itcm_reads_open)
      else
        $error("burst reads open %0d d-tcm %0d i-tcm, slave counts %0d and %0d", dtcm_reads_open,
               itcm_reads_open, rd_dtcm_open_reg, rd_itcm_open_reg);
      a_write_count :
      assert (int'(wr_dtcm_open_reg) == dtcm_writes_open && int'(wr_itcm_open_reg) == itcm_writes_open)
      else
        $error("burst writes open %0d d-tcm %0d i-tcm, slave counts %0d and %0d", dtcm_writes_open,
               itcm_writes_open, wr_dtcm_open_reg, wr_itcm_open_reg);
      a_record_count :
      assert (int'(dtcm_ans_count) == dtcm_open.size() && int'(itcm_ans_count) == itcm_open.size())
      else
        $error("%0d d-tcm and %0d i-tcm accesses open, records hold %0d and %0d", dtcm_open.size(),
               itcm_open.size(), dtcm_ans_count, itcm_ans_count);

      // one answer a cycle per tcm, each to the access accepted first
      a_answer_single :
      assert (!(dtcm_dma_rvalid && dtcm_dma_wdone) && !(itcm_dma_rvalid && itcm_dma_wdone))
      else $error("rvalid and wdone of one tcm in one cycle");
      if (dtcm_dma_rvalid || dtcm_dma_wdone) begin
        a_dtcm_answer_open :
        assert (dtcm_open.size() != 0 && dtcm_ans_valid)
        else $error("d-tcm answer with no access open");
        if (dtcm_open.size() != 0) begin
          a_dtcm_answer_kind :
          assert (dtcm_open[0].write == dtcm_dma_wdone)
          else $error("d-tcm answer %s for a %s", dtcm_dma_wdone ? "wdone" : "rvalid",
                      dtcm_open[0].write ? "write" : "read");
          dbg_answer = dbg_answer | dtcm_open[0].debug;
          a_dtcm_answer_route :
          assert ((dbg_done || !dtcm_open[0].debug)
                  && dtcm_burst_rvalid == (!dtcm_open[0].debug && dtcm_dma_rvalid)
                  && dtcm_burst_wdone == (!dtcm_open[0].debug && dtcm_dma_wdone))
          else $error("d-tcm answer given to the wrong requester");
          if (!dtcm_open[0].debug && dtcm_dma_wdone && dtcm_dma_werr) werr_seen = 1'b1;
          void'(dtcm_open.pop_front());
        end
      end else begin
        a_dtcm_burst_quiet :
        assert (!dtcm_burst_rvalid && !dtcm_burst_wdone)
        else $error("burst answer without a d-tcm answer");
      end
      if (itcm_dma_rvalid || itcm_dma_wdone) begin
        a_itcm_answer_open :
        assert (itcm_open.size() != 0 && itcm_ans_valid)
        else $error("i-tcm answer with no access open");
        if (itcm_open.size() != 0) begin
          a_itcm_answer_kind :
          assert (itcm_open[0].write == itcm_dma_wdone)
          else $error("i-tcm answer %s for a %s", itcm_dma_wdone ? "wdone" : "rvalid",
                      itcm_open[0].write ? "write" : "read");
          dbg_answer = dbg_answer | itcm_open[0].debug;
          a_itcm_answer_route :
          assert ((dbg_done || !itcm_open[0].debug)
                  && itcm_burst_rvalid == (!itcm_open[0].debug && itcm_dma_rvalid)
                  && itcm_burst_wdone == (!itcm_open[0].debug && itcm_dma_wdone))
          else $error("i-tcm answer given to the wrong requester");
          if (!itcm_open[0].debug && itcm_dma_wdone && itcm_dma_werr) werr_seen = 1'b1;
          void'(itcm_open.pop_front());
        end
      end else begin
        a_itcm_burst_quiet :
        assert (!itcm_burst_rvalid && !itcm_burst_wdone)
        else $error("burst answer without an i-tcm answer");
      end

      // burst reads of the two tcms are never open together, and a decerr beat passes neither
      a_read_one_tcm :
      assert (dtcm_reads_open == 0 || itcm_reads_open == 0)
      else $error("burst reads open in both tcms");
      if (ret_fast_reg) begin
        a_fast_order :
        assert (dtcm_reads_open == 0 && itcm_reads_open == 0 && !dtcm_burst_rvalid
                && !itcm_burst_rvalid)
        else $error("decerr beat returned with a tcm read open");
      end

      // the write response waits for every write of its burst, SLVERR after a refused merge
      if (s_axi_bvalid) begin
        a_b_after_wdone :
        assert (dtcm_writes_open == 0 && itcm_writes_open == 0)
        else
          $error("write response with %0d d-tcm and %0d i-tcm writes open", dtcm_writes_open,
                 itcm_writes_open);
        a_b_slverr :
        assert (!wr_to_tcm || ((s_axi_bresp == `DKD_AXI_RESP_SLVERR) == werr_seen))
        else $error("write response %0d, a write %s refused", s_axi_bresp,
                    werr_seen ? "was" : "was not");
      end
      if (aw_go) werr_seen = 1'b0;

      // one debug access at a time, done exactly once
      if (dbg_done) begin
        a_dbg_done_open :
        assert (dbg_open && dbg_answer)
        else $error("debug done with no debug access answered");
        dbg_open = 1'b0;
      end
      if (dbg_gnt) begin
        a_dbg_single :
        assert (!dbg_open)
        else $error("debug grant with a debug access open");
        dbg_open = 1'b1;
      end

      if (dtcm_dma_gnt) begin
        a_dtcm_record_room :
        assert (dtcm_room)
        else $error("d-tcm record full at a grant");
        dtcm_open.push_back('{debug: dtcm_dbg, write: dtcm_dma_we});
      end
      if (itcm_dma_gnt) begin
        a_itcm_record_room :
        assert (itcm_room)
        else $error("i-tcm record full at a grant");
        itcm_open.push_back('{debug: itcm_dbg, write: itcm_dma_we});
      end
      a_open_max :
      assert (dtcm_open.size() <= AnsDepth && itcm_open.size() <= AnsDepth)
      else $error("%0d d-tcm and %0d i-tcm accesses open", dtcm_open.size(), itcm_open.size());
    end
  end

  // response queue credit
  localparam int RqDepth = 5;

  a_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rq_push |-> rq_in_ready);
  a_rq_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rq_count) + int'(rd_pending_reg) <= RqDepth);

  // error responses
  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && s_axi_rresp == `DKD_AXI_RESP_SLVERR);
  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && s_axi_bresp == `DKD_AXI_RESP_SLVERR);
  c_dbg_err :
  cover property (@(posedge clk) disable iff (!rst_n) dbg_done && dbg_err);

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
    .s_axi_bresp       (s_axi_bresp),
    .s_axi_rvalid      (s_axi_rvalid),
    .s_axi_rresp       (s_axi_rresp),
    .itcm_dma_req      (itcm_dma_req),
    .itcm_dma_gnt      (itcm_dma_gnt),
    .itcm_dma_we       (itcm_dma_we),
    .itcm_dma_addr     (itcm_dma_addr),
    .itcm_dma_wdata    (itcm_dma_wdata),
    .itcm_dma_wstrb    (itcm_dma_wstrb),
    .itcm_dma_rvalid   (itcm_dma_rvalid),
    .itcm_dma_wdone    (itcm_dma_wdone),
    .itcm_dma_werr     (itcm_dma_werr),
    .dtcm_dma_req      (dtcm_dma_req),
    .dtcm_dma_gnt      (dtcm_dma_gnt),
    .dtcm_dma_we       (dtcm_dma_we),
    .dtcm_dma_addr     (dtcm_dma_addr),
    .dtcm_dma_wdata    (dtcm_dma_wdata),
    .dtcm_dma_wstrb    (dtcm_dma_wstrb),
    .dtcm_dma_rvalid   (dtcm_dma_rvalid),
    .dtcm_dma_wdone    (dtcm_dma_wdone),
    .dtcm_dma_werr     (dtcm_dma_werr),
    .dtcm_dbg          (dtcm_dbg),
    .itcm_dbg          (itcm_dbg),
    .dbg_gnt           (dbg_gnt),
    .dbg_done          (dbg_done),
    .dbg_err           (dbg_err),
    .aw_go             (aw_go),
    .wr_to_tcm         (wr_to_tcm),
    .wr_busy_reg       (wr_busy_reg),
    .wr_resp_reg       (wr_resp_reg),
    .wr_accept_done_reg(wr_accept_done_reg),
    .wr_beat_done      (wr_beat_done),
    .wq_last           (wq_last),
    .ret_fast_reg      (ret_fast_reg),
    .dtcm_burst_rvalid (dtcm_burst_rvalid),
    .dtcm_burst_wdone  (dtcm_burst_wdone),
    .itcm_burst_rvalid (itcm_burst_rvalid),
    .itcm_burst_wdone  (itcm_burst_wdone),
    .dtcm_room         (dtcm_room),
    .dtcm_ans_valid    (dtcm_ans_valid),
    .dtcm_ans_count    (dtcm_ans_count),
    .itcm_room         (itcm_room),
    .itcm_ans_valid    (itcm_ans_valid),
    .itcm_ans_count    (itcm_ans_count),
    .rd_dtcm_open_reg  (rd_dtcm_open_reg),
    .wr_dtcm_open_reg  (wr_dtcm_open_reg),
    .rd_itcm_open_reg  (rd_itcm_open_reg),
    .wr_itcm_open_reg  (wr_itcm_open_reg),
    .rq_push           (rq_push),
    .rq_in_ready       (rq_in_ready),
    .rq_count          (rq_count),
    .rd_pending_reg    (rd_pending_reg)
);
