`include "dkd_defs.vh"

module dkd_lsu_ex (
    input wire clk,
    input wire rst_n,

    // ex1 request
    input wire                  ls_valid,
    input wire [`DKD_CTX_W-1:0] ls_ctx,
    input wire [`DKD_SEQ_W-1:0] ls_seq,
    input wire [ `DKD_OP_W-1:0] ls_op,
    input wire                  ls_cmo,
    input wire [          31:0] ls_base,
    input wire [          31:0] ls_imm,
    input wire [          31:0] ls_wdata,

    // protection of the ex2 access, watchpoints of the ex1 access
    output wire [             `DKD_MPU_ADDR] mpu_data_addr,
    input  wire [             `DKD_NCTX-1:0] mpu_load_fault,
    input  wire [             `DKD_NCTX-1:0] mpu_store_fault,
    input  wire [       `DKD_DBG_NWP*30-1:0] wp_addr,
    input  wire [`DKD_DBG_NWP*`DKD_NCTX-1:0] wp_mask,
    input  wire [          `DKD_DBG_NWP-1:0] wp_load,
    input  wire [          `DKD_DBG_NWP-1:0] wp_store,
    input  wire [             `DKD_NCTX-1:0] trig_skip,
    input  wire [  `DKD_NCTX*`DKD_SEQ_W-1:0] trig_skip_seq,

    // flush
    input wire [           `DKD_NCTX-1:0] fl_kill_all,
    input wire [           `DKD_NCTX-1:0] fl_kill_young,
    input wire [`DKD_NCTX*`DKD_SEQ_W-1:0] fl_seq,

    // d-tcm read and d-cache lookup of the ex1 load
    output wire [31:2] ex1_word_addr,
    output wire        ex1_lr,
    output wire        ld_valid,
    input  wire        ld_gnt,
    input  wire [31:0] ld_rdata,
    input  wire        ld_ecc_corr,
    input  wire        ld_ecc_uncorr,
    output wire        lk_valid,
    input  wire        lk_gnt,
    input  wire        lk_hit,
    input  wire [31:0] lk_rdata,

    // store buffer lookup of the ex2 load
    input wire [   `DKD_NCTX-1:0] fwd_hit,
    input wire [   `DKD_NCTX-1:0] fwd_full,
    input wire [`DKD_NCTX*32-1:0] fwd_data,

    // ex2 response
    output wire                    ls_ex2_valid,
    output wire                    ls_ex2_done,
    output wire [            31:0] ls_ex2_rdata,
    output wire                    ls_ex2_wait,
    output wire                    ls_ex2_fault,
    output wire [`DKD_CAUSE_W-1:0] ls_ex2_cause,
    output wire [            31:0] ls_ex2_tval,

    // ex2 operation for the store buffer, the waiting operation and the reservation
    output wire [  `DKD_CTX_W-1:0] ex2_ctx,
    output wire [  `DKD_SEQ_W-1:0] ex2_seq,
    output wire [   `DKD_OP_W-1:0] ex2_op,
    output wire [            31:0] ex2_addr,
    output wire [             1:0] ex2_region,
    output wire [             1:0] ex2_size,
    output wire [             3:0] ex2_strb,
    output wire [            31:0] ex2_lanes,
    output wire                    ex2_push,
    output wire                    ex2_claim,
    output wire                    ex2_start,
    output wire                    ex2_load_wait,
    output wire                    ex2_io_wait,
    output wire                    ex2_sc_wait,
    output wire                    ex2_fence_wait,
    output wire                    ex2_cache_wait,
    output wire [`DKD_DC_RQ_W-1:0] ex2_cache_kind,
    output wire                    ex2_lr_set,
    output wire                    ex2_lr_tcm,

    // d-tcm load of wb that read a word with an error and retries
    output wire                  wb_retry,
    output wire                  wb_retry_uncorr,
    output wire [`DKD_CTX_W-1:0] wb_ctx,
    output wire [`DKD_SEQ_W-1:0] wb_seq,
    output wire [ `DKD_OP_W-1:0] wb_op,
    output wire [          31:0] wb_addr,
    output wire [           3:0] wb_strb
);

  localparam integer Ctx = `DKD_NCTX;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer CauseW = `DKD_CAUSE_W;
  localparam integer TcmAw = `DKD_DTCM_AW;
  localparam integer RqW = `DKD_DC_RQ_W;

  // region codes, bit 1 marks the device-like regions
  localparam [1:0] RegionTcm = 2'b00;
  localparam [1:0] RegionCache = 2'b01;
  localparam [1:0] RegionSys = 2'b10;
  localparam [1:0] RegionDev = 2'b11;

  localparam [1:0] SizeHalf = 2'd1;
  localparam [1:0] SizeWord = 2'd2;
  localparam [3:0] FullStrb = 4'hF;

  localparam [31:0] DtcmBase = `DKD_DTCM_BASE;
  localparam [31:0] SysBase = `DKD_SYS_BASE;
  localparam [31:0] DevBase = `DKD_DEV_BASE;
  localparam [31:0] CacheBase = `DKD_CACHE_BASE;

  `include "dkd_seq.vh"

  // every region is at least 64 KB, so the upper half decides
  function automatic [1:0] region_of;
    input [31:16] address;
    begin
      if (address[31:TcmAw] == DtcmBase[31:TcmAw]) begin
        region_of = RegionTcm;
      end else if (address[31:`DKD_SYS_AW] == SysBase[31:`DKD_SYS_AW]) begin
        region_of = RegionSys;
      end else if (address[31:`DKD_DEV_AW] == DevBase[31:`DKD_DEV_AW]) begin
        region_of = RegionDev;
      end else begin
        region_of = RegionCache;
      end
    end
  endfunction

  function automatic mapped;
    input [31:16] address;
    begin
      mapped = (address[31:TcmAw] == DtcmBase[31:TcmAw]) ||
          (address[31:`DKD_SYS_AW] == SysBase[31:`DKD_SYS_AW]) ||
          (address[31:`DKD_DEV_AW] == DevBase[31:`DKD_DEV_AW]) ||
          (address[31:`DKD_CACHE_AW] == CacheBase[31:`DKD_CACHE_AW]);
    end
  endfunction

  function automatic [RqW-1:0] cmo_kind;
    input [`DKD_OP_W-1:0] op;
    begin
      case (op)
        `DKD_CMO_DCLEAN: cmo_kind = `DKD_DC_RQ_CLEAN;
        `DKD_CMO_DINVAL: cmo_kind = `DKD_DC_RQ_INVAL;
        `DKD_CMO_DFLUSH: cmo_kind = `DKD_DC_RQ_FLUSH;
        `DKD_CMO_DCLEANALL: cmo_kind = `DKD_DC_RQ_CLEANALL;
        `DKD_CMO_DINVALALL: cmo_kind = `DKD_DC_RQ_INVALALL;
        default: cmo_kind = `DKD_DC_RQ_FLUSHALL;
      endcase
    end
  endfunction

  function automatic [3:0] byte_mask;
    input [1:0] size;
    input [1:0] offset;
    begin
      case (size)
        2'd0: byte_mask = 4'b0001 << offset;
        SizeHalf: byte_mask = 4'b0011 << offset;
        default: byte_mask = FullStrb;
      endcase
    end
  endfunction

  // ex1 address and decode
  wire [31:0] ex1_addr = ls_base + ls_imm;
  assign ex1_lr = ~ls_cmo & (ls_op == `DKD_LSU_LR);
  wire ex1_sc = ~ls_cmo & (ls_op == `DKD_LSU_SC);
  wire ex1_load = ~ls_cmo & ((ls_op == `DKD_LSU_LB) | (ls_op == `DKD_LSU_LH) | (ls_op == `DKD_LSU_LW) |
                             (ls_op == `DKD_LSU_LBU) | (ls_op == `DKD_LSU_LHU) | ex1_lr);
  wire [1:0] ex1_size = (ex1_lr | ex1_sc) ? SizeWord : ls_op[1:0];
  wire ex1_misalign = (ex1_size == SizeWord) ? (ex1_addr[1:0] != 2'b00) :
                      (ex1_size == SizeHalf) ? ex1_addr[0] : 1'b0;
  wire [1:0] ex1_region = region_of(ex1_addr[31:16]);
  wire ex1_unmapped = ~mapped(ex1_addr[31:16]);
  wire [3:0] ex1_strb = byte_mask(ex1_size, ex1_addr[1:0]);
  wire [31:0] ex1_lanes = (ex1_size == SizeWord) ? ls_wdata :
                          (ex1_size == SizeHalf) ? {2{ls_wdata[15:0]}} : {4{ls_wdata[7:0]}};

  // cache maintenance by address counts as a store
  wire ex1_store_side = ls_cmo ? (ls_op < `DKD_CMO_ALL_FIRST) :
      ((ls_op == `DKD_LSU_SB) | (ls_op == `DKD_LSU_SH) | (ls_op == `DKD_LSU_SW) | ex1_sc);

  // watchpoints on the data word, never on the first packet after a resume or step
  wire ex1_skip = trig_skip[ls_ctx] & (trig_skip_seq[ls_ctx*SeqW+:SeqW] == ls_seq);
  reg ex1_watch;
  integer w;

  always @* begin
    ex1_watch = 1'b0;
    for (w = 0; w < `DKD_DBG_NWP; w = w + 1) begin
      if (wp_mask[w*Ctx+{30'd0, ls_ctx}] && (wp_addr[w*30+:30] == ex1_addr[31:2])
          && ((ex1_load && wp_load[w]) || (ex1_store_side && !ls_cmo && wp_store[w]))) begin
        ex1_watch = !ex1_skip;
      end
    end
  end

  wire ex1_kill = fl_kill_all[ls_ctx] | (fl_kill_young[ls_ctx] & younger(
      ls_seq, fl_seq[ls_ctx*SeqW+:SeqW]
  ));

  // The bank request decides the D-TCM region from the operands and the carry
  // into bit TcmAw, without the upper sum bits, because the bank arbitration
  // and the store buffer drain behind it fill the rest of the cycle. Each upper
  // bit needs a carry in that makes its sum bit match the base, and must then
  // pass on the carry that the next bit needs.
  wire [TcmAw:0] ex1_low_sum = {1'b0, ls_base[TcmAw-1:0]} + {1'b0, ls_imm[TcmAw-1:0]};
  wire [31:TcmAw] ex1_need_carry = ls_base[31:TcmAw] ^ ls_imm[31:TcmAw] ^ DtcmBase[31:TcmAw];
  wire [30:TcmAw] ex1_give_carry = (ls_base[30:TcmAw] & ls_imm[30:TcmAw]) |
      ((ls_base[30:TcmAw] | ls_imm[30:TcmAw]) & ~DtcmBase[30:TcmAw]);
  wire ex1_in_tcm = (ex1_need_carry == {ex1_give_carry[30:TcmAw], ex1_low_sum[TcmAw]});

  assign ex1_word_addr = ex1_addr[31:2];
  assign ld_valid = ls_valid & ex1_load & ~ex1_misalign & ex1_in_tcm;
  assign lk_valid = ls_valid & ex1_load & ~ex1_misalign & ~ex1_unmapped & (ex1_region == RegionCache);

  // ex2 stage
  reg ex2_valid_reg;
  reg [CtxW-1:0] ex2_ctx_reg;
  reg [SeqW-1:0] ex2_seq_reg;
  reg [`DKD_OP_W-1:0] ex2_op_reg;
  reg ex2_cmo_reg;
  reg [31:0] ex2_addr_reg;
  reg [1:0] ex2_region_reg;
  reg ex2_unmapped_reg;
  reg ex2_cgnt_reg;
  reg ex2_misalign_reg;
  reg [1:0] ex2_size_reg;
  reg [3:0] ex2_strb_reg;
  reg [31:0] ex2_lanes_reg;
  reg ex2_gnt_reg;
  reg ex2_watch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex2_valid_reg <= 1'b0;
    end else begin
      ex2_valid_reg <= ls_valid & ~ex1_kill;
    end
  end

  always @(posedge clk) begin
    ex2_ctx_reg <= ls_ctx;
    ex2_seq_reg <= ls_seq;
    ex2_op_reg <= ls_op;
    ex2_cmo_reg <= ls_cmo;
    ex2_addr_reg <= ex1_addr;
    ex2_region_reg <= ex1_region;
    ex2_unmapped_reg <= ex1_unmapped;
    ex2_cgnt_reg <= lk_gnt;
    ex2_misalign_reg <= ex1_misalign;
    ex2_size_reg <= ex1_size;
    ex2_strb_reg <= ex1_strb;
    ex2_lanes_reg <= ex1_lanes;
    ex2_gnt_reg <= ld_gnt;
    ex2_watch_reg <= ex1_watch;
  end

  // ex2 decode
  wire ex2_lr = ~ex2_cmo_reg & (ex2_op_reg == `DKD_LSU_LR);
  wire ex2_sc = ~ex2_cmo_reg & (ex2_op_reg == `DKD_LSU_SC);
  wire ex2_fence = ~ex2_cmo_reg & (ex2_op_reg == `DKD_LSU_FENCE);
  wire ex2_load = ~ex2_cmo_reg & ((ex2_op_reg == `DKD_LSU_LB) | (ex2_op_reg == `DKD_LSU_LH) |
                                  (ex2_op_reg == `DKD_LSU_LW) | (ex2_op_reg == `DKD_LSU_LBU) |
                                  (ex2_op_reg == `DKD_LSU_LHU) | ex2_lr);
  wire ex2_store = ~ex2_cmo_reg & ((ex2_op_reg == `DKD_LSU_SB) | (ex2_op_reg == `DKD_LSU_SH) |
                                   (ex2_op_reg == `DKD_LSU_SW));
  wire ex2_access = ex2_load | ex2_store | ex2_sc;
  wire ex2_store_side = ex2_cmo_reg ? (ex2_op_reg < `DKD_CMO_ALL_FIRST) : (ex2_store | ex2_sc);
  wire ex2_in_tcm = (ex2_region_reg == RegionTcm);
  wire ex2_in_cache = (ex2_region_reg == RegionCache) & ~ex2_unmapped_reg;
  wire ex2_io = ex2_region_reg[1];
  wire ex2_bad_region = ex2_unmapped_reg | ((ex2_lr | ex2_sc) & ~ex2_in_tcm & ~ex2_in_cache);

  // The regions are compared on the registered address, so that the check is
  // off the path from the operands through the address adder. A denied access
  // has started nothing but a D-TCM bank read or a D-cache lookup in EX1.
  wire ex2_mpu = (ex2_load & mpu_load_fault[ex2_ctx_reg]) | (ex2_store_side & mpu_store_fault[ex2_ctx_reg]);

  // a watchpoint comes first, then misalignment, then the access faults
  wire ex2_early_fault = ex2_access & (ex2_misalign_reg | ex2_bad_region | ex2_watch_reg);
  wire ex2_fault = ex2_valid_reg & (ex2_early_fault | ex2_mpu);
  wire ex2_load_side = ex2_load;
  wire [CauseW-1:0] ex2_cause = ex2_watch_reg ? `DKD_EXC_DBG_WATCH :
      ex2_misalign_reg ? (ex2_load_side ? `DKD_EXC_LOAD_MISALIGN : `DKD_EXC_STORE_MISALIGN) :
                         (ex2_load_side ? `DKD_EXC_LOAD_FAULT : `DKD_EXC_STORE_FAULT);

  wire ex2_kill = fl_kill_all[ex2_ctx_reg] | (fl_kill_young[ex2_ctx_reg] & younger(
      ex2_seq_reg, fl_seq[ex2_ctx_reg*SeqW+:SeqW]
  ));

  // store buffer lookup for the ex2 load
  wire ex2_fwd_hit = fwd_hit[ex2_ctx_reg];
  wire ex2_fwd_full = fwd_full[ex2_ctx_reg];
  wire [31:0] ex2_fwd_data = fwd_data[ex2_ctx_reg*32+:32];

  // lr always reads the bank so that its reservation starts at the read
  wire ex2_tcm_load = ex2_valid_reg & ex2_load & ex2_in_tcm & ~ex2_fault;
  wire ex2_forward = ex2_fwd_hit & ex2_fwd_full & ~ex2_lr;
  wire ex2_from_ram = ~ex2_fwd_hit & ex2_gnt_reg;
  wire ex2_load_done = ex2_tcm_load & (ex2_forward | ex2_from_ram);
  assign ex2_load_wait = ex2_tcm_load & ~(ex2_forward | ex2_from_ram);
  assign ex2_io_wait = ex2_valid_reg & ex2_load & ex2_io & ~ex2_fault;
  assign ex2_sc_wait = ex2_valid_reg & ex2_sc & ex2_in_tcm & ~ex2_fault;
  assign ex2_fence_wait = ex2_valid_reg & ex2_fence;

  // cacheable loads hit in ex2, everything else of the d-cache waits at wb
  wire ex2_cache_load = ex2_valid_reg & ex2_load & ex2_in_cache & ~ex2_fault;
  wire ex2_from_cache = ~ex2_fwd_hit & ex2_cgnt_reg & lk_hit;
  wire ex2_cache_done = ex2_cache_load & (ex2_forward | ex2_from_cache);
  wire ex2_cmo_op = (ex2_op_reg == `DKD_CMO_DCLEAN) | (ex2_op_reg == `DKD_CMO_DINVAL) |
                    (ex2_op_reg == `DKD_CMO_DFLUSH);
  wire ex2_cmo_all = (ex2_op_reg == `DKD_CMO_DCLEANALL) | (ex2_op_reg == `DKD_CMO_DINVALALL) |
                     (ex2_op_reg == `DKD_CMO_DFLUSHALL);
  wire ex2_cmo_cache = ex2_valid_reg & ex2_cmo_reg & ~ex2_fault & ((ex2_cmo_op & ex2_in_cache) | ex2_cmo_all);
  assign ex2_cache_wait = (ex2_cache_load & ~(ex2_forward | ex2_from_cache)) |
                        (ex2_valid_reg & ex2_sc & ex2_in_cache & ~ex2_fault) | ex2_cmo_cache;
  assign ex2_cache_kind = ex2_cmo_reg ? cmo_kind(
      ex2_op_reg
  ) : ex2_sc ? `DKD_DC_RQ_SC : `DKD_DC_RQ_LOAD;
  wire ex2_store_done = ex2_valid_reg & ex2_store & ~ex2_fault;

  wire [31:0] ex2_load_data;
  dkd_lsu_align u_ex2_align (
      .op    (ex2_op_reg),
      .offset(ex2_addr_reg[1:0]),
      .word  (ex2_forward ? ex2_fwd_data : ex2_in_cache ? lk_rdata : ld_rdata),
      .data  (ex2_load_data)
  );

  assign mpu_data_addr = ex2_addr_reg[`DKD_MPU_ADDR];
  assign ls_ex2_valid = ex2_valid_reg;
  assign ls_ex2_done  = ex2_load_done | ex2_cache_done | ex2_store_done |
                        (ex2_valid_reg & ex2_cmo_reg & ~ex2_cmo_cache & ~ex2_fault);
  assign ls_ex2_wait = ex2_load_wait | ex2_io_wait | ex2_sc_wait | ex2_fence_wait | ex2_cache_wait;
  assign ls_ex2_rdata = (ex2_load_done | ex2_cache_done) ? ex2_load_data : 32'd0;
  assign ls_ex2_fault = ex2_fault;
  assign ls_ex2_cause = ex2_fault ? ex2_cause : {CauseW{1'b0}};
  assign ls_ex2_tval = ex2_fault ? ex2_addr_reg : 32'd0;

  assign ex2_push = ex2_store_done & ~ex2_kill;
  assign ex2_start = ls_ex2_wait & ~ex2_kill;

  // A store that the mpu denies still claims its entry in the free count, to
  // keep the region compare off the issue path. Every store of the context
  // behind it is flushed by its trap.
  assign ex2_claim = ex2_valid_reg & ex2_store & ~ex2_early_fault;

  // lr sets its pending reservation here, after its check
  assign ex2_lr_tcm = ex2_tcm_load & ex2_gnt_reg;
  assign ex2_lr_set = ex2_lr & ~ex2_kill & (ex2_lr_tcm | ex2_cache_done);

  // The check flags of the first read come late in EX2, after the decoder, so
  // they are registered and the load is turned into a wait at WB. A load that
  // took every byte from the store buffer ignores them.
  reg wb_retry_reg;
  reg wb_uncorr_reg;
  reg [CtxW-1:0] wb_ctx_reg;
  reg [SeqW-1:0] wb_seq_reg;
  reg [`DKD_OP_W-1:0] wb_op_reg;
  reg [31:0] wb_addr_reg;
  reg [3:0] wb_strb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_retry_reg <= 1'b0;
    end else begin
      wb_retry_reg <= ex2_tcm_load & ex2_from_ram & ~ex2_kill & (ld_ecc_corr | ld_ecc_uncorr);
    end
  end

  always @(posedge clk) begin
    wb_uncorr_reg <= ld_ecc_uncorr;
    wb_ctx_reg <= ex2_ctx_reg;
    wb_seq_reg <= ex2_seq_reg;
    wb_op_reg <= ex2_op_reg;
    wb_addr_reg <= ex2_addr_reg;
    wb_strb_reg <= ex2_strb_reg;
  end

  assign wb_retry = wb_retry_reg;
  assign wb_retry_uncorr = wb_uncorr_reg;
  assign wb_ctx = wb_ctx_reg;
  assign wb_seq = wb_seq_reg;
  assign wb_op = wb_op_reg;
  assign wb_addr = wb_addr_reg;
  assign wb_strb = wb_strb_reg;

  assign ex2_ctx = ex2_ctx_reg;
  assign ex2_seq = ex2_seq_reg;
  assign ex2_op = ex2_op_reg;
  assign ex2_addr = ex2_addr_reg;
  assign ex2_region = ex2_region_reg;
  assign ex2_size = ex2_size_reg;
  assign ex2_strb = ex2_strb_reg;
  assign ex2_lanes = ex2_lanes_reg;

endmodule
