module dkd_dcache_chk #(
    parameter int SETS = 128,
    parameter int WAYS = 4,
    parameter int CTX  = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [SETS*WAYS-1:0] valid_reg,
    input logic [SETS*WAYS-1:0] dirty_reg,
    input logic                 c1_beat,
    input logic                 beat_way_valid,
    input logic                 c1_write,
    input logic                 pw_way_valid,
    input logic                 pw_valid_reg,
    input logic                 pw_set,
    input logic                 c1_victim,
    input logic                 store_in_flight,
    input logic                 job_start,
    input logic                 job_valid_reg,
    input logic [      CTX-1:0] rq_done,
    input logic [      CTX-1:0] rq_valid,
    input logic [      CTX-1:0] sd_done,
    input logic [      CTX-1:0] sd_drop,
    input logic [      CTX-1:0] sd_valid,
    input logic [   CTX*32-1:0] sd_addr,
    input logic                 err_valid,
    input logic                 err_ready,
    input logic [$clog2(CTX)-1:0] err_ctx,
    input logic [         31:0] err_addr,
    input logic                 lk_gnt,
    input logic                 lk_valid,
    input logic                 alloc_valid,
    input logic [          1:0] alloc_id,
    input logic [          1:0] alloc_way,
    input logic [          6:0] alloc_set,
    input logic [          1:0] beat_mshr,
    input logic [          6:0] beat_set,
    input logic [          1:0] beat_way,
    input logic [      WAYS-1:0] data_we,
    input logic [   WAYS*11-1:0] data_addr,
    input logic [          1:0] line_beat_index
);

  // a dirty line is valid
  a_dirty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (dirty_reg & ~valid_reg) == '0);

  // refill beats fill an invalid way, stores write the line they looked up
  a_beat_invalid_way :
  assert property (@(posedge clk) disable iff (!rst_n) c1_beat |-> !beat_way_valid);
  a_write_valid_way :
  assert property (@(posedge clk) disable iff (!rst_n) c1_write |-> pw_way_valid);

  // one store in flight, and no victim read or write-back job beside it
  a_one_store :
  assert property (@(posedge clk) disable iff (!rst_n) pw_set |-> !pw_valid_reg);
  a_victim_alone :
  assert property (@(posedge clk) disable iff (!rst_n) c1_victim |-> !store_in_flight);
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_valid_reg);

  // answers last one cycle
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_done & $past(rq_done)) == '0);
  a_drain_asked :
  assert property (@(posedge clk) disable iff (!rst_n) ((sd_done | sd_drop) & ~sd_valid) == '0);
  a_drain_once :
  assert property (@(posedge clk) disable iff (!rst_n) (sd_done & sd_drop) == '0);

  // a dropped drain leaves the buffer only with its own report
  generate
    for (genvar c = 0; c < CTX; c++) begin : g_drop
      a_drop_reported :
      assert property (@(posedge clk) disable iff (!rst_n)
          sd_drop[c] |-> err_valid && err_ready && err_ctx == c && err_addr == sd_addr[c*32+:32]);
    end
  endgenerate
  a_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sd_drop));

  a_lookup_asked :
  assert property (@(posedge clk) disable iff (!rst_n) lk_gnt |-> lk_valid);

  // a refill goes to the set and way its mshr reserved, word w of the way
  // into RAM (way + w) mod 4, also proved in formal/dcache
  logic [1:0] reserved_way[4];
  logic [6:0] reserved_set[4];

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      reserved_way[alloc_id] <= alloc_way;
      reserved_set[alloc_id] <= alloc_set;
    end
  end

  function automatic logic fill_placed(input logic [WAYS*11-1:0] addr, input logic [6:0] set,
                                       input logic [1:0] index, input logic [1:0] way);
    fill_placed = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (addr[w*11+:11] != {set, index, 2'(w) - way}) fill_placed = 1'b0;
    end
  endfunction

  a_refill_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_beat |-> beat_way == reserved_way[beat_mshr] && beat_set == reserved_set[beat_mshr] &&
      data_we == '1 && fill_placed(data_addr, reserved_set[beat_mshr], line_beat_index,
                                   reserved_way[beat_mshr]));

endmodule

module dkd_mshr_chk #(
    parameter int MSHRS = 4,
    parameter int EBS   = 4,
    parameter int LINEW = 26,
    parameter int SETW  = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    MSHRS*3-1:0] ms_state_reg,
    input logic [MSHRS*LINEW-1:0] ms_line_reg,
    input logic [      EBS*2-1:0] eb_state_reg,
    input logic [  EBS*LINEW-1:0] eb_line_reg,
    input logic [        EBS-1:0] eb_err_reg,
    input logic                   line_beat_valid,
    input logic [            2:0] line_beat_id,
    input logic                   dc_rd_valid,
    input logic                   dc_rd_ready,
    input logic [            1:0] dc_rd_mshr,
    input logic [           31:0] dc_rd_addr,
    input logic                   dc_wb_valid,
    input logic                   dc_wb_ready,
    input logic [            1:0] dc_wb_tag,
    input logic [           31:0] dc_wb_addr,
    input logic                   dc_wb_resp_valid,
    input logic [            1:0] dc_wb_resp_tag,
    input logic                   alloc_valid,
    input logic [            1:0] alloc_id,
    input logic                   err_taken,
    input logic [            1:0] err_id
);

  localparam logic [2:0] MsFree = 3'd0;
  localparam logic [2:0] MsRead = 3'd4;
  localparam logic [1:0] EbFree = 2'd0;
  localparam logic [1:0] EbResp = 2'd3;

  function automatic logic two_share(input logic [MSHRS*3-1:0] state,
                                     input logic [MSHRS*LINEW-1:0] line, input int width);
    two_share = 1'b0;
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if (state[a*3+:3] != MsFree && state[b*3+:3] != MsFree) begin
          if (width == LINEW && line[a*LINEW+:LINEW] == line[b*LINEW+:LINEW]) two_share = 1'b1;
          if (width == SETW && line[a*LINEW+:SETW] == line[b*LINEW+:SETW]) two_share = 1'b1;
        end
      end
    end
  endfunction

  function automatic logic eb_holds(input logic [EBS*2-1:0] state,
                                    input logic [EBS*LINEW-1:0] line,
                                    input logic [LINEW-1:0] target);
    eb_holds = 1'b0;
    for (int e = 0; e < EBS; e++) begin
      if (state[e*2+:2] != EbFree && line[e*LINEW+:LINEW] == target) eb_holds = 1'b1;
    end
  endfunction

  // no two mshrs for one line, and at most one per set
  a_one_mshr_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      !two_share(ms_state_reg, ms_line_reg, LINEW));
  a_one_mshr_per_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      !two_share(ms_state_reg, ms_line_reg, SETW));

  // allocation takes a free mshr
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> ms_state_reg[alloc_id*3+:3] == MsFree);

  // beats only for reading mshrs, i-cache ids excepted
  a_beat_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (line_beat_valid && !line_beat_id[2]) |-> ms_state_reg[line_beat_id[1:0]*3+:3] == MsRead);

  // a line is not read while its write-back is unanswered
  a_read_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_rd_valid |-> !eb_holds(eb_state_reg, eb_line_reg, dc_rd_addr[31:6]));

  // requests hold until taken
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dc_rd_valid && !dc_rd_ready) |=> dc_rd_valid && $stable(dc_rd_mshr) && $stable(dc_rd_addr));
  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dc_wb_valid && !dc_wb_ready) |=> dc_wb_valid && $stable(dc_wb_tag) && $stable(dc_wb_addr));

  // write responses only for sent write-backs
  a_resp_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_wb_resp_valid |-> eb_state_reg[dc_wb_resp_tag*2+:2] == EbResp && !eb_err_reg[dc_wb_resp_tag]);

  // an error waits for its report only after an error response
  a_err_from_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eb_err_reg & ~$past(eb_err_reg)) != '0 |-> $past(dc_wb_resp_valid));

  // every mshr taken
  function automatic bit all_busy(input logic [MSHRS*3-1:0] state);
    for (int m = 0; m < MSHRS; m++) if (state[m*3+:3] == MsFree) return 1'b0;
    return 1'b1;
  endfunction

  // one write-back per line in the eviction buffer, also proved in
  // formal/dcache
  function automatic logic eb_twice(input logic [EBS*2-1:0] state, input logic [EBS*LINEW-1:0] line);
    eb_twice = 1'b0;
    for (int a = 0; a < EBS; a++) begin
      for (int b = a + 1; b < EBS; b++) begin
        if (state[a*2+:2] != EbFree && state[b*2+:2] != EbFree &&
            line[a*LINEW+:LINEW] == line[b*LINEW+:LINEW]) begin
          eb_twice = 1'b1;
        end
      end
    end
  endfunction

  a_one_writeback_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !eb_twice(eb_state_reg, eb_line_reg));

  c_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) all_busy(ms_state_reg));

  // a write-back error left waiting for its report
  wire [EBS-1:0] err_report = err_taken ? EBS'(1) << err_id : '0;

  c_wb_err_wait :
  cover property (@(posedge clk) disable iff (!rst_n) (eb_err_reg & ~err_report) != '0);

endmodule

bind dkd_dcache dkd_dcache_chk #(
    .SETS(Sets),
    .WAYS(Ways),
    .CTX (Ctx)
) u_dcache_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_reg      (valid_reg),
    .dirty_reg      (dirty_reg),
    .c1_beat        (c1_beat),
    .beat_way_valid (valid_reg[{beat_set, beat_way}]),
    .c1_write       (c1_write),
    .pw_way_valid   (valid_reg[{pw_addr_reg[12:6], pw_way_reg}]),
    .pw_valid_reg   (pw_valid_reg),
    .pw_set         (pw_set),
    .c1_victim      (c1_victim),
    .store_in_flight(store_in_flight),
    .job_start      (job_start),
    .job_valid_reg  (job_valid_reg),
    .rq_done        (rq_done),
    .rq_valid       (rq_valid),
    .sd_done        (sd_done),
    .sd_drop        (sd_drop),
    .sd_valid       (sd_valid),
    .sd_addr        (sd_addr),
    .err_valid      (err_valid),
    .err_ready      (err_ready),
    .err_ctx        (err_ctx),
    .err_addr       (err_addr),
    .lk_gnt         (lk_gnt),
    .lk_valid       (lk_valid),
    .alloc_valid    (alloc_valid),
    .alloc_id       (alloc_id),
    .alloc_way      (alloc_way),
    .alloc_set      (c2_set),
    .beat_mshr      (u_c1.beat_mshr),
    .beat_set       (beat_set),
    .beat_way       (beat_way),
    .data_we        (u_c1.data_we),
    .data_addr      (u_c1.data_addr),
    .line_beat_index(line_beat_index)
);

bind dkd_mshr dkd_mshr_chk #(
    .MSHRS(Mshrs),
    .EBS  (Ebs),
    .LINEW(LineW),
    .SETW (SetW)
) u_mshr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ms_state_reg    (ms_state_reg),
    .ms_line_reg     (ms_line_reg),
    .eb_state_reg    (eb_state_reg),
    .eb_line_reg     (eb_line_reg),
    .eb_err_reg      (eb_err_reg),
    .line_beat_valid (line_beat_valid),
    .line_beat_id    (line_beat_id),
    .dc_rd_valid     (dc_rd_valid),
    .dc_rd_ready     (dc_rd_ready),
    .dc_rd_mshr      (dc_rd_mshr),
    .dc_rd_addr      (dc_rd_addr),
    .dc_wb_valid     (dc_wb_valid),
    .dc_wb_ready     (dc_wb_ready),
    .dc_wb_tag       (dc_wb_tag),
    .dc_wb_addr      (dc_wb_addr),
    .dc_wb_resp_valid(dc_wb_resp_valid),
    .dc_wb_resp_tag  (dc_wb_resp_tag),
    .alloc_valid     (alloc_valid),
    .alloc_id        (alloc_id),
    .err_taken       (err_taken),
    .err_id          (err_id)
);
