`include "dkd_defs.vh"

module dkd_lsu_wait (
    input wire clk,
    input wire rst_n,

    // operation handed over from ex2
    input wire                    start,
    input wire                    start_load,
    input wire                    start_io,
    input wire                    start_sc,
    input wire                    start_fence,
    input wire                    start_cache,
    input wire                    start_uncorr,
    input wire [`DKD_DC_RQ_W-1:0] start_kind,
    input wire [  `DKD_SEQ_W-1:0] start_seq,
    input wire [   `DKD_OP_W-1:0] start_op,
    input wire [            31:0] start_addr,
    input wire [             3:0] start_strb,
    input wire [            31:0] start_wdata,
    input wire [             6:0] start_check,

    // flush and go of this context
    input wire                  fl_kill_all,
    input wire                  fl_kill_young,
    input wire [`DKD_SEQ_W-1:0] fl_seq,
    input wire                  go,

    // conditions to start
    input wire sb_cm_any,
    input wire sb_cm_io,
    input wire sb_overlap,
    input wire dev_idle,
    input wire wb_idle,
    input wire resv_ok,

    // d-tcm retry
    output wire        rl_req,
    input  wire        rl_gnt,
    input  wire [31:0] rl_rdata,
    input  wire [31:0] rl_rdata_fixed,
    input  wire        rl_ecc_corr,
    input  wire        rl_ecc_uncorr,

    // device or system register read
    output wire        io_req,
    input  wire        io_pick,
    input  wire        io_accept,
    input  wire        io_resp,
    input  wire [31:0] io_rdata,
    input  wire        io_err,

    // sc write
    output wire sc_req,
    input  wire sc_done,

    // d-cache request
    output wire                    dc_req,
    output wire [`DKD_DC_RQ_W-1:0] dc_kind,
    input  wire                    dc_done,
    input  wire [            31:0] dc_rdata,
    input  wire                    dc_fault,

    // record
    output wire [ `DKD_OP_W-1:0] op,
    output wire [          31:0] addr,
    output wire [           3:0] strb,
    output wire [          31:0] wdata,
    output wire [           6:0] check,
    output wire                  resv_set,
    output wire                  resv_late,
    output wire                  resv_clear,
    output wire [`DKD_SEQ_W-1:0] seq,

    // completion at wb
    output wire        done,
    output wire [31:0] rdata,
    output wire        fault,
    output wire        irrevocable
);

  localparam integer SeqW = `DKD_SEQ_W;
  localparam [SeqW-1:0] SeqWindow = 1 << (SeqW - 1);

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StHold = 4'd1;
  localparam [3:0] StRetry = 4'd2;
  localparam [3:0] StData = 4'd3;
  localparam [3:0] StIoReq = 4'd4;
  localparam [3:0] StIoPres = 4'd5;
  localparam [3:0] StIoWait = 4'd6;
  localparam [3:0] StScWrite = 4'd7;
  localparam [3:0] StDone = 4'd8;
  localparam [3:0] StCache = 4'd9;

  localparam [31:0] ScFail = 32'd1;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg kind_load_reg;
  reg kind_io_reg;
  reg kind_sc_reg;
  reg kind_fence_reg;
  reg kind_cache_reg;
  reg kind_uncorr_reg;
  reg [`DKD_DC_RQ_W-1:0] cache_kind_reg;
  reg sticky_reg;
  reg sticky_next;
  reg [SeqW-1:0] seq_reg;
  reg [`DKD_OP_W-1:0] op_reg;
  reg [31:0] addr_reg;
  reg [3:0] strb_reg;
  reg [31:0] wdata_reg;
  reg [6:0] check_reg;
  reg [31:0] rdata_reg;
  reg [31:0] rdata_next;
  reg fault_reg;
  reg fault_next;
  reg clear_resv;

  wire lr = (op_reg == `DKD_LSU_LR);
  wire cache_load = (cache_kind_reg == `DKD_DC_RQ_LOAD);
  wire cache_sc = (cache_kind_reg == `DKD_DC_RQ_SC);
  wire [SeqW-1:0] distance = seq_reg - fl_seq;
  wire is_younger = (distance != {SeqW{1'b0}}) && (distance <= SeqWindow);
  wire kill = (state_reg != StIdle) & ~sticky_reg & (fl_kill_all | (fl_kill_young & is_younger));

  wire [31:0] rl_word = rl_ecc_corr ? rl_rdata_fixed : rl_rdata;
  wire [31:0] aligned;
  dkd_lsu_align u_align (
      .op    (op_reg),
      .offset(addr_reg[1:0]),
      .word  ((state_reg == StData) ? rl_word : (state_reg == StCache) ? dc_rdata : io_rdata),
      .data  (aligned)
  );

  always @* begin
    state_next  = state_reg;
    sticky_next = sticky_reg;
    rdata_next  = rdata_reg;
    fault_next  = fault_reg;
    clear_resv  = 1'b0;
    case (state_reg)
      StHold: begin
        if (kill) begin
          state_next = StIdle;
        end else if (go) begin
          if (kind_uncorr_reg) begin
            state_next = StDone;
            rdata_next = 32'd0;
            fault_next = 1'b1;
          end else if (kind_load_reg && !sb_overlap) begin
            state_next = StRetry;
          end else if (kind_io_reg && !sb_cm_io && dev_idle) begin
            state_next = StIoReq;
          end else if (kind_cache_reg && cache_load && !sb_overlap) begin
            state_next = StCache;
          end else if (kind_cache_reg && !cache_load && !sb_cm_any) begin
            // a cacheable sc.w cannot be flushed once it has asked the cache
            state_next  = StCache;
            sticky_next = cache_sc;
          end else if (kind_fence_reg && !sb_cm_any && dev_idle && wb_idle) begin
            state_next = StDone;
            rdata_next = 32'd0;
          end else if (kind_sc_reg && !sb_cm_any) begin
            if (resv_ok) begin
              state_next  = StScWrite;
              sticky_next = 1'b1;
            end else begin
              state_next = StDone;
              rdata_next = ScFail;
              clear_resv = 1'b1;
            end
          end
        end
      end
      StRetry: begin
        if (kill) begin
          state_next = StIdle;
        end else if (rl_gnt) begin
          state_next = StData;
        end
      end
      StData: begin
        if (kill) begin
          state_next = StIdle;
        end else begin
          state_next = StDone;
          rdata_next = rl_ecc_uncorr ? 32'd0 : aligned;
          fault_next = rl_ecc_uncorr;
        end
      end
      StIoReq: begin
        if (kill) begin
          state_next = StIdle;
        end else if (io_pick) begin
          state_next  = StIoPres;
          sticky_next = 1'b1;
        end
      end
      StIoPres: begin
        if (io_accept) begin
          state_next = StIoWait;
        end
      end
      StIoWait: begin
        if (io_resp) begin
          state_next = StDone;
          rdata_next = io_err ? 32'd0 : aligned;
          fault_next = io_err;
        end
      end
      StScWrite: begin
        if (sc_done) begin
          state_next = StDone;
          rdata_next = 32'd0;
          clear_resv = 1'b1;
        end else if (!resv_ok) begin
          state_next = StDone;
          rdata_next = ScFail;
          clear_resv = 1'b1;
        end
      end
      StCache: begin
        if (kill) begin
          state_next = StIdle;
        end else if (dc_done) begin
          state_next = StDone;
          rdata_next = (cache_load && !dc_fault) ? aligned : (cache_sc ? dc_rdata : 32'd0);
          fault_next = dc_fault;
          clear_resv = cache_sc;
        end
      end
      StDone: begin
        state_next  = StIdle;
        sticky_next = 1'b0;
      end
      default: begin
        state_next = StIdle;
      end
    endcase

    if (start) begin
      state_next  = StHold;
      sticky_next = 1'b0;
      fault_next  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StIdle;
      sticky_reg <= 1'b0;
      fault_reg <= 1'b0;
      kind_load_reg <= 1'b0;
      kind_io_reg <= 1'b0;
      kind_sc_reg <= 1'b0;
      kind_fence_reg <= 1'b0;
      kind_cache_reg <= 1'b0;
      kind_uncorr_reg <= 1'b0;
    end else begin
      state_reg  <= state_next;
      sticky_reg <= sticky_next;
      fault_reg  <= fault_next;
      if (start) begin
        kind_load_reg <= start_load;
        kind_io_reg <= start_io;
        kind_sc_reg <= start_sc;
        kind_fence_reg <= start_fence;
        kind_cache_reg <= start_cache;
        kind_uncorr_reg <= start_uncorr;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      seq_reg   <= start_seq;
      op_reg    <= start_op;
      addr_reg  <= start_addr;
      strb_reg  <= start_strb;
      wdata_reg <= start_wdata;
      check_reg <= start_check;
      cache_kind_reg <= start_kind;
    end
    rdata_reg <= rdata_next;
  end

  assign op = op_reg;
  assign addr = addr_reg;
  assign strb = strb_reg;
  assign wdata = wdata_reg;
  assign check = check_reg;

  assign rl_req = (state_reg == StRetry);
  // go drops while an interrupt or halt is pending, and the read must not go
  // out then because it could no longer be flushed
  assign io_req = (state_reg == StIoReq) & go & ~kill;
  assign sc_req = (state_reg == StScWrite) & resv_ok;
  assign dc_req = (state_reg == StCache) & ~kill;
  assign dc_kind = cache_kind_reg;
  assign resv_set = ((state_reg == StRetry) & rl_gnt & lr) | ((state_reg == StCache) & dc_done & lr & ~dc_fault);
  // a cacheable lr is done two cycles after its c1 read, a retry sets in the
  // cycle of its bank read
  assign resv_late = (state_reg == StCache);
  assign resv_clear = clear_resv;
  assign seq = seq_reg;

  assign done = (state_reg == StDone);
  assign rdata = rdata_reg;
  assign fault = (state_reg == StDone) & fault_reg;
  assign irrevocable = sticky_reg;

endmodule
