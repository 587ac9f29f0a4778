  // programs of the error checking tests, built packet by packet

  import dkd_asm_pkg::lbu;
  import dkd_asm_pkg::lh;
  import dkd_asm_pkg::sb;
  import dkd_asm_pkg::sh;
  import dkd_asm_pkg::lr_w;
  import dkd_asm_pkg::sc_w;
  import dkd_asm_pkg::blt;
  import dkd_asm_pkg::fence;

  localparam bit [31:0] ECC_HANDLER = 32'h0000_1000;
  localparam bit [31:0] ECC_DATA = 32'h0002_1000;
  localparam bit [31:0] ECC_FLAGS = 32'h0002_1700;

  bit [31:0] ecc_words[bit [31:0]];
  bit [31:0] ecc_at;

  function automatic void ecc_org(bit [31:0] addr);
    ecc_at = addr;
  endfunction

  function automatic void ecc_pkt(bit [31:0] op0 = OP_NOP, bit [31:0] op1 = OP_NOP, bit [31:0] op2 = OP_NOP,
                                  bit [31:0] op3 = OP_NOP);
    put_packet(ecc_words, ecc_at, op0, op1, op2, op3);
    ecc_at += 16;
  endfunction

  // slot 3 alone
  function automatic void ecc_op(bit [31:0] op3);
    ecc_pkt(OP_NOP, OP_NOP, OP_NOP, op3);
  endfunction

  // x10 the data block, x31 the system registers, x27 all bus-error bits, mtvec the handler.
  // x26 counts traps and x30 bus-error interrupts
  function automatic void ecc_prologue(bit [31:0] data = ECC_DATA);
    ecc_pkt(lui(1, 20'(ECC_HANDLER >> 12)), addi(27, 0, 15));
    ecc_pkt(lui(10, 20'(data >> 12)), lui(31, 20'h00040), OP_NOP, csrrw(0, CSR_MTVEC, 1));
    if (data[11:0] != 0) ecc_pkt(addi(10, 10, int'(data[11:0])));
  endfunction

  // a trap resumes at the next packet, a bus-error interrupt clears BUSERR and returns
  function automatic void ecc_handler();
    bit [31:0] irq_entry = ECC_HANDLER + 32'h60;
    ecc_org(ECC_HANDLER);
    ecc_op(csrrs(28, CSR_MCAUSE, 0));
    ecc_op(blt(28, 0, rel(ECC_HANDLER + 32'h10, irq_entry)));
    ecc_op(csrrs(29, CSR_MEPC, 0));
    ecc_pkt(addi(29, 29, 16), addi(26, 26, 1));
    ecc_op(csrrw(0, CSR_MEPC, 29));
    ecc_op(mret());
    ecc_pkt(addi(30, 30, 1), OP_NOP, OP_NOP, sw(27, 31, 8));
    ecc_op(fence());
    ecc_op(mret());
  endfunction

  // the context's flag word in ECC_FLAGS, then a loop
  function automatic void ecc_finish_secondary(int c);
    ecc_pkt(addi(9, 0, 1), lui(8, 20'(ECC_FLAGS >> 12)));
    ecc_op(sw(9, 8, int'(ECC_FLAGS[11:0]) + 4 * c));
    ecc_op(jal(0, rel(ecc_at, ecc_at)));
  endfunction

  // the primary waits for the flags of the given contexts, then ends the test
  function automatic void ecc_finish_primary(bit [3:0] wait_for);
    bit [31:0] loop;
    ecc_pkt(lui(8, 20'(ECC_FLAGS >> 12)));
    for (int c = 1; c < NCTX; c++) begin
      if (!wait_for[c]) continue;
      loop = ecc_at;
      ecc_op(lw(21, 8, int'(ECC_FLAGS[11:0]) + 4 * c));
      ecc_op(beq(21, 0, rel(ecc_at, loop)));
    end
    ecc_op(fence());
    ecc_pkt(lui(8, 20'h80000), addi(9, 0, 1));
    ecc_op(sw(9, 8, -16));
    ecc_op(jal(0, rel(ecc_at, ecc_at)));
  endfunction

  // one data word of the block, known to the model
  function automatic void ecc_data(int index, bit [31:0] value, bit [31:0] base = ECC_DATA);
    ecc_words[base+4*index] = value;
  endfunction

  function automatic bit [31:0] ecc_pattern(int index);
    return 32'h5A00_0000 | (32'(index) << 12) | 32'h0000_0C3C ^ 32'(index * 32'h0101);
  endfunction

  // program and data in with the flags cleared, before any error is planted
  task automatic ecc_load();
    for (int c = 0; c < NCTX; c++) ecc_words[ECC_FLAGS+4*c] = 0;
    load_words(ecc_words);
  endtask

  // context 0 started, the others as asked
  task automatic ecc_start(bit [31:0] secondary_pc[NCTX]);
    dkd_tb_pkg::checking = 1;
    start_context(0, boot_addr);
    for (int c = 1; c < NCTX; c++) if (secondary_pc[c] != 0) start_context(c, secondary_pc[c]);
  endtask

  // the error registers after reset, written and read back. The common reset
  // sequence leaves them out so that the timing of the other tests stays as it was
  task automatic ecc_reset_registers();
    apb_expect(16'h0200, 32'hFFFF_FFFF, 32'h3);
    for (int i = 1; i < 8; i++) apb_expect(16'h0200 + 16'(4 * i), 32'hFFFF_FFFF, 32'h0);
    apb_write(16'h0208, 32'h1);
    apb_write(16'h020C, 32'h1);
    apb_write(16'h0200, 32'h0);
    apb_expect(16'h0200, 32'hFFFF_FFFF, 32'h0);
    apb_write(16'h0200, 32'h3);
    apb_write(16'h0210, 32'h0000_1234, 4'h3);
    apb_write(16'h0214, 32'h0000_BEEF, 4'h2);
    apb_expect(16'h0210, 32'hFFFF_FFFF, 32'h0000_1234);
    apb_expect(16'h0214, 32'hFFFF_FFFF, 32'h0000_BE00);
    apb_write(16'h0210, 32'h0);
    apb_write(16'h0214, 32'h0);
    apb_write(16'h0218, 32'h0000_0033);
    apb_expect(16'h0218, 32'hFFFF_FFFF, 32'h0000_0033);
    apb_write(16'h0218, 32'h0);
    apb_write(16'h0204, 32'hF);
    ecc_check_registers(" after reset");
  endtask

  task automatic ecc_program_reset();
    ecc_words.delete();
    boot_addr = 32'h100;
    reset_halted(8);
    reset_register_checks();
    ecc_reset_registers();
  endtask

  // a dma write of one beat with the response the model expects
  task automatic ecc_dma_write(bit [31:0] addr, bit [63:0] data, bit [7:0] strb);
    bit [63:0] beats[$];
    bit [7:0] strobes[$];
    bit [1:0] resp;
    bit ok;
    bit dropped;
    beats = '{data};
    strobes = '{strb};
    u_dma.write_burst(4'h2, {addr[31:3], 3'b000}, 8'd0, 3'd3, BURST_INCR, beats, strobes, resp, ok);
    dropped = iss.ecc_dma_beat(addr, data, strb);
    if (!ok || resp != (dropped ? RESP_SLVERR : RESP_OKAY))
      dkd_tb_pkg::fail($sformatf("dma write of %08x strobes %02x: ok %0d resp %0d, model %s", addr, strb, ok, resp,
                                 dropped ? "SLVERR" : "OKAY"));
  endtask

  // the end of an error checking test: registers, codewords and the usual checks
  task automatic ecc_finish();
    wait_end();
    halt_all();
    stop_traffic();
    ecc_check_registers(" at the end");
    final_checks();
    compare_codewords();
    ecc_check_registers(" after the read-back");
    $display("ecc: %0d reports, %0d faults and %0d dropped stores in the model", iss.ecc_reports, iss.ecc_faults,
             iss.ecc_drops);
  endtask
