package dkd_model_pkg;

  localparam int NCTX = 4;
  localparam bit [31:0] NOP = 32'h0000_0013;

  // memory map
  localparam bit [31:0] ITCM_BASE = 32'h0000_0000;
  localparam bit [31:0] ITCM_SIZE = 32'h0001_0000;
  localparam bit [31:0] DTCM_BASE = 32'h0002_0000;
  localparam bit [31:0] DTCM_SIZE = 32'h0002_0000;
  localparam bit [31:0] SYS_BASE = 32'h0004_0000;
  localparam bit [31:0] SYS_SIZE = 32'h0001_0000;
  localparam bit [31:0] DEV_BASE = 32'h4000_0000;
  localparam bit [31:0] DEV_END = 32'h8000_0000;
  localparam bit [31:0] CACHE_BASE = 32'h8000_0000;
  localparam int ITCM_WORDS = 16384;
  localparam int DTCM_WORDS = 32768;

  typedef enum int {
    REGION_ITCM,
    REGION_DTCM,
    REGION_SYS,
    REGION_DEV,
    REGION_CACHE,
    REGION_NONE
  } region_e;

  // context states as seen in CTX_STATE
  localparam int ST_FREE = 0;
  localparam int ST_RUN = 1;
  localparam int ST_JOIN = 2;
  localparam int ST_WFI = 3;
  localparam int ST_HALT = 4;

  // csr numbers
  localparam bit [11:0] CSR_MSTATUS = 12'h300;
  localparam bit [11:0] CSR_MISA = 12'h301;
  localparam bit [11:0] CSR_MIE = 12'h304;
  localparam bit [11:0] CSR_MTVEC = 12'h305;
  localparam bit [11:0] CSR_MSCRATCH = 12'h340;
  localparam bit [11:0] CSR_MEPC = 12'h341;
  localparam bit [11:0] CSR_MCAUSE = 12'h342;
  localparam bit [11:0] CSR_MTVAL = 12'h343;
  localparam bit [11:0] CSR_MIP = 12'h344;
  localparam bit [11:0] CSR_MCYCLE = 12'hB00;
  localparam bit [11:0] CSR_MINSTRET = 12'hB02;
  localparam bit [11:0] CSR_MCYCLEH = 12'hB80;
  localparam bit [11:0] CSR_MINSTRETH = 12'hB82;
  localparam bit [11:0] CSR_CYCLE = 12'hC00;
  localparam bit [11:0] CSR_INSTRET = 12'hC02;
  localparam bit [11:0] CSR_CYCLEH = 12'hC80;
  localparam bit [11:0] CSR_INSTRETH = 12'hC82;
  localparam bit [11:0] CSR_MHARTID = 12'hF14;
  localparam bit [11:0] CSR_PRIO = 12'h7C0;
  localparam bit [11:0] CSR_PRIMARY = 12'h7C1;
  localparam bit [11:0] CSR_LEVEL = 12'h7C2;
  localparam bit [11:0] CSR_TID = 12'hFC0;
  localparam bit [11:0] CSR_MPUADDR0 = 12'h7D0;
  localparam bit [11:0] CSR_MPUCFG0 = 12'h7E0;

  // mpu permission bits of mpucfg
  localparam int MPU_R = 0;
  localparam int MPU_W = 1;
  localparam int MPU_X = 2;
  localparam int MPU_EN = 3;
  localparam int MPU_L = 4;
  localparam bit [31:0] MPUCFG_MASK = 32'hFFFF_FFFF;
  localparam int MPU_REGIONS = 16;

  // debug halt causes, one bit each in DBG_CAUSE
  localparam int HALT_REQUEST = 0;
  localparam int HALT_BOOT = 1;
  localparam int HALT_STEP = 2;
  localparam int HALT_BREAK = 3;
  localparam int HALT_WATCH = 4;
  localparam int HALT_EBREAK = 5;

  // a halt reaches the trap logic two cycles after it is written, and packets
  // that commit up to then retire
  localparam int HALT_REACH = 2;

  // the halt is taken in the cycle after it reaches the trap logic, and
  // DBG_STATUS shows the context halted from the cycle after that
  localparam int HALT_SHOWN = 4;

  // sampling of an edge to the first issue of the handler on a secondary, so
  // the entry itself is due by then at the latest
  localparam int IRQ_SECONDARY_LIMIT = 20;

  localparam bit [31:0] MSTATUS_MASK = 32'h0000_1888;
  localparam bit [31:0] MIE_MASK = 32'h0003_0800;
  localparam bit [31:0] MISA_VALUE = 32'h4000_1100;
  localparam bit [31:0] SYS_ID_VALUE = 32'h444B_0100;
  localparam bit [31:0] INTC_CFG_MASK = 32'h0000_033F;

  localparam bit [1:0] PRIV_U = 2'b00;
  localparam bit [1:0] PRIV_M = 2'b11;

  // trap causes
  localparam bit [31:0] EXC_INSN_MISALIGN = 0;
  localparam bit [31:0] EXC_INSN_FAULT = 1;
  localparam bit [31:0] EXC_ILLEGAL = 2;
  localparam bit [31:0] EXC_BREAK = 3;
  localparam bit [31:0] EXC_LOAD_MISALIGN = 4;
  localparam bit [31:0] EXC_LOAD_FAULT = 5;
  localparam bit [31:0] EXC_STORE_MISALIGN = 6;
  localparam bit [31:0] EXC_STORE_FAULT = 7;
  localparam bit [31:0] EXC_ECALL_U = 8;
  localparam bit [31:0] EXC_ECALL_M = 11;
  localparam int IRQ_CODE_SCHED = 80;
  localparam int IRQ_CODE_BUSERR = 81;

  // a level source counts as pending at entry if it was high this recently
  localparam int IRQ_LEVEL_WINDOW = 32;

  // cycles from the first cycle in which the scheduler condition holds for a
  // joiner to its interrupt entry, and how long an apb halt, resume or
  // primary write leaves that timing open
  localparam int SCHED_IRQ_DELAY = 2;
  localparam int SCHED_BLUR = 64;

  // a load of one context may or may not see another context's d-tcm or
  // d-cache write made this many cycles or fewer before the load retired,
  // because the load read its word a few cycles before its retire event
  localparam int DRAIN_WINDOW = 4;

  typedef struct packed {
    bit [31:0] pc;
    bit [31:0] next_pc;
    bit trap;
    bit irq;
    bit [31:0] cause;
    bit [31:0] tval;
    bit next_free;
    bit [3:0] we;
    bit [3:0] wfree;
    bit [3:0][4:0] rd;
    bit [3:0][31:0] wdata;
    bit acc_we;
    bit [1:0] acc;
    bit [39:0] acc_data;
  } retire_t;

  typedef struct packed {
    bit [31:0] addr;
    bit [2:0] size;
    bit [2:0] id;
    bit [127:0] data;
    bit [1:0] resp;
  } dev_read_t;

  typedef struct packed {
    bit [31:0] pc;
    bit [31:0] addr;
    bit [2:0] size;
    bit [31:0] data;
  } dev_store_t;

  typedef struct packed {
    bit [31:0] pc;
    bit [4:0] rd;
    bit [31:0] data;
    bit [31:0] old;
  } div_result_t;

  typedef struct packed {
    bit [7:0] tid;
    bit [31:0] entry;
    bit [31:0] arg;
    bit [3:0] prio;
    bit [1:0] priv;
  } thread_t;

  localparam int READY_DEPTH = 16;

  typedef struct packed {
    bit [31:0] lo;
    bit [31:0] hi;
    bit [1:0] resp;
    bit [1:0] dirs;
  } err_window_t;

  typedef struct packed {
    bit [31:0] pc;
    bit [31:0] addr;
    bit [3:0] strb;
    bit [31:0] lanes;
    bit shared;
  } store_entry_t;

  // one write into the shared d-tcm or cacheable image, with the word as it was before
  typedef struct {
    longint cycle;
    int ctx;
    bit [29:0] word;
    bit [31:0] old_word;
  } shared_write_t;

  // arithmetic helpers
  function automatic bit [31:0] sat32(longint v);
    if (v > 64'sh7FFF_FFFF) return 32'h7FFF_FFFF;
    if (v < -64'sh8000_0000) return 32'h8000_0000;
    return v[31:0];
  endfunction

  function automatic bit [31:0] sat16(longint v);
    if (v > 64'sh7FFF) return 32'h0000_7FFF;
    if (v < -64'sh8000) return 32'hFFFF_8000;
    return v[31:0];
  endfunction

  function automatic longint sext32(bit [31:0] v);
    return longint'(signed'(v));
  endfunction

  function automatic longint sext16(bit [15:0] v);
    return longint'(signed'(v));
  endfunction

  function automatic longint sext40(bit [39:0] v);
    return longint'(signed'(v));
  endfunction

  function automatic bit [31:0] round_shift32(bit [31:0] a, int s);
    if (s == 0) return a;
    return 32'((sext32(a) + (64'sd1 <<< (s - 1))) >>> s);
  endfunction

  function automatic bit [31:0] sat_shift_left(bit [31:0] a, int s);
    longint v = sext32(a) <<< s;
    if (v > 64'sh7FFF_FFFF || v < -64'sh8000_0000) return a[31] ? 32'h8000_0000 : 32'h7FFF_FFFF;
    return v[31:0];
  endfunction

  function automatic bit [31:0] half_sat(bit [31:0] a, bit [31:0] b, bit subtract);
    longint hi, lo;
    bit [31:0] h, l;
    hi = subtract ? sext16(a[31:16]) - sext16(b[31:16]) : sext16(a[31:16]) + sext16(b[31:16]);
    lo = subtract ? sext16(a[15:0]) - sext16(b[15:0]) : sext16(a[15:0]) + sext16(b[15:0]);
    h = sat16(hi);
    l = sat16(lo);
    return {h[15:0], l[15:0]};
  endfunction

  function automatic longint dual_product(bit [31:0] a, bit [31:0] b, bit uns);
    longint p0, p1;
    if (uns) begin
      p0 = longint'({48'd0, a[15:0]}) * longint'({48'd0, b[15:0]});
      p1 = longint'({48'd0, a[31:16]}) * longint'({48'd0, b[31:16]});
    end else begin
      p0 = sext16(a[15:0]) * sext16(b[15:0]);
      p1 = sext16(a[31:16]) * sext16(b[31:16]);
    end
    return p0 + p1;
  endfunction

  function automatic bit [31:0] acc_extract(bit [39:0] acc, int s, bit half);
    longint v = sext40(acc);
    if (s != 0) v = (v + (64'sd1 <<< (s - 1))) >>> s;
    return half ? sat16(v) : sat32(v);
  endfunction

  function automatic bit [31:0] mul_op(bit [2:0] funct3, bit [31:0] a, bit [31:0] b);
    bit signed [65:0] sa, sb;
    bit signed [131:0] p;
    bit [31:0] q;
    int ia, ib;
    case (funct3)
      3'b000, 3'b001, 3'b010, 3'b011: begin
        sa = (funct3 == 3'b011) ? {34'd0, a} : {{34{a[31]}}, a};
        sb = (funct3 == 3'b010 || funct3 == 3'b011) ? {34'd0, b} : {{34{b[31]}}, b};
        p  = sa * sb;
        return (funct3 == 3'b000) ? p[31:0] : p[63:32];
      end
      3'b100: begin
        ia = signed'(a);
        ib = signed'(b);
        if (b == 0) return 32'hFFFF_FFFF;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'h8000_0000;
        q = ia / ib;
        return q;
      end
      3'b101: return (b == 0) ? 32'hFFFF_FFFF : a / b;
      3'b110: begin
        ia = signed'(a);
        ib = signed'(b);
        if (b == 0) return a;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'd0;
        q = ia % ib;
        return q;
      end
      default: return (b == 0) ? a : a % b;
    endcase
  endfunction

  function automatic region_e region_of(bit [31:0] a);
    if (a < ITCM_BASE + ITCM_SIZE) return REGION_ITCM;
    if (a >= DTCM_BASE && a < DTCM_BASE + DTCM_SIZE) return REGION_DTCM;
    if (a >= SYS_BASE && a < SYS_BASE + SYS_SIZE) return REGION_SYS;
    if (a >= DEV_BASE && a < DEV_END) return REGION_DEV;
    if (a >= CACHE_BASE) return REGION_CACHE;
    return REGION_NONE;
  endfunction

  function automatic bit [31:0] load_extend(bit [31:0] word, bit [1:0] offset, bit [2:0] funct3);
    bit [31:0] v = word >> (8 * offset);
    case (funct3)
      3'b000: return {{24{v[7]}}, v[7:0]};
      3'b001: return {{16{v[15]}}, v[15:0]};
      3'b100: return {24'd0, v[7:0]};
      3'b101: return {16'd0, v[15:0]};
      default: return v;
    endcase
  endfunction

  function automatic bit [3:0] load_mask(bit [1:0] offset, bit [2:0] funct3);
    case (funct3[1:0])
      2'b00: return 4'b0001 << offset;
      2'b01: return 4'b0011 << offset;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic bit sys_offset_mapped(bit [15:0] offset);
    bit [15:0] w = {offset[15:2], 2'b00};
    if (w <= 16'h0018) return 1;
    if (w == 16'h0100 || (w >= 16'h0108 && w <= 16'h0140)) return 1;
    if (w >= 16'h0200 && w <= 16'h021C) return 1;
    if (w >= 16'h1000 && w <= 16'h10FC) return 1;
    if (w == 16'h1100 || w == 16'h1104) return 1;
    if (w >= 16'h1110 && w <= 16'h111C) return 1;
    if (w == 16'h1120 || w == 16'h1124) return 1;
    if (w >= 16'h2000 && w < 16'h2400 && w[7:0] <= 8'h18) return 1;
    if (w >= 16'h2400 && w < 16'h2430) return 1;
    if (w == 16'h2440 || w == 16'h2444) return 1;
    return 0;
  endfunction

  function automatic bit sys_offset_writable(bit [15:0] offset);
    bit [15:0] w = {offset[15:2], 2'b00};
    if (w == 16'h0004 || w == 16'h0008 || w == 16'h0100) return 1;
    if (w == 16'h0200 || w == 16'h0204 || (w >= 16'h0210 && w <= 16'h021C)) return 1;
    if (w >= 16'h1000 && w <= 16'h10FC) return 1;
    if (w == 16'h1100 || w == 16'h1104) return 1;
    if (w >= 16'h1110 && w <= 16'h111C) return 1;
    if (w >= 16'h2000 && w < 16'h2400 && w[7:0] <= 8'h18 && w[7:0] != 8'h04 && w[7:0] != 8'h0C) return 1;
    if (w >= 16'h2400 && w < 16'h2430) return 1;
    if (w == 16'h2440 || w == 16'h2444) return 1;
    return 0;
  endfunction

  function automatic bit [31:0] strobe_merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] r = old;
    for (int b = 0; b < 4; b++) if (strb[b]) r[8*b+:8] = data[8*b+:8];
    return r;
  endfunction

  // secded codes of both tcms, built from the column rule of the interface document
  localparam bit [38:0] ECC_D_SINGLE = 39'h1;
  localparam bit [38:0] ECC_D_DOUBLE = 39'h3;
  localparam int ECC_WALK_CYCLES = 2048;

  bit [6:0] ecc_d_columns[32];
  bit [7:0] ecc_i_columns[66];
  bit ecc_columns_built = 0;

  function automatic void ecc_build_columns();
    int n;
    if (ecc_columns_built) return;
    n = 0;
    for (int v = 0; v < 128 && n < 32; v++)
      if ($countones(7'(v)) == 3) begin
        ecc_d_columns[n] = 7'(v);
        n++;
      end
    n = 0;
    for (int v = 0; v < 256 && n < 56; v++)
      if ($countones(8'(v)) == 3) begin
        ecc_i_columns[n] = 8'(v);
        n++;
      end
    for (int v = 0; v < 256 && n < 66; v++)
      if ($countones(8'(v)) == 5) begin
        ecc_i_columns[n] = 8'(v);
        n++;
      end
    ecc_columns_built = 1;
  endfunction

  function automatic bit [6:0] ecc_d_check(bit [31:0] data);
    bit [6:0] check = 0;
    ecc_build_columns();
    for (int i = 0; i < 32; i++) if (data[i]) check ^= ecc_d_columns[i];
    return check;
  endfunction

  function automatic bit [7:0] ecc_i_check(bit [65:0] data);
    bit [7:0] check = 0;
    ecc_build_columns();
    for (int i = 0; i < 66; i++) if (data[i]) check ^= ecc_i_columns[i];
    return check;
  endfunction

  function automatic bit [38:0] ecc_d_encode(bit [31:0] data);
    return {ecc_d_check(data), data};
  endfunction

  // lane pair codeword: {check, v1, op1, v0, op0}
  function automatic bit [73:0] ecc_i_encode(bit [31:0] op0, bit [31:0] op1);
    bit [65:0] data = {op1 != NOP, op1, op0 != NOP, op0};
    return {ecc_i_check(data), data};
  endfunction

  // 0 no error, 1 correctable, 2 uncorrectable
  function automatic int ecc_d_kind(bit [38:0] word);
    bit [6:0] syndrome = word[38:32] ^ ecc_d_check(word[31:0]);
    if (syndrome == 0) return 0;
    if ($countones(syndrome) == 1) return 1;
    for (int i = 0; i < 32; i++) if (syndrome == ecc_d_columns[i]) return 1;
    return 2;
  endfunction

  function automatic int ecc_i_kind(bit [73:0] word);
    bit [7:0] syndrome = word[73:66] ^ ecc_i_check(word[65:0]);
    if (syndrome == 0) return 0;
    if ($countones(syndrome) == 1) return 1;
    for (int i = 0; i < 66; i++) if (syndrome == ecc_i_columns[i]) return 1;
    return 2;
  endfunction

  function automatic int flip_kind(int ones);
    return (ones == 0) ? 0 : (ones == 1) ? 1 : 2;
  endfunction

  class dkd_iss;

    bit [31:0] itcm[ITCM_WORDS];
    bit itcm_loaded[ITCM_WORDS];
    bit [3:0] itcm_valid[ITCM_WORDS];
    bit [31:0] dtcm[DTCM_WORDS];
    bit [3:0] dtcm_valid[DTCM_WORDS];
    // code in the cacheable region, by word address
    bit [31:0] cached_code[bit [29:0]];

    // architectural state per context
    bit [31:0] x[NCTX][32];
    bit [39:0] acc[NCTX][4];
    bit [31:0] pc[NCTX];
    bit [1:0] priv[NCTX];
    int state[NCTX];
    bit [31:0] mstatus[NCTX];
    bit [31:0] mie[NCTX];
    bit [31:0] mtvec[NCTX];
    bit [31:0] mscratch[NCTX];
    bit [31:0] mepc[NCTX];
    bit [31:0] mcause[NCTX];
    bit [31:0] mtval[NCTX];
    bit [63:0] minstret[NCTX];
    bit [3:0] prio[NCTX];
    bit [7:0] level[NCTX];
    bit level_known[NCTX];
    bit resv_valid[NCTX];
    bit [31:0] resv_addr[NCTX];
    bit resv_maybe[NCTX];
    longint resv_cleared[NCTX];
    bit [1:0] primary;

    // memory protection
    bit [31:0] mpuaddr[NCTX][MPU_REGIONS];
    bit [31:0] mpucfg[NCTX][MPU_REGIONS];
    longint mpu_faults[NCTX];
    longint mpu_faults_buffered[NCTX];

    // cacheable data, zero where never written, as the bus memory model behind it
    bit [31:0] cmem[bit [29:0]];

    // debug
    bit [1:0] dbg_cfg[NCTX];
    bit [15:0] dbg_sel[NCTX];
    bit [31:0] bp_addr[4];
    bit [3:0] bp_mask[4];
    bit [31:0] wp_addr[2];
    bit [31:0] wp_ctrl[2];
    bit [31:0] dbg_mem_addr;
    bit halt_request[NCTX];
    int halt_late[NCTX];
    longint halt_at[NCTX];
    bit halt_by_store[NCTX];
    longint apb_halt_cycle[NCTX];
    bit sys_store_commit;
    bit stepping[NCTX];
    int step_events[NCTX];
    int bp_skip[NCTX];
    bit [5:0] halt_cause[NCTX];
    bit halt_unseen[NCTX];
    longint halts[NCTX];
    longint halt_late_at[NCTX];
    longint halt_edge_at[NCTX];
    bit halt_late_packet[NCTX];
    longint div_done_at[NCTX];
    longint status_bounded;

    // committed stores that have not drained, and recent writes of the d-tcm
    // and the cacheable region. The testbench drains them in the design's
    // order, and without it a store drains when its packet commits
    bit drain_on_commit = 1;
    store_entry_t sb[NCTX][$];
    shared_write_t shared_writes[$];

    // system register mirror
    bit [31:0] intc_cfg[64];
    bit [3:0] thresh[NCTX];
    bit [3:0] buserr;
    bit [31:0] buserr_addr;
    bit [33:0] buserr_log[$];
    bit cnt_enable;

    // interrupt source history for the entry legality check
    bit [63:0] irq_prev;
    int irq_edges[64];
    longint irq_last_high[64];
    longint now;

    // interrupt entries timed against the secondary bound
    longint irq_due[NCTX];
    int irq_due_source[NCTX];
    longint irq_steady_from[NCTX];
    longint irq_config_at;
    longint irqs_bounded;
    string irq_late;

    // traffic and late results
    err_window_t err_windows[$];
    dev_read_t dev_reads[$];
    dev_store_t dev_stores[NCTX][$];
    longint dev_store_count[NCTX];
    div_result_t div_queue[NCTX][$];

    // thread scheduler. A context started by the host has an identifier the
    // model does not know
    bit [7:0] tid[NCTX];
    bit tid_known[NCTX];
    bit [7:0] last_tid;
    bit [7:0] join_target[NCTX];
    thread_t ready[$];
    longint sched_cond_cycle;
    bit join_seen[NCTX];
    longint wfi_from[NCTX];
    bit [1:0] primary_before;
    longint primary_from;
    longint sched_final;
    longint sched_first[NCTX];
    longint sched_due[NCTX];
    bit sched_unsure[NCTX];
    longint sched_blur_until;
    longint scheds_timed;
    longint halts_timed;
    string late_err;
    longint creates;
    longint exits;
    longint joins_slept;

    // without a bus model the device region is plain memory held here
    bit standalone = 0;
    bit [7:0] device_bytes[bit [31:0]];

    // operands of the last packet, for failure reports
    bit [31:0] last_op[4];
    bit [31:0] last_rs1[4];
    bit [31:0] last_rs2[4];

    // statistics
    longint retired[NCTX];
    longint traps[NCTX];
    longint irqs[NCTX];
    longint free_values;
    longint older_views;
    longint empty_skipped;

    // tcm error checking. A flip mask holds the codeword bits that differ from
    // the valid codeword of the model's data, by d-tcm word and i-tcm lane pair
    bit [1:0] ecc_on;
    bit [1:0] ecc_unknown;
    bit [3:0] ecc_must;
    bit [3:0] ecc_may;
    bit [5:0] ecc_inject;
    longint ecc_count_base[2];
    longint ecc_count_min[2];
    bit ecc_count_open[2];
    bit ecc_addr_seen[2][bit [31:0]];
    bit ecc_reported[2];
    int touch_ctx = -1;
    bit touched_d[bit [14:0]];
    bit touched_i[bit [12:0]];
    bit ecc_double_since[2][bit [31:0]];
    longint ecc_walk_start[2];
    bit [38:0] d_flip[bit [14:0]];
    bit [73:0] i_flip[bit [12:0]];
    bit d_scrub_maybe[bit [14:0]];
    bit i_scrub_maybe[bit [12:0]];
    longint d_cleared_at[bit [14:0]];
    int d_cleared_kind[bit [14:0]];
    longint ecc_reports;
    longint ecc_faults;
    longint ecc_drops;

    function new();
      foreach (itcm[i]) begin
        itcm[i] = 32'h0;
        itcm_loaded[i] = 0;
        itcm_valid[i] = 4'h0;
      end
      foreach (dtcm[i]) dtcm[i] = 32'h0;
      forget_dtcm();
      reset(1'b1, 32'h0);
    endfunction

    // reset leaves both tcms alone
    function void reset(bit boot_run, bit [31:0] boot_addr);
      for (int c = 0; c < NCTX; c++) begin
        foreach (x[c][r]) x[c][r] = 32'h0;
        foreach (acc[c][a]) acc[c][a] = 40'h0;
        pc[c] = (c == 0) ? boot_addr : 32'h0;
        priv[c] = PRIV_M;
        state[c] = (c == 0) ? (boot_run ? ST_RUN : ST_HALT) : ST_FREE;
        tid[c] = (c == 0) ? 8'd1 : 8'd0;
        tid_known[c] = 1;
        join_target[c] = 0;
        mstatus[c] = 0;
        mie[c] = 0;
        mtvec[c] = 0;
        mscratch[c] = 0;
        mepc[c] = 0;
        mcause[c] = 0;
        mtval[c] = 0;
        minstret[c] = 0;
        prio[c] = 0;
        level[c] = 0;
        level_known[c] = 1;
        resv_valid[c] = 0;
        resv_addr[c] = 0;
        resv_maybe[c] = 0;
        resv_cleared[c] = -1000;
        sb[c].delete();
        thresh[c] = 0;
        dev_stores[c].delete();
        dev_store_count[c] = 0;
        div_queue[c].delete();
        retired[c] = 0;
        traps[c] = 0;
        irqs[c] = 0;
      end
      primary = 0;
      ecc_reset();
      mpu_reset();
      debug_reset(boot_run);
      foreach (intc_cfg[n]) intc_cfg[n] = 0;
      buserr = 0;
      buserr_addr = 0;
      buserr_log.delete();
      cnt_enable = 1;
      irq_prev = 0;
      foreach (irq_edges[n]) irq_edges[n] = 0;
      foreach (irq_last_high[n]) irq_last_high[n] = -1000;
      foreach (irq_due[c]) begin
        irq_due[c] = -1;
        irq_due_source[c] = 0;
        irq_steady_from[c] = 0;
      end
      irq_config_at = 0;
      irqs_bounded = 0;
      irq_late = "";
      dev_reads.delete();
      shared_writes.delete();
      ready.delete();
      last_tid = 1;
      sched_cond_cycle = -1000;
      foreach (join_seen[c]) begin
        join_seen[c] = 0;
        wfi_from[c] = 0;
        sched_first[c] = -1;
        sched_due[c] = -1;
        sched_unsure[c] = 0;
      end
      primary_before = 0;
      primary_from = 0;
      sched_final = -1;
      sched_blur_until = 0;
      scheds_timed = 0;
      halts_timed = 0;
      status_bounded = 0;
      late_err = "";
      sys_store_commit = 0;
      creates = 0;
      exits = 0;
      joins_slept = 0;
      free_values = 0;
      older_views = 0;
      empty_skipped = 0;
    endfunction

    // bytes of the d-tcm whose content the model knows
    function void forget_dtcm();
      foreach (dtcm_valid[i]) dtcm_valid[i] = 4'h0;
    endfunction

    // memory image
    function void write_word(bit [31:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      case (region_of(addr))
        REGION_ITCM: begin
          itcm[addr[15:2]] = strobe_merge(itcm[addr[15:2]], data, strb);
          itcm_valid[addr[15:2]] |= strb;
          itcm_loaded[addr[15:2]] = (itcm_valid[addr[15:2]] == 4'hF);
        end
        REGION_DTCM: begin
          dtcm[addr[16:2]] = strobe_merge(dtcm[addr[16:2]], data, strb);
          dtcm_valid[addr[16:2]] |= strb;
        end
        default:
        if (addr >= CACHE_BASE)
          cached_code[addr[31:2]] = strobe_merge(cached_code.exists(addr[31:2]) ? cached_code[addr[31:2]] : 0, data, strb);
      endcase
    endfunction

    // a fetch from the cacheable region sees memory, the i-cache being invisible,
    // and faults when an error window touches the packet's 64-byte line
    function bit fetch_ok(bit [31:0] addr);
      bit [31:0] line = {addr[31:6], 6'd0};
      if (addr < ITCM_BASE + ITCM_SIZE) return 1;
      if (addr < CACHE_BASE) return 0;
      foreach (err_windows[i])
        if (err_windows[i].dirs[0] && err_windows[i].lo <= line + 63 && err_windows[i].hi >= line) return 0;
      return 1;
    endfunction

    // a d-cache refill of the line fails when an error window touches it
    function bit cache_line_err(bit [31:0] addr);
      bit [31:0] line = {addr[31:6], 6'd0};
      foreach (err_windows[i])
        if (err_windows[i].dirs[0] && err_windows[i].lo <= line + 63 && err_windows[i].hi >= line) return 1;
      return 0;
    endfunction

    function bit [31:0] fetch_word(bit [31:0] addr);
      if (addr < ITCM_BASE + ITCM_SIZE) return i_seen(addr[15:2]);
      return cached_code.exists(addr[31:2]) ? cached_code[addr[31:2]] : 32'h0;
    endfunction

    function bit [31:0] read_word(bit [31:0] addr);
      case (region_of(addr))
        REGION_ITCM: return itcm[addr[15:2]];
        REGION_DTCM: return dtcm[addr[16:2]];
        default: return 32'h0;
      endcase
    endfunction

    // a dma write lands in the tcm and clears every reservation on its granule
    function void dma_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
      if (strb == 0) return;
      write_word(addr, data, strb);
      for (int c = 0; c < NCTX; c++)
        if (resv_valid[c] && resv_addr[c][31:4] == addr[31:4]) resv_valid[c] = 0;
    endfunction

    // a word of the d-tcm or the cacheable region as every context sees it
    function bit [31:0] shared_word(bit [29:0] word);
      if (region_of({word, 2'b00}) == REGION_DTCM) return dtcm[word[14:0]];
      return cache_word({word, 2'b00});
    endfunction

    // a core write into the shared image, a drain or a successful sc.w
    function void shared_store(int c, bit [31:0] addr, bit [3:0] strb, bit [31:0] lanes, longint cycle);
      shared_write_t w;
      if (!drain_on_commit) begin
        w.cycle = cycle;
        w.ctx = c;
        w.word = addr[31:2];
        w.old_word = shared_word(addr[31:2]);
        shared_writes.push_back(w);
        while (shared_writes[0].cycle < cycle - 64) void'(shared_writes.pop_front());
      end
      if (region_of(addr) == REGION_DTCM) begin
        dtcm[addr[16:2]] = strobe_merge(dtcm[addr[16:2]], lanes, strb);
        dtcm_valid[addr[16:2]] |= strb;
        d_written(addr[16:2], cycle);
      end else cmem[addr[31:2]] = strobe_merge(cache_word(addr), lanes, strb);
      for (int o = 0; o < NCTX; o++)
        if (o != c && resv_valid[o] && resv_addr[o][31:4] == addr[31:4]) begin
          resv_valid[o] = 0;
          resv_cleared[o] = cycle;
        end
    endfunction

    // the oldest committed store of context c has left its buffer
    function string drain(int c, longint cycle);
      store_entry_t e;
      if (sb[c].size() == 0) return $sformatf("context %0d drained a store while the model holds none committed", c);
      e = sb[c].pop_front();
      if (region_of(e.addr) == REGION_SYS && e.addr[15:10] == 6'b001000 && e.addr[7:0] == 8'h00 && e.strb[0] &&
          e.lanes[0] && halt_request[e.addr[9:8]] && halt_by_store[e.addr[9:8]] && halt_at[e.addr[9:8]] < 0)
        halt_at[e.addr[9:8]] = cycle;
      if (e.shared && region_of(e.addr) == REGION_DTCM && e.strb != 4'hF && d_partial(e.addr[16:2])) begin
        // uncorrectable read of a partial drain: the store is dropped and reported
        ecc_drops++;
        buserr[c] = 1;
        buserr_addr = e.addr;
        buserr_log.push_back({2'(c), e.addr});
        return "";
      end
      if (e.shared) shared_store(c, e.addr, e.strb, e.lanes, cycle);
      return "";
    endfunction

    // a shared word as context c sees it, its own buffered stores over a shared value
    function bit [31:0] own_view(int c, bit [29:0] word, bit [31:0] shared);
      bit [31:0] v = shared;
      foreach (sb[c][i])
        if (sb[c][i].shared && sb[c][i].addr[31:2] == word) v = strobe_merge(v, sb[c][i].lanes, sb[c][i].strb);
      return v;
    endfunction

    function bit [3:0] own_known(int c, bit [29:0] word);
      bit [3:0] known = dtcm_valid[word[14:0]];
      foreach (sb[c][i]) if (sb[c][i].shared && sb[c][i].addr[31:2] == word) known |= sb[c][i].strb;
      return known;
    endfunction

    // every value a load of context c retiring now can have read, newest first
    function void shared_views(int c, bit [29:0] word, ref bit [31:0] views[$]);
      views.delete();
      if (region_of({word, 2'b00}) == REGION_DTCM && !ecc_on[0] && d_flip.exists(word[14:0])) begin
        views.push_back(own_view(c, word, d_seen(word[14:0])));
        if (d_scrub_maybe.exists(word[14:0])) views.push_back(own_view(c, word, shared_word(word)));
      end
      views.push_back(own_view(c, word, shared_word(word)));
      for (int i = shared_writes.size() - 1; i >= 0 && shared_writes[i].cycle >= now - DRAIN_WINDOW; i--)
        if (shared_writes[i].word == word && shared_writes[i].ctx != c)
          views.push_back(own_view(c, word, shared_writes[i].old_word));
    endfunction

    function bit granule_written(int c, bit [31:0] addr, longint since);
      for (int i = shared_writes.size() - 1; i >= 0 && shared_writes[i].cycle >= since; i--)
        if (shared_writes[i].ctx != c && shared_writes[i].word[29:2] == addr[31:4]) return 1;
      return 0;
    endfunction

    // a d-tcm or cacheable load of context c, taking an older view only when the design returned it
    function bit [31:0] shared_load(int c, retire_t obs, bit [4:0] rd, bit [31:0] addr, bit [2:0] f3, inout string err);
      bit [31:0] views[$];
      bit [3:0] mask = load_mask(addr[1:0], f3);
      shared_views(c, addr[31:2], views);
      if (region_of(addr) == REGION_DTCM && (own_known(c, addr[31:2]) & mask) != mask)
        err = $sformatf("load of D-TCM bytes at %08x that were never written", addr);
      if (obs.we[3] && obs.rd[3] == rd)
        foreach (views[i])
          if (load_extend(views[i], addr[1:0], f3) == obs.wdata[3]) begin
            if (i != 0) older_views++;
            return obs.wdata[3];
          end
      return load_extend(views[0], addr[1:0], f3);
    endfunction

    // dirs bit 0 for reads, bit 1 for writes
    function void add_err_window(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp, bit [1:0] dirs = 2'b11);
      err_window_t w;
      w.lo = lo;
      w.hi = hi;
      w.resp = resp;
      w.dirs = dirs;
      err_windows.push_back(w);
    endfunction

    function bit [1:0] dev_resp(bit [31:0] addr, bit write = 0);
      foreach (err_windows[i])
        if (err_windows[i].dirs[write] && addr >= err_windows[i].lo && addr <= err_windows[i].hi)
          return err_windows[i].resp;
      return 2'b00;
    endfunction

    // a d-cache write-back answered with an error, charged to context c
    function void writeback_error(int c, bit [31:0] addr);
      buserr[c] = 1;
      buserr_addr = {addr[31:6], 6'd0};
      buserr_log.push_back({2'(c), addr[31:6], 6'd0});
    endfunction

    // debug and host side effects
    function void set_pc(int c, bit [31:0] value);
      irq_touch(c);
      pc[c] = {value[31:4], 4'h0};
      resv_valid[c] = 0;
    endfunction

    function void halt(int c);
      if (state[c] == ST_FREE) tid_known[c] = 0;
      state[c] = ST_HALT;
    endfunction

    function void resume(int c);
      state[c] = ST_RUN;
      settle(c);
    endfunction

    function void sys_write(bit [15:0] offset, bit [31:0] data, bit [3:0] strb);
      bit [15:0] w = {offset[15:2], 2'b00};
      bit [31:0] v;
      if (w == 16'h0004 || (w >= 16'h1000 && w <= 16'h111C)) irq_config_changed();
      if (w == 16'h0004) begin
        if (strb[0]) begin
          sched_blur(0);
          primary_before = primary;
          primary_from = now;
          primary = data[1:0];
        end
      end else if (w == 16'h0008) begin
        if (strb[0]) buserr = buserr & ~data[3:0];
      end else if (w == 16'h0100) begin
        if (strb[0]) cnt_enable = data[0];
      end else if (w >= 16'h0200 && w <= 16'h021C) begin
        ecc_sys_write(w, data, strb);
      end else if (w >= 16'h1000 && w <= 16'h10FC) begin
        v = strobe_merge(intc_cfg[w[7:2]], data, strb);
        intc_cfg[w[7:2]] = v & INTC_CFG_MASK;
      end else if (w == 16'h1100 || w == 16'h1104) begin
        v = strobe_merge(32'h0, data, strb);
        for (int n = 0; n < 32; n++)
          if (v[n]) irq_edges[(w == 16'h1104 ? 32 : 0)+n] = 0;
      end else if (w >= 16'h1110 && w <= 16'h111C) begin
        if (strb[0]) thresh[w[3:2]] = data[3:0];
      end else if (w >= 16'h2000 && w < 16'h2400 && w[7:0] == 8'h00) begin
        if (strb[0] && data[0]) request_halt(int'(w[9:8]));
        if (strb[0] && data[1]) request_resume(int'(w[9:8]));
        if (strb[0] && data[2]) request_step(int'(w[9:8]));
      end else if (w >= 16'h2000 && w < 16'h2400 && w[7:0] == 8'h08) begin
        if (is_halted(int'(w[9:8]))) set_pc(int'(w[9:8]), strobe_merge(pc[w[9:8]], data, strb));
      end else if (w >= 16'h2000) begin
        debug_reg_write(w, data, strb);
      end
    endfunction

    // value of a system register, or free = 1 when it depends on timing
    function bit [31:0] sys_read(int c, bit [15:0] offset, output bit free);
      bit [15:0] w = {offset[15:2], 2'b00};
      bit [31:0] states;
      free = 0;
      case (w)
        16'h0000: return SYS_ID_VALUE;
        16'h0004: return {30'd0, primary};
        16'h0008: return {28'd0, buserr};
        16'h000C: return buserr_addr;
        16'h0010: begin
          // other contexts change state on their own time unless they were never started
          for (int o = 0; o < NCTX; o++) if (o != c && state[o] != ST_FREE) free = 1;
          states = 0;
          for (int o = 0; o < NCTX; o++) states[4*o+:3] = 3'((o == c) ? ST_RUN : state[o]);
          return states;
        end
        16'h0014: begin
          for (int o = 0; o < NCTX; o++) if (o != c && state[o] != ST_FREE) free = 1;
          return ready.size();
        end
        16'h0018: begin
          for (int o = 0; o < NCTX; o++) begin
            if (o != c && state[o] != ST_FREE) free = 1;
            if (!tid_known[o]) free = 1;
          end
          return {tid[3], tid[2], tid[1], tid[0]};
        end
        16'h0100: return {31'd0, cnt_enable};
        default: ;
      endcase
      if (w >= 16'h0200 && w <= 16'h021C) return ecc_sys_read(w, free);
      if (w >= 16'h1000 && w <= 16'h10FC) return intc_cfg[w[7:2]];
      if (w >= 16'h1110 && w <= 16'h111C) return {28'd0, thresh[w[3:2]]};
      if (w >= 16'h2000 && w < 16'h2400) return debug_ctx_read(w, free);
      if ((w >= 16'h2400 && w < 16'h2430) || w == 16'h2440) return debug_reg_value(w);
      free = 1;
      return 32'h0;
    endfunction

    function void sample_irq(bit [63:0] src, longint cycle);
      now = cycle;
      irq_overdue(cycle);
      for (int n = 0; n < 64; n++) begin
        if (src[n] && !irq_prev[n]) begin
          irq_edges[n]++;
          irq_arm(n, cycle);
        end
        if (src[n]) irq_last_high[n] = cycle;
      end
      irq_prev = src;
      if (sched_condition()) sched_cond_cycle = cycle;
      sched_advance(cycle);
    endfunction

    // csr access rules
    function bit csr_exists(bit [11:0] n);
      case (n)
        CSR_MSTATUS, CSR_MISA, CSR_MIE, CSR_MTVEC, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP,
        CSR_MCYCLE, CSR_MINSTRET, CSR_MCYCLEH, CSR_MINSTRETH, CSR_CYCLE, CSR_INSTRET, CSR_CYCLEH,
        CSR_INSTRETH, CSR_MHARTID, CSR_PRIO, CSR_PRIMARY, CSR_LEVEL, CSR_TID:
        return 1;
        default: return mpu_csr(n);
      endcase
    endfunction

    function bit csr_read_only(bit [11:0] n);
      case (n)
        CSR_MISA, CSR_MIP, CSR_CYCLE, CSR_INSTRET, CSR_CYCLEH, CSR_INSTRETH, CSR_MHARTID, CSR_TID: return 1;
        default: return 0;
      endcase
    endfunction

    function bit csr_user(bit [11:0] n);
      return n == CSR_CYCLE || n == CSR_INSTRET || n == CSR_CYCLEH || n == CSR_INSTRETH;
    endfunction

    function bit [31:0] csr_read(int c, bit [11:0] n, output bit free);
      free = 0;
      case (n)
        CSR_MSTATUS: return mstatus[c] & MSTATUS_MASK;
        CSR_MISA: return MISA_VALUE;
        CSR_MIE: return mie[c] & MIE_MASK;
        CSR_MTVEC: return mtvec[c];
        CSR_MSCRATCH: return mscratch[c];
        CSR_MEPC: return mepc[c];
        CSR_MCAUSE: return mcause[c];
        CSR_MTVAL: return mtval[c];
        CSR_MINSTRET, CSR_INSTRET: return minstret[c][31:0];
        CSR_MINSTRETH, CSR_INSTRETH: return minstret[c][63:32];
        CSR_MHARTID: return c;
        CSR_PRIO: return {28'd0, prio[c]};
        CSR_PRIMARY: return {30'd0, primary};
        CSR_LEVEL: begin
          free = !level_known[c];
          return {24'd0, level[c]};
        end
        CSR_TID: begin
          free = !tid_known[c];
          return {24'd0, tid[c]};
        end
        default: begin
          if (mpu_csr(n)) return mpu_csr_read(c, n);
          // mip and the cycle counters follow the clock, not the program
          free = 1;
          return 32'h0;
        end
      endcase
    endfunction

    function void csr_write(int c, bit [11:0] n, bit [31:0] v);
      irq_touch(c);
      if (n == CSR_PRIMARY) irq_config_changed();
      case (n)
        CSR_MSTATUS: mstatus[c] = v & MSTATUS_MASK;
        CSR_MIE: mie[c] = v & MIE_MASK;
        CSR_MTVEC: mtvec[c] = {v[31:4], 2'b00, (v[1:0] == 2'b01) ? 2'b01 : 2'b00};
        CSR_MSCRATCH: mscratch[c] = v;
        CSR_MEPC: mepc[c] = {v[31:4], 4'h0};
        CSR_MCAUSE: mcause[c] = v;
        CSR_MTVAL: mtval[c] = v;
        CSR_MINSTRET: minstret[c][31:0] = v;
        CSR_MINSTRETH: minstret[c][63:32] = v;
        CSR_PRIO: prio[c] = v[3:0];
        CSR_PRIMARY: begin
          primary_before = primary;
          primary_from = now + 1;
          primary = v[1:0];
        end
        CSR_LEVEL: begin
          level[c] = v[7:0];
          level_known[c] = 1;
        end
        default: if (mpu_csr(n)) mpu_csr_write(c, n, v);
      endcase
    endfunction

    // legality of one operation at position k, and whether it writes rd
    function bit op_legal(int c, bit [31:0] op, int k, output bit writes);
      bit [6:0] opcode = op[6:0];
      bit [2:0] f3 = op[14:12];
      bit [6:0] f7 = op[31:25];
      bit [4:0] rd = op[11:7];
      bit [4:0] rs1 = op[19:15];
      bit [4:0] rs2 = op[24:20];
      bit alu = (k == 0 || k == 1);
      bit macpos = (k == 2);
      bit lspos = (k == 3);
      bit [11:0] csr;
      writes = 0;
      case (opcode)
        7'h33: begin
          writes = 1;
          if (f7 == 7'h01) return macpos;
          if (f7 == 7'h00) return alu;
          if (f7 == 7'h20) return alu && (f3 == 3'b000 || f3 == 3'b101);
          return 0;
        end
        7'h13: begin
          writes = 1;
          if (f3 == 3'b001) return alu && f7 == 7'h00;
          if (f3 == 3'b101) return alu && (f7 == 7'h00 || f7 == 7'h20);
          return alu;
        end
        7'h37, 7'h17: begin
          writes = 1;
          return alu;
        end
        7'h0B: begin
          writes = 1;
          if (f7 != 0) return 0;
          if ((f3 == 3'b110 || f3 == 3'b111) && rs2 != 0) return 0;
          return alu;
        end
        7'h2B: begin
          writes = 1;
          if (f3 != 3'b100 && f3 != 3'b101) return 0;
          if (op[31:25] != 0) return 0;
          return alu;
        end
        7'h5B: begin
          if (f7[6:4] != 0) return 0;
          case (f3)
            3'b000, 3'b001: if (rd != 0) return 0;
            3'b010: if (f7[3:2] != 0 || rd != 0 || rs1 != 0 || rs2 != 0) return 0;
            3'b011, 3'b100: if (f7[3:2] != 0 || rd != 0 || rs2 != 0) return 0;
            3'b101, 3'b110: begin
              if (f7[3:2] != 0 || rs1 != 0 || rs2 != 0) return 0;
              writes = 1;
            end
            default: begin
              if (f7[3] != 0 || rs1 != 0) return 0;
              writes = 1;
            end
          endcase
          return macpos;
        end
        7'h03: begin
          writes = 1;
          if (f3 == 3'b011 || f3 == 3'b110 || f3 == 3'b111) return 0;
          return lspos;
        end
        7'h23: return lspos && f3 <= 3'b010;
        7'h63: return lspos && f3 != 3'b010 && f3 != 3'b011;
        7'h6F: begin
          writes = 1;
          return lspos;
        end
        7'h67: begin
          writes = 1;
          return lspos && f3 == 3'b000;
        end
        7'h0F: return lspos && (f3 == 3'b000 || f3 == 3'b001);
        7'h2F: begin
          writes = 1;
          if (f3 != 3'b010) return 0;
          if (op[31:27] == 5'b00010) return lspos && rs2 == 0;
          if (op[31:27] == 5'b00011) return lspos;
          return 0;
        end
        7'h73: begin
          if (f3 == 3'b000) begin
            if (op == 32'h0000_0073 || op == 32'h0010_0073) return lspos;
            if (op == 32'h3020_0073 || op == 32'h1050_0073) return lspos && priv[c] == PRIV_M;
            return 0;
          end
          if (f3 == 3'b100) return 0;
          writes = 1;
          csr = op[31:20];
          if (!csr_exists(csr)) return 0;
          if (priv[c] == PRIV_U && !csr_user(csr)) return 0;
          if (csr_read_only(csr) && csr_writes(op)) return 0;
          return lspos;
        end
        7'h7B: begin
          case (f3)
            3'b000: begin
              writes = 1;
              return lspos && f7[6:4] == 0;
            end
            3'b001: return lspos && rd == 0 && rs2 == 0 && f7 == 0;
            3'b010: return lspos && op[31:15] == 0 && rd == 0;
            3'b011: begin
              if (rd != 0 || rs2 != 0) return 0;
              case (f7)
                7'd0, 7'd1, 7'd2: return lspos;
                7'd4, 7'd5, 7'd6, 7'd8: return lspos && rs1 == 0 && priv[c] == PRIV_M;
                default: return 0;
              endcase
            end
            default: return 0;
          endcase
        end
        default: return 0;
      endcase
    endfunction

    function bit csr_writes(bit [31:0] op);
      bit [2:0] f3 = op[14:12];
      if (f3 == 3'b001 || f3 == 3'b101) return 1;
      return op[19:15] != 0;
    endfunction

    function bit [31:0] alu_exec(bit [31:0] op, bit [31:0] a, bit [31:0] b, bit [31:0] op_pc);
      bit [6:0] opcode = op[6:0];
      bit [2:0] f3 = op[14:12];
      bit [31:0] imm_i = {{20{op[31]}}, op[31:20]};
      bit [31:0] operand;
      case (opcode)
        7'h37: return {op[31:12], 12'h0};
        7'h17: return op_pc + {op[31:12], 12'h0};
        7'h33, 7'h13: begin
          operand = (opcode == 7'h13) ? imm_i : b;
          case (f3)
            3'b000: return (opcode == 7'h33 && op[30]) ? a - operand : a + operand;
            3'b001: return a << operand[4:0];
            3'b010: return (signed'(a) < signed'(operand)) ? 32'd1 : 32'd0;
            3'b011: return (a < operand) ? 32'd1 : 32'd0;
            3'b100: return a ^ operand;
            3'b101: return op[30] ? 32'(signed'(a) >>> operand[4:0]) : a >> operand[4:0];
            3'b110: return a | operand;
            default: return a & operand;
          endcase
        end
        7'h0B: begin
          case (f3)
            3'b000: return sat32(sext32(a) + sext32(b));
            3'b001: return sat32(sext32(a) - sext32(b));
            3'b010: return half_sat(a, b, 1'b0);
            3'b011: return half_sat(a, b, 1'b1);
            3'b100: return round_shift32(a, int'(b[4:0]));
            3'b101: return sat_shift_left(a, int'(b[4:0]));
            3'b110: return sat16(sext32(a));
            default: return (a == 32'h8000_0000) ? 32'h7FFF_FFFF : (a[31] ? -a : a);
          endcase
        end
        default: return (f3 == 3'b100) ? round_shift32(a, int'(op[24:20])) : sat_shift_left(a, int'(op[24:20]));
      endcase
    endfunction

    function retire_t trap_entry(int c, retire_t r, bit [31:0] cause, bit [31:0] tval);
      r.trap = 1;
      r.cause = cause;
      r.tval = tval;
      r.we = 0;
      r.acc_we = 0;
      mepc[c] = r.pc;
      mcause[c] = cause;
      mtval[c] = tval;
      mstatus[c][7] = mstatus[c][3];
      mstatus[c][3] = 0;
      mstatus[c][12:11] = priv[c];
      priv[c] = PRIV_M;
      resv_valid[c] = 0;
      pc[c] = {mtvec[c][31:4], 4'h0};
      r.next_pc = pc[c];
      traps[c]++;
      return r;
    endfunction

    function bit take_dev_read(bit [31:0] addr, bit [2:0] size, output bit [31:0] value, output bit [1:0] resp);
      bit [127:0] lanes;
      foreach (dev_reads[i]) begin
        if (dev_reads[i].addr == addr && dev_reads[i].size == size) begin
          lanes = dev_reads[i].data >> (8 * addr[3:0]);
          value = lanes[31:0];
          resp = dev_reads[i].resp;
          dev_reads.delete(i);
          return 1;
        end
      end
      value = 0;
      resp = 0;
      return 0;
    endfunction

    // one packet of context c, with the values marked free taken from obs
    // a d-tcm load or lr.w reads its word and faults on an uncorrectable one unless
    // its store buffer gives every byte. A word whose error another writer cleared
    // within the drain window may have been read before the write
    function bit dtcm_fault(int c, retire_t obs, bit [31:0] addr, bit [3:0] mask);
      bit [14:0] w = addr[16:2];
      bit [3:0] own = 0;
      int kind = d_kind(w);
      bit recent = d_cleared_at.exists(w) && d_cleared_at[w] >= now - DRAIN_WINDOW && d_cleared_kind[w] != 0;
      foreach (sb[c][i]) if (sb[c][i].shared && sb[c][i].addr[31:2] == addr[31:2]) own |= sb[c][i].strb;
      if (c == touch_ctx) touched_d[w] = 1;
      d_read(w, own == 0 && !recent);
      if (recent && ecc_on[0]) ecc_report(0, d_addr(w), d_cleared_kind[w], 0);
      if (!ecc_on[0] || (own & mask) == mask) return 0;
      if (kind == 2) begin
        ecc_faults++;
        return 1;
      end
      if (recent && d_cleared_kind[w] == 2 && obs.trap && obs.cause == EXC_LOAD_FAULT) begin
        older_views++;
        ecc_faults++;
        return 1;
      end
      return 0;
    endfunction

    function retire_t step(int c, retire_t obs, output string err);
      retire_t r;
      bit [31:0] p;
      bit [31:0] op[4];
      bit [31:0] xs[32];
      bit writes[4];
      bit [31:0] value[4];
      bit is_div;
      bit [31:0] op3, a, b, addr, target, npc, word, csr_old, csr_new;
      bit [6:0] opc3;
      bit [2:0] f3;
      bit [31:0] imm_i, imm_s, imm_b, imm_j;
      bit trap3;
      bit [31:0] cause3, tval3;
      bit store;
      bit [31:0] store_addr, store_data;
      bit [2:0] store_size;
      bit csr_we;
      bit [11:0] csr_num;
      bit do_mret, do_wfi, do_lr, do_sc, sc_ok, sc_write;
      bit do_create, do_join, do_exit;
      bit free;
      bit [1:0] resp;
      bit [2:0] lsize;
      region_e reg_kind;
      int mac_f3, s;
      longint sum;

      err = "";
      r = '0;
      irq_touch(c);
      sched_advance(now);
      if (late_err != "") begin
        err = late_err;
        late_err = "";
      end
      for (int n = 0; n < 4096 && packet_empty(c); n++) begin
        pc[c] += 16;
        empty_skipped++;
      end
      p = pc[c];
      r.pc = p;

      if (state[c] == ST_FREE) err = {err, $sformatf("context %0d retired a packet while free", c)};
      if (state[c] == ST_JOIN)
        err = {err, $sformatf("context %0d retired a packet while asleep in a join on thread %0d", c, join_target[c])};
      err = {err, debug_retire(c, p)};

      // fetch
      if (!fetch_ok(p)) return trap_entry(c, r, EXC_INSN_FAULT, p);
      if (p < ITCM_BASE + ITCM_SIZE) begin
        if (c == touch_ctx) begin
          touched_i[p[15:3]] = 1;
          touched_i[p[15:3]+1] = 1;
        end
        i_read(p[15:3], 1);
        i_read(p[15:3] + 1, 1);
        if (ecc_on[1] && (i_kind(p[15:3]) == 2 || i_kind(p[15:3] + 1) == 2)) begin
          ecc_faults++;
          return trap_entry(c, r, EXC_INSN_FAULT, p);
        end
      end
      if (!mpu_allows(c, p, MPU_X)) return mpu_fault(c, r, EXC_INSN_FAULT, p);
      for (int k = 0; k < 4; k++) begin
        op[k] = fetch_word(p + 4 * k);
        if (p < CACHE_BASE && !itcm_loaded[int'(p[15:2])+k])
          err = $sformatf("fetch of unloaded I-TCM word at %08x", p + 4 * k);
        if (p >= CACHE_BASE && !cached_code.exists(p[31:2] + k))
          err = $sformatf("fetch of unloaded cacheable word at %08x", p + 4 * k);
      end

      if (packet_illegal(c, op, writes)) return trap_entry(c, r, EXC_ILLEGAL, 0);

      xs = x[c];
      xs[0] = 0;
      for (int k = 0; k < 4; k++) begin
        value[k] = 0;
        last_op[k] = op[k];
        last_rs1[k] = xs[op[k][19:15]];
        last_rs2[k] = xs[op[k][24:20]];
      end

      // alu positions
      for (int k = 0; k < 2; k++)
        if (op[k] != NOP) value[k] = alu_exec(op[k], xs[op[k][19:15]], xs[op[k][24:20]], p + 4 * k);

      // mac position
      is_div = 0;
      if (op[2] != NOP) begin
        a = xs[op[2][19:15]];
        b = xs[op[2][24:20]];
        if (op[2][6:0] == 7'h33) begin
          value[2] = mul_op(op[2][14:12], a, b);
          is_div = op[2][14];
        end else begin
          mac_f3 = int'(op[2][14:12]);
          r.acc = op[2][26:25];
          case (mac_f3)
            0, 1: begin
              sum = dual_product(a, b, op[2][28]);
              if (op[2][27]) sum = -sum;
              r.acc_we = 1;
              r.acc_data = (mac_f3 == 0) ? 40'(acc[c][r.acc] + 40'(sum)) : 40'(sum);
            end
            2: begin
              r.acc_we = 1;
              r.acc_data = 0;
            end
            3: begin
              r.acc_we = 1;
              r.acc_data = {{8{a[31]}}, a};
            end
            4: begin
              r.acc_we = 1;
              r.acc_data = {a[7:0], acc[c][r.acc][31:0]};
            end
            5: value[2] = acc[c][r.acc][31:0];
            6: value[2] = {{24{acc[c][r.acc][39]}}, acc[c][r.acc][39:32]};
            default: value[2] = acc_extract(acc[c][r.acc], int'(op[2][24:20]), op[2][27]);
          endcase
        end
      end

      // ls and branch position
      op3 = op[3];
      opc3 = op3[6:0];
      f3 = op3[14:12];
      a = xs[op3[19:15]];
      b = xs[op3[24:20]];
      imm_i = {{20{op3[31]}}, op3[31:20]};
      imm_s = {{20{op3[31]}}, op3[31:25], op3[11:7]};
      imm_b = {{19{op3[31]}}, op3[31], op3[7], op3[30:25], op3[11:8], 1'b0};
      imm_j = {{11{op3[31]}}, op3[31], op3[19:12], op3[20], op3[30:21], 1'b0};
      npc = p + 16;
      trap3 = 0;
      cause3 = 0;
      tval3 = 0;
      store = 0;
      store_addr = 0;
      store_data = 0;
      store_size = 0;
      csr_we = 0;
      csr_num = 0;
      csr_new = 0;
      do_mret = 0;
      do_wfi = 0;
      do_lr = 0;
      do_sc = 0;
      sc_ok = 0;
      sc_write = 0;
      do_create = 0;
      do_join = 0;
      do_exit = 0;

      if (op3 != NOP) begin
        case (opc3)
          7'h63, 7'h6F, 7'h67: begin
            if (opc3 == 7'h6F) target = p + 12 + imm_j;
            else if (opc3 == 7'h67) target = (a + imm_i) & ~32'h1;
            else target = p + 12 + imm_b;
            value[3] = p + 16;
            if (opc3 != 7'h63 || branch_taken(f3, a, b)) begin
              if (target[3:0] != 0) begin
                trap3 = 1;
                cause3 = EXC_INSN_MISALIGN;
                tval3 = target;
              end else npc = target;
            end
          end

          7'h03: begin
            addr = a + imm_i;
            lsize = {1'b0, f3[1:0]};
            reg_kind = region_of(addr);
            if ((f3[1:0] == 2'b01 && addr[0]) || (f3[1:0] == 2'b10 && addr[1:0] != 0)) begin
              trap3 = 1;
              cause3 = EXC_LOAD_MISALIGN;
              tval3 = addr;
            end else if (!mpu_allows(c, addr, MPU_R)) begin
              trap3 = 1;
              cause3 = EXC_LOAD_FAULT;
              tval3 = addr;
            end else begin
              case (reg_kind)
                REGION_DTCM: begin
                  if (dtcm_fault(c, obs, addr, load_mask(addr[1:0], f3))) begin
                    trap3 = 1;
                    cause3 = EXC_LOAD_FAULT;
                    tval3 = addr;
                  end else value[3] = shared_load(c, obs, op3[11:7], addr, f3, err);
                end
                REGION_SYS: begin
                  if (!sys_offset_mapped(addr[15:0]) || apb_only(addr[15:0])) begin
                    trap3 = 1;
                    cause3 = EXC_LOAD_FAULT;
                    tval3 = addr;
                  end else begin
                    word = sys_read(c, addr[15:0], free);
                    value[3] = load_extend(word, addr[1:0], f3);
                    if (free) r.wfree[3] = 1;
                    if (ecc_offset(addr[15:0]) && f3 == 3'b010 && obs.we[3] && obs.rd[3] == op3[11:7])
                      err = {err, ecc_read_check(addr[15:0], obs.wdata[3])};
                  end
                end
                REGION_CACHE: begin
                  if (!cache_line_err(addr))
                    value[3] = shared_load(c, obs, op3[11:7], addr, f3, err);
                  else begin
                    trap3 = 1;
                    cause3 = EXC_LOAD_FAULT;
                    tval3 = addr;
                  end
                end
                REGION_DEV: begin
                  if (standalone) begin
                    resp = dev_resp(addr);
                    for (int b = 0; b < 4; b++)
                      word[8*b+:8] = device_bytes.exists(addr + b) ? device_bytes[addr+b] : 8'h00;
                  end else if (!take_dev_read(addr, lsize, word, resp)) begin
                    err = $sformatf("device load of %08x retired with no AXI read of it", addr);
                  end
                  if (resp != 0) begin
                    trap3 = 1;
                    cause3 = EXC_LOAD_FAULT;
                    tval3 = addr;
                  end
                  value[3] = load_extend(word, 2'b00, f3);
                end
                default: begin
                  trap3 = 1;
                  cause3 = EXC_LOAD_FAULT;
                  tval3 = addr;
                end
              endcase
            end
          end

          7'h23: begin
            addr = a + imm_s;
            reg_kind = region_of(addr);
            if ((f3 == 3'b001 && addr[0]) || (f3 == 3'b010 && addr[1:0] != 0)) begin
              trap3 = 1;
              cause3 = EXC_STORE_MISALIGN;
              tval3 = addr;
            end else if (!mpu_allows(c, addr, MPU_W)) begin
              trap3 = 1;
              cause3 = EXC_STORE_FAULT;
              tval3 = addr;
            end else if (reg_kind == REGION_ITCM || reg_kind == REGION_NONE) begin
              trap3 = 1;
              cause3 = EXC_STORE_FAULT;
              tval3 = addr;
            end else begin
              store = 1;
              store_addr = addr;
              store_size = f3;
              store_data = b;
            end
          end

          7'h2F: begin
            addr = a;
            if (op3[27]) begin
              do_sc = 1;
              if (addr[1:0] != 0) begin
                trap3 = 1;
                cause3 = EXC_STORE_MISALIGN;
                tval3 = addr;
              end else if (!mpu_allows(c, addr, MPU_W) || !reservable(addr)) begin
                trap3 = 1;
                cause3 = EXC_STORE_FAULT;
                tval3 = addr;
              end else begin
                sc_ok = resv_valid[c] && resv_addr[c][31:4] == addr[31:4];
                // a write of another context close to the sc.w may have come after its check
                if (resv_addr[c][31:4] == addr[31:4] && obs.we[3] && obs.rd[3] == op3[11:7] &&
                    ((resv_valid[c] && resv_maybe[c]) || (!resv_valid[c] && resv_cleared[c] >= now - DRAIN_WINDOW)) &&
                    obs.wdata[3] <= 1) begin
                  if (sc_ok != (obs.wdata[3] == 0)) older_views++;
                  sc_ok = (obs.wdata[3] == 0);
                end
                if (region_of(addr) == REGION_CACHE && cache_line_err(addr)) sc_ok = 0;
                if (sb[c].size() != 0) err = $sformatf("SC.W retired with %0d stores of its context not drained", sb[c].size());
                value[3] = sc_ok ? 32'd0 : 32'd1;
                sc_write = sc_ok;
                store_addr = addr;
                store_data = b;
              end
            end else begin
              do_lr = 1;
              if (addr[1:0] != 0) begin
                trap3 = 1;
                cause3 = EXC_LOAD_MISALIGN;
                tval3 = addr;
              end else if (!mpu_allows(c, addr, MPU_R) || !reservable(addr) ||
                           (region_of(addr) == REGION_CACHE && cache_line_err(addr)) ||
                           (region_of(addr) == REGION_DTCM && dtcm_fault(c, obs, addr, 4'hF))) begin
                trap3 = 1;
                cause3 = EXC_LOAD_FAULT;
                tval3 = addr;
              end else value[3] = shared_load(c, obs, op3[11:7], addr, 3'b010, err);
            end
          end

          7'h0F: begin
            if (f3 == 3'b000 && sb[c].size() != 0)
              err = $sformatf("FENCE retired with %0d stores of its context not drained", sb[c].size());
          end

          7'h7B: begin
            do_create = (f3 == 3'b000);
            do_join = (f3 == 3'b001);
            do_exit = (f3 == 3'b010);
            if (do_create && a[3:0] != 0) begin
              trap3 = 1;
              cause3 = EXC_INSN_MISALIGN;
              tval3 = a;
            end
            if ((do_create || do_exit) && sb[c].size() != 0)
              err = $sformatf("%s retired with %0d stores of its context not drained", do_create ? "TCREATE" : "TEXIT",
                              sb[c].size());
            if (do_join && join_live(c, a))
              err = $sformatf("TJOIN on thread %0d retired while that thread is queued or holds a context", a);
          end

          7'h73: begin
            if (f3 == 3'b000) begin
              if (op3 == 32'h0000_0073) begin
                trap3 = 1;
                cause3 = (priv[c] == PRIV_U) ? EXC_ECALL_U : EXC_ECALL_M;
              end else if (op3 == 32'h0010_0073) begin
                trap3 = 1;
                cause3 = EXC_BREAK;

              end else if (op3 == 32'h3020_0073) begin
                do_mret = 1;
                npc = mepc[c];
              end else do_wfi = 1;
            end else begin
              csr_num = op3[31:20];
              csr_old = csr_read(c, csr_num, free);
              if (free && !standalone) begin
                r.wfree[3] = 1;
                csr_old = obs.wdata[3];
                if (csr_num == CSR_LEVEL) begin
                  level[c] = csr_old[7:0];
                  level_known[c] = 1;
                end
              end
              value[3] = csr_old;
              b = f3[2] ? {27'd0, op3[19:15]} : a;
              case (f3[1:0])
                2'b01: csr_new = b;
                2'b10: csr_new = csr_old | b;
                default: csr_new = csr_old & ~b;
              endcase
              csr_we = csr_writes(op3);
            end
          end

          default: ;
        endcase
      end

      if (!trap3 && opc3 == 7'h7B && f3 == 3'b011 && op3[31:25] <= 7'd2 && !mpu_allows(c, a, MPU_W)) begin
        trap3 = 1;
        cause3 = EXC_STORE_FAULT;
        tval3 = a;
      end

      if (trap3) return trap_entry(c, r, cause3, tval3);
      if (do_create) value[3] = {24'd0, create(c, a, b, op3[28:25])};

      // commit
      for (int k = 0; k < 4; k++) begin
        if (op[k] == NOP || !writes[k]) continue;
        if (k == 2 && is_div) begin
          div_queue[c].push_back('{pc: p, rd: op[k][11:7], data: value[k], old: xs[op[k][11:7]]});
          x[c][op[k][11:7]] = value[k];
          continue;
        end
        r.we[k] = 1;
        r.rd[k] = op[k][11:7];
        if (r.wfree[k] && !standalone) begin
          if (!(k == 3 && opc3 == 7'h73)) value[k] = obs.wdata[k];
          free_values++;
        end
        r.wdata[k] = value[k];
        x[c][op[k][11:7]] = value[k];
      end
      r.wfree = r.wfree & r.we;
      if (r.acc_we) acc[c][r.acc] = r.acc_data;

      if (store) commit_store(c, p, store_addr, store_size, store_data);
      if (sc_write) shared_store(c, store_addr, 4'hF, store_data, now);
      if (do_lr) begin
        resv_valid[c] = 1;
        resv_addr[c] = addr;
        resv_maybe[c] = granule_written(c, addr, now - DRAIN_WINDOW);
      end
      if (do_sc) resv_valid[c] = 0;

      minstret[c]++;
      if (csr_we) csr_write(c, csr_num, csr_new);
      if (do_mret) begin
        priv[c] = mstatus[c][12:11];
        mstatus[c][3] = mstatus[c][7];
        mstatus[c][7] = 1;
        mstatus[c][12:11] = PRIV_U;
        level[c][3:0] = level[c][7:4];
        resv_valid[c] = 0;
      end
      if (do_wfi) begin
        state[c] = ST_WFI;
        wfi_from[c] = now + 1;
      end

      pc[c] = npc;
      r.next_pc = npc;
      retired[c]++;


      // where an exiting context goes next is the scheduler's business
      if (do_exit) begin
        r.next_free = 1;
        exit_thread(c);
      end
      settle(c);
      return r;
    endfunction

    // a packet of four canonical nops is passed over without a retire event
    function bit packet_empty_at(bit [31:0] p);
      if (!fetch_ok(p)) return 0;
      if (p < ITCM_BASE + ITCM_SIZE && (i_kind(p[15:3]) != 0 || i_kind(p[15:3] + 1) != 0)) return 0;
      for (int k = 0; k < 4; k++) if (fetch_word(p + 4 * k) != NOP) return 0;
      return 1;
    endfunction

    function bit packet_empty(int c);
      return packet_empty_at(pc[c]);
    endfunction

    function bit packet_illegal(int c, bit [31:0] op[4], output bit writes[4]);
      bit illegal = 0;
      for (int k = 0; k < 4; k++) begin
        writes[k] = 0;
        if (op[k] != NOP && !op_legal(c, op[k], k, writes[k])) illegal = 1;
        if (op[k][11:7] == 0) writes[k] = 0;
      end
      for (int i = 0; i < 4; i++)
        for (int j = i + 1; j < 4; j++)
          if (op[i] != NOP && op[j] != NOP && writes[i] && writes[j] && op[i][11:7] == op[j][11:7]) illegal = 1;
      return illegal;
    endfunction

    // thread scheduler
    function bit tid_held(bit [7:0] t);
      foreach (ready[i]) if (ready[i].tid == t) return 1;
      for (int o = 0; o < NCTX; o++) if (state[o] != ST_FREE && tid_known[o] && tid[o] == t) return 1;
      return 0;
    endfunction

    // a join of context c on this identifier sleeps
    function bit join_live(int c, bit [31:0] id);
      if (id == 0 || id > 255) return 0;
      if (state[c] != ST_FREE && tid_known[c] && tid[c] == id[7:0]) return 0;
      return tid_held(id[7:0]);
    endfunction

    function bit [7:0] new_tid();
      bit [7:0] t = last_tid;
      for (int n = 0; n < 255; n++) begin
        t = (t == 8'd255) ? 8'd1 : t + 8'd1;
        if (!tid_held(t)) break;
      end
      last_tid = t;
      return t;
    endfunction

    function void start_thread(int c, thread_t t);
      irq_touch(c);
      state[c] = ST_RUN;
      pc[c] = t.entry;
      x[c][10] = t.arg;
      prio[c] = t.prio;
      tid[c] = t.tid;
      tid_known[c] = 1;
      priv[c] = t.priv;
      mstatus[c] = 0;
      level[c] = 0;
      level_known[c] = 1;
      resv_valid[c] = 0;
      settle(c);
    endfunction

    // identifier of the new thread, or 0 with no free context and a full queue
    function bit [7:0] create(int c, bit [31:0] entry, bit [31:0] arg, bit [3:0] base_prio);
      thread_t t;
      int target = -1;
      for (int o = NCTX - 1; o >= 0; o--) if (state[o] == ST_FREE) target = o;
      if (target < 0 && ready.size() >= READY_DEPTH) return 0;
      t.tid = new_tid();
      t.entry = entry;
      t.arg = arg;
      t.prio = base_prio;
      t.priv = priv[c];
      creates++;
      if (target >= 0) start_thread(target, t);
      else ready.push_back(t);
      return t.tid;
    endfunction

    // the context frees, its joiners wake and the queue head starts in it
    function void exit_thread(int c);
      bit [7:0] gone = tid[c];
      bit known = tid_known[c];
      int head = -1;
      thread_t t;
      div_result_t d;
      irq_touch(c);
      exits++;
      while (div_queue[c].size() != 0) begin
        d = div_queue[c].pop_back();
        x[c][d.rd] = d.old;
      end
      state[c] = ST_FREE;
      tid[c] = 0;
      tid_known[c] = 1;
      if (known)
        for (int o = 0; o < NCTX; o++)
          if (state[o] == ST_JOIN && join_target[o] == gone) begin
            state[o] = ST_RUN;
            join_seen[o] = 0;
          end
      foreach (ready[i]) if (head < 0 || ready[i].prio > ready[head].prio) head = i;
      if (head >= 0) begin
        t = ready[head];
        ready.delete(head);
        start_thread(c, t);
      end
    endfunction

    // a running context whose next packet joins a live thread is put to
    // sleep when the packet before it retires, which gives the same results
    // as sleeping once the join reaches the scheduler
    function void settle(int c);
      bit [31:0] p;
      bit [31:0] op[4];
      bit writes[4];
      bit [31:0] id;
      if (state[c] != ST_RUN) return;
      p = pc[c];
      for (int n = 0; n < 4096 && packet_empty_at(p); n++) p += 16;
      if (!fetch_ok(p)) return;
      for (int k = 0; k < 4; k++) begin
        if (p < CACHE_BASE && !itcm_loaded[int'(p[15:2])+k]) return;
        op[k] = fetch_word(p + 4 * k);
      end
      if (op[3][6:0] != 7'h7B || op[3][14:12] != 3'b001 || packet_illegal(c, op, writes)) return;
      id = x[c][op[3][19:15]];
      if (!join_live(c, id)) return;
      state[c] = ST_JOIN;
      join_target[c] = id[7:0];
      joins_slept++;
    endfunction

    // the next packet of context c holds a TJOIN
    function bit next_is_join(int c);
      bit [31:0] p = pc[c];
      bit [31:0] op3;
      for (int n = 0; n < 4096 && packet_empty_at(p); n++) p += 16;
      if (!fetch_ok(p)) return 0;
      op3 = fetch_word(p + 12);
      return op3[6:0] == 7'h7B && op3[14:12] == 3'b001;
    endfunction

    function bit sched_condition();
      if (ready.size() == 0) return 0;
      for (int o = 0; o < NCTX; o++) begin
        if (state[o] == ST_FREE) return 0;
        if (state[o] == ST_RUN && o != int'(primary)) return 0;
      end
      return 1;
    endfunction

    // the scheduler local interrupt as the design state of cycle k gives it to
    // context c. A join sleeps when the design reports it, a wfi from the
    // cycle after its commit and a primary written by a csr from the next cycle
    function int visible_state(int o, longint k);
      if (state[o] == ST_JOIN && !join_seen[o]) return ST_RUN;
      if (state[o] == ST_WFI && k < wfi_from[o]) return ST_RUN;
      return state[o];
    endfunction

    function bit sched_qualifies(int c, longint k);
      int named = int'((k < primary_from) ? primary_before : primary);
      int seen;
      if (ready.size() == 0) return 0;
      if (state[c] != ST_JOIN || !join_seen[c] || !queued(join_target[c])) return 0;
      for (int o = 0; o < NCTX; o++) begin
        seen = visible_state(o, k);
        if (seen == ST_FREE || (seen == ST_RUN && o != named)) return 0;
      end
      return 1;
    endfunction

    function bit sched_enabled(int c);
      return mie[c][16] && (mstatus[c][3] || priv[c] == PRIV_U);
    endfunction

    // halts, resumes and primary writes over apb change the condition in a
    // cycle the model does not see, so entries near them are not timed
    function void sched_blur(int c);
      if (sched_blur_until < now + SCHED_BLUR) sched_blur_until = now + SCHED_BLUR;
    endfunction

    function bit debug_active();
      for (int o = 0; o < NCTX; o++) if (halt_request[o] || halt_unseen[o] || stepping[o]) return 1;
      return now < sched_blur_until;
    endfunction

    // settle the history of every cycle before upto with the state as it is now
    function void sched_advance(longint upto);
      if (sched_final < 0) sched_final = upto;
      for (longint k = sched_final; k < upto; k++)
        for (int c = 0; c < NCTX; c++) begin
          if (k == sched_due[c] + 1 && !sched_unsure[c] && state[c] == ST_JOIN && sched_enabled(c) && !debug_active())
            late_err = {late_err, $sformatf(" context %0d was due the scheduler interrupt in cycle %0d and did not take it;",
                                            c, sched_due[c])};
          if (!sched_qualifies(c, k)) begin
            sched_first[c] = -1;
          end else if (sched_first[c] < 0) begin
            sched_first[c] = k;
            sched_due[c] = k + SCHED_IRQ_DELAY;
            sched_unsure[c] = debug_active();
          end
        end
      if (upto > sched_final) sched_final = upto;
    endfunction

    function void state_seen(int c, int seen, longint cycle);
      sched_advance(cycle);
      join_seen[c] = seen == ST_JOIN;
    endfunction

    function bit queued(bit [7:0] t);
      foreach (ready[i]) if (ready[i].tid == t) return 1;
      return 0;
    endfunction

    // an interrupt may be taken on an empty packet before it is passed over
    function int skip_empty(int c, bit [31:0] seen_pc);
      int skipped = 0;
      while (pc[c] != seen_pc && packet_empty(c) && skipped < 4096) begin
        pc[c] += 16;
        skipped++;
      end
      if (pc[c] != seen_pc) begin
        pc[c] -= 16 * skipped;
        return 0;
      end
      empty_skipped += skipped;
      return skipped;
    endfunction

    function bit branch_taken(bit [2:0] f3, bit [31:0] a, bit [31:0] b);
      case (f3)
        3'b000: return a == b;
        3'b001: return a != b;
        3'b100: return signed'(a) < signed'(b);
        3'b101: return signed'(a) >= signed'(b);
        3'b110: return a < b;
        default: return a >= b;
      endcase
    endfunction

    function void commit_store(int c, bit [31:0] pc_of, bit [31:0] addr, bit [2:0] size, bit [31:0] data);
      bit [3:0] strb;
      bit [31:0] lanes;
      bit shared;
      dev_store_t d;
      strb = (size == 0) ? 4'b0001 << addr[1:0] : (size == 1) ? 4'b0011 << addr[1:0] : 4'b1111;
      if (c == touch_ctx && region_of(addr) == REGION_DTCM) touched_d[addr[16:2]] = 1;
      lanes = data << (8 * addr[1:0]);
      shared = region_of(addr) == REGION_DTCM || (region_of(addr) == REGION_CACHE && !cache_line_err(addr));
      if (!drain_on_commit) sb[c].push_back('{pc_of, addr, strb, lanes, shared});
      case (region_of(addr))
        REGION_DTCM: if (drain_on_commit) shared_store(c, addr, strb, lanes, now);
        REGION_SYS: if (sys_offset_writable(addr[15:0])) begin
          sys_store_commit = 1;
          sys_write(addr[15:0], lanes, strb);
          sys_store_commit = 0;
        end
        REGION_CACHE: if (cache_line_err(addr)) begin
          // the drain's refill fails, so it is dropped
          buserr[c] = 1;
          buserr_addr = addr;
          buserr_log.push_back({2'(c), addr});
        end else if (drain_on_commit) shared_store(c, addr, strb, lanes, now);
        REGION_DEV: begin
          d.pc = pc_of;
          d.addr = addr;
          d.size = size;
          d.data = data;
          dev_stores[c].push_back(d);
          dev_store_count[c]++;
          if (standalone && dev_resp(addr, 1) == 0)
            for (int b = 0; b < 4; b++) if (strb[b]) device_bytes[{addr[31:2], 2'b00}+b] = lanes[8*b+:8];
          if (dev_resp(addr, 1) != 0) begin
            buserr[c] = 1;
            buserr_addr = addr;
            buserr_log.push_back({2'(c), addr});
          end
        end
        default: ;
      endcase
    endfunction

    // interrupt entry reported by the design, whose timing is its own choice
    function string take_irq(int c, retire_t o);
      string err = "";
      int code;
      int n;
      bit [3:0] source_prio;
      bit [31:0] vector;
      bit enabled;

      code = int'(o.cause[6:0]);
      if (irq_due[c] >= 0) irqs_bounded++;
      irq_touch(c);
      sched_advance(now);
      if (!o.trap || o.cause[31] != 1'b1 || o.cause[30:7] != 0)
        err = {err, $sformatf(" malformed interrupt cause %08x;", o.cause)};
      if (o.pc != pc[c]) err = {err, $sformatf(" mepc %08x, model pc %08x;", o.pc, pc[c])};
      if (o.we != 0 || o.acc_we) err = {err, " interrupt entry wrote registers;"};
      if (state[c] != ST_RUN && state[c] != ST_WFI && state[c] != ST_JOIN)
        err = {err, $sformatf(" context in state %0d took an interrupt;", state[c])};
      if (o.tval != 0) err = {err, $sformatf(" mtval %08x on interrupt, model 0;", o.tval)};
      enabled = mstatus[c][3] || priv[c] == PRIV_U;
      source_prio = level[c][3:0];

      if (code >= 16 && code < 80) begin
        n = code - 16;
        source_prio = intc_cfg[n][3:0];
        if (!mie[c][11]) err = {err, " mie.MEIE clear;"};
        if (!intc_cfg[n][5]) err = {err, $sformatf(" source %0d not enabled;", n)};
        if (int'(intc_cfg[n][9:8]) != c) err = {err, $sformatf(" source %0d routed to context %0d;", n, intc_cfg[n][9:8])};
        if (intc_cfg[n][3:0] <= thresh[c]) err = {err, $sformatf(" source %0d priority not above threshold;", n)};
        if (level_known[c] && intc_cfg[n][3:0] <= level[c][3:0])
          err = {err, $sformatf(" source %0d priority %0d not above level %0d;", n, intc_cfg[n][3:0], level[c][3:0])};
        // every entry of an edge source needs a rising edge of its own since the last clear
        if (intc_cfg[n][4]) begin
          if (irq_edges[n] == 0) err = {err, $sformatf(" edge source %0d not pending;", n)};
          else irq_edges[n]--;
        end else if (now - irq_last_high[n] > longint'(IRQ_LEVEL_WINDOW)) begin
          err = {err, $sformatf(" level source %0d low since cycle %0d;", n, irq_last_high[n])};
        end
      end else if (code == IRQ_CODE_SCHED) begin
        if (!mie[c][16]) err = {err, " mie scheduler bit clear;"};
        if (state[c] != ST_JOIN || !queued(join_target[c]))
          err = {err, " scheduler interrupt to a context not asleep in a join on a queued thread;"};
        else if (!sched_unsure[c] && !debug_active() && now != sched_due[c])
          err = {err, $sformatf(" scheduler interrupt, the last entry due from its condition was in cycle %0d;",
                                sched_due[c])};
        else if (now - sched_cond_cycle > longint'(IRQ_LEVEL_WINDOW))
          err = {err, $sformatf(" scheduler interrupt condition last held at cycle %0d;", sched_cond_cycle)};
        if (!sched_unsure[c] && !debug_active()) scheds_timed++;
      end else if (code == IRQ_CODE_BUSERR) begin
        if (!mie[c][17]) err = {err, " mie bus-error bit clear;"};
        if (!buserr[c]) err = {err, " no bus write error recorded for the context;"};
        level_known[c] = 0;
      end else begin
        err = {err, $sformatf(" interrupt code %0d cannot be raised in this release;", code)};
      end
      if (!enabled) err = {err, " interrupts disabled in M mode;"};
      err = {err, debug_irq(c)};

      vector = {mtvec[c][31:4], 4'h0};
      if (mtvec[c][1:0] == 2'b01) vector = vector + 64 * code;
      if (o.next_pc != vector) err = {err, $sformatf(" vector %08x, model %08x;", o.next_pc, vector)};

      mepc[c] = pc[c];
      mcause[c] = {1'b1, 24'd0, 7'(code)};
      mtval[c] = 0;
      mstatus[c][7] = mstatus[c][3];
      mstatus[c][3] = 0;
      mstatus[c][12:11] = priv[c];
      priv[c] = PRIV_M;
      level[c] = {level[c][3:0], source_prio};
      resv_valid[c] = 0;
      state[c] = ST_RUN;
      join_seen[c] = 0;
      pc[c] = vector;
      irqs[c]++;
      settle(c);
      return err;
    endfunction

    // a partly issued secondary packet does not hold an entry off, so an edge
    // that a secondary can take must be entered in time for its handler to
    // issue within IRQ_SECONDARY_LIMIT cycles of sampling. Only a context that
    // has retired nothing and had its interrupt state left alone for
    // IRQ_LEVEL_WINDOW cycles is timed, such as one whose packet waits for a
    // slot, because the model does not see when the design's view of a change
    // catches up
    function void irq_touch(int c);
      irq_steady_from[c] = now;
      irq_due[c] = -1;
    endfunction

    function void irq_config_changed();
      irq_config_at = now;
      foreach (irq_due[c]) irq_due[c] = -1;
    endfunction

    // first packet of the context that is not passed over
    function bit [31:0] oldest_packet(int c);
      bit [31:0] p = pc[c];
      for (int n = 0; n < 4096 && packet_empty_at(p); n++) p += 16;
      return p;
    endfunction

    // the oldest packet may wait at wb with an operation that cannot be
    // revoked for a time that depends on the bus: a device or system-register
    // load, or any SC.W, since a cacheable one cannot be flushed once it asked
    function bit boundary_may_wait(int c);
      bit [31:0] p = oldest_packet(c);
      bit [31:0] op3;
      int kind = irrevocable_kind(c, p);
      if (kind == 1 || kind == 2) return 1;
      if (!fetch_ok(p)) return 0;
      op3 = fetch_word(p + 12);
      return op3[6:0] == 7'h2F && op3[31:27] == 5'b00011;
    endfunction

    function void irq_arm(int n, longint cycle);
      int c = int'(intc_cfg[n][9:8]);
      bit [31:0] vector = {mtvec[c][31:4], 4'h0};
      if (!intc_cfg[n][4] || !intc_cfg[n][5] || intc_cfg[n][3:0] <= thresh[c]) return;
      if (!level_known[c] || intc_cfg[n][3:0] <= level[c][3:0]) return;
      if (!mie[c][11] || !(mstatus[c][3] || priv[c] == PRIV_U)) return;
      if (c == int'(primary) || (state[c] != ST_RUN && state[c] != ST_WFI)) return;
      if (halt_request[c] || halt_unseen[c] || stepping[c]) return;
      if (cycle - irq_steady_from[c] < IRQ_LEVEL_WINDOW || cycle - irq_config_at < IRQ_LEVEL_WINDOW) return;
      if (mtvec[c][1:0] == 2'b01) vector = vector + 64 * (16 + n);
      if (vector >= ITCM_BASE + ITCM_SIZE) return;
      if (boundary_may_wait(c) || irrevocable_kind(c, oldest_packet(c)) == 3) return;
      if (irq_due[c] >= 0) return;
      irq_due[c] = cycle + IRQ_SECONDARY_LIMIT;
      irq_due_source[c] = n;
    endfunction

    function void irq_overdue(longint cycle);
      for (int c = 0; c < NCTX; c++) begin
        if (irq_due[c] < 0 || cycle <= irq_due[c]) continue;
        irq_late = {irq_late, $sformatf(" context %0d has not entered the handler of source %0d sampled in cycle %0d, due by cycle %0d;",
                                        c, irq_due_source[c], irq_due[c] - IRQ_SECONDARY_LIMIT, irq_due[c])};
        irq_due[c] = -1;
      end
    endfunction

    function string check_div(int c, bit [4:0] rd, bit [31:0] data, output bit [31:0] pc_of);
      div_result_t d;
      pc_of = 0;
      if (div_queue[c].size() == 0) return $sformatf("divide write x%0d=%08x with no divide committed", rd, data);
      d = div_queue[c].pop_front();
      div_done_at[c] = now;
      pc_of = d.pc;
      if (d.rd != rd || d.data != data)
        return $sformatf("divide of packet %08x: wrote x%0d=%08x, model x%0d=%08x", d.pc, rd, data, d.rd, d.data);
      return "";
    endfunction

    function string compare(retire_t e, retire_t o);
      string s = "";
      if (e.pc != o.pc) s = {s, $sformatf(" pc %08x/%08x;", o.pc, e.pc)};
      if (e.trap != o.trap || o.irq) s = {s, $sformatf(" trap %0d/%0d;", o.trap, e.trap)};
      if (e.trap && o.trap) begin
        if (e.cause != o.cause) s = {s, $sformatf(" cause %0d/%0d;", o.cause, e.cause)};
        if (e.tval != o.tval) s = {s, $sformatf(" tval %08x/%08x;", o.tval, e.tval)};
      end
      if (!e.next_free && e.next_pc != o.next_pc) s = {s, $sformatf(" next_pc %08x/%08x;", o.next_pc, e.next_pc)};
      for (int k = 0; k < 4; k++) begin
        if (e.we[k] != o.we[k]) s = {s, $sformatf(" pos%0d we %0d/%0d;", k, o.we[k], e.we[k])};
        else if (e.we[k]) begin
          if (e.rd[k] != o.rd[k]) s = {s, $sformatf(" pos%0d rd x%0d/x%0d;", k, o.rd[k], e.rd[k])};
          if (!e.wfree[k] && e.wdata[k] != o.wdata[k])
            s = {s, $sformatf(" pos%0d x%0d=%08x/%08x (op %08x, rs1 %08x, rs2 %08x);", k, e.rd[k], o.wdata[k],
                              e.wdata[k], last_op[k], last_rs1[k], last_rs2[k])};
        end
      end
      if (e.acc_we != o.acc_we) s = {s, $sformatf(" acc_we %0d/%0d;", o.acc_we, e.acc_we)};
      else if (e.acc_we && (e.acc != o.acc || e.acc_data != o.acc_data))
        s = {s, $sformatf(" acc%0d=%010x/acc%0d=%010x;", o.acc, o.acc_data, e.acc, e.acc_data)};
      return s;
    endfunction


    // lr and sc reach the d-tcm and cacheable lines
    function bit reservable(bit [31:0] addr);
      return region_of(addr) == REGION_DTCM || region_of(addr) == REGION_CACHE;
    endfunction

    function bit [31:0] cache_word(bit [31:0] addr);
      if (cmem.exists(addr[31:2])) return cmem[addr[31:2]];
      return cached_code.exists(addr[31:2]) ? cached_code[addr[31:2]] : 32'h0;
    endfunction

    // memory protection

    function void mpu_reset();
      for (int c = 0; c < NCTX; c++) begin
        foreach (mpuaddr[c][n]) begin
          mpuaddr[c][n] = 0;
          mpucfg[c][n] = 0;
        end
        mpu_faults[c] = 0;
        mpu_faults_buffered[c] = 0;
      end
    endfunction

    function bit mpu_csr(bit [11:0] n);
      return n >= CSR_MPUADDR0 && n < CSR_MPUCFG0 + MPU_REGIONS;
    endfunction

    function bit [31:0] mpu_csr_read(int c, bit [11:0] n);
      if (n < CSR_MPUCFG0) return mpuaddr[c][n[3:0]];
      return mpucfg[c][n[3:0]];
    endfunction

    // a locked region ignores writes to both of its csrs until reset
    function void mpu_csr_write(int c, bit [11:0] n, bit [31:0] v);
      int region = int'(n[3:0]);
      if (mpucfg[c][region][MPU_L]) return;
      if (n < CSR_MPUCFG0) mpuaddr[c][region] = {v[31:5], 5'd0};
      else mpucfg[c][region] = v & MPUCFG_MASK;
    endfunction

    function bit mpu_allows(int c, bit [31:0] addr, int permission);
      bit allowed = priv[c] == PRIV_M;
      for (int n = 0; n < MPU_REGIONS; n++) begin
        if (!mpucfg[c][n][MPU_EN]) continue;
        if (priv[c] == PRIV_M && !mpucfg[c][n][MPU_L]) continue;
        if (addr[31:5] < mpuaddr[c][n][31:5] || addr[31:5] > mpucfg[c][n][31:5]) continue;
        allowed = mpucfg[c][n][permission];
        break;
      end
      if (!allowed) mpu_faults[c]++;
      if (!allowed && permission != MPU_X && sb[c].size() != 0) mpu_faults_buffered[c]++;
      return allowed;
    endfunction

    function retire_t mpu_fault(int c, retire_t r, bit [31:0] cause, bit [31:0] tval);
      return trap_entry(c, r, cause, tval);
    endfunction

    // debug

    function void debug_reset(bit boot_run);
      for (int c = 0; c < NCTX; c++) begin
        dbg_cfg[c] = 0;
        dbg_sel[c] = 0;
        halt_request[c] = 0;
        halt_late[c] = 0;
        halt_late_at[c] = -1;
        halt_edge_at[c] = -1;
        halt_late_packet[c] = 0;
        div_done_at[c] = -1;
        halt_at[c] = -1;
        halt_by_store[c] = 0;
        apb_halt_cycle[c] = -1;
        stepping[c] = 0;
        step_events[c] = 0;
        bp_skip[c] = 0;
        halt_cause[c] = 0;
        halt_unseen[c] = 0;
        halts[c] = 0;
      end
      if (!boot_run) halt_cause[0] = 6'(1 << HALT_BOOT);
      foreach (bp_addr[i]) begin
        bp_addr[i] = 0;
        bp_mask[i] = 0;
      end
      foreach (wp_addr[j]) begin
        wp_addr[j] = 0;
        wp_ctrl[j] = 0;
      end
      dbg_mem_addr = 0;
    endfunction

    function bit break_hit(int c, bit [31:0] packet);
      for (int i = 0; i < 4; i++) if (bp_mask[i][c] && bp_addr[i][31:4] == packet[31:4]) return 1;
      return 0;
    endfunction

    function bit watch_hit(int c, bit [31:0] addr, bit is_store);
      for (int j = 0; j < 2; j++)
        if (wp_ctrl[j][c] && wp_addr[j][31:2] == addr[31:2] && wp_ctrl[j][is_store ? 9 : 8]) return 1;
      return 0;
    endfunction

    // data address of the slot-3 load or store of the packet at pc, as the context would compute it now
    function bit packet_access(int c, bit [31:0] packet, output bit [31:0] addr, output bit is_store);
      bit [31:0] op3 = itcm[int'(packet[15:2])+3];
      bit [31:0] base = x[c][op3[19:15]];
      addr = 0;
      is_store = 0;
      if (op3[19:15] == 0) base = 0;
      case (op3[6:0])
        7'h03: addr = base + {{20{op3[31]}}, op3[31:20]};
        7'h23: begin
          addr = base + {{20{op3[31]}}, op3[31:25], op3[11:7]};
          is_store = 1;
        end
        7'h2F: begin
          addr = base;
          is_store = op3[27];
        end
        default: return 0;
      endcase
      return 1;
    endfunction

    // the halt that the program makes due at the context's next boundary, or -1.
    // breakpoints and watchpoints skip the first packet after a resume or a step
    function int halt_due(int c);
      bit [31:0] addr;
      bit is_store;
      bit [31:0] p = pc[c];
      if (state[c] != ST_RUN) return -1;
      if (stepping[c] && step_events[c] != 0) return HALT_STEP;
      if (p >= ITCM_BASE + ITCM_SIZE) return -1;
      if (dbg_cfg[c][0] && itcm[int'(p[15:2])+3] == 32'h0010_0073) return HALT_EBREAK;
      if (bp_skip[c] != 0) return -1;
      if (break_hit(c, p)) return HALT_BREAK;
      if (packet_access(c, p, addr, is_store) && watch_hit(c, addr, is_store)) return HALT_WATCH;
      return -1;
    endfunction

    // a halt that is due is taken before anything else the context does
    function void debug_settle(int c);
      int cause = halt_due(c);
      if (cause < 0) return;
      state[c] = ST_HALT;
      halt_cause[c] = 6'(1 << cause);
      halt_unseen[c] = 1;
      stepping[c] = 0;
    endfunction

    // DBG_DATA and DBG_MEM_DATA answer APB only, a core load of them faults
    function bit apb_only(bit [15:0] offset);
      bit [15:0] w = {offset[15:2], 2'b00};
      return (w >= 16'h2000 && w < 16'h2400 && w[7:0] == 8'h14) || w == 16'h2444;
    endfunction

    function bit is_halted(int c);
      debug_settle(c);
      return state[c] == ST_HALT;
    endfunction

    // checks on every retire event of a context, ahead of its execution
    function string debug_retire(int c, bit [31:0] packet);
      string err = "";
      debug_settle(c);
      if (state[c] == ST_HALT)
        err = {err, $sformatf(" context %0d retired a packet while halted (cause %02x%s);", c, halt_cause[c],
                              halt_unseen[c] ? ", a halt the program made due" : "")};
      bp_skip[c] = 0;
      err = {err, debug_event(c, packet, 0)};
      return err;
    endfunction

    // an interrupt due at the same boundary as a breakpoint, watchpoint or ebreak halt is taken first
    function string debug_irq(int c);
      string err = "";
      if (state[c] == ST_HALT && halt_unseen[c] && halt_cause[c] != 6'(1 << HALT_STEP)) state[c] = ST_RUN;
      if (stepping[c] && step_events[c] != 0) err = {err, " interrupt entry after the stepped packet;"};
      if (stepping[c] && !dbg_cfg[c][1]) err = {err, " interrupt taken during a step without DBG_CFG.STEPIE;"};
      if (bp_skip[c] == 1) bp_skip[c] = 2;
      return {err, debug_event(c, pc[c], 1)};
    endfunction

    // the operation of a packet that can no longer be revoked once it waits at
    // wb: 1 a device or system-register load, 2 an sc.w that writes, 3 a thread
    // operation
    function int irrevocable_kind(int c, bit [31:0] packet);
      bit [31:0] op3;
      bit [31:0] addr;
      if (!fetch_ok(packet)) return 0;
      op3 = fetch_word(packet + 12);
      addr = ((op3[19:15] == 0) ? 32'h0 : x[c][op3[19:15]]) + {{20{op3[31]}}, op3[31:20]};
      if (op3[6:0] == 7'h03 && (region_of(addr) == REGION_DEV || region_of(addr) == REGION_SYS)) return 1;
      addr = (op3[19:15] == 0) ? 32'h0 : x[c][op3[19:15]];
      if (op3[6:0] == 7'h2F && op3[27] && resv_valid[c] && resv_addr[c][31:4] == addr[31:4]) return 2;
      if (op3[6:0] == 7'h7B && op3[14:12] <= 3'b010) return 3;
      return 0;
    endfunction

    // after the halt has reached the trap logic only a packet waiting at wb
    // irrevocably completes: a device load or an sc.w at any time, a thread
    // operation in the next cycle, when the scheduler answers it. An interrupt
    // due at that boundary is taken first, in the cycle after the halt reached
    // the trap logic or up to two cycles after the packet that it let through
    function string debug_event(int c, bit [31:0] packet, bit irq);
      string err = "";
      int kind;
      if (stepping[c]) step_events[c]++;
      if (!halt_request[c] || halt_at[c] < 0 || now < halt_at[c] + HALT_REACH) return err;
      if (now == halt_at[c] + HALT_REACH) begin
        halt_edge_at[c] = now;
        return err;
      end
      kind = irq ? 0 : irrevocable_kind(c, packet);
      if (halt_late[c] == 0 && (kind == 1 || kind == 2 ||
                                ((kind == 3 || irq) && now == halt_at[c] + HALT_REACH + 1))) begin
        halt_late[c]++;
        halt_late_at[c] = now;
        halt_late_packet[c] = !irq;
        return err;
      end
      if (halt_late[c] == 1 && halt_late_packet[c] && irq && (now == halt_late_at[c] + 1 || now == halt_late_at[c] + 2)) begin
        halt_late[c]++;
        halt_late_at[c] = now;
        halt_late_packet[c] = 0;
        return err;
      end
      err = {err, $sformatf(" %s %08x %0d cycles after the halt was written in cycle %0d, the trap logic has it after %0d",
                            irq ? "interrupt entry at" : "packet", packet, now - halt_at[c], halt_at[c], HALT_REACH)};
      if (halt_late[c] == 1) err = {err, $sformatf(" and let one %s through in cycle %0d",
                                                   halt_late_packet[c] ? "packet" : "entry", halt_late_at[c])};
      halt_late[c]++;
      return {err, ";"};
    endfunction

    function void request_halt(int c);
      longint written = apb_halt_cycle[c];
      irq_touch(c);
      if (!sys_store_commit) apb_halt_cycle[c] = -1;
      sched_blur(c);
      debug_settle(c);
      if (state[c] == ST_FREE) begin
        tid_known[c] = 0;
        state[c] = ST_HALT;
        halt_cause[c] = 6'(1 << HALT_REQUEST);
        return;
      end
      if (state[c] == ST_HALT) return;
      halt_request[c] = 1;
      halt_late[c] = 0;
      halt_late_at[c] = -1;
      halt_edge_at[c] = -1;
      halt_late_packet[c] = 0;
      halt_by_store[c] = sys_store_commit;
      halt_at[c] = (!sys_store_commit && written >= now - 1) ? written : -1;
    endfunction

    // the cycle in which a halt of context c was written: the apb access
    // cycle, or the drain of a core store. Either can come first
    function void halt_written(int c, longint cycle);
      if (halt_request[c] && !halt_by_store[c] && halt_at[c] < 0) halt_at[c] = cycle;
      else apb_halt_cycle[c] = cycle;
    endfunction


    // a DBG_STATUS read in its access cycle. A requested halt of a running
    // context shows from HALT_SHOWN cycles after the write. A packet or entry
    // that it lets through, or that retires in the cycle in which the halt
    // reaches the trap logic, moves the decision past its own flush, and such
    // a halt is not timed here. Nor is one whose oldest packet
    // may wait at wb for the bus. The bound holds only for a context with no
    // divide outstanding, so a context whose committed divide had not written
    // its result at the write is left out
    function string status_seen(int c, longint cycle, bit [31:0] value);
      longint due;
      if (!halt_request[c] || halt_at[c] < 0 || state[c] != ST_RUN || boundary_may_wait(c)) return "";
      if (div_queue[c].size() != 0 || div_done_at[c] >= halt_at[c]) return "";
      due = halt_at[c] + HALT_SHOWN;
      if (halt_late_at[c] >= 0 || halt_edge_at[c] >= 0) return "";
      if (cycle < due) return "";
      if (value[6:4] == 3'(ST_HALT)) begin
        status_bounded++;
        return "";
      end
      return $sformatf(" DBG_STATUS %08x read in cycle %0d, the halt written in cycle %0d is taken by then and shows from cycle %0d;",
                       value, cycle, halt_at[c], due);
    endfunction

    // a resume of a context that the model still sees running ends a halt that
    // nobody observed, as when a program halts and resumes another context
    function void request_resume(int c);
      irq_touch(c);
      sched_blur(c);
      debug_settle(c);
      if (state[c] == ST_HALT) begin
        state[c] = ST_RUN;
        bp_skip[c] = 1;
        halt_unseen[c] = 0;
        debug_settle(c);
      end else if (state[c] == ST_RUN && halt_request[c]) begin
        halt_request[c] = 0;
        bp_skip[c] = 2;
      end
    endfunction

    function void request_step(int c);
      irq_touch(c);
      sched_blur(c);
      debug_settle(c);
      if (state[c] != ST_HALT) return;
      state[c] = ST_RUN;
      stepping[c] = 1;
      step_events[c] = 0;
      bp_skip[c] = 1;
      halt_unseen[c] = 0;
      debug_settle(c);
    endfunction

    // the testbench saw the context halted with this cause and pc
    function string halt_seen(int c, bit [31:0] cause, bit [31:0] seen_pc);
      string err = "";
      bit [31:0] addr;
      bit is_store;
      sched_blur(c);
      debug_settle(c);
      if (seen_pc != pc[c] && state[c] != ST_HALT) void'(skip_empty(c, seen_pc));
      if (seen_pc != pc[c]) err = {err, $sformatf(" DBG_PC %08x, model pc %08x;", seen_pc, pc[c])};
      if (cause[31:6] != 0 || $countones(cause[5:0]) != 1) begin
        err = {err, $sformatf(" DBG_CAUSE %08x is not one cause;", cause)};
      end else if (state[c] == ST_HALT) begin
        if (cause[5:0] != halt_cause[c] && !(cause[HALT_REQUEST] && halt_request[c]))
          err = {err, $sformatf(" DBG_CAUSE %02x, model %02x;", cause[5:0], halt_cause[c])};
      end else if (cause[HALT_REQUEST]) begin
        if (!halt_request[c]) err = {err, " halted on request with no request pending;"};
      end else if (bp_skip[c] == 2 && cause[HALT_BREAK] && break_hit(c, pc[c])) begin
      end else if (bp_skip[c] == 2 && cause[HALT_WATCH] && packet_access(c, pc[c], addr, is_store) &&
                   watch_hit(c, addr, is_store)) begin
      end else begin
        err = {err, $sformatf(" halt with cause %02x at %08x, which the model does not find due;", cause[5:0], pc[c])};
      end
      if (halt_request[c] && halt_at[c] >= 0) halts_timed++;
      state[c] = ST_HALT;
      halt_cause[c] = cause[5:0];
      halt_unseen[c] = 0;
      halt_request[c] = 0;
      stepping[c] = 0;
      halts[c]++;
      return err;
    endfunction

    // items of DBG_SEL: registers, accumulator halves and csrs
    function bit dbg_item_exists(bit [15:0] sel);
      if (sel < 16'h0028) return 1;
      if (sel >= 16'h1000 && sel < 16'h2000) return csr_exists(sel[11:0]);
      return 0;
    endfunction

    function bit [31:0] dbg_item_read(int c, bit [15:0] sel, output bit free);
      free = 0;
      if (sel < 16'h0020) return (sel == 0) ? 32'h0 : x[c][sel[4:0]];
      if (sel < 16'h0028) return sel[0] ? {24'd0, acc[c][sel[2:1]][39:32]} : acc[c][sel[2:1]][31:0];
      return csr_read(c, sel[11:0], free);
    endfunction

    function void dbg_item_write(int c, bit [15:0] sel, bit [31:0] value);
      irq_touch(c);
      if (sel < 16'h0020) begin
        if (sel != 0) x[c][sel[4:0]] = value;
      end else if (sel < 16'h0028) begin
        if (sel[0]) acc[c][sel[2:1]][39:32] = value[7:0];
        else acc[c][sel[2:1]][31:0] = value;
      end else if (!csr_read_only(sel[11:0])) csr_write(c, sel[11:0], value);
    endfunction

    function void debug_reg_write(bit [15:0] w, bit [31:0] data, bit [3:0] strb);
      int c = int'(w[9:8]);
      if (w >= 16'h2000 && w < 16'h2400) begin
        case (w[7:0])
          8'h10: dbg_sel[c] = 16'(strobe_merge({16'd0, dbg_sel[c]}, data, strb));
          8'h18: dbg_cfg[c] = 2'(strobe_merge({30'd0, dbg_cfg[c]}, data, strb));
          default: ;
        endcase
      end else if (w >= 16'h2400 && w < 16'h2420) begin
        if (w[2]) bp_mask[w[4:3]] = 4'(strobe_merge({28'd0, bp_mask[w[4:3]]}, data, strb));
        else bp_addr[w[4:3]] = strobe_merge(bp_addr[w[4:3]], data, strb) & 32'hFFFF_FFF0;
      end else if (w >= 16'h2420 && w < 16'h2430) begin
        if (w[2]) wp_ctrl[w[3]] = strobe_merge(wp_ctrl[w[3]], data, strb) & 32'h0000_030F;
        else wp_addr[w[3]] = strobe_merge(wp_addr[w[3]], data, strb) & 32'hFFFF_FFFC;
      end else if (w == 16'h2440) dbg_mem_addr = strobe_merge(dbg_mem_addr, data, strb) & 32'hFFFF_FFFC;
    endfunction

    function bit [31:0] debug_reg_value(bit [15:0] w);
      int c = int'(w[9:8]);
      if (w >= 16'h2000 && w < 16'h2400) begin
        case (w[7:0])
          8'h10: return {16'd0, dbg_sel[c]};
          8'h18: return {30'd0, dbg_cfg[c]};
          default: return 0;
        endcase
      end
      if (w >= 16'h2400 && w < 16'h2420) return w[2] ? {28'd0, bp_mask[w[4:3]]} : bp_addr[w[4:3]];
      if (w >= 16'h2420 && w < 16'h2430) return w[2] ? wp_ctrl[w[3]] : wp_addr[w[3]];
      if (w == 16'h2440) return dbg_mem_addr;
      return 0;
    endfunction

    // status, pc and cause are fixed only while a halt that the testbench saw lasts
    function bit [31:0] debug_ctx_read(bit [15:0] w, output bit free);
      int c = int'(w[9:8]);
      bit still = state[c] == ST_HALT && !halt_unseen[c];
      free = 0;
      case (w[7:0])
        8'h04: if (still) return {25'd0, 3'(ST_HALT), 3'd0, 1'b1};
        8'h08: if (still) return pc[c];
        8'h0C: if (still) return {26'd0, halt_cause[c]};
        8'h10, 8'h18: return debug_reg_value(w);
        default: ;
      endcase
      free = 1;
      return 32'h0;
    endfunction

    // debug memory words: tcm words go through the dma path, the rest over axi
    function bit debug_mem_bus(bit [31:0] addr);
      return addr >= DEV_BASE;
    endfunction

    function bit debug_mem_error(bit [31:0] addr);
      region_e kind = region_of(addr);
      if (kind == REGION_ITCM || kind == REGION_DTCM) return 0;
      if (addr >= DEV_BASE) return dev_resp(addr) != 0;
      return 1;
    endfunction


    // tcm error checking

    function void ecc_reset();
      ecc_on = 2'b11;
      ecc_must = 0;
      ecc_may = 0;
      ecc_inject = 0;
      for (int t = 0; t < 2; t++) begin
        ecc_count_base[t] = 0;
        ecc_count_min[t] = 0;
        ecc_count_open[t] = 0;
        ecc_addr_seen[t].delete();
        ecc_double_since[t].delete();
        ecc_walk_start[t] = -1;
        ecc_reported[t] = 0;
      end
      ecc_refresh();
    endfunction

    // the contents of both tcms are valid codewords again, as after the testbench's preload
    function void ecc_forget();
      ecc_unknown = 0;
      d_flip.delete();
      i_flip.delete();
      d_scrub_maybe.delete();
      i_scrub_maybe.delete();
      d_cleared_at.delete();
      d_cleared_kind.delete();
      ecc_refresh();
    endfunction

    // the kind of error the decoder finds in the codeword as stored
    function int d_kind(bit [14:0] w);
      return d_flip.exists(w) ? ecc_d_kind(ecc_d_encode(dtcm[w]) ^ d_flip[w]) : 0;
    endfunction

    function int i_kind(bit [12:0] q);
      return i_flip.exists(q) ? ecc_i_kind(ecc_i_encode(itcm[{q, 1'b0}], itcm[{q, 1'b1}]) ^ i_flip[q]) : 0;
    endfunction

    // a codeword that the testbench found in the ram, whatever it holds, taken as the
    // model's data with the difference in its check bits
    function void adopt_dtcm(bit [31:0] addr, bit [38:0] stored);
      bit [14:0] w = addr[16:2];
      dtcm[w] = stored[31:0];
      d_flip[w] = stored ^ ecc_d_encode(stored[31:0]);
      if (d_flip[w] == 0) d_flip.delete(w);
      ecc_refresh();
    endfunction

    function void adopt_itcm(bit [31:0] addr, bit [73:0] stored);
      bit [12:0] q = addr[15:3];
      itcm[{q, 1'b0}] = stored[31:0];
      itcm[{q, 1'b1}] = stored[64:33];
      i_flip[q] = stored ^ ecc_i_encode(stored[31:0], stored[64:33]);
      if (i_flip[q] == 0) i_flip.delete(q);
      ecc_refresh();
    endfunction

    // without the preload every codeword may hold anything, so any report is allowed
    // until the walk has written the tcm
    function void ecc_contents_unknown();
      ecc_unknown = 2'b11;
      ecc_refresh();
    endfunction

    function bit [31:0] d_addr(bit [14:0] w);
      return DTCM_BASE + {15'd0, w, 2'b00};
    endfunction

    function bit [31:0] i_addr(bit [12:0] q);
      return {16'd0, q, 3'b000};
    endfunction

    // a report of a kind may come from any erroneous codeword that exists, so
    // those kinds stay allowed, and a count with a correctable codeword present is open
    function void ecc_refresh();
      for (int t = 0; t < 2; t++)
        if (ecc_unknown[t]) begin
          ecc_may[2*t+:2] = 2'b11;
          ecc_count_open[t] = 1;
        end
      foreach (d_flip[w]) begin
        if (d_kind(w) == 1) begin
          ecc_may[0] = 1;
          ecc_count_open[0] = 1;
        end
        if (d_kind(w) == 2) begin
          ecc_may[1] = 1;
          ecc_double_since[0][d_addr(w)] = 1;
        end
        if (d_kind(w) != 0) ecc_addr_seen[0][d_addr(w)] = 1;
      end
      foreach (i_flip[q]) begin
        if (i_kind(q) == 1) begin
          ecc_may[2] = 1;
          ecc_count_open[1] = 1;
        end
        if (i_kind(q) == 2) begin
          ecc_may[3] = 1;
          ecc_double_since[1][i_addr(q)] = 1;
        end
        if (i_kind(q) != 0) ecc_addr_seen[1][i_addr(q)] = 1;
      end
    endfunction

    // the testbench flipped codeword bits in the ram
    function void plant_dtcm(bit [31:0] addr, bit [38:0] mask);
      bit [14:0] w = addr[16:2];
      d_flip[w] = (d_flip.exists(w) ? d_flip[w] : 39'h0) ^ mask;
      if (d_flip[w] == 0) d_flip.delete(w);
      if (d_scrub_maybe.exists(w)) d_scrub_maybe.delete(w);
      ecc_refresh();
    endfunction

    function void plant_itcm(bit [31:0] addr, bit [73:0] mask);
      bit [12:0] q = addr[15:3];
      i_flip[q] = (i_flip.exists(q) ? i_flip[q] : 74'h0) ^ mask;
      if (i_flip[q] == 0) i_flip.delete(q);
      if (i_scrub_maybe.exists(q)) i_scrub_maybe.delete(q);
      ecc_refresh();
    endfunction

    // one reader found the codeword as it is stored. certain: the read is
    // known to have happened while the codeword held its error
    function void ecc_report(int tcm, bit [31:0] addr, int kind, bit certain);
      if (!ecc_on[tcm] || kind == 0) return;
      ecc_reports++;
      ecc_addr_seen[tcm][addr] = 1;
      if (certain) ecc_reported[tcm] = 1;
      if (kind == 1) begin
        ecc_may[2*tcm] = 1;
        ecc_count_open[tcm] = 1;
        if (certain) begin
          ecc_must[2*tcm] = 1;
          ecc_count_min[tcm]++;
        end
      end else begin
        ecc_may[2*tcm+1] = 1;
        ecc_double_since[tcm][addr] = 1;
        if (certain) ecc_must[2*tcm+1] = 1;
      end
    endfunction

    // a correctable read loads the scrub register, whose write may or may not follow
    function void d_read(bit [14:0] w, bit certain);
      int kind = d_kind(w);
      ecc_report(0, d_addr(w), kind, certain && !d_scrub_maybe.exists(w));
      if (ecc_on[0] && kind == 1) d_scrub_maybe[w] = 1;
    endfunction

    function void i_read(bit [12:0] q, bit certain);
      int kind = i_kind(q);
      ecc_report(1, i_addr(q), kind, certain && !i_scrub_maybe.exists(q));
      if (ecc_on[1] && kind == 1) i_scrub_maybe[q] = 1;
    endfunction

    // d-tcm data as a reader sees it: corrected with checking on, as stored without
    function bit [31:0] d_seen(bit [14:0] w);
      if (ecc_on[0] || !d_flip.exists(w)) return dtcm[w];
      return dtcm[w] ^ d_flip[w][31:0];
    endfunction

    function bit [31:0] i_seen(bit [13:0] word);
      bit [12:0] q = word[13:1];
      if (ecc_on[1] || !i_flip.exists(q)) return itcm[word];
      return itcm[word] ^ (word[0] ? i_flip[q][64:33] : i_flip[q][31:0]);
    endfunction

    function bit ecc_take_injection(int tcm, output bit [1:0] mask);
      mask = 0;
      if (!ecc_inject[tcm]) return 0;
      mask = ecc_inject[4+tcm] ? 2'b11 : 2'b01;
      ecc_inject[tcm] = 0;
      return 1;
    endfunction

    // a write of a whole new codeword, with the injection if one is armed
    function void d_written(bit [14:0] w, longint cycle);
      bit [1:0] mask;
      if (d_flip.exists(w)) begin
        d_cleared_at[w] = cycle;
        d_cleared_kind[w] = d_kind(w);
        d_flip.delete(w);
      end
      if (d_scrub_maybe.exists(w)) d_scrub_maybe.delete(w);
      if (ecc_take_injection(0, mask)) begin
        d_flip[w] = {37'd0, mask};
        ecc_refresh();
      end
    endfunction

    function void i_written(bit [12:0] q);
      bit [1:0] mask;
      if (i_flip.exists(q)) i_flip.delete(q);
      if (i_scrub_maybe.exists(q)) i_scrub_maybe.delete(q);
      if (ecc_take_injection(1, mask)) begin
        i_flip[q] = {72'd0, mask};
        ecc_refresh();
      end
    endfunction

    // the read of a partial d-tcm write: 1 when the write is dropped. With
    // checking off the merge takes the word as stored
    function bit d_partial(bit [14:0] w);
      int kind = d_kind(w);
      d_read(w, 1);
      if (ecc_on[0] && kind == 2) return 1;
      if (!ecc_on[0] && d_flip.exists(w)) dtcm[w] ^= d_flip[w][31:0];
      return 0;
    endfunction

    function bit i_partial(bit [12:0] q);
      int kind = i_kind(q);
      i_read(q, 1);
      if (ecc_on[1] && kind == 2) return 1;
      if (!ecc_on[1] && i_flip.exists(q)) begin
        itcm[{q, 1'b0}] ^= i_flip[q][31:0];
        itcm[{q, 1'b1}] ^= i_flip[q][64:33];
      end
      return 0;
    endfunction

    // one 64-bit dma beat into a tcm, 1 when a partial write was dropped
    function bit ecc_dma_beat(bit [31:0] addr, bit [63:0] data, bit [7:0] strb);
      bit dropped = 0;
      bit [31:0] base = {addr[31:3], 3'b000};
      if (strb == 0) return 0;
      if (region_of(base) == REGION_ITCM) begin
        if (strb != 8'hFF && i_partial(base[15:3])) return 1;
        dma_write(base, data[31:0], strb[3:0]);
        dma_write(base + 4, data[63:32], strb[7:4]);
        i_written(base[15:3]);
        return 0;
      end
      for (int half = 0; half < 2; half++) begin
        bit [3:0] s = strb[4*half+:4];
        bit [31:0] a = base + 4 * half;
        if (s == 0) continue;
        if (s != 4'hF && d_partial(a[16:2])) begin
          dropped = 1;
          continue;
        end
        dma_write(a, data[32*half+:32], s);
        d_written(a[16:2], now);
      end
      return dropped;
    endfunction

    // an uncorrectable codeword under the bytes of a dma read beat
    function bit ecc_dma_read(bit [31:0] addr, bit [7:0] lanes);
      bit err = 0;
      bit [31:0] base = {addr[31:3], 3'b000};
      if (region_of(base) == REGION_ITCM) begin
        i_read(base[15:3], 1);
        return ecc_on[1] && i_kind(base[15:3]) == 2;
      end
      for (int half = 0; half < 2; half++) begin
        bit [31:0] a = base + 4 * half;
        if (lanes[4*half+:4] == 0) continue;
        d_read(a[16:2], 1);
        if (ecc_on[0] && d_kind(a[16:2]) == 2) err = 1;
      end
      return err;
    endfunction

    // debug memory accesses: 1 when the access ends with pslverr
    function bit ecc_debug_read(bit [31:0] addr);
      if (region_of(addr) == REGION_ITCM) begin
        i_read(addr[15:3], 1);
        return ecc_on[1] && i_kind(addr[15:3]) == 2;
      end
      if (region_of(addr) != REGION_DTCM) return 0;
      d_read(addr[16:2], 1);
      return ecc_on[0] && d_kind(addr[16:2]) == 2;
    endfunction

    // every i-tcm debug write is a read-modify-write of its pair
    function bit ecc_debug_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
      if (region_of(addr) == REGION_ITCM) begin
        if (i_partial(addr[15:3])) return 1;
        dma_write(addr, data, strb);
        i_written(addr[15:3]);
        return 0;
      end
      if (region_of(addr) != REGION_DTCM) return 0;
      if (strb != 4'hF && d_partial(addr[16:2])) return 1;
      dma_write(addr, data, strb);
      d_written(addr[16:2], now);
      return 0;
    endfunction

    // the walk rewrites its whole tcm
    function void ecc_walk(int tcm, longint cycle);
      ecc_walk_start[tcm] = cycle;
      ecc_unknown[tcm] = 0;
      if (tcm == 0) begin
        foreach (dtcm[w]) begin
          dtcm[w] = 0;
          dtcm_valid[w] = 4'hF;
        end
        d_flip.delete();
        d_scrub_maybe.delete();
      end else begin
        foreach (itcm[w]) begin
          itcm[w] = NOP;
          itcm_valid[w] = 4'hF;
          itcm_loaded[w] = 1;
        end
        i_flip.delete();
        i_scrub_maybe.delete();
      end
    endfunction

    // a reset in the middle of a walk leaves the rows not yet written unknown
    function void ecc_walk_cut(int tcm);
      ecc_walk_start[tcm] = -1;
      ecc_unknown[tcm] = 1;
      ecc_refresh();
      if (tcm == 0) forget_dtcm();
      else
        foreach (itcm[w]) begin
          itcm_valid[w] = 0;
          itcm_loaded[w] = 0;
        end
    endfunction

    function bit ecc_contexts_quiet();
      for (int o = 0; o < NCTX; o++) if (state[o] != ST_FREE && !is_halted(o)) return 0;
      return 1;
    endfunction

    // an apb write that must end with pslverr for a reason other than the offset
    function bit sys_write_refused(bit [15:0] offset, bit [31:0] data, bit [3:0] strb);
      bit [15:0] w = {offset[15:2], 2'b00};
      return w == 16'h021C && strb[0] && data[1:0] != 0 && !ecc_contexts_quiet();
    endfunction

    function void ecc_sys_write(bit [15:0] w, bit [31:0] data, bit [3:0] strb);
      bit [31:0] v;
      case (w)
        16'h0200: if (strb[0]) ecc_on = data[1:0];
        16'h0204: if (strb[0]) begin
          ecc_must &= ~data[3:0];
          ecc_may &= ~data[3:0];
          for (int t = 0; t < 2; t++) if (data[2*t+1]) ecc_double_since[t].delete();
          // a word read before the clear may be scrubbed before its next read
          foreach (d_flip[w]) if (d_kind(w) == 1 && data[0]) d_scrub_maybe[w] = 1;
          foreach (i_flip[q]) if (i_kind(q) == 1 && data[2]) i_scrub_maybe[q] = 1;
          ecc_refresh();
        end
        16'h0210, 16'h0214: begin
          v = strobe_merge(32'(ecc_count_base[w[2]]), data, strb);
          ecc_count_base[w[2]] = v[15:0];
          ecc_count_min[w[2]] = 0;
          ecc_count_open[w[2]] = 0;
          ecc_refresh();
        end
        16'h0218: if (strb[0]) ecc_inject = {data[5:4], 2'b00, data[1:0]};
        16'h021C:
        if (strb[0] && ecc_contexts_quiet())
          for (int t = 0; t < 2; t++)
            if (data[t] && (ecc_walk_start[t] < 0 || now >= ecc_walk_start[t] + ECC_WALK_CYCLES)) ecc_walk(t, now);
        default: ;
      endcase
    endfunction

    // value of an ecc register where the model fixes it, free = 1 where only ecc_read_check can judge it
    function bit [31:0] ecc_sys_read(bit [15:0] w, output bit free);
      free = 0;
      case (w)
        16'h0200: return {30'd0, ecc_on};
        16'h0218: return {26'd0, ecc_inject};
        default: ;
      endcase
      free = 1;
      return 0;
    endfunction

    function string ecc_read_check(bit [15:0] offset, bit [31:0] v);
      bit [15:0] w = {offset[15:2], 2'b00};
      int t = (w == 16'h020C || w == 16'h0214) ? 1 : 0;
      longint low;
      case (w)
        16'h0204: begin
          if (v[31:4] != 0 || (v[3:0] & ~ecc_may) != 0 || (ecc_must & ~v[3:0]) != 0)
            return $sformatf(" ECC_STATUS %08x, model requires bits %x and allows %x;", v, ecc_must, ecc_may);
        end
        16'h0208, 16'h020C: begin
          if (ecc_unknown[t]) return "";
          if (ecc_must[2*t+1] && ecc_double_since[t].size() == 1) begin
            foreach (ecc_double_since[t][a])
              if (v != a) return $sformatf(" %s %08x, the one uncorrectable codeword is at %08x;",
                                           t ? "ECC_ITCM_ADDR" : "ECC_DTCM_ADDR", v, a);
          end else if (!ecc_addr_seen[t].exists(v) && !(v == 0 && !ecc_reported[t]))
            return $sformatf(" %s %08x, no codeword with an error there;", t ? "ECC_ITCM_ADDR" : "ECC_DTCM_ADDR", v);
          if (ecc_must[2*t+1] && ecc_double_since[t].size() > 1 && !ecc_double_since[t].exists(v))
            return $sformatf(" %s %08x is no uncorrectable codeword while one is kept;",
                             t ? "ECC_ITCM_ADDR" : "ECC_DTCM_ADDR", v);
        end
        16'h0210, 16'h0214: begin
          low = ecc_count_base[t] + ecc_count_min[t];
          if (low > 32'hFFFF) low = 32'hFFFF;
          if (v > 32'hFFFF || v < low || (!ecc_count_open[t] && v != ecc_count_base[t]))
            return $sformatf(" %s %0d, model at least %0d%s;", t ? "ECC_ITCM_COUNT" : "ECC_DTCM_COUNT", v, low,
                             ecc_count_open[t] ? "" : " and exactly that");
        end
        16'h021C: begin
          for (int k = 0; k < 2; k++)
            if (v[k] && (ecc_walk_start[k] < 0 || now > ecc_walk_start[k] + ECC_WALK_CYCLES + 16))
              return $sformatf(" ECC_WALK %08x shows a walk of the %s that the model has not running;", v,
                               k ? "I-TCM" : "D-TCM");
          if (v[31:2] != 0) return $sformatf(" ECC_WALK %08x;", v);
        end
        default: ;
      endcase
      return "";
    endfunction

    function bit ecc_offset(bit [15:0] offset);
      return offset[15:5] == 11'h010;
    endfunction

  endclass

endpackage
