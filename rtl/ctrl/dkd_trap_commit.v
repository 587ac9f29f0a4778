`include "dkd_defs.vh"

module dkd_trap_commit #(
    parameter integer CTX_ID = 0
) (
    input wire clk,
    input wire rst_n,

    // wb stage
    input wire [           `DKD_NSLOT-1:0] wb_valid,
    input wire [`DKD_NSLOT*`DKD_CTX_W-1:0] wb_ctx,
    input wire [         `DKD_NSLOT*2-1:0] wb_pos,
    input wire [`DKD_NSLOT*`DKD_SEQ_W-1:0] wb_seq,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_pc,
    input wire [           `DKD_NSLOT-1:0] wb_last,
    input wire [         `DKD_NSLOT*3-1:0] wb_npos,
    input wire [         `DKD_NSLOT*5-1:0] wb_rd,
    input wire [           `DKD_NSLOT-1:0] wb_rd_we,
    input wire [ `DKD_NSLOT*`DKD_XLEN-1:0] wb_data,
    input wire                             wb_acc_we,
    input wire [    $clog2(`DKD_NACC)-1:0] wb_acc,
    input wire [           `DKD_ACC_W-1:0] wb_acc_data,
    input wire                             wb_exc,
    input wire                             wb_wait,
    input wire [                      4:0] wb_wait_rd,
    input wire                             wb_wait_we,
    input wire [            `DKD_XLEN-1:0] wb_next_pc,
    input wire                             wb_mret,
    input wire                             wb_wfi,
    input wire                             wb_fencei,
    input wire                             wb_csr_we,
    input wire [                     11:0] wb_csr_addr,
    input wire [            `DKD_XLEN-1:0] wb_csr_wdata,
    input wire                             wb_thr,

    // waiting load and thread operation
    input wire                  ls_wb_done,
    input wire [ `DKD_XLEN-1:0] ls_wb_rdata,
    input wire                  ls_wb_fault,
    input wire                  ls_wb_retry,
    input wire                  thr_done,
    input wire [`DKD_TID_W-1:0] thr_result,

    // context events
    input wire kill_ctx,
    input wire ev_commit,

    // packet at wb
    output reg  [`DKD_SEQ_W-1:0] pkt_seq,
    output reg  [ `DKD_XLEN-1:0] pkt_pc,
    output wire                  exc_wb,
    output wire                  exc_wait,
    output wire                  wait_new,
    output wire                  thr_fin,
    output wire                  complete,

    // packet to commit, from wb or held
    output wire [`DKD_SEQ_W-1:0] cm_pkt_seq,
    output wire [ `DKD_XLEN-1:0] cm_pkt_pc,
    output wire [           2:0] cm_pkt_npos,
    output wire                  eff_mret,
    output wire                  eff_wfi,
    output wire                  eff_fencei,
    output wire                  eff_csr_we,
    output wire [          11:0] eff_csr_addr,
    output wire [ `DKD_XLEN-1:0] eff_csr_wdata,
    output wire                  eff_refetch,
    output wire [ `DKD_XLEN-1:0] eff_next_pc,

    // register and accumulator writes of the commit
    output wire [          `DKD_NSLOT-1:0] commit_we,
    output reg  [        `DKD_NSLOT*5-1:0] port_rd,
    output reg  [`DKD_NSLOT*`DKD_XLEN-1:0] port_data,
    output wire                            cm_acc_we,
    output wire [   $clog2(`DKD_NACC)-1:0] cm_acc,
    output wire [          `DKD_ACC_W-1:0] cm_acc_data,

    // state held between wb and the commit
    output wire       pkt_held,
    output wire       load_wait,
    output wire [4:0] load_wait_rd,
    output wire       load_wait_we,
    output wire       thr_wait,

    // hold registers
    output wire [          `DKD_NSLOT-1:0] hold_valid,
    output wire [        `DKD_NSLOT*5-1:0] hold_rd,
    output wire [          `DKD_SEQ_W-1:0] hold_seq,
    output wire [`DKD_NSLOT*`DKD_XLEN-1:0] hold_data,
    output wire                            hold_acc_valid,
    output wire [   $clog2(`DKD_NACC)-1:0] hold_acc,
    output wire [          `DKD_ACC_W-1:0] hold_acc_data
);

  localparam integer XLen = `DKD_XLEN;
  localparam integer NSlot = `DKD_NSLOT;
  localparam integer CtxW = `DKD_CTX_W;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam integer AccW = `DKD_ACC_W;
  localparam integer AccIdxW = $clog2(`DKD_NACC);
  localparam integer RegW = 5;
  localparam integer PosW = 2;
  localparam integer NposW = 3;
  localparam integer CsrNumW = 12;
  localparam integer DivPort = 2;
  localparam integer LsPort = 3;
  localparam integer TidW = `DKD_TID_W;
  localparam [CtxW-1:0] CtxId = CTX_ID[CtxW-1:0];
  localparam [XLen-1:0] PktBytes = `DKD_PKT_BYTES;
  localparam [11:0] MpuAddrCsr = `DKD_CSR_MPUADDR0;
  localparam [11:0] MpuCfgCsr = `DKD_CSR_MPUCFG0;

  genvar slot;

  reg hold_pkt_reg;
  reg [SeqW-1:0] hold_seq_reg;
  reg [XLen-1:0] hold_pc_reg;
  reg [NposW-1:0] hold_npos_reg;
  reg hold_last_reg;
  reg [NSlot-1:0] hold_we_reg;
  reg [RegW-1:0] hold_rd_reg[0:NSlot-1];
  reg [XLen-1:0] hold_data_reg[0:NSlot-1];
  reg hold_acc_we_reg;
  reg [AccIdxW-1:0] hold_acc_reg;
  reg [AccW-1:0] hold_acc_data_reg;
  reg hold_s3_reg;
  reg [XLen-1:0] hold_next_pc_reg;
  reg hold_mret_reg;
  reg hold_wfi_reg;
  reg hold_fencei_reg;
  reg hold_csr_we_reg;
  reg [CsrNumW-1:0] hold_csr_addr_reg;
  reg [XLen-1:0] hold_csr_wdata_reg;
  reg wait_reg;
  reg [RegW-1:0] wait_rd_reg;
  reg wait_we_reg;
  reg thr_wait_reg;
  reg [RegW-1:0] thr_rd_reg;
  reg thr_we_reg;

  // wb slots of this context, all of one packet
  wire [NSlot-1:0] slot_hit;
  for (slot = 0; slot < NSlot; slot = slot + 1) begin : g_hit
    assign slot_hit[slot] = wb_valid[slot] && (wb_ctx[slot*CtxW+:CtxW] == CtxId);
  end
  wire wb_any = |slot_hit;
  wire s3_hit = slot_hit[LsPort];
  wire s2_hit = slot_hit[DivPort];

  reg [NposW-1:0] pkt_npos;
  reg pkt_last;
  reg [NSlot-1:0] port_wb_we;
  reg [NSlot*RegW-1:0] port_wb_rd;
  reg [NSlot*XLen-1:0] port_wb_data;
  integer src;
  integer pos;

  always @(*) begin
    pos = 0;
    pkt_seq = {SeqW{1'b0}};
    pkt_pc = {XLen{1'b0}};
    pkt_npos = {NposW{1'b0}};
    pkt_last = 1'b0;
    port_wb_we = {NSlot{1'b0}};
    port_wb_rd = {NSlot * RegW{1'b0}};
    port_wb_data = {NSlot * XLen{1'b0}};
    for (src = 0; src < NSlot; src = src + 1) begin
      if (slot_hit[src]) begin
        pkt_seq  = pkt_seq | wb_seq[src*SeqW+:SeqW];
        pkt_pc   = pkt_pc | wb_pc[src*XLen+:XLen];
        pkt_npos = pkt_npos | wb_npos[src*NposW+:NposW];
        pkt_last = pkt_last | wb_last[src];
        if (wb_rd_we[src] && !((src == LsPort) && ls_wb_retry)) begin
          for (pos = 0; pos < NSlot; pos = pos + 1) begin
            if (wb_pos[src*PosW+:PosW] == pos[PosW-1:0]) begin
              port_wb_we[pos] = 1'b1;
              port_wb_rd[pos*RegW+:RegW] = wb_rd[src*RegW+:RegW];
              port_wb_data[pos*XLen+:XLen] = wb_data[src*XLen+:XLen];
            end
          end
        end
      end
    end
  end

  // A thread operation waits at WB until the scheduler answers. Its answer holds off a
  // boundary, because the operation has then taken effect and its packet must commit.
  wire thr_new = s3_hit && wb_thr && !wb_exc;
  wire thr_after = thr_new || (thr_wait_reg && !thr_done);

  assign thr_fin = thr_wait_reg && thr_done;

  // wb events
  wire done_now = wait_reg && ls_wb_done && !ls_wb_fault;
  wire last_seen = pkt_last || hold_last_reg;
  wire wait_after = wait_new || (wait_reg && !done_now);

  assign exc_wb = s3_hit && wb_exc;
  assign exc_wait = wait_reg && ls_wb_fault;
  // a d-tcm load whose first read needs correction, or faults, waits as well
  assign wait_new = s3_hit && (wb_wait || ls_wb_retry) && !wb_exc;
  assign complete = (wb_any || done_now || thr_fin) && last_seen && !wait_after && !thr_after
      && !exc_wb && !exc_wait;

  // committed packet
  assign cm_pkt_seq = wb_any ? pkt_seq : hold_seq_reg;
  assign cm_pkt_pc = wb_any ? pkt_pc : hold_pc_reg;
  assign cm_pkt_npos = wb_any ? pkt_npos : hold_npos_reg;
  assign eff_mret = s3_hit ? wb_mret : hold_s3_reg && hold_mret_reg;
  assign eff_wfi = s3_hit ? wb_wfi : hold_s3_reg && hold_wfi_reg;
  assign eff_fencei = s3_hit ? wb_fencei : hold_s3_reg && hold_fencei_reg;
  assign eff_csr_we = s3_hit ? wb_csr_we : hold_s3_reg && hold_csr_we_reg;
  assign eff_csr_addr = s3_hit ? wb_csr_addr : hold_csr_addr_reg;
  // an mpu write refetches the next packet, so that its fetch sees the new regions
  wire eff_mpu_we = eff_csr_we && ((eff_csr_addr[CsrNumW-1:4] == MpuAddrCsr[CsrNumW-1:4])
                                 || (eff_csr_addr[CsrNumW-1:4] == MpuCfgCsr[CsrNumW-1:4]));
  assign eff_refetch = eff_fencei || eff_mpu_we;
  assign eff_csr_wdata = s3_hit ? wb_csr_wdata : hold_csr_wdata_reg;
  assign eff_next_pc = s3_hit ? wb_next_pc : hold_s3_reg ? hold_next_pc_reg : cm_pkt_pc + PktBytes;

  // register writes by position
  reg [NSlot-1:0] port_we;
  integer port;

  always @(*) begin
    for (port = 0; port < NSlot; port = port + 1) begin
      if (port_wb_we[port]) begin
        port_we[port] = 1'b1;
        port_rd[port*RegW+:RegW] = port_wb_rd[port*RegW+:RegW];
        port_data[port*XLen+:XLen] = port_wb_data[port*XLen+:XLen];
      end else if ((port == LsPort) && done_now && wait_we_reg) begin
        port_we[port] = 1'b1;
        port_rd[port*RegW+:RegW] = wait_rd_reg;
        port_data[port*XLen+:XLen] = ls_wb_rdata;
      end else if ((port == LsPort) && thr_fin && thr_we_reg) begin
        port_we[port] = 1'b1;
        port_rd[port*RegW+:RegW] = thr_rd_reg;
        port_data[port*XLen+:XLen] = {{(XLen - TidW) {1'b0}}, thr_result};
      end else begin
        port_we[port] = hold_we_reg[port];
        port_rd[port*RegW+:RegW] = hold_rd_reg[port];
        port_data[port*XLen+:XLen] = hold_data_reg[port];
      end
    end
  end

  assign commit_we = {NSlot{ev_commit}} & port_we;
  assign cm_acc_we = ev_commit && ((s2_hit && wb_acc_we) || hold_acc_we_reg);
  assign cm_acc = (s2_hit && wb_acc_we) ? wb_acc : hold_acc_reg;
  assign cm_acc_data = (s2_hit && wb_acc_we) ? wb_acc_data : hold_acc_data_reg;

  // hold registers and the waiting load
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_pkt_reg <= 1'b0;
      hold_last_reg <= 1'b0;
      hold_we_reg <= {NSlot{1'b0}};
      hold_acc_we_reg <= 1'b0;
      hold_s3_reg <= 1'b0;
      hold_mret_reg <= 1'b0;
      hold_wfi_reg <= 1'b0;
      hold_fencei_reg <= 1'b0;
      hold_csr_we_reg <= 1'b0;
      hold_seq_reg <= {SeqW{1'b0}};
      hold_pc_reg <= {XLen{1'b0}};
      hold_npos_reg <= {NposW{1'b0}};
      wait_reg <= 1'b0;
      wait_we_reg <= 1'b0;
      wait_rd_reg <= {RegW{1'b0}};
      thr_wait_reg <= 1'b0;
      thr_we_reg <= 1'b0;
      thr_rd_reg <= {RegW{1'b0}};
    end else if (kill_ctx || ev_commit) begin
      hold_pkt_reg <= 1'b0;
      hold_last_reg <= 1'b0;
      hold_we_reg <= {NSlot{1'b0}};
      hold_acc_we_reg <= 1'b0;
      hold_s3_reg <= 1'b0;
      wait_reg <= 1'b0;
      thr_wait_reg <= 1'b0;
    end else begin
      if (thr_new) begin
        thr_wait_reg <= 1'b1;
        thr_rd_reg   <= wb_wait_rd;
        thr_we_reg   <= wb_wait_we;
      end
      if (wb_any) begin
        hold_pkt_reg  <= 1'b1;
        hold_seq_reg  <= pkt_seq;
        hold_pc_reg   <= pkt_pc;
        hold_npos_reg <= pkt_npos;
        if (pkt_last) begin
          hold_last_reg <= 1'b1;
        end
        for (entry = 0; entry < NSlot; entry = entry + 1) begin
          if (port_wb_we[entry]) begin
            hold_we_reg[entry] <= 1'b1;
          end
        end
        if (s2_hit && wb_acc_we) begin
          hold_acc_we_reg <= 1'b1;
        end
        if (s3_hit) begin
          hold_s3_reg <= 1'b1;
          hold_next_pc_reg <= wb_next_pc;
          hold_mret_reg <= wb_mret;
          hold_wfi_reg <= wb_wfi;
          hold_fencei_reg <= wb_fencei;
          hold_csr_we_reg <= wb_csr_we;
        end
      end
      // A wait ends only in a cycle that commits its packet or flushes the context, and both
      // clear it above, so its result is never held.
      if (wait_new) begin
        wait_reg <= 1'b1;
        wait_rd_reg <= wb_wait_rd;
        wait_we_reg <= wb_wait_we;
      end
    end
  end

  // held values, written only while their valid bit is being set
  integer held;

  always @(posedge clk) begin
    if (!kill_ctx && !ev_commit) begin
      for (held = 0; held < NSlot; held = held + 1) begin
        if (wb_any && port_wb_we[held]) begin
          hold_rd_reg[held]   <= port_wb_rd[held*RegW+:RegW];
          hold_data_reg[held] <= port_wb_data[held*XLen+:XLen];
        end
      end
      if (s2_hit && wb_acc_we) begin
        hold_acc_reg <= wb_acc;
        hold_acc_data_reg <= wb_acc_data;
      end
      if (s3_hit) begin
        hold_csr_addr_reg  <= wb_csr_addr;
        hold_csr_wdata_reg <= wb_csr_wdata;
      end
    end
  end

  // hold outputs
  for (slot = 0; slot < NSlot; slot = slot + 1) begin : g_hold
    assign hold_valid[slot] = hold_we_reg[slot];
    assign hold_rd[slot*RegW+:RegW] = hold_rd_reg[slot];
    assign hold_data[slot*XLen+:XLen] = hold_data_reg[slot];
  end
  assign hold_seq = hold_seq_reg;
  assign hold_acc_valid = hold_acc_we_reg;
  assign hold_acc = hold_acc_reg;
  assign hold_acc_data = hold_acc_data_reg;

  assign pkt_held = hold_pkt_reg;
  assign load_wait = wait_reg;
  assign load_wait_rd = wait_rd_reg;
  assign load_wait_we = wait_we_reg;
  assign thr_wait = thr_wait_reg;

endmodule
