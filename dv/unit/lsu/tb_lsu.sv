`include "dkd_defs.vh"

module tb_lsu;

  localparam int Ctx = `DKD_NCTX;
  localparam int SeqW = `DKD_SEQ_W;
  localparam int WordW = `DKD_DTCM_AW - 2;
  localparam int WatchdogCycles = 200000;
  localparam int WaitLimit = 300;
  localparam logic [31:0] Tcm = `DKD_DTCM_BASE;
  localparam logic [31:0] Sys = `DKD_SYS_BASE;
  localparam logic [31:0] Dev = `DKD_DEV_BASE;
  localparam logic [19:0] ErrorPage = 20'h7FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic [`DKD_CTX_W-1:0] primary_ctx = '0;
  logic primary_valid = 1'b1;
  logic ls_valid = 1'b0;
  logic [`DKD_CTX_W-1:0] ls_ctx = '0;
  logic [SeqW-1:0] ls_seq = '0;
  logic [`DKD_OP_W-1:0] ls_op = '0;
  logic ls_cmo = 1'b0;
  logic [31:0] ls_base = '0;
  logic [31:0] ls_imm = '0;
  logic [31:0] ls_wdata = '0;
  logic ls_primary = 1'b0;
  logic ls_ex2_valid;
  logic ls_ex2_done;
  logic [31:0] ls_ex2_rdata;
  logic ls_ex2_wait;
  logic ls_ex2_fault;
  logic [`DKD_CAUSE_W-1:0] ls_ex2_cause;
  logic [31:0] ls_ex2_tval;
  logic [Ctx-1:0] ls_wb_done;
  logic [Ctx*32-1:0] ls_wb_rdata;
  logic [Ctx-1:0] ls_wb_fault;
  logic [Ctx*`DKD_CAUSE_W-1:0] ls_wb_cause;
  logic [Ctx*32-1:0] ls_wb_tval;
  logic [Ctx-1:0] ls_wb_irrevocable;
  logic [Ctx-1:0] ls_wb_go = '0;
  logic [Ctx-1:0] cm_valid = '0;
  logic [Ctx*SeqW-1:0] cm_seq = '0;
  logic [Ctx-1:0] fl_kill_all = '0;
  logic [Ctx-1:0] fl_kill_young = '0;
  logic [Ctx*SeqW-1:0] fl_seq = '0;
  logic [Ctx*3-1:0] sb_free_cnt;
  logic [Ctx-1:0] sb_empty;
  logic [Ctx-1:0] dev_wr_idle;
  logic dr_valid;
  logic dr_ready = 1'b1;
  logic [`DKD_CTX_W-1:0] dr_ctx;
  logic dr_primary;
  logic [31:0] dr_addr;
  logic [1:0] dr_size;
  logic drr_valid = 1'b0;
  logic [`DKD_CTX_W-1:0] drr_ctx = '0;
  logic [31:0] drr_data = '0;
  logic drr_err = 1'b0;
  logic dw_valid;
  logic dw_ready = 1'b1;
  logic [`DKD_CTX_W-1:0] dw_ctx;
  logic [31:0] dw_addr;
  logic [1:0] dw_size;
  logic [31:0] dw_data;
  logic [3:0] dw_strb;
  logic dwr_valid = 1'b0;
  logic [`DKD_CTX_W-1:0] dwr_ctx = '0;
  logic dwr_err = 1'b0;
  logic sr_valid;
  logic sr_ready = 1'b0;
  logic sr_write;
  logic [`DKD_SYS_AW-1:0] sr_addr;
  logic [31:0] sr_wdata;
  logic [3:0] sr_strb;
  logic sr_rvalid = 1'b0;
  logic [31:0] sr_rdata = '0;
  logic sr_err = 1'b0;
  logic dma_req = 1'b0;
  logic dma_gnt;
  logic dma_we = 1'b0;
  logic [WordW-1:0] dma_addr = '0;
  logic [31:0] dma_wdata = '0;
  logic [3:0] dma_wstrb = '0;
  logic dma_rvalid;
  logic [31:0] dma_rdata;
  logic dma_wdone;
  logic dma_rerr;
  logic dma_werr;
  logic ls_wb_retry;
  logic ecc_en = 1'b1;
  logic inject_arm = 1'b0;
  logic inject_double = 1'b0;
  logic inject_done;
  logic walk_start = 1'b0;
  logic walk_busy;
  logic [2:0] ecc_corr_count;
  logic ecc_uncorr;
  logic [WordW-1:0] ecc_addr;
  logic buserr_set;
  logic [`DKD_CTX_W-1:0] buserr_ctx;
  logic [31:0] buserr_addr;

  // mpu model, one window of granules denied per context and side
  logic [Ctx-1:0] deny_load = '0;
  logic [Ctx-1:0] deny_store = '0;
  logic [31:5] deny_base = '0;
  logic [31:5] deny_limit = '0;
  logic [`DKD_MPU_ADDR] mpu_data_addr;
  wire deny_hit = (mpu_data_addr >= deny_base) && (mpu_data_addr <= deny_limit);
  wire [Ctx-1:0] mpu_load_fault = deny_hit ? deny_load : '0;
  wire [Ctx-1:0] mpu_store_fault = deny_hit ? deny_store : '0;

  dkd_lsu u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .primary_ctx      (primary_ctx),
      .primary_valid    (primary_valid),
      .ls_valid         (ls_valid),
      .ls_ctx           (ls_ctx),
      .ls_seq           (ls_seq),
      .ls_op            (ls_op),
      .ls_cmo           (ls_cmo),
      .ls_base          (ls_base),
      .ls_imm           (ls_imm),
      .ls_wdata         (ls_wdata),
      .ls_primary       (ls_primary),
      .mpu_data_addr    (mpu_data_addr),
      .mpu_load_fault   (mpu_load_fault),
      .mpu_store_fault  (mpu_store_fault),
      .wp_addr          ('0),
      .wp_mask          ('0),
      .wp_load          ('0),
      .wp_store         ('0),
      .trig_skip        ('0),
      .trig_skip_seq    ('0),
      .ls_ex2_valid     (ls_ex2_valid),
      .ls_ex2_done      (ls_ex2_done),
      .ls_ex2_rdata     (ls_ex2_rdata),
      .ls_ex2_wait      (ls_ex2_wait),
      .ls_ex2_fault     (ls_ex2_fault),
      .ls_ex2_cause     (ls_ex2_cause),
      .ls_ex2_tval      (ls_ex2_tval),
      .ls_wb_done       (ls_wb_done),
      .ls_wb_rdata      (ls_wb_rdata),
      .ls_wb_fault      (ls_wb_fault),
      .ls_wb_cause      (ls_wb_cause),
      .ls_wb_tval       (ls_wb_tval),
      .ls_wb_irrevocable(ls_wb_irrevocable),
      .ls_wb_go         (ls_wb_go),
      .ls_wb_retry      (ls_wb_retry),
      .cm_valid         (cm_valid),
      .cm_seq           (cm_seq),
      .fl_kill_all      (fl_kill_all),
      .fl_kill_young    (fl_kill_young),
      .fl_seq           (fl_seq),
      .resv_drop        ('0),
      .sb_free_cnt      (sb_free_cnt),
      .sb_empty         (sb_empty),
      .dev_wr_idle      (dev_wr_idle),
      .dr_valid         (dr_valid),
      .dr_ready         (dr_ready),
      .dr_ctx           (dr_ctx),
      .dr_primary       (dr_primary),
      .dr_addr          (dr_addr),
      .dr_size          (dr_size),
      .drr_valid        (drr_valid),
      .drr_ctx          (drr_ctx),
      .drr_data         (drr_data),
      .drr_err          (drr_err),
      .dw_valid         (dw_valid),
      .dw_ready         (dw_ready),
      .dw_ctx           (dw_ctx),
      .dw_addr          (dw_addr),
      .dw_size          (dw_size),
      .dw_data          (dw_data),
      .dw_strb          (dw_strb),
      .dwr_valid        (dwr_valid),
      .dwr_ctx          (dwr_ctx),
      .dwr_err          (dwr_err),
      .sr_valid         (sr_valid),
      .sr_ready         (sr_ready),
      .sr_write         (sr_write),
      .sr_addr          (sr_addr),
      .sr_wdata         (sr_wdata),
      .sr_strb          (sr_strb),
      .sr_rvalid        (sr_rvalid),
      .sr_rdata         (sr_rdata),
      .sr_err           (sr_err),
      .dtcm_dma_req     (dma_req),
      .dtcm_dma_gnt     (dma_gnt),
      .dtcm_dma_we      (dma_we),
      .dtcm_dma_addr    (dma_addr),
      .dtcm_dma_wdata   (dma_wdata),
      .dtcm_dma_wstrb   (dma_wstrb),
      .dtcm_dma_rvalid  (dma_rvalid),
      .dtcm_dma_rdata   (dma_rdata),
      .dtcm_dma_wdone   (dma_wdone),
      .dtcm_dma_rerr    (dma_rerr),
      .dtcm_dma_werr    (dma_werr),
      .dtcm_ecc_en      (ecc_en),
      .dtcm_inject_arm  (inject_arm),
      .dtcm_inject_double(inject_double),
      .dtcm_inject_done (inject_done),
      .dtcm_walk_start  (walk_start),
      .dtcm_walk_busy   (walk_busy),
      .dtcm_ecc_corr_count(ecc_corr_count),
      .dtcm_ecc_uncorr  (ecc_uncorr),
      .dtcm_ecc_addr    (ecc_addr),
      .dc_rd_valid      (),
      .dc_rd_ready      (1'b0),
      .dc_rd_mshr       (),
      .dc_rd_addr       (),
      .line_beat_valid  (1'b0),
      .line_beat_id     (3'd0),
      .line_beat_index  (2'd0),
      .line_beat_data   (128'd0),
      .line_beat_err    (1'b0),
      .line_beat_last   (1'b0),
      .dc_wb_valid      (),
      .dc_wb_ready      (1'b0),
      .dc_wb_tag        (),
      .dc_wb_addr       (),
      .dc_wb_data       (),
      .dc_wb_resp_valid (1'b0),
      .dc_wb_resp_tag   (2'd0),
      .dc_wb_resp_err   (1'b0),
      .buserr_set       (buserr_set),
      .buserr_ctx       (buserr_ctx),
      .buserr_addr      (buserr_addr)
  );

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired");
  end

  function automatic logic [31:0] merge(logic [31:0] base, logic [31:0] data, logic [3:0] strb);
    logic [31:0] r = base;
    for (int k = 0; k < 4; k++) if (strb[k]) r[k*8+:8] = data[k*8+:8];
    return r;
  endfunction

  // behavioural memory model

  typedef struct {
    logic [SeqW-1:0] seq;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } store_t;

  // bytes of every region as committed in program order, unwritten bytes read 0
  logic [7:0] mem[logic [31:0]];
  store_t pending[Ctx][$];
  bit resv_valid[Ctx];
  logic [31:0] resv_gran[Ctx];

  function automatic logic [7:0] mem_byte(logic [31:0] a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  // the word as the given context sees it, its own buffered stores included
  function automatic logic [31:0] view_word(int c, logic [31:0] a, bit own);
    logic [31:0] w;
    logic [31:0] base = {a[31:2], 2'b00};
    for (int k = 0; k < 4; k++) w[k*8+:8] = mem_byte(base + k);
    if (own) begin
      foreach (pending[c][i]) begin
        if (pending[c][i].addr == base) w = merge(w, pending[c][i].data, pending[c][i].strb);
      end
    end
    return w;
  endfunction

  function automatic void mem_write(logic [31:0] a, logic [31:0] data, logic [3:0] strb);
    logic [31:0] base = {a[31:2], 2'b00};
    for (int k = 0; k < 4; k++) if (strb[k]) mem[base+k] = data[k*8+:8];
  endfunction

  function automatic bit is_load(logic [4:0] op);
    return op inside {`DKD_LSU_LB, `DKD_LSU_LH, `DKD_LSU_LW, `DKD_LSU_LBU, `DKD_LSU_LHU, `DKD_LSU_LR};
  endfunction

  function automatic bit is_store(logic [4:0] op);
    return op inside {`DKD_LSU_SB, `DKD_LSU_SH, `DKD_LSU_SW};
  endfunction

  function automatic int size_of(logic [4:0] op);
    case (op)
      `DKD_LSU_LB, `DKD_LSU_LBU, `DKD_LSU_SB: return 1;
      `DKD_LSU_LH, `DKD_LSU_LHU, `DKD_LSU_SH: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic logic [3:0] strb_of(logic [4:0] op, logic [31:0] a);
    return size_of(op) == 1 ? 4'b0001 << a[1:0] : size_of(op) == 2 ? 4'b0011 << a[1:0] : 4'hF;
  endfunction

  function automatic logic [31:0] lanes_of(logic [4:0] op, logic [31:0] data);
    return size_of(op) == 1 ? {4{data[7:0]}} : size_of(op) == 2 ? {2{data[15:0]}} : data;
  endfunction

  function automatic bit in_tcm(logic [31:0] a);
    return a >= Tcm && a < Tcm + 32'h2_0000;
  endfunction

  function automatic bit in_sys(logic [31:0] a);
    return a >= Sys && a < Sys + 32'h1_0000;
  endfunction

  function automatic bit in_dev(logic [31:0] a);
    return a >= Dev && a < 32'h8000_0000;
  endfunction

  function automatic bit in_cache(logic [31:0] a);
    return a >= 32'h8000_0000;
  endfunction

  // expected exception cause, 0 when the access is legal
  function automatic logic [31:0] fault_of(logic [4:0] op, logic [31:0] a);
    bit load_side = is_load(op);
    bit reserved = (op == `DKD_LSU_LR) || (op == `DKD_LSU_SC);
    if (!is_load(op) && !is_store(op) && op != `DKD_LSU_SC) return 0;
    if (a % size_of(op) != 0) return load_side ? `DKD_EXC_LOAD_MISALIGN : `DKD_EXC_STORE_MISALIGN;
    if (!(in_tcm(a) || in_cache(a) || ((in_sys(a) || in_dev(a)) && !reserved)))
      return load_side ? `DKD_EXC_LOAD_FAULT : `DKD_EXC_STORE_FAULT;
    return 0;
  endfunction

  function automatic bit mpu_denied(int c, logic [4:0] op, logic [31:0] a, bit cmo);
    bit window = (a[31:5] >= deny_base) && (a[31:5] <= deny_limit);
    if (cmo) return window && deny_store[c] && op < `DKD_CMO_ALL_FIRST;
    if (is_load(op)) return window && deny_load[c];
    if (is_store(op) || op == `DKD_LSU_SC) return window && deny_store[c];
    return 0;
  endfunction

  function automatic logic [31:0] extract(logic [4:0] op, logic [31:0] a, logic [31:0] w);
    logic [31:0] sh = w >> (8 * a[1:0]);
    case (op)
      `DKD_LSU_LB: return {{24{sh[7]}}, sh[7:0]};
      `DKD_LSU_LBU: return {24'd0, sh[7:0]};
      `DKD_LSU_LH: return {{16{sh[15]}}, sh[15:0]};
      `DKD_LSU_LHU: return {16'd0, sh[15:0]};
      default: return w;
    endcase
  endfunction

  // d-tcm codewords, encoded from the h-matrix of the interface description:
  // data bit i has the i-th smallest 7-bit column of weight 3
  function automatic logic [6:0] check_of(logic [31:0] data);
    logic [6:0] check = '0;
    int i = 0;
    for (int v = 1; v < 128 && i < 32; v++) begin
      if ($countones(v) == 3) begin
        if (data[i]) check ^= 7'(v);
        i++;
      end
    end
    return check;
  endfunction

  // backdoor: word w sits in bank w[1:0], tile w[14:13], row w[12:2]
  function automatic int ram_slot(logic [31:0] a);
    logic [14:0] w = 15'((a - Tcm) >> 2);
    return int'(w[1:0]) * 4 + int'(w[14:13]);
  endfunction

  function automatic logic [38:0] ram_peek(logic [31:0] a);
    logic [14:0] w = 15'((a - Tcm) >> 2);
    logic [10:0] row = w[12:2];
    case (ram_slot(a))
      0: return u_dut.u_dtcm.g_bank[0].g_tile[0].u_ram.mem[row];
      1: return u_dut.u_dtcm.g_bank[0].g_tile[1].u_ram.mem[row];
      2: return u_dut.u_dtcm.g_bank[0].g_tile[2].u_ram.mem[row];
      3: return u_dut.u_dtcm.g_bank[0].g_tile[3].u_ram.mem[row];
      4: return u_dut.u_dtcm.g_bank[1].g_tile[0].u_ram.mem[row];
      5: return u_dut.u_dtcm.g_bank[1].g_tile[1].u_ram.mem[row];
      6: return u_dut.u_dtcm.g_bank[1].g_tile[2].u_ram.mem[row];
      7: return u_dut.u_dtcm.g_bank[1].g_tile[3].u_ram.mem[row];
      8: return u_dut.u_dtcm.g_bank[2].g_tile[0].u_ram.mem[row];
      9: return u_dut.u_dtcm.g_bank[2].g_tile[1].u_ram.mem[row];
      10: return u_dut.u_dtcm.g_bank[2].g_tile[2].u_ram.mem[row];
      11: return u_dut.u_dtcm.g_bank[2].g_tile[3].u_ram.mem[row];
      12: return u_dut.u_dtcm.g_bank[3].g_tile[0].u_ram.mem[row];
      13: return u_dut.u_dtcm.g_bank[3].g_tile[1].u_ram.mem[row];
      14: return u_dut.u_dtcm.g_bank[3].g_tile[2].u_ram.mem[row];
      15: return u_dut.u_dtcm.g_bank[3].g_tile[3].u_ram.mem[row];
      default: return 'x;
    endcase
  endfunction

  function automatic void ram_poke(logic [31:0] a, logic [38:0] code);
    logic [14:0] w = 15'((a - Tcm) >> 2);
    logic [10:0] row = w[12:2];
    case (ram_slot(a))
      0: u_dut.u_dtcm.g_bank[0].g_tile[0].u_ram.mem[row] = code;
      1: u_dut.u_dtcm.g_bank[0].g_tile[1].u_ram.mem[row] = code;
      2: u_dut.u_dtcm.g_bank[0].g_tile[2].u_ram.mem[row] = code;
      3: u_dut.u_dtcm.g_bank[0].g_tile[3].u_ram.mem[row] = code;
      4: u_dut.u_dtcm.g_bank[1].g_tile[0].u_ram.mem[row] = code;
      5: u_dut.u_dtcm.g_bank[1].g_tile[1].u_ram.mem[row] = code;
      6: u_dut.u_dtcm.g_bank[1].g_tile[2].u_ram.mem[row] = code;
      7: u_dut.u_dtcm.g_bank[1].g_tile[3].u_ram.mem[row] = code;
      8: u_dut.u_dtcm.g_bank[2].g_tile[0].u_ram.mem[row] = code;
      9: u_dut.u_dtcm.g_bank[2].g_tile[1].u_ram.mem[row] = code;
      10: u_dut.u_dtcm.g_bank[2].g_tile[2].u_ram.mem[row] = code;
      11: u_dut.u_dtcm.g_bank[2].g_tile[3].u_ram.mem[row] = code;
      12: u_dut.u_dtcm.g_bank[3].g_tile[0].u_ram.mem[row] = code;
      13: u_dut.u_dtcm.g_bank[3].g_tile[1].u_ram.mem[row] = code;
      14: u_dut.u_dtcm.g_bank[3].g_tile[2].u_ram.mem[row] = code;
      15: u_dut.u_dtcm.g_bank[3].g_tile[3].u_ram.mem[row] = code;
      default: ;
    endcase
  endfunction

  // the stored codeword of a word must be the model's word with its check bits
  function automatic void check_code(logic [31:0] a);
    logic [31:0] want = view_word(0, a, 0);
    logic [38:0] code = ram_peek(a);
    if (code !== {check_of(want), want})
      $fatal(1, "d-tcm word %h holds %h, expected data %h with check bits %h", a, code, want,
             check_of(want));
  endfunction

  // plant an error: the model's word with the given codeword bits inverted
  function automatic void plant(logic [31:0] a, logic [38:0] flip);
    logic [31:0] want = view_word(0, a, 0);
    ram_poke(a, {check_of(want), want} ^ flip);
  endfunction

  // expected load result at its place in program order
  function automatic logic [31:0] model_load(int c, logic [4:0] op, logic [31:0] a);
    return extract(op, a, view_word(c, a, 1));
  endfunction

  function automatic void model_store(int c, logic [SeqW-1:0] seq, logic [4:0] op, logic [31:0] a,
                                      logic [31:0] data);
    store_t s;
    s.seq  = seq;
    s.addr = {a[31:2], 2'b00};
    s.data = lanes_of(op, data);
    s.strb = strb_of(op, a);
    pending[c].push_back(s);
  endfunction

  function automatic void clear_other_resv(int c, logic [31:0] a);
    for (int d = 0; d < Ctx; d++) if (d != c && resv_gran[d] == (a >> 4)) resv_valid[d] = 0;
  endfunction

  function automatic void model_commit(int c, logic [SeqW-1:0] seq);
    while (pending[c].size() > 0 && pending[c][0].seq == seq) begin
      mem_write(pending[c][0].addr, pending[c][0].data, pending[c][0].strb);
      clear_other_resv(c, pending[c][0].addr);
      void'(pending[c].pop_front());
    end
  endfunction

  function automatic bit younger(logic [SeqW-1:0] seq, logic [SeqW-1:0] ref_seq);
    logic [SeqW-1:0] distance = seq - ref_seq;
    return distance != 0 && distance <= (1 << (SeqW - 1));
  endfunction

  function automatic void model_kill(int c, bit all, logic [SeqW-1:0] seq);
    store_t keep[$];
    foreach (pending[c][i])
    if (!all && !younger(pending[c][i].seq, seq)) keep.push_back(pending[c][i]);
    pending[c] = keep;
  endfunction

  // device, system register and dma models

  typedef struct {
    int unsigned t;
    logic [1:0] ctx;
    logic [31:0] a;
    bit err;
  } rsp_t;

  logic [31:0] dev_mem[logic [29:0]];
  logic [31:0] sys_mem[logic [13:0]];
  int unsigned b_delay = 6;
  rsp_t read_q[$];
  int unsigned primary_steady = 0;
  int unsigned primary_reads = 0;
  int unsigned secondary_reads = 0;
  logic [`DKD_CTX_W-1:0] primary_ctx_prev = '0;
  logic primary_valid_prev = 1'b0;

  // the primary flag of a read is taken when it is picked, so it is checked
  // only while the primary role has stood still
  always @(posedge clk) begin
    if (primary_ctx != primary_ctx_prev || primary_valid != primary_valid_prev) primary_steady <= 0;
    else if (primary_steady < 1000) primary_steady <= primary_steady + 1;
    primary_ctx_prev   <= primary_ctx;
    primary_valid_prev <= primary_valid;
  end
  rsp_t write_q[$];
  int unsigned last_dwr_time[Ctx];
  int unsigned first_dr_time[Ctx];
  int sr_pending = -1;
  logic [13:0] sr_raddr;

  always @(posedge clk) begin
    drr_valid <= 1'b0;
    dwr_valid <= 1'b0;
    sr_rvalid <= 1'b0;
    if (rst_n) begin
      if (dr_valid && dr_ready) begin
        if (primary_steady > 4 && dr_primary !== (primary_valid && dr_ctx == primary_ctx))
          $fatal(1, "device read of context %0d presented with primary flag %b", dr_ctx, dr_primary);
        if (dr_primary) primary_reads++;
        else secondary_reads++;
        read_q.push_back('{cycle + 5, dr_ctx, dr_addr, dr_addr[31:12] == ErrorPage});
        first_dr_time[dr_ctx] = cycle;
        if (!ls_wb_irrevocable[dr_ctx]) $fatal(1, "device read presented while revocable");
      end
      if (read_q.size() > 0 && read_q[0].t <= cycle) begin
        drr_valid <= 1'b1;
        drr_ctx   <= read_q[0].ctx;
        drr_err   <= read_q[0].err;
        drr_data  <= dev_mem.exists(read_q[0].a[31:2]) ? dev_mem[read_q[0].a[31:2]] : 32'd0;
        void'(read_q.pop_front());
      end
      if (dw_valid && dw_ready) begin
        dev_mem[dw_addr[31:2]] =
            merge(dev_mem.exists(dw_addr[31:2]) ? dev_mem[dw_addr[31:2]] : 32'd0, dw_data, dw_strb);
        write_q.push_back('{cycle + b_delay, dw_ctx, dw_addr, dw_addr[31:12] == ErrorPage});
      end
      if (write_q.size() > 0 && write_q[0].t <= cycle) begin
        dwr_valid <= 1'b1;
        dwr_ctx   <= write_q[0].ctx;
        dwr_err   <= write_q[0].err;
        last_dwr_time[write_q[0].ctx] = cycle;
        void'(write_q.pop_front());
      end
      dw_ready <= ($urandom % 3 != 0);
      dr_ready <= ($urandom % 3 != 0);
      sr_ready <= sr_valid && !sr_ready;
      if (sr_valid && sr_ready) begin
        if (sr_pending >= 0) $fatal(1, "second system register access before the answer");
        if (sr_write)
          sys_mem[sr_addr[15:2]] = merge(
            sys_mem.exists(sr_addr[15:2]) ? sys_mem[sr_addr[15:2]] : 32'd0, sr_wdata, sr_strb
          );
        sr_pending = 2;
        sr_raddr   = sr_addr[15:2];
      end
      if (sr_pending == 0) begin
        sr_rvalid <= 1'b1;
        sr_rdata  <= sys_mem.exists(sr_raddr) ? sys_mem[sr_raddr] : 32'd0;
        sr_err    <= 1'b0;
      end
      if (sr_pending >= 0) sr_pending--;
    end
  end

  // dma accesses accepted and not yet answered, oldest first
  typedef struct {
    bit we;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int unsigned accepted;
  } dma_access_t;

  dma_access_t dma_queue[$];
  bit dma_active = 0;
  int unsigned dma_checks = 0;
  int unsigned dma_writes = 0;
  int unsigned dma_most_outstanding = 0;
  wire [31:0] dma_byte_addr = Tcm + 32'({dma_addr, 2'b00});

  // answer of the oldest access. A write reaches the model and clears the
  // reservations on its granule at its wdone, one cycle after it was in its
  // bank, so a read answered later sees it
  task automatic dma_answer();
    dma_access_t head;
    int unsigned latency;
    int unsigned need;
    logic [31:0] want;
    string kind;
    if (dma_rvalid && dma_wdone) $fatal(1, "dma rvalid and wdone in the same cycle");
    if (!dma_rvalid && !dma_wdone) return;
    if (dma_queue.size() == 0) $fatal(1, "dma answer without an accepted access");
    head = dma_queue.pop_front();
    kind = head.we ? "write" : "read";
    if (head.we != dma_wdone)
      $fatal(1, "dma answer %b%b for the oldest access, a %s of %h (rvalid, wdone)", dma_rvalid,
             dma_wdone, kind, head.addr);
    latency = cycle - head.accepted;
    need = (head.we && head.strb != 4'hF) ? 3 : 2;
    if (latency < need)
      $fatal(1, "dma %s of %h answered %0d cycles after acceptance, at least %0d expected", kind,
             head.addr, latency, need);
    if (head.we) begin
      mem_write(head.addr, head.data, head.strb);
      for (int d = 0; d < Ctx; d++) if (resv_gran[d] == (head.addr >> 4)) resv_valid[d] = 0;
      dma_writes++;
    end else begin
      want = view_word(0, head.addr, 0);
      if (dma_rdata !== want) $fatal(1, "dma read %h of %h, expected %h", dma_rdata, head.addr, want);
      dma_checks++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned outstanding;
      outstanding = dma_queue.size() + (dma_req && dma_gnt);
      if (outstanding > 3) $fatal(1, "%0d dma accesses outstanding, at most 3 allowed", outstanding);
      if (outstanding > dma_most_outstanding) dma_most_outstanding = outstanding;
      if (dma_queue.size() != 0 && cycle - dma_queue[0].accepted > WaitLimit)
        $fatal(1, "dma access of %h not answered %0d cycles after acceptance", dma_queue[0].addr,
               WaitLimit);
      dma_answer();

      if (dma_gnt && !dma_req) $fatal(1, "dma grant without a request");
      if (dma_req && dma_gnt) begin
        dma_queue.push_back('{dma_we, dma_byte_addr, dma_wdata, dma_wstrb, cycle});
        dma_active = 1'b0;
      end
    end
  end

  task automatic dma_access(bit we, logic [31:0] a, logic [31:0] data, logic [3:0] strb);
    int unsigned n = 0;
    @(negedge clk);
    dma_active = 1'b1;
    dma_req    = 1'b1;
    dma_we     = we;
    dma_addr   = a[`DKD_DTCM_AW-1:2];
    dma_wdata  = data;
    dma_wstrb  = strb;
    do begin
      @(negedge clk);
      if (++n > WaitLimit) $fatal(1, "dma access not accepted");
    end while (dma_active);
    dma_req = 1'b0;
  endtask

  // every accepted access answered
  task automatic dma_quiet();
    int unsigned n = 0;
    while (dma_req || dma_queue.size() != 0) begin
      @(negedge clk);
      if (++n > WaitLimit) $fatal(1, "%0d dma accesses never answered", dma_queue.size());
    end
  endtask

  // directed pipeline driver, one operation in ex1 at a time

  bit r_done;
  bit r_wait;
  bit r_fault;
  logic [31:0] r_data;
  logic [31:0] r_cause;
  logic [31:0] r_tval;
  logic [31:0] r_expect;
  logic [Ctx*3-1:0] r_free;
  logic [31:0] r_want_fault;
  int unsigned mpu_denials = 0;

  task automatic ex(int c, logic [SeqW-1:0] seq, logic [4:0] op, logic [31:0] a,
                    logic [31:0] wd = 0, bit cmo = 0, logic [31:0] flip = 0);
    r_want_fault = fault_of(op, a);
    if (r_want_fault == 0 && mpu_denied(c, op, a, cmo))
      r_want_fault = (!cmo && is_load(op)) ? `DKD_EXC_LOAD_FAULT : `DKD_EXC_STORE_FAULT;
    @(negedge clk);
    ls_valid = 1'b1;
    ls_ctx = 2'(c);
    ls_seq = seq;
    ls_op = op;
    ls_cmo = cmo;
    ls_base = a - 32'h10;
    ls_imm = 32'h10;
    ls_wdata = wd;
    ls_primary = primary_valid && primary_ctx == 2'(c);
    r_expect = (!cmo && is_load(op)) ? extract(op, a, view_word(c, a, 1) ^ flip) : 32'd0;
    @(negedge clk);
    ls_valid = 1'b0;
    if (!ls_ex2_valid) $fatal(1, "no ex2 echo");
    if (mpu_data_addr !== a[31:5])
      $fatal(1, "mpu checks %h in ex2 of an access to %h", mpu_data_addr, a);
    r_free  = sb_free_cnt;
    r_done  = ls_ex2_done;
    r_wait  = ls_ex2_wait;
    r_fault = ls_ex2_fault;
    r_data  = ls_ex2_rdata;
    r_cause = ls_ex2_cause;
    r_tval  = ls_ex2_tval;
    if (r_want_fault != 0 && mpu_denied(c, op, a, cmo)) mpu_denials++;
    if (cmo && r_want_fault == 0) begin
      if (!r_done || r_wait || r_fault) $fatal(1, "cmo not completed in ex2");
    end else if (r_want_fault != 0) begin
      if (!r_fault || r_done || r_wait || r_cause !== r_want_fault || r_tval !== a)
        $fatal(
            1,
            "op %0d at %h: fault=%b cause=%0d tval=%h, expected cause %0d",
            op,
            a,
            r_fault,
            r_cause,
            r_tval,
            r_want_fault
        );
    end else if (r_fault) begin
      $fatal(1, "op %0d at %h faulted", op, a);
    end else if (is_store(op)) begin
      if (!r_done || r_wait) $fatal(1, "store at %h not entered in ex2", a);
      model_store(c, seq, op, a, wd);
    end else if (r_done) begin
      if (!is_load(op)) $fatal(1, "op %0d done in ex2", op);
      if (r_data !== r_expect)
        $fatal(1, "load %0d at %h: %h, expected %h", op, a, r_data, r_expect);
      if (op == `DKD_LSU_LR && flip == 0) begin
        resv_valid[c] = 1;
        resv_gran[c]  = a >> 4;
      end
    end else if (!r_wait) begin
      $fatal(1, "op %0d at %h neither done nor waiting", op, a);
    end
  endtask

  task automatic commit(int c, logic [SeqW-1:0] seq);
    @(negedge clk);
    cm_valid[c] = 1'b1;
    cm_seq[c*SeqW+:SeqW] = seq;
    model_commit(c, seq);
    @(negedge clk);
    cm_valid[c] = 1'b0;
  endtask

  task automatic kill(int c, bit all, logic [SeqW-1:0] seq);
    @(negedge clk);
    fl_kill_all[c] = all;
    fl_kill_young[c] = !all;
    fl_seq[c*SeqW+:SeqW] = seq;
    model_kill(c, all, seq);
    @(negedge clk);
    fl_kill_all[c]   = 1'b0;
    fl_kill_young[c] = 1'b0;
  endtask

  // waiting operation at wb, expected result from the model at its place
  task automatic go(int c, logic [4:0] op, logic [31:0] a, logic [31:0] wd = 0, bit bad = 0);
    int unsigned n = 0;
    logic [31:0] want;
    bit want_fault = 0;
    bit sc_ok = 0;
    if (op == `DKD_LSU_SC) begin
      sc_ok = resv_valid[c] && resv_gran[c] == (a >> 4);
      want  = sc_ok ? 32'd0 : 32'd1;
    end else if (op == `DKD_LSU_FENCE) begin
      want = 32'd0;
    end else begin
      want = model_load(c, op, a);
      want_fault = bad || (in_dev(a) && a[31:12] == ErrorPage);
      if (want_fault) want = 32'd0;
    end
    @(negedge clk);
    ls_wb_go[c] = 1'b1;
    while (!ls_wb_done[c]) begin
      @(negedge clk);
      if (++n > WaitLimit) $fatal(1, "waiting op of context %0d never completed", c);
    end
    if (ls_wb_rdata[c*32+:32] !== want || ls_wb_fault[c] !== want_fault)
      $fatal(
          1,
          "wb op %0d at %h: %h fault %b, expected %h fault %b",
          op,
          a,
          ls_wb_rdata[c*32+:32],
          ls_wb_fault[c],
          want,
          want_fault
      );
    if (want_fault && (ls_wb_cause[c*32+:32] !== `DKD_EXC_LOAD_FAULT || ls_wb_tval[c*32+:32] !== a))
      $fatal(1, "wb fault cause %0d tval %h", ls_wb_cause[c*32+:32], ls_wb_tval[c*32+:32]);
    if (op == `DKD_LSU_LR && !want_fault) begin
      resv_valid[c] = 1;
      resv_gran[c]  = a >> 4;
    end
    if (op == `DKD_LSU_SC) begin
      if (sc_ok) begin
        mem_write(a, wd, 4'hF);
        clear_other_resv(c, a);
      end
      resv_valid[c] = 0;
    end
    ls_wb_go[c] = 1'b0;
  endtask

  // lr.w, then its sc.w at wb against a dma write to the same granule, the two
  // started offset cycles apart (a negative offset delays the sc.w)
  int unsigned race_fails = 0;
  int unsigned race_passes = 0;
  int unsigned race_ties = 0;

  task automatic sc_dma_race(int c, logic [SeqW-1:0] seq, logic [31:0] a, logic [31:0] dma_word,
                             int offset, logic [3:0] strb);
    logic [31:0] data = $urandom;
    ex(c, seq, `DKD_LSU_LR, a);
    expect_done("lr before the dma write");
    commit(c, seq);
    ex(c, seq + 1, `DKD_LSU_SC, a, data);
    expect_wait("sc beside the dma write");
    fork
      begin
        repeat (offset > 0 ? offset : 0) @(negedge clk);
        dma_access(1, dma_word, $urandom, strb);
      end
      begin
        int unsigned n = 0;
        bit held;
        bit pending;
        bit tie;
        repeat (offset < 0 ? -offset : 0) @(negedge clk);
        @(negedge clk);
        ls_wb_go[c] = 1'b1;
        while (!ls_wb_done[c]) begin
          @(negedge clk);
          if (++n > WaitLimit) $fatal(1, "sc beside a dma write never completed");
        end

        // the model has taken every wdone before this cycle. A wdone in this
        // cycle means the dma write was in its bank together with the sc.w, and
        // either order is allowed
        held = resv_valid[c] && resv_gran[c] == (a >> 4);
        pending = dma_queue.size() != 0 && dma_queue[0].we && (dma_queue[0].addr >> 4) == (a >> 4);
        tie = pending && dma_wdone;
        if (ls_wb_fault[c] || ls_wb_rdata[c*32+:32] > 1 ||
            (!tie && ls_wb_rdata[c*32+:32] !== (held ? 32'd0 : 32'd1)))
          $fatal(1, "sc at %h beside a dma write to %h: %h, reservation %0s", a, dma_word,
                 ls_wb_rdata[c*32+:32], held ? "held" : "cleared");
        if (tie) race_ties++;
        else if (!held) race_fails++;
        else if (pending) race_passes++;
        if (ls_wb_rdata[c*32+:32] == 0) begin
          mem_write(a, data, 4'hF);
          clear_other_resv(c, a);
        end
        resv_valid[c] = 0;
        ls_wb_go[c] = 1'b0;
      end
    join
    commit(c, seq + 1);
    dma_quiet();
  endtask

  task automatic drain();
    int unsigned n = 0;
    while (sb_empty != '1 || dev_wr_idle != '1) begin
      @(negedge clk);
      if (++n > WaitLimit) $fatal(1, "store buffers did not drain");
    end
  endtask

  task automatic expect_done(string what);
    if (!r_done || r_wait || r_fault)
      $fatal(1, "%s: done=%b wait=%b fault=%b", what, r_done, r_wait, r_fault);
  endtask

  task automatic expect_wait(string what);
    if (!r_wait || r_done || r_fault)
      $fatal(1, "%s: expected wait, done=%b fault=%b", what, r_done, r_fault);
  endtask

  // d-tcm error checking

  // a load retried from wb is flagged only where a test expects it
  bit retry_ok = 0;
  int unsigned retries = 0;
  int unsigned rl_corrected = 0;
  int unsigned rl_uncorrectable = 0;
  int unsigned buserr_seen[Ctx];
  logic [31:0] buserr_last[Ctx];

  always @(negedge clk) begin
    if (rst_n && ls_wb_retry) begin
      if (!retry_ok) $fatal(1, "load retried from wb without a planted error");
      retries++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.rl_ecc_corr) rl_corrected++;
      if (u_dut.rl_ecc_uncorr) rl_uncorrectable++;
      if (buserr_set) begin
        buserr_seen[buserr_ctx]++;
        buserr_last[buserr_ctx] = buserr_addr;
      end
    end
  end

  // the cycle after ex2: the load at wb retries or not, and a retry flushes
  // the younger operations of its context as the trap logic does
  task automatic wb_check(int c, logic [SeqW-1:0] seq, bit want);
    retry_ok = want;
    @(negedge clk);
    if (ls_wb_retry !== want) $fatal(1, "ctx %0d load at wb: retry %b, expected %b", c, ls_wb_retry, want);
    if (want) begin
      fl_kill_young[c] = 1'b1;
      fl_seq[c*SeqW+:SeqW] = seq;
      model_kill(c, 0, seq);
      @(negedge clk);
      fl_kill_young[c] = 1'b0;
    end
    retry_ok = 0;
  endtask

  // a trap on the packet
  task automatic trap(int c);
    kill(c, 1, 0);
  endtask

  // the scrub has written back, so that a planted error stays until it is read
  task automatic scrub_idle();
    int unsigned n = 0;
    while (u_dut.u_dtcm.scrub_valid_reg) begin
      @(negedge clk);
      if (++n > WaitLimit) $fatal(1, "scrub never wrote back");
    end
  endtask

  // rewrite a word whole, which also stores fresh check bits
  task automatic repair(logic [31:0] a);
    dma_access(1, a, view_word(0, a, 0), 4'hF);
    dma_quiet();
    check_code(a);
  endtask

  // commit of a packet whose store is dropped at its drain
  task automatic commit_dropped(int c, logic [SeqW-1:0] seq);
    @(negedge clk);
    cm_valid[c] = 1'b1;
    cm_seq[c*SeqW+:SeqW] = seq;
    while (pending[c].size() > 0 && pending[c][0].seq == seq) void'(pending[c].pop_front());
    @(negedge clk);
    cm_valid[c] = 1'b0;
  endtask

  // a dropped drain is reported once as a bus error of its context with the
  // store's address, and the store buffer reads empty only from the report on
  task automatic expect_drop(int c, logic [31:0] a, int unsigned earlier);
    int unsigned n = 0;
    while (buserr_seen[c] == earlier) begin
      @(negedge clk);
      if (sb_empty[c] && buserr_seen[c] == earlier) $fatal(1, "store buffer empty before its drop was reported");
      if (++n > WaitLimit) $fatal(1, "dropped drain of context %0d never reported", c);
    end
    if (buserr_last[c] !== a) $fatal(1, "dropped drain reported at %h, expected %h", buserr_last[c], a);
    repeat (8) @(negedge clk);
    if (buserr_seen[c] != earlier + 1) $fatal(1, "dropped drain reported %0d times", buserr_seen[c] - earlier);
    if (!sb_empty[c]) $fatal(1, "store buffer of context %0d not empty after the drop", c);
  endtask

  localparam logic [38:0] Single = 39'h1;
  localparam logic [38:0] Double = 39'h3;
  localparam logic [38:0] CheckSingle = 39'h1 << 35;

  // first read with a correctable or an uncorrectable error, for context c
  task automatic first_read(int c, logic [31:0] a);
    logic [31:0] data = $urandom;
    drain();
    repair(a);

    // correctable, data bit or check bit: completes from its retry, corrected
    for (int k = 0; k < 2; k++) begin
      logic [38:0] flip = k == 0 ? Single << 7 : CheckSingle;
      plant(a, flip);
      ex(c, 1, `DKD_LSU_LW, a, 0, 0, flip[31:0]);
      expect_done("lw with a correctable error");
      wb_check(c, 1, 1);
      go(c, `DKD_LSU_LW, a);
      commit(c, 1);
    end

    // byte load of a corrected word
    plant(a, Single << 20);
    ex(c, 2, `DKD_LSU_LBU, a + 2, 0, 0, 32'h1 << 20);
    wb_check(c, 2, 1);
    go(c, `DKD_LSU_LBU, a + 2);
    commit(c, 2);

    // uncorrectable: precise load fault with the address
    plant(a, Double);
    ex(c, 3, `DKD_LSU_LH, a, 0, 0, 32'h3);
    expect_done("lh with an uncorrectable error in ex2");
    wb_check(c, 3, 1);
    go(c, `DKD_LSU_LH, a, 0, 1);
    trap(c);

    // retry with its own correctable error, then with an uncorrectable one
    plant(a, Single << 3);
    ex(c, 4, `DKD_LSU_LW, a, 0, 0, 32'h1 << 3);
    wb_check(c, 4, 1);
    scrub_idle();
    plant(a, Single << 30);
    go(c, `DKD_LSU_LW, a);
    commit(c, 4);
    scrub_idle();
    plant(a, Single << 3);
    ex(c, 5, `DKD_LSU_LW, a, 0, 0, 32'h1 << 3);
    wb_check(c, 5, 1);
    scrub_idle();
    plant(a, Double << 8);
    go(c, `DKD_LSU_LW, a, 0, 1);
    trap(c);
    repair(a);

    // a clean word never retries
    ex(c, 6, `DKD_LSU_SW, a, data);
    commit(c, 6);
    drain();
    check_code(a);
    ex(c, 7, `DKD_LSU_LW, a);
    expect_done("lw of a clean word");
    wb_check(c, 7, 0);
    commit(c, 7);
  endtask

  // review case E2: the load takes its store buffer's bytes, whatever the ram word holds
  task automatic forwarded(int c, logic [31:0] a, logic [38:0] flip);
    bit bad = flip == Double;
    drain();
    ex(c, 1, `DKD_LSU_SW, a, 32'h11);
    commit(c, 1);
    drain();

    // full overlap
    ex(c, 2, `DKD_LSU_SW, a, 32'h22);
    plant(a, flip);
    ex(c, 3, `DKD_LSU_LW, a);
    expect_done("lw forwarded over an error");
    wb_check(c, 3, 0);
    ex(c, 4, `DKD_LSU_SB, a + 1, 32'h33);
    ex(c, 5, `DKD_LSU_LBU, a + 1);
    expect_done("lbu forwarded over an error");
    wb_check(c, 5, 0);
    for (int s = 2; s < 6; s++) commit(c, 4'(s));
    drain();
    check_code(a);

    // a byte store into the word with the error, and a load it only partly covers
    plant(a, flip);
    ex(c, 6, `DKD_LSU_SB, a + 2, 32'h44);
    ex(c, 7, `DKD_LSU_LB, a + 2);
    expect_done("lb forwarded over an error");
    wb_check(c, 7, 0);
    ex(c, 8, `DKD_LSU_LW, a);
    expect_wait("lw partly covered by a byte store");
    if (bad) begin
      int unsigned drops = buserr_seen[c];
      commit_dropped(c, 6);
      commit(c, 7);
      expect_drop(c, a + 2, drops);
      if (ram_peek(a) !== ({check_of(view_word(0, a, 0)), view_word(0, a, 0)} ^ flip))
        $fatal(1, "dropped drain changed the word at %h", a);
      go(c, `DKD_LSU_LW, a, 0, 1);
      trap(c);
      repair(a);
    end else begin
      commit(c, 6);
      commit(c, 7);
      go(c, `DKD_LSU_LW, a);
      commit(c, 8);
      drain();
      check_code(a);
    end
  endtask

  // a partial drain into a word with an error: merged when correctable,
  // dropped and reported when not
  task automatic partial_drain(int c, logic [31:0] a);
    int unsigned drops;
    drain();
    repair(a);
    plant(a, Single << 12);
    ex(c, 1, `DKD_LSU_SH, a + 2, 32'hBEEF);
    commit(c, 1);
    drain();
    check_code(a);
    plant(a, Double << 30);
    ex(c, 2, `DKD_LSU_SB, a + 3, 32'h5A);
    ex(c, 3, `DKD_LSU_SW, a + 4, 32'h600D_F00D);
    drops = buserr_seen[c];
    commit_dropped(c, 2);
    commit(c, 3);
    expect_drop(c, a + 3, drops);
    drain();
    check_code(a + 4);
    ex(c, 4, `DKD_LSU_LW, a, 0, 0, 32'h3 << 30);
    wb_check(c, 4, 1);
    go(c, `DKD_LSU_LW, a, 0, 1);
    trap(c);
    repair(a);
  endtask

  // lr.w that needs a correction takes its reservation at the retry
  task automatic lr_corrected(int c, int other, logic [31:0] a);
    drain();
    repair(a);

    // a store of another context before the retry clears nothing
    plant(a, Single << 9);
    ex(c, 1, `DKD_LSU_LR, a, 0, 0, 32'h1 << 9);
    expect_done("lr with a correctable error");
    wb_check(c, 1, 1);
    ex(other, 1, `DKD_LSU_SW, a + 4, 32'h1234_0001);
    commit(other, 1);
    drain();
    go(c, `DKD_LSU_LR, a);
    commit(c, 1);
    if (!resv_valid[c]) $fatal(1, "model lost the reservation");
    ex(c, 2, `DKD_LSU_SC, a, 32'h5C01);
    expect_wait("sc after a corrected lr");
    go(c, `DKD_LSU_SC, a, 32'h5C01);
    commit(c, 2);
    drain();
    check_code(a);

    // a store between the retry and the commit clears it
    plant(a, Single << 9);
    ex(c, 3, `DKD_LSU_LR, a, 0, 0, 32'h1 << 9);
    wb_check(c, 3, 1);
    go(c, `DKD_LSU_LR, a);
    ex(other, 2, `DKD_LSU_SW, a + 8, 32'h1234_0002);
    commit(other, 2);
    drain();
    commit(c, 3);
    if (resv_valid[c]) $fatal(1, "model kept the reservation");
    ex(c, 4, `DKD_LSU_SC, a, 32'h5C02);
    go(c, `DKD_LSU_SC, a, 32'h5C02);
    commit(c, 4);

    // an uncorrectable lr faults and leaves no reservation
    plant(a, Double);
    ex(c, 5, `DKD_LSU_LR, a, 0, 0, 32'h3);
    wb_check(c, 5, 1);
    go(c, `DKD_LSU_LR, a, 0, 1);
    trap(c);
    repair(a);
    ex(c, 5, `DKD_LSU_SC, a, 32'h5C03);
    go(c, `DKD_LSU_SC, a, 32'h5C03);
    commit(c, 5);
    drain();
    check_code(a);
  endtask

  // A waiting lr.w takes its reservation at its retry read, so a write of
  // another context to the granule from that read on must make its sc.w fail,
  // and one before it must not. The write is a dma write or the other
  // context's drain, started a swept number of cycles before or after the
  // lr.w is let go, and the two cycles are taken from the bank ports.
  int mon_ctx = -1;
  int mon_other = -1;
  logic [31:0] mon_addr;
  int unsigned mon_read;
  int unsigned mon_write;
  bit mon_read_seen;
  bit mon_write_seen;

  always @(negedge clk) begin
    if (rst_n && mon_ctx >= 0) begin
      if (u_dut.rl_gnt && u_dut.rl_pick[mon_ctx]) begin
        mon_read = cycle;
        mon_read_seen = 1;
      end
      if ((u_dut.dma_bank_write && u_dut.dma_bank_index == mon_addr[`DKD_DTCM_AW-1:4]) ||
          (u_dut.wr_written[mon_other] &&
           u_dut.wr_index[mon_other*(`DKD_DTCM_AW-4)+:`DKD_DTCM_AW-4] == mon_addr[`DKD_DTCM_AW-1:4])) begin
        if (mon_write_seen) $fatal(1, "two writes to the granule in one round");
        mon_write = cycle;
        mon_write_seen = 1;
      end
    end
  end

  task automatic lr_write_after_read(int c, int other, logic [31:0] a, bit use_dma);
    int unsigned late = 0;
    int unsigned early = 0;
    int unsigned next_cycle = 0;
    logic [SeqW-1:0] seq = 1;
    mon_ctx = c;
    mon_other = other;
    mon_addr = a;
    for (int k = -4; k < 6; k++) begin
      logic [31:0] data = $urandom;
      bit held;
      drain();
      dma_quiet();
      scrub_idle();
      mon_read_seen = 0;
      mon_write_seen = 0;
      plant(a, Single << 9);
      ex(c, seq, `DKD_LSU_LR, a, 0, 0, 32'h1 << 9);
      expect_done("lr with a correctable error");
      wb_check(c, seq, 1);
      fork
        begin
          repeat (k > 0 ? k : 0) @(negedge clk);
          if (use_dma) begin
            dma_access(1, a + 4, $urandom, 4'hF);
          end else begin
            ex(other, 4'(k), `DKD_LSU_SW, a + 8, $urandom);
            commit(other, 4'(k));
          end
        end
        begin
          repeat (k < 0 ? -k : 0) @(negedge clk);
          go(c, `DKD_LSU_LR, a);
        end
      join
      drain();
      dma_quiet();
      commit(c, seq);
      if (!mon_read_seen || !mon_write_seen) $fatal(1, "round %0d saw no retry read or no write", k);

      // the rule, from the two cycles
      held = mon_write < mon_read;
      resv_valid[c] = held;
      resv_gran[c] = a >> 4;
      if (held) early++;
      else late++;
      if (mon_write == mon_read + 1) next_cycle++;
      ex(c, seq + 1, `DKD_LSU_SC, a, data);
      expect_wait("sc after a retried lr");
      go(c, `DKD_LSU_SC, a, data);
      commit(c, seq + 1);
      seq = seq + 2;
    end
    mon_ctx = -1;
    if (next_cycle == 0 || early == 0 || late == 0)
      $fatal(1, "writes around the retry read: %0d before, %0d after, %0d in the next cycle",
             early, late, next_cycle);
    $display("lr retry against %0s writes: %0d before the read, %0d after, %0d in the next cycle",
             use_dma ? "dma" : "drain", early, late, next_cycle);
  endtask

  // random traffic, one operation per cycle from any context

  typedef struct {
    logic [SeqW-1:0] seq;
    logic [4:0] op;
    logic [31:0] addr;
    logic [31:0] want;
    bit passed;
    bit waiting;
    bit finished;
  } op_t;

  op_t flight[Ctx][$];
  logic [SeqW-1:0] next_seq[Ctx];
  int unsigned random_loads = 0;
  int unsigned random_waits = 0;
  int unsigned random_kills = 0;

  function automatic logic [31:0] private_addr(int c);
    // every context uses the same two banks, so loads and drains collide
    return Tcm + 32'h400 + c * 64 + ($urandom % 2) * 4 + ($urandom % 4);
  endfunction

  function automatic logic [4:0] random_op(logic [31:0] a, bit store);
    logic [4:0] loads [5] = '{`DKD_LSU_LB, `DKD_LSU_LBU, `DKD_LSU_LH, `DKD_LSU_LHU, `DKD_LSU_LW};
    logic [4:0] stores[3] = '{`DKD_LSU_SB, `DKD_LSU_SH, `DKD_LSU_SW};
    logic [4:0] op;
    do op = store ? stores[$urandom%3] : loads[$urandom%5]; while (a % size_of(op) != 0);
    return op;
  endfunction

  task automatic random_phase(int unsigned cycles, int unsigned kill_pct);
    bit in_ex2 = 0;
    int ex2_ctx = 0;
    bit stopping = 0;
    int unsigned n = 0;
    for (int c = 0; c < Ctx; c++) next_seq[c] = 0;
    while (!stopping || flight[0].size() + flight[1].size() + flight[2].size() + flight[3].size() > 0) begin
      @(negedge clk);
      if (++n > cycles + 4000) $fatal(1, "random phase did not finish");
      stopping = n > cycles;
      ls_valid = 1'b0;
      cm_valid = '0;
      fl_kill_all = '0;
      fl_kill_young = '0;

      // commit the oldest finished operation, or flush younger ones, never in
      // the cycle an operation leaves ex2
      for (int c = 0; c < Ctx; c++) begin
        if (flight[c].size() > 0 && flight[c][0].finished && $urandom % 2 == 0) begin
          cm_valid[c] = 1'b1;
          cm_seq[c*SeqW+:SeqW] = flight[c][0].seq;
          model_commit(c, flight[c][0].seq);
          void'(flight[c].pop_front());
        end else if (!stopping && flight[c].size() > 1 && $urandom % 100 < kill_pct) begin
          int keep = $urandom % flight[c].size();
          fl_kill_young[c] = 1'b1;
          fl_seq[c*SeqW+:SeqW] = flight[c][keep].seq;
          model_kill(c, 0, flight[c][keep].seq);
          while (flight[c].size() > keep + 1) void'(flight[c].pop_back());
          next_seq[c] = flight[c][keep].seq + 1;
          random_kills++;
        end
      end

      // ex2 answer of the previous cycle's operation
      if (in_ex2) begin
        int c = ex2_ctx;
        int i = flight[c].size() - 1;
        if (i >= 0 && !flight[c][i].passed) begin
          if (!ls_ex2_valid || ls_ex2_fault) $fatal(1, "random op lost in ex2");
          flight[c][i].passed = 1;
          if (is_store(flight[c][i].op)) begin
            if (!ls_ex2_done) $fatal(1, "random store not entered");
            flight[c][i].finished = 1;
          end else if (ls_ex2_done) begin
            if (ls_ex2_rdata !== flight[c][i].want)
              $fatal(
                  1,
                  "ctx %0d load %0d at %h: %h, expected %h",
                  c,
                  flight[c][i].op,
                  flight[c][i].addr,
                  ls_ex2_rdata,
                  flight[c][i].want
              );
            flight[c][i].finished = 1;
            random_loads++;
          end else if (ls_ex2_wait) begin
            flight[c][i].waiting = 1;
            random_waits++;
          end else begin
            $fatal(1, "random load neither done nor waiting");
          end
        end
      end
      in_ex2 = 0;

      // waiting loads complete at wb once they are the oldest
      for (int c = 0; c < Ctx; c++) begin
        ls_wb_go[c] = flight[c].size() > 0 && flight[c][0].waiting;
        if (ls_wb_done[c]) begin
          if (!(flight[c].size() > 0 && flight[c][0].waiting))
            $fatal(1, "unexpected wb completion");
          if (ls_wb_rdata[c*32+:32] !== flight[c][0].want || ls_wb_fault[c])
            $fatal(
                1,
                "ctx %0d waiting load at %h: %h, expected %h",
                c,
                flight[c][0].addr,
                ls_wb_rdata[c*32+:32],
                flight[c][0].want
            );
          flight[c][0].waiting = 0;
          flight[c][0].finished = 1;
          ls_wb_go[c] = 1'b0;
          random_loads++;
        end
      end

      // issue
      if (!stopping && $urandom % 4 != 0) begin
        int c = $urandom % Ctx;
        bit blocked = flight[c].size() >= 4 || fl_kill_young[c] || cm_valid[c];
        foreach (flight[c][i]) if (flight[c][i].waiting || !flight[c][i].passed) blocked = 1;
        if (!blocked) begin
          op_t o;
          bit  store = ($urandom % 2 == 1) && sb_free_cnt[c*3+:3] != 0;
          o.addr = private_addr(c);
          o.op = random_op(o.addr, store);
          o.seq = next_seq[c];
          o.passed = 0;
          o.waiting = 0;
          o.finished = 0;
          next_seq[c] = next_seq[c] + 1;
          ls_valid = 1'b1;
          ls_ctx = 2'(c);
          ls_seq = o.seq;
          ls_op = o.op;
          ls_cmo = 1'b0;
          ls_base = o.addr & ~32'hF;
          ls_imm = o.addr & 32'hF;
          ls_wdata = $urandom;
          ls_primary = primary_valid && primary_ctx == 2'(c);
          if (store) model_store(c, o.seq, o.op, o.addr, ls_wdata);
          else o.want = model_load(c, o.op, o.addr);
          flight[c].push_back(o);
          in_ex2  = 1;
          ex2_ctx = c;
        end
      end
    end
    @(negedge clk);
    ls_valid = 1'b0;
    cm_valid = '0;
    fl_kill_all = '0;
    fl_kill_young = '0;
    ls_wb_go = '0;
    drain();
  endtask

  // dma traffic in the background on words of its own in the same banks
  bit dma_background = 0;
  initial begin
    forever begin
      @(negedge clk);
      if (dma_background && $urandom % 3 == 0) begin
        automatic logic [31:0] a = Tcm + 32'h600 + ($urandom % 2) * 4;
        automatic logic [ 3:0] strb = ($urandom % 2 == 1) ? 4'hF : 4'($urandom % 15 + 1);
        dma_access($urandom % 2 == 1, a, $urandom, strb);
      end
    end
  end

  task automatic check_words(logic [31:0] base, int unsigned words);
    for (int w = 0; w < words; w++) dma_access(0, base + w * 4, 32'd0, 4'd0);
  endtask

  int lost;

  initial begin
    for (int c = 0; c < Ctx; c++) begin
      resv_valid[c] = 0;
      resv_gran[c] = '1;
      last_dwr_time[c] = 0;
      first_dr_time[c] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // known contents for the words the test reads
    for (int w = 0; w < 512; w++) dma_access(1, Tcm + w * 4, $urandom, 4'hF);

    // forwarding, alignment and the partial-overlap wait
    ex(0, 1, `DKD_LSU_SW, Tcm + 32'h100, 32'h1122_3344);
    expect_done("sw");
    if (r_free[2:0] != 3 || r_free[5:3] != 4) $fatal(1, "free count in ex2 %h", r_free);
    @(negedge clk);
    if (sb_free_cnt[2:0] != 3) $fatal(1, "free count %0d", sb_free_cnt[2:0]);
    ex(0, 2, `DKD_LSU_LW, Tcm + 32'h100);
    expect_done("lw forwarded from an uncommitted store");
    commit(0, 1);
    commit(0, 2);
    drain();
    ex(0, 3, `DKD_LSU_LB, Tcm + 32'h101);
    expect_done("lb");
    ex(0, 4, `DKD_LSU_LH, Tcm + 32'h102);
    expect_done("lh");
    ex(0, 5, `DKD_LSU_SB, Tcm + 32'h103, 32'h80);
    ex(0, 6, `DKD_LSU_LB, Tcm + 32'h103);
    expect_done("lb forwarded");
    ex(0, 7, `DKD_LSU_LBU, Tcm + 32'h103);
    expect_done("lbu forwarded");
    ex(0, 8, `DKD_LSU_LHU, Tcm + 32'h102);
    expect_wait("lhu partial overlap");
    commit(0, 5);
    commit(0, 6);
    commit(0, 7);
    go(0, `DKD_LSU_LHU, Tcm + 32'h102);
    commit(0, 8);
    ex(0, 9, `DKD_LSU_LW, Tcm + 32'h100);
    expect_done("lw merged");
    ex(1, 1, `DKD_LSU_LW, Tcm + 32'h100);
    expect_done("another context sees the drained store");

    // faults
    ex(0, 10, `DKD_LSU_LW, Tcm + 32'h102);
    ex(0, 10, `DKD_LSU_SH, Tcm + 32'h101);
    ex(0, 10, `DKD_LSU_LW, 32'h0000_0100);
    ex(0, 10, `DKD_LSU_SW, 32'h0006_0000);
    ex(0, 10, `DKD_LSU_LR, Dev);
    ex(0, 10, `DKD_LSU_SC, Dev);
    ex(0, 10, `DKD_LSU_SC, Tcm + 32'h102);
    ex(0, 10, `DKD_LSU_LW, 32'h3000_0000);
    ex(0, 10, `DKD_CMO_DFLUSH, Tcm + 32'h100, 0, 1);

    // the youngest overlapping entry wins
    ex(0, 11, `DKD_LSU_SW, Tcm + 32'h500, 32'h1111_1111);
    ex(0, 12, `DKD_LSU_SW, Tcm + 32'h500, 32'h2222_2222);
    ex(0, 13, `DKD_LSU_LW, Tcm + 32'h500);
    expect_done("youngest full match");
    ex(0, 14, `DKD_LSU_SB, Tcm + 32'h502, 32'h33);
    ex(0, 15, `DKD_LSU_LB, Tcm + 32'h502);
    expect_done("youngest byte");
    ex(0, 0, `DKD_LSU_LW, Tcm + 32'h500);
    expect_wait("youngest partial");
    for (int s = 11; s < 16; s++) commit(0, 4'(s));
    go(0, `DKD_LSU_LW, Tcm + 32'h500);
    commit(0, 0);
    $display("forwarding and faults done");

    // device store then load, the read waits for the write response
    ex(1, 2, `DKD_LSU_SW, Dev + 32'h10, 32'hDEAD_BEEF);
    commit(1, 2);
    ex(1, 3, `DKD_LSU_LW, Dev + 32'h10);
    expect_wait("device lw");
    go(1, `DKD_LSU_LW, Dev + 32'h10);
    if (first_dr_time[1] <= last_dwr_time[1]) $fatal(1, "device read overtook the write response");
    commit(1, 3);

    // a flush after the read is presented does not cancel it
    ex(1, 4, `DKD_LSU_LH, Dev + 32'h12);
    expect_wait("device lh");
    fork
      go(1, `DKD_LSU_LH, Dev + 32'h12);
      begin
        while (!dr_valid) @(negedge clk);
        fl_kill_all[1] = 1'b1;
        @(negedge clk);
        fl_kill_all[1] = 1'b0;
      end
    join

    // an error response gives a precise load fault
    ex(1, 5, `DKD_LSU_LW, {ErrorPage, 12'h004});
    expect_wait("device lw with error");
    go(1, `DKD_LSU_LW, {ErrorPage, 12'h004});

    // a flush before go cancels a waiting device read
    ex(1, 6, `DKD_LSU_LW, Dev + 32'h10);
    expect_wait("device lw killed");
    kill(1, 0, 5);
    @(negedge clk);
    ls_wb_go[1] = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (dr_valid || ls_wb_done[1]) $fatal(1, "killed device read went out");
    end
    ls_wb_go[1] = 1'b0;

    // a primary and a secondary device read that wait together
    ex(1, 7, `DKD_LSU_LW, Dev + 32'h20);
    expect_wait("secondary device lw");
    ex(0, 1, `DKD_LSU_LW, Dev + 32'h24);
    expect_wait("primary device lw");
    fork
      go(1, `DKD_LSU_LW, Dev + 32'h20);
      go(0, `DKD_LSU_LW, Dev + 32'h24);
    join
    commit(1, 7);
    commit(0, 1);
    if (primary_reads == 0 || secondary_reads == 0) $fatal(1, "no primary or no secondary device read");
    $display("device path done");

    // device write error
    fork
      begin
        ex(2, 1, `DKD_LSU_SB, {ErrorPage, 12'h003}, 32'h5A);
        commit(2, 1);
      end
      begin
        while (!buserr_set) @(posedge clk);
        if (buserr_ctx !== 2 || buserr_addr !== {ErrorPage, 12'h003})
          $fatal(1, "bus error context %0d address %h", buserr_ctx, buserr_addr);
      end
    join

    // system registers
    ex(3, 1, `DKD_LSU_SW, Sys + 32'h8, 32'h1234_5678);
    commit(3, 1);
    ex(3, 2, `DKD_LSU_LH, Sys + 32'hA);
    expect_wait("system lh");
    go(3, `DKD_LSU_LH, Sys + 32'hA);
    commit(3, 2);
    ex(3, 5, `DKD_LSU_SB, Sys + 32'h9, 32'hAB);
    ex(3, 6, `DKD_LSU_SH, Sys + 32'h12, 32'hCDEF);
    commit(3, 5);
    commit(3, 6);
    ex(3, 7, `DKD_LSU_LW, Sys + 32'h8);
    expect_wait("system lw");
    go(3, `DKD_LSU_LW, Sys + 32'h8);
    commit(3, 7);
    ex(3, 8, `DKD_LSU_LW, Sys + 32'h10);
    go(3, `DKD_LSU_LW, Sys + 32'h10);
    commit(3, 8);
    drain();
    $display("system registers done");

    // lr and sc
    ex(1, 7, `DKD_LSU_SW, Tcm + 32'h200, 32'h42);
    commit(1, 7);
    drain();
    ex(1, 8, `DKD_LSU_LR, Tcm + 32'h200);
    expect_done("lr");
    commit(1, 8);
    ex(1, 9, `DKD_LSU_SC, Tcm + 32'h200, 32'h99);
    expect_wait("sc");
    go(1, `DKD_LSU_SC, Tcm + 32'h200, 32'h99);
    commit(1, 9);
    ex(1, 10, `DKD_LSU_LW, Tcm + 32'h200);
    expect_done("lw after sc");
    ex(1, 11, `DKD_LSU_SC, Tcm + 32'h200, 32'h77);
    go(1, `DKD_LSU_SC, Tcm + 32'h200, 32'h77);
    commit(1, 11);
    ex(1, 12, `DKD_LSU_LR, Tcm + 32'h200);
    commit(1, 12);
    ex(2, 2, `DKD_LSU_SH, Tcm + 32'h20E, 32'h1);
    commit(2, 2);
    drain();
    ex(1, 13, `DKD_LSU_SC, Tcm + 32'h200, 32'h55);
    go(1, `DKD_LSU_SC, Tcm + 32'h200, 32'h55);
    commit(1, 13);
    ex(1, 14, `DKD_LSU_LW, Tcm + 32'h200);
    expect_done("a failed sc writes nothing");
    ex(1, 15, `DKD_LSU_LR, Tcm + 32'h200);
    commit(1, 15);
    dma_access(1, Tcm + 32'h20C, 32'h0, 4'h1);
    dma_quiet();
    ex(1, 0, `DKD_LSU_SC, Tcm + 32'h200, 32'h55);
    go(1, `DKD_LSU_SC, Tcm + 32'h200, 32'h55);
    commit(1, 0);
    ex(1, 1, `DKD_LSU_LW, Tcm + 32'h200);
    expect_done("lw after failed sc");

    // sc.w against a dma write reaching its granule, from well before to after
    // the sc.w's own bank access, on the same word and on another one
    for (int n = 0; n < 48; n++) begin
      automatic int c = (n / 24) % 2 == 1 ? 0 : 2;
      automatic logic [31:0] word = Tcm + 32'h240 + ((n / 12) % 2 == 1 ? 32'h0 : 32'hC);
      automatic logic [3:0] strb = (n / 6) % 2 == 1 ? 4'b0100 : 4'hF;
      sc_dma_race(c, 4'(2 * n), Tcm + 32'h240, word, n % 6 - 3, strb);
    end
    check_words(Tcm + 32'h240, 4);
    dma_quiet();
    if (race_fails == 0 || race_passes == 0)
      $fatal(1, "sc.w never failed after a dma write (%0d) or passed ahead of one (%0d)", race_fails,
             race_passes);
    $display("sc beside dma writes: %0d failed after, %0d passed ahead, %0d in the same cycle",
             race_fails, race_passes, race_ties);
    drain();
    check_code(Tcm + 32'h200);
    $display("lr and sc done");

    // fence waits for the device write response
    b_delay = 30;
    ex(3, 3, `DKD_LSU_SW, Dev + 32'h20, 32'h1);
    commit(3, 3);
    ex(3, 4, `DKD_LSU_FENCE, 0);
    expect_wait("fence");
    go(3, `DKD_LSU_FENCE, 0);
    if (last_dwr_time[3] == 0 || cycle < last_dwr_time[3])
      $fatal(1, "fence completed before the write response");
    if (!dev_wr_idle[3]) $fatal(1, "fence done with writes outstanding");
    commit(3, 4);
    b_delay = 6;

    // flushed stores never drain
    ex(0, 11, `DKD_LSU_SW, Tcm + 32'h300, 32'h1111_1111);
    commit(0, 11);
    drain();
    ex(0, 12, `DKD_LSU_SW, Tcm + 32'h300, 32'h2222_2222);
    kill(0, 0, 11);
    ex(0, 12, `DKD_LSU_SB, Tcm + 32'h301, 32'h33);
    kill(0, 1, 0);
    drain();
    ex(0, 12, `DKD_LSU_LW, Tcm + 32'h300);
    expect_done("killed stores never drain");
    check_words(Tcm + 32'h300, 1);
    $display("flush done");

    // a secondary load that loses its bank to the primary drain retries from wb
    ex(2, 2, `DKD_LSU_SW, Tcm + 32'h440, 32'hCAFE);
    commit(2, 2);
    drain();
    lost = 0;
    for (int n = 0; n < 8 && lost == 0; n++) begin
      for (int k = 0; k < 4; k++) ex(0, 4'(k), `DKD_LSU_SW, Tcm + 32'h400 + k * 16, 32'hA0 + k);
      fork
        for (int k = 0; k < 4; k++) commit(0, 4'(k));
        begin
          repeat (n) @(negedge clk);
          ex(2, 3, `DKD_LSU_LW, Tcm + 32'h440);
          if (r_wait) begin
            lost++;
            go(2, `DKD_LSU_LW, Tcm + 32'h440);
          end
          commit(2, 3);
        end
      join
      drain();
    end
    if (lost == 0) $fatal(1, "the secondary load never lost its bank");
    ex(2, 4, `DKD_LSU_LW, Tcm + 32'h430);
    expect_done("load after the retried load");
    $display("bank loss done");

    // mpu denials, the regions are checked on the ex2 address
    ex(3, 9, `DKD_LSU_SW, Tcm + 32'h700, 32'h0A0B_0C0D);
    ex(3, 10, `DKD_LSU_SW, Tcm + 32'h760, 32'h0102_0304);
    commit(3, 9);
    commit(3, 10);
    drain();
    ex(3, 11, `DKD_LSU_LR, Tcm + 32'h700);
    expect_done("lr before the denials");
    commit(3, 11);
    deny_base = 27'((Tcm + 32'h740) >> 5);
    deny_limit = 27'((Tcm + 32'h77F) >> 5);
    deny_store[3] = 1'b1;

    // a denied store takes no entry and never drains, whole word or read-modify-write
    ex(3, 12, `DKD_LSU_SW, Tcm + 32'h740, 32'hBAD0_0001);
    @(negedge clk);
    if (sb_free_cnt[11:9] != 4 || !sb_empty[3]) $fatal(1, "denied store took an entry");
    ex(3, 12, `DKD_LSU_SB, Tcm + 32'h763, 32'hEE);
    commit(3, 12);
    drain();
    ex(3, 13, `DKD_LSU_LW, Tcm + 32'h740);
    expect_done("load after a denied word store");
    ex(3, 14, `DKD_LSU_LW, Tcm + 32'h760);
    expect_done("load after a denied byte store");
    check_words(Tcm + 32'h740, 1);
    check_words(Tcm + 32'h760, 1);
    commit(3, 13);
    commit(3, 14);

    // a denied load gets no data, forwarded or read
    deny_store[3] = 1'b0;
    ex(3, 15, `DKD_LSU_SW, Tcm + 32'h768, 32'h5555_AAAA);
    deny_load[3] = 1'b1;
    ex(3, 0, `DKD_LSU_LW, Tcm + 32'h768);
    ex(3, 0, `DKD_LSU_LH, Tcm + 32'h742);
    commit(3, 15);
    drain();

    // a denied lr sets no reservation, even when its sequence number commits
    ex(3, 1, `DKD_LSU_LR, Tcm + 32'h750);
    commit(3, 1);
    ex(3, 2, `DKD_LSU_SC, Tcm + 32'h700, 32'h5C5C);
    expect_wait("sc on the reservation older than the denied lr");
    go(3, `DKD_LSU_SC, Tcm + 32'h700, 32'h5C5C);
    commit(3, 2);

    // a denied sc waits for nothing and writes nothing
    deny_load[3] = 1'b0;
    ex(3, 3, `DKD_LSU_LR, Tcm + 32'h740);
    expect_done("lr in the window");
    commit(3, 3);
    deny_store[3] = 1'b1;
    ex(3, 4, `DKD_LSU_SC, Tcm + 32'h740, 32'h77);
    ls_wb_go[3] = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (ls_wb_done[3]) $fatal(1, "denied sc completed at wb");
    end
    ls_wb_go[3] = 1'b0;
    kill(3, 1, 0);
    drain();
    ex(3, 4, `DKD_LSU_LW, Tcm + 32'h740);
    expect_done("load after a denied sc");
    commit(3, 4);

    // denied device accesses and cache maintenance never leave the unit
    deny_base = 27'((Dev + 32'h40) >> 5);
    deny_limit = 27'((Dev + 32'h40) >> 5);
    deny_load[3] = 1'b1;
    ex(3, 5, `DKD_LSU_LW, Dev + 32'h44);
    ex(3, 5, `DKD_LSU_SW, Dev + 32'h48, 32'h1);
    ex(3, 5, `DKD_CMO_DCLEAN, Dev + 32'h40, 0, 1);
    commit(3, 5);
    ls_wb_go[3] = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (dr_valid || dw_valid || ls_wb_done[3]) $fatal(1, "denied device access left the unit");
    end
    ls_wb_go[3] = 1'b0;
    deny_load   = '0;
    deny_store  = '0;
    kill(3, 1, 0);
    if (mpu_denials != 9) $fatal(1, "%0d mpu denials seen, expected 9", mpu_denials);
    $display("mpu denials done");

    // d-tcm read errors on the primary and on secondaries
    for (int c = 0; c < Ctx; c++) begin
      buserr_seen[c] = 0;
      buserr_last[c] = '0;
    end
    primary_ctx = 0;
    first_read(0, Tcm + 32'h780);
    first_read(1, Tcm + 32'h784);
    forwarded(0, Tcm + 32'h790, Single);
    forwarded(0, Tcm + 32'h790, Double);
    forwarded(2, Tcm + 32'h794, Single << 4);
    forwarded(2, Tcm + 32'h794, Double);
    partial_drain(0, Tcm + 32'h7A0);
    partial_drain(3, Tcm + 32'h7B0);
    lr_corrected(1, 3, Tcm + 32'h7C0);
    lr_corrected(0, 2, Tcm + 32'h7D0);
    lr_write_after_read(2, 1, Tcm + 32'h7F0, 1);
    lr_write_after_read(3, 0, Tcm + 32'h7F0, 0);

    // with checking off the word is used as read
    drain();
    ecc_en = 1'b0;
    plant(Tcm + 32'h7E0, Single << 5);
    ex(1, 8, `DKD_LSU_LW, Tcm + 32'h7E0, 0, 0, 32'h1 << 5);
    expect_done("lw with checking off");
    wb_check(1, 8, 0);
    commit(1, 8);
    ecc_en = 1'b1;
    repair(Tcm + 32'h7E0);
    if (rl_corrected == 0 || rl_uncorrectable == 0)
      $fatal(1, "no retry read with its own error (%0d corrected, %0d uncorrectable)", rl_corrected,
             rl_uncorrectable);
    $display("read errors done: %0d loads retried from wb, %0d retries corrected, %0d faulted",
             retries, rl_corrected, rl_uncorrectable);

    // random traffic on the primary and three secondaries, with flushes and dma
    dma_background = 1;
    random_phase(6000, 3);
    primary_ctx = 2;
    random_phase(6000, 0);
    primary_valid = 1'b0;
    random_phase(4000, 5);
    dma_background = 0;
    dma_quiet();
    check_words(Tcm + 32'h400, 64);
    check_words(Tcm + 32'h600, 2);
    dma_quiet();
    for (int w = 0; w < 512; w++) check_code(Tcm + w * 4);
    if (random_waits == 0 || random_kills == 0 || dma_checks == 0)
      $fatal(1, "random traffic missed waits, flushes or dma reads");
    $display("random loads %0d, of them waited %0d, flushes %0d, dma reads %0d", random_loads,
             random_waits, random_kills, dma_checks);
    $display("dma writes %0d, at most %0d dma accesses outstanding", dma_writes,
             dma_most_outstanding);
    $display("TEST PASSED");
    $finish;
  end

endmodule
