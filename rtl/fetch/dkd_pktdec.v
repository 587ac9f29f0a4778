`include "dkd_defs.vh"

module dkd_pktdec (
    input  wire                             pkt_fault,
    input  wire [                     31:0] pkt_pc,
    input  wire [ `DKD_NSLOT*`DKD_XLEN-1:0] pkt_insn,
    input  wire [           `DKD_NSLOT-1:0] pkt_insn_valid,
    output wire [`DKD_NSLOT*`DKD_UOP_W-1:0] pkt_uop,
    output wire                             pkt_trap
);

  localparam integer S = `DKD_NSLOT;
  localparam integer U = `DKD_UOP_W;
  localparam integer TrapPos = S - 1;

  `include "dkd_uop_carry.vh"

  wire [          S*U-1:0] dec_uop;
  wire [S*`DKD_KIND_W-1:0] dec_kind;
  wire [            S-1:0] dec_illegal;
  wire [            S-1:0] kind_bad;
  wire [          S*5-1:0] dest;
  wire [            S-1:0] dest_we;

  // one decoder per position
  genvar pos;
  generate
    for (pos = 0; pos < S; pos = pos + 1) begin : g_pos
      localparam [`DKD_KIND_W-1:0] PosKind = (pos < 2) ? `DKD_KIND_ALU : (pos == 2) ? `DKD_KIND_MAC : `DKD_KIND_LS;

      dkd_decode u_decode (
          .insn_valid(pkt_insn_valid[pos]),
          .insn      (pkt_insn[pos*`DKD_XLEN+:`DKD_XLEN]),
          .uop       (dec_uop[pos*U+:U]),
          .kind      (dec_kind[pos*`DKD_KIND_W+:`DKD_KIND_W]),
          .illegal   (dec_illegal[pos])
      );

      // only the destination fields are needed here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [U-1:0] pos_uop = dec_uop[pos*U+:U];
      /* verilator lint_on UNUSEDSIGNAL */

      assign dest[pos*5+:5] = pos_uop[`DKD_UOP_RD];
      assign dest_we[pos] = pos_uop[`DKD_UOP_RD_WE];
      assign kind_bad[pos] = pkt_insn_valid[pos] & (dec_kind[pos*`DKD_KIND_W+:`DKD_KIND_W] != PosKind);
    end
  endgenerate

  // two writes of one register
  reg rd_clash;
  integer first;
  integer second;

  always @(*) begin
    rd_clash = 1'b0;
    for (first = 0; first < S; first = first + 1) begin
      for (second = first + 1; second < S; second = second + 1) begin
        if (dest_we[first] && dest_we[second] && (dest[first*5+:5] == dest[second*5+:5])) begin
          rd_clash = 1'b1;
        end
      end
    end
  end

  // trap pseudo-op in the last position
  wire illegal = (|dec_illegal) | (|kind_bad) | rd_clash;
  localparam [31:0] CauseFault = `DKD_EXC_INSN_FAULT;
  localparam [31:0] CauseIllegal = `DKD_EXC_ILLEGAL;
  wire [  4:0] cause = pkt_fault ? CauseFault[4:0] : CauseIllegal[4:0];
  wire [ 31:0] tval = pkt_fault ? pkt_pc : 32'd0;
  reg  [U-1:0] trap_uop;

  always @(*) begin
    trap_uop = {U{1'b0}};
    trap_uop[`DKD_UOP_V] = 1'b1;
    trap_uop[`DKD_UOP_ILL] = 1'b1;
    trap_uop[`DKD_UOP_FU] = `DKD_FU_SYS;
    trap_uop[`DKD_UOP_OP] = cause;
    trap_uop[`DKD_UOP_IMM] = tval;
    trap_uop[`DKD_UOP_SERIAL] = 1'b1;
  end

  assign pkt_trap = pkt_fault | illegal;

  // fields outside a position's own kind are zero, and the packet buffers leave them out
  wire [S*U-1:0] pkt_uop_any = pkt_trap ? {trap_uop, {TrapPos * U{1'b0}}} : dec_uop;

  generate
    for (pos = 0; pos < S; pos = pos + 1) begin : g_carry
      assign pkt_uop[pos*U+:U] = pkt_uop_any[pos*U+:U] & uop_carried(pos);
    end
  endgenerate

endmodule
