  // debug port tasks and the debug tests, included in tb_top

  localparam int DBG_HALT_POLLS = 400;
  localparam bit [15:0] DBG_CTRL = 16'h0000;
  localparam bit [15:0] DBG_STATUS = 16'h0004;
  localparam bit [15:0] DBG_PC = 16'h0008;
  localparam bit [15:0] DBG_CAUSE = 16'h000C;
  localparam bit [15:0] DBG_SEL = 16'h0010;
  localparam bit [15:0] DBG_DATA = 16'h0014;
  localparam bit [15:0] DBG_CFG = 16'h0018;
  localparam bit [15:0] BP_BASE = 16'h2400;
  localparam bit [15:0] WP_BASE = 16'h2420;
  localparam bit [15:0] DBG_MEM_ADDR = 16'h2440;
  localparam bit [15:0] DBG_MEM_DATA = 16'h2444;
  localparam bit [15:0] SEL_CSR = 16'h1000;
  localparam bit [15:0] SEL_ACC = 16'h0020;

  bit [31:0] debug_device_words[bit [31:0]];
  longint debug_accesses = 0;
  longint debug_halts = 0;
  longint debug_steps = 0;

  function automatic bit [15:0] dbg_reg(int c, bit [15:0] offset);
    return SYS_DBG + 16'(256 * c) + offset;
  endfunction

  task automatic apb_access(bit write, bit [15:0] offset, bit [31:0] wdata, bit [3:0] strb, bit expect_error,
                            output bit [31:0] rdata, output bit slverr);
    bit ok;
    apb_call(write, offset, wdata, strb, rdata, slverr, ok);
    if (!ok) dkd_tb_pkg::fail($sformatf("apb %s of %04x cut short", write ? "write" : "read", offset));
    else if (slverr != expect_error)
      dkd_tb_pkg::fail($sformatf("apb %s of %04x: pslverr %0d, expected %0d", write ? "write" : "read", offset, slverr,
                                 expect_error));
    debug_accesses++;
  endtask

  // the model learns of a halt only when the status shows it, and then checks the boundary
  task automatic do_wait_halted(int c, int polls = DBG_HALT_POLLS);
    bit [31:0] status;
    bit [31:0] cause;
    bit [31:0] pc;
    string err;
    for (int i = 0; i < polls; i++) begin
      apb_read(dbg_reg(c, DBG_STATUS), status);
      if (status[0]) break;
    end
    if (!status[0]) begin
      dkd_tb_pkg::fail($sformatf("context %0d did not halt, DBG_STATUS %08x", c, status));
      return;
    end
    if (status[6:4] != 3'(ST_HALT)) dkd_tb_pkg::fail($sformatf("context %0d halted with state %0d", c, status[6:4]));
    apb_read(dbg_reg(c, DBG_CAUSE), cause);
    apb_read(dbg_reg(c, DBG_PC), pc);
    err = iss.halt_seen(c, cause, pc);
    if (err != "") dkd_tb_pkg::fail($sformatf("ctx %0d halt, cause %02x pc %08x:%s", c, cause, pc, err));
    debug_halts++;
  endtask

  // a step runs its packet to the end, and once the program has ended the primary's last loop can
  // hold the slot that the packet needs, so the wait gives up then and halt_all takes the halt over
  task automatic do_poll_halted(int c, output bit [31:0] halted);
    bit [31:0] status = 0;
    while (!status[0] && !end_seen) apb_read(dbg_reg(c, DBG_STATUS), status);
    halted = {31'd0, status[0]};
    if (status[0]) do_wait_halted(c);
  endtask

  task automatic do_halt(int c);
    apb_write(dbg_reg(c, DBG_CTRL), 32'h1);
    do_wait_halted(c);
  endtask

  // a context that the model finds halted is confirmed from DBG_STATUS, any other is halted
  task automatic do_stop(int c);
    if (!iss.is_halted(c)) do_halt(c);
    else if (iss.halt_unseen[c]) do_wait_halted(c);
  endtask

  task automatic do_resume(int c);
    apb_write(dbg_reg(c, DBG_CTRL), 32'h2);
  endtask

  task automatic dbg_expect_cause(int c, int cause);
    if (iss.halt_cause[c] != 6'(1 << cause))
      dkd_tb_pkg::fail($sformatf("context %0d halted with cause %02x, the test expected bit %0d", c,
                                 iss.halt_cause[c], cause));
  endtask

  // a step of a running context is refused
  task automatic do_step(int c);
    bit [31:0] rdata;
    bit slverr;
    bit halted = iss.is_halted(c);
    apb_access(1'b1, dbg_reg(c, DBG_CTRL), 32'h4, 4'hF, !halted, rdata, slverr);
    if (!halted) return;
    iss.sys_write(dbg_reg(c, DBG_CTRL), 32'h4, 4'hF);
    do_wait_halted(c);
    debug_steps++;
  endtask

  task automatic do_set_pc(int c, bit [31:0] pc);
    apb_write(dbg_reg(c, DBG_PC), pc);
    apb_expect(dbg_reg(c, DBG_PC), 32'hFFFF_FFFF, iss.pc[c]);
  endtask

  // one item of a context through DBG_SEL and DBG_DATA, checked against the model
  task automatic do_item_read(int c, bit [15:0] sel, output bit [31:0] data);
    bit [31:0] expected;
    bit [31:0] rdata;
    bit slverr;
    bit free;
    bit halted = iss.is_halted(c);
    apb_access(1'b1, dbg_reg(c, DBG_SEL), {16'd0, sel}, 4'hF, !halted, rdata, slverr);
    if (halted) iss.sys_write(dbg_reg(c, DBG_SEL), {16'd0, sel}, 4'hF);
    apb_access(1'b0, dbg_reg(c, DBG_DATA), 32'h0, 4'h0, !(halted && iss.dbg_item_exists(sel)), data, slverr);
    if (!halted || !iss.dbg_item_exists(sel)) return;
    expected = iss.dbg_item_read(c, sel, free);
    if (!free && data != expected)
      dkd_tb_pkg::fail($sformatf("ctx %0d debug read of item %04x: %08x, model %08x", c, sel, data, expected));
  endtask

  task automatic do_item_write(int c, bit [15:0] sel, bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    bit halted = iss.is_halted(c);
    apb_access(1'b1, dbg_reg(c, DBG_SEL), {16'd0, sel}, 4'hF, !halted, rdata, slverr);
    if (halted) iss.sys_write(dbg_reg(c, DBG_SEL), {16'd0, sel}, 4'hF);
    apb_access(1'b1, dbg_reg(c, DBG_DATA), data, 4'hF, !(halted && iss.dbg_item_exists(sel)), rdata, slverr);
    if (halted && iss.dbg_item_exists(sel)) iss.dbg_item_write(c, sel, data);
  endtask

  // a debug read of a device or cacheable word is one read on the shared secondary id
  task automatic take_debug_read(bit [31:0] addr, output bit [31:0] bus_word);
    bus_word = 0;
    foreach (iss.dev_reads[i]) begin
      if (iss.dev_reads[i].addr != addr || iss.dev_reads[i].size != 3'd2) continue;
      if (iss.dev_reads[i].id != 3'd7)
        dkd_tb_pkg::fail($sformatf("debug read of %08x on read id %0d, expected 7", addr, iss.dev_reads[i].id));
      bus_word = 32'(iss.dev_reads[i].data >> (8 * addr[3:0]));
      iss.dev_reads.delete(i);
      return;
    end
    dkd_tb_pkg::fail($sformatf("debug read of %08x never reached the bus as a word read", addr));
  endtask

  task automatic take_debug_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [127:0] lanes;
    bit [15:0] lane_strb;
    foreach (u_mem.write_log[i]) begin
      if (u_mem.write_log[i].addr[31:2] != addr[31:2]) continue;
      lanes = u_mem.write_log[i].data >> (8 * {addr[3:2], 2'b00});
      lane_strb = u_mem.write_log[i].strb >> {addr[3:2], 2'b00};
      if (lane_strb[3:0] != strb || (lanes[31:0] & strobe_merge(32'h0, 32'hFFFF_FFFF, strb)) !=
          (data & strobe_merge(32'h0, 32'hFFFF_FFFF, strb)))
        continue;
      u_mem.write_log.delete(i);
      return;
    end
    dkd_tb_pkg::fail($sformatf("debug write %08x=%08x strobes %x never reached the bus", addr, data, strb));
  endtask

  function automatic bit [31:0] byte_mask(bit [3:0] strb);
    return strobe_merge(32'h0, 32'hFFFF_FFFF, strb);
  endfunction

  function automatic bit [31:0] known_mask(bit [31:0] addr);
    bit [3:0] valid = 0;
    if (region_of(addr) == REGION_DTCM) valid = iss.dtcm_valid[addr[16:2]];
    if (region_of(addr) == REGION_ITCM) valid = iss.itcm_valid[addr[15:2]];
    return byte_mask(valid);
  endfunction

  task automatic do_mem_read(bit [31:0] addr, output bit [31:0] data);
    bit [31:0] rdata;
    bit [31:0] bus_word;
    bit slverr;
    bit error = iss.debug_mem_error(addr);
    addr = {addr[31:2], 2'b00};
    dkd_tb_pkg::apply_drains();
    if (iss.ecc_debug_read(addr)) error = 1;
    apb_write(DBG_MEM_ADDR, addr);
    apb_access(1'b0, DBG_MEM_DATA, 32'h0, 4'h0, error, data, slverr);
    if (iss.debug_mem_bus(addr)) begin
      take_debug_read(addr, bus_word);
      if (!error && data != bus_word)
        dkd_tb_pkg::fail($sformatf("debug read of %08x: %08x, the bus returned %08x", addr, data, bus_word));
      if (!error && debug_device_words.exists(addr) && data != debug_device_words[addr])
        dkd_tb_pkg::fail($sformatf("debug read of %08x: %08x, last debug write %08x", addr, data,
                                   debug_device_words[addr]));
    end else if (!error && (data & known_mask(addr)) != (iss.read_word(addr) & known_mask(addr))) begin
      dkd_tb_pkg::fail($sformatf("debug read of %08x: %08x, model %08x under mask %08x", addr, data,
                                 iss.read_word(addr), known_mask(addr)));
    end
  endtask

  task automatic do_mem_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit slverr;
    bit error = iss.debug_mem_error(addr);
    bit tcm = region_of(addr) == REGION_ITCM || region_of(addr) == REGION_DTCM;
    addr = {addr[31:2], 2'b00};
    dkd_tb_pkg::apply_drains();
    // the model takes a tcm write, or its refusal, ahead of the access
    if (tcm && iss.ecc_debug_write(addr, data, strb)) error = 1;
    apb_write(DBG_MEM_ADDR, addr);
    apb_access(1'b1, DBG_MEM_DATA, data, strb, error, rdata, slverr);
    if (iss.debug_mem_bus(addr)) begin
      take_debug_write(addr, data, strb);
      if (!error)
        debug_device_words[addr] = strobe_merge(debug_device_words.exists(addr) ? debug_device_words[addr] :
                                                u_mem_word(addr), data, strb);
    end
  endtask

  // an apb read compared with the model wherever the model fixes the value
  task automatic apb_check(bit [15:0] offset, output bit [31:0] data);
    bit [31:0] expected;
    bit free;
    apb_read(offset, data);
    if (!sys_offset_mapped(offset)) return;
    expected = iss.sys_read(-1, offset, free);
    if (!free && data != expected)
      dkd_tb_pkg::fail($sformatf("apb read of %04x: %08x, model %08x", offset, data, expected));
  endtask

  function automatic bit [31:0] u_mem_word(bit [31:0] addr);
    bit [31:0] word;
    for (int b = 0; b < 4; b++) word[8*b+:8] = u_mem.mem.exists(addr + b) ? u_mem.mem[addr+b] : 8'h00;
    return word;
  endfunction

  task automatic do_set_break(int i, bit [31:0] addr, bit [3:0] contexts);
    apb_write(BP_BASE + 16'(8 * i), addr);
    apb_write(BP_BASE + 16'(8 * i) + 16'h4, {28'd0, contexts});
  endtask

  task automatic do_set_watch(int j, bit [31:0] addr, bit [3:0] contexts, bit loads, bit stores);
    apb_write(WP_BASE + 16'(8 * j), addr);
    apb_write(WP_BASE + 16'(8 * j) + 16'h4, {22'd0, stores, loads, 4'd0, contexts});
  endtask


  // The debug tests reach the primitives above only through this one process,
  // because the simulator expands a task at each of its call sites and the
  // tests make hundreds of calls.
  typedef enum int {
    CMD_WAIT_HALTED,
    CMD_POLL_HALTED,
    CMD_HALT,
    CMD_STOP,
    CMD_RESUME,
    CMD_STEP,
    CMD_SET_PC,
    CMD_ITEM_READ,
    CMD_ITEM_WRITE,
    CMD_MEM_READ,
    CMD_MEM_WRITE,
    CMD_SET_BREAK,
    CMD_SET_WATCH,
    CMD_WRITE,
    CMD_EXPECT,
    CMD_READ,
    CMD_CHECK
  } debug_command_e;

  typedef struct packed {
    debug_command_e command;
    int ctx;
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] d;
  } debug_request_t;

  mailbox #(debug_request_t) debug_requests = new();
  mailbox #(bit [31:0]) debug_results = new();
  semaphore debug_turn = new(1);

  initial begin
    debug_request_t request;
    bit [31:0] result;
    forever begin
      debug_requests.get(request);
      result = 0;
      case (request.command)
        CMD_WAIT_HALTED: do_wait_halted(request.ctx, int'(request.a));
        CMD_POLL_HALTED: do_poll_halted(request.ctx, result);
        CMD_HALT: do_halt(request.ctx);
        CMD_STOP: do_stop(request.ctx);
        CMD_RESUME: do_resume(request.ctx);
        CMD_STEP: do_step(request.ctx);
        CMD_SET_PC: do_set_pc(request.ctx, request.a);
        CMD_ITEM_READ: do_item_read(request.ctx, request.a[15:0], result);
        CMD_ITEM_WRITE: do_item_write(request.ctx, request.a[15:0], request.b);
        CMD_MEM_READ: do_mem_read(request.a, result);
        CMD_MEM_WRITE: do_mem_write(request.a, request.b, request.d[3:0]);
        CMD_SET_BREAK: do_set_break(request.ctx, request.a, request.b[3:0]);
        CMD_SET_WATCH: do_set_watch(request.ctx, request.a, request.b[3:0], request.d[0], request.d[1]);
        CMD_WRITE: apb_write(request.a[15:0], request.b, request.d[3:0]);
        CMD_EXPECT: apb_expect(request.a[15:0], request.d, request.b);
        CMD_READ: apb_read(request.a[15:0], result);
        CMD_CHECK: apb_check(request.a[15:0], result);
        default: ;
      endcase
      debug_results.put(result);
    end
  end

  task automatic debug_command(debug_command_e command, int c, bit [31:0] a, bit [31:0] b, bit [31:0] d,
                               output bit [31:0] result);
    debug_request_t request;
    request.command = command;
    request.ctx = c;
    request.a = a;
    request.b = b;
    request.d = d;
    debug_turn.get(1);
    debug_requests.put(request);
    debug_results.get(result);
    debug_turn.put(1);
  endtask

  task automatic dbg_wait_halted(int c, int polls = DBG_HALT_POLLS);
    bit [31:0] unused;
    debug_command(CMD_WAIT_HALTED, c, polls, 0, 0, unused);
  endtask

  task automatic dbg_poll_halted(int c, output bit halted);
    bit [31:0] result;
    debug_command(CMD_POLL_HALTED, c, 0, 0, 0, result);
    halted = result[0];
  endtask

  task automatic dbg_halt(int c);
    bit [31:0] unused;
    debug_command(CMD_HALT, c, 0, 0, 0, unused);
  endtask

  task automatic dbg_stop(int c);
    bit [31:0] unused;
    debug_command(CMD_STOP, c, 0, 0, 0, unused);
  endtask

  task automatic dbg_resume(int c);
    bit [31:0] unused;
    debug_command(CMD_RESUME, c, 0, 0, 0, unused);
  endtask

  task automatic dbg_step(int c);
    bit [31:0] unused;
    debug_command(CMD_STEP, c, 0, 0, 0, unused);
  endtask

  task automatic dbg_set_pc(int c, bit [31:0] pc);
    bit [31:0] unused;
    debug_command(CMD_SET_PC, c, pc, 0, 0, unused);
  endtask

  task automatic dbg_item_read(int c, bit [15:0] sel, output bit [31:0] data);
    debug_command(CMD_ITEM_READ, c, {16'd0, sel}, 0, 0, data);
  endtask

  task automatic dbg_item_write(int c, bit [15:0] sel, bit [31:0] data);
    bit [31:0] unused;
    debug_command(CMD_ITEM_WRITE, c, {16'd0, sel}, data, 0, unused);
  endtask

  task automatic dbg_mem_read(bit [31:0] addr, output bit [31:0] data);
    debug_command(CMD_MEM_READ, 0, addr, 0, 0, data);
  endtask

  task automatic dbg_mem_write(bit [31:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    debug_command(CMD_MEM_WRITE, 0, addr, data, {28'd0, strb}, unused);
  endtask

  task automatic dbg_set_break(int i, bit [31:0] addr, bit [3:0] contexts);
    bit [31:0] unused;
    debug_command(CMD_SET_BREAK, i, addr, {28'd0, contexts}, 0, unused);
  endtask

  task automatic dbg_set_watch(int j, bit [31:0] addr, bit [3:0] contexts, bit loads, bit stores);
    bit [31:0] unused;
    debug_command(CMD_SET_WATCH, j, addr, {28'd0, contexts}, {30'd0, stores, loads}, unused);
  endtask

  task automatic host_write(bit [15:0] offset, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    debug_command(CMD_WRITE, 0, {16'd0, offset}, data, {28'd0, strb}, unused);
  endtask

  task automatic host_expect(bit [15:0] offset, bit [31:0] mask, bit [31:0] expected);
    bit [31:0] unused;
    debug_command(CMD_EXPECT, 0, {16'd0, offset}, expected, mask, unused);
  endtask

  task automatic host_read(bit [15:0] offset, output bit [31:0] data);
    debug_command(CMD_READ, 0, {16'd0, offset}, 0, 0, data);
  endtask

  task automatic host_check(bit [15:0] offset);
    bit [31:0] unused;
    debug_command(CMD_CHECK, 0, {16'd0, offset}, 0, 0, unused);
  endtask

  // programs of the debug tests
  localparam bit [31:0] DBG_DATA0 = 32'h0002_1000;
  localparam bit [31:0] DBG_DATA1 = 32'h0002_2000;
  localparam bit [31:0] DBG_LOOP0 = 32'h0000_0120;
  localparam bit [31:0] DBG_LOAD0 = 32'h0000_0130;
  localparam bit [31:0] DBG_LOOP1 = 32'h0000_0410;
  localparam bit [31:0] DBG_LOOP2 = 32'h0000_0650;
  localparam bit [31:0] DBG_MTVEC2 = 32'h0000_2000;
  localparam int DBG_SOURCE2 = 7;
  localparam bit [31:0] DBG_HANDLER2 = DBG_MTVEC2 + 64 * (16 + DBG_SOURCE2);
  localparam bit [31:0] DBG_EBREAK3 = 32'h0000_0830;
  localparam bit [31:0] DBG_TRAP3 = 32'h0000_3000;
  localparam bit [4:0] DBG_EXIT_REG = 5'd20;

  // every loop ends once the host writes x20, and context 0 then ends the test
  task automatic debug_program(ref bit [31:0] words[bit [31:0]]);
    put_packet(words, 32'h0, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h0, 32'h0)));

    // context 0, the primary, fills every slot in one packet of three
    put_packet(words, 32'h100, lui(8, 20'h21), addi(5, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, 32'h110, addi(6, 0, 7), addi(12, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, DBG_LOOP0, addi(5, 5, 1), addi(6, 6, 3), mul(7, 5, 6), sw(5, 8, 0));
    put_packet(words, DBG_LOAD0, addi(9, 9, 1), OP_NOP, dkd_asm_pkg::mac(3'b000, 2'd0, 1'b0, 1'b0, 0, 5, 6),
               lw(10, 8, 4));
    put_packet(words, 32'h140, OP_NOP, OP_NOP, OP_NOP, sw(6, 8, 4));
    // slot 3 is left free once a pass, because the secondary loops need it and the primary always wins it
    put_packet(words, 32'h150, addi(12, 12, 2), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, 32'h160, OP_NOP, OP_NOP, OP_NOP, beq(DBG_EXIT_REG, 0, rel(32'h160, DBG_LOOP0)));
    put_packet(words, 32'h170, lui(28, 20'h80000), addi(29, 0, 1), OP_NOP, OP_NOP);
    put_packet(words, 32'h180, OP_NOP, OP_NOP, OP_NOP, sw(29, 28, -16));
    put_packet(words, 32'h190, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h190, 32'h190)));

    // context 1, whose four-operation packet splits around the primary
    put_packet(words, 32'h400, lui(8, 20'h22), addi(5, 0, 0), OP_NOP, OP_NOP);
    put_packet(words, DBG_LOOP1, addi(5, 5, 1), addi(6, 6, 5), mul(7, 5, 5), sw(5, 8, 8));
    put_packet(words, 32'h420, addi(9, 9, 1), OP_NOP, OP_NOP, lw(10, 8, 8));
    put_packet(words, 32'h430, OP_NOP, OP_NOP, OP_NOP, beq(DBG_EXIT_REG, 0, rel(32'h430, DBG_LOOP1)));
    put_packet(words, 32'h440, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h440, 32'h440)));

    // context 2, a vectored interrupt on source 7
    put_packet(words, 32'h600, lui(1, 20'h2), addi(2, 0, 1), OP_NOP, OP_NOP);
    put_packet(words, 32'h610, addi(1, 1, 1), slli(2, 2, 11), OP_NOP, OP_NOP);
    put_packet(words, 32'h620, OP_NOP, OP_NOP, OP_NOP, csrrw(0, CSR_MTVEC, 1));
    put_packet(words, 32'h630, OP_NOP, OP_NOP, OP_NOP, csrrw(0, CSR_MIE, 2));
    put_packet(words, 32'h640, OP_NOP, OP_NOP, OP_NOP, csrrsi(0, CSR_MSTATUS, 5'd8));
    put_packet(words, DBG_LOOP2, addi(5, 5, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, 32'h660, OP_NOP, OP_NOP, OP_NOP, beq(DBG_EXIT_REG, 0, rel(32'h660, DBG_LOOP2)));
    put_packet(words, 32'h670, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h670, 32'h670)));
    put_packet(words, DBG_HANDLER2, addi(21, 21, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, DBG_HANDLER2 + 16, OP_NOP, OP_NOP, OP_NOP, mret());

    // context 3, an ebreak in its loop and a handler that steps over it
    put_packet(words, 32'h800, lui(1, 20'h3), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, 32'h810, OP_NOP, OP_NOP, OP_NOP, csrrw(0, CSR_MTVEC, 1));
    put_packet(words, 32'h820, addi(5, 5, 1), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, DBG_EBREAK3, OP_NOP, OP_NOP, OP_NOP, ebreak());
    put_packet(words, 32'h840, OP_NOP, OP_NOP, OP_NOP, beq(DBG_EXIT_REG, 0, rel(32'h840, 32'h820)));
    put_packet(words, 32'h850, OP_NOP, OP_NOP, OP_NOP, jal(0, rel(32'h850, 32'h850)));
    put_packet(words, DBG_TRAP3, OP_NOP, OP_NOP, OP_NOP, csrrs(3, CSR_MEPC, 0));
    put_packet(words, DBG_TRAP3 + 16, addi(3, 3, 16), OP_NOP, OP_NOP, OP_NOP);
    put_packet(words, DBG_TRAP3 + 32, OP_NOP, OP_NOP, OP_NOP, csrrw(0, CSR_MEPC, 3));
    put_packet(words, DBG_TRAP3 + 48, OP_NOP, OP_NOP, OP_NOP, mret());

    for (int i = 0; i < 4; i++) begin
      words[DBG_DATA0+4*i] = 32'h1000 + i;
      words[DBG_DATA1+4*i] = 32'h2000 + i;
    end
  endtask

  // registers and accumulators are written over debug before a context starts, so the model knows them all.
  // x20 starts at 0, because any other value ends the loops after their first pass
  task automatic debug_start_context(int c, bit [31:0] pc);
    dbg_stop(c);
    for (int r = 1; r < 32; r++) dbg_item_write(c, 16'(r), (r == DBG_EXIT_REG) ? 32'h0 : next_random(rng));
    for (int a = 0; a < 8; a++) dbg_item_write(c, SEL_ACC + 16'(a), next_random(rng));
    dbg_set_pc(c, pc);
    dbg_resume(c);
  endtask

  bit [31:0] debug_words[bit [31:0]];

  task automatic debug_start(int contexts);
    boot_addr = 32'h100;
    debug_words.delete();
    debug_program(debug_words);
    reset_halted(8);
    load_words(debug_words);
    host_write(16'h1000 + 16'(4 * DBG_SOURCE2), 32'h0000_0233);
    dkd_tb_pkg::checking = 1;
    debug_start_context(0, boot_addr);
    if (contexts > 1) debug_start_context(1, 32'h400);
    if (contexts > 2) debug_start_context(2, 32'h600);
    if (contexts > 3) debug_start_context(3, 32'h800);
    repeat (200) tick();
  endtask

  // every running context is halted, told to leave its loop and resumed, then the test ends
  task automatic debug_finish();
    for (int c = 0; c < NCTX; c++) begin
      if (iss.state[c] == ST_FREE) continue;
      dbg_stop(c);
      dbg_item_write(c, {11'd0, DBG_EXIT_REG}, 32'h1);
      dbg_item_write(c, SEL_CSR + 16'(CSR_MIE), 32'h0);
      host_write(dbg_reg(c, DBG_CFG), 32'h0);
    end
    for (int i = 0; i < 4; i++) host_write(BP_BASE + 16'(8 * i) + 16'h4, 32'h0);
    for (int j = 0; j < 2; j++) host_write(WP_BASE + 16'(8 * j) + 16'h4, 32'h0);
    for (int c = NCTX - 1; c >= 0; c--) if (iss.state[c] == ST_HALT) dbg_resume(c);
    wait_end();
    halt_all();
    final_checks();
    $display("debug: %0d apb accesses, %0d halts checked, %0d steps", debug_accesses, debug_halts, debug_steps);
  endtask

  // halt, resume and step of the primary and a secondary, every item read and written
  task automatic test_debug_halt();
    bit [31:0] data;
    bit [31:0] rdata;
    bit slverr;
    debug_start(2);

    // a running context refuses items and steps, and ignores a pc write
    dbg_item_read(1, 16'd5, data);
    dbg_item_write(1, 16'd5, 32'h1234);
    dbg_step(1);
    host_write(dbg_reg(1, DBG_PC), 32'h0000_0700);

    for (int c = 0; c < 2; c++) begin
      dbg_halt(c);
      dbg_expect_cause(c, HALT_REQUEST);
      host_expect(dbg_reg(c, DBG_STATUS), 32'h0000_0071, 32'h41);
      host_expect(dbg_reg(c, DBG_PC), 32'hFFFF_FFFF, iss.pc[c]);
      for (int r = 0; r < 32; r++) dbg_item_read(c, 16'(r), data);
      for (int a = 0; a < 8; a++) dbg_item_read(c, SEL_ACC + 16'(a), data);
      foreach (csr_list[i]) dbg_item_read(c, SEL_CSR + 16'(csr_list[i]), data);

      // writes, each read back through the model
      dbg_item_write(c, 16'd0, 32'hDEAD_BEEF);
      dbg_item_read(c, 16'd0, data);
      dbg_item_write(c, 16'd6, 32'h0000_0100 + c);
      dbg_item_write(c, 16'd31, 32'hA5A5_0000 + c);
      dbg_item_read(c, 16'd31, data);
      dbg_item_write(c, SEL_ACC + 16'd2, 32'h8765_4321);
      dbg_item_write(c, SEL_ACC + 16'd3, 32'h0000_00C3);
      dbg_item_read(c, SEL_ACC + 16'd2, data);
      dbg_item_read(c, SEL_ACC + 16'd3, data);
      dbg_item_write(c, SEL_CSR + 16'(CSR_MSCRATCH), 32'h5A5A_0000 + c);
      dbg_item_write(c, SEL_CSR + 16'(CSR_MISA), 32'h0);
      dbg_item_write(c, SEL_CSR + 16'(CSR_MHARTID), 32'h3);
      dbg_item_write(c, SEL_CSR + 16'(CSR_MEPC), 32'h0000_0556);
      foreach (csr_list[i]) dbg_item_read(c, SEL_CSR + 16'(csr_list[i]), data);

      // selectors that do not exist
      dbg_item_read(c, 16'h0028, data);
      dbg_item_read(c, SEL_CSR + 16'h123, data);
      dbg_item_write(c, SEL_CSR + 16'h7FF, 32'h1);
      dbg_item_read(c, 16'h4000, data);

      // steps, a pc write and a step from the new pc
      for (int s = 0; s < 6; s++) begin
        dbg_step(c);
        dbg_expect_cause(c, HALT_STEP);
        dbg_item_read(c, 16'd5, data);
        dbg_item_read(c, 16'd12, data);
      end
      dbg_set_pc(c, (c == 0) ? DBG_LOOP0 + 16 : DBG_LOOP1);
      dbg_step(c);
      dbg_item_read(c, 16'd9, data);
      dbg_set_pc(c, (c == 0) ? DBG_LOOP0 : DBG_LOOP1);
      dbg_resume(c);
      repeat (50 + random_below(50)) tick();
    end

    // halt both, resume in the other order, a halt request to a halted context changes nothing
    dbg_halt(1);
    dbg_halt(0);
    host_write(dbg_reg(0, DBG_CTRL), 32'h1);
    dbg_wait_halted(0);
    dbg_resume(1);
    repeat (40) tick();
    dbg_resume(0);
    repeat (40) tick();
    apb_access(1'b1, dbg_reg(0, DBG_SEL), 32'h5, 4'hF, 1'b1, rdata, slverr);
    debug_finish();
  endtask

  int csr_list[$] = '{CSR_MSTATUS, CSR_MISA, CSR_MIE, CSR_MTVEC, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL,
                      CSR_MINSTRET, CSR_MINSTRETH, CSR_MHARTID, CSR_PRIO, CSR_PRIMARY, CSR_LEVEL, CSR_MCYCLE,
                      CSR_MIP, CSR_CYCLE, CSR_INSTRET};

  // breakpoints on both contexts and on a handler's first packet, and ebreak under DBG_CFG
  task automatic test_debug_break();
    bit [31:0] data;
    debug_start(4);

    // primary and secondary loops, halted at the same packet on every pass. Breakpoints,
    // watchpoints and DBG_CFG change only while the contexts they concern are halted, because a
    // packet already past the compare when the register changes is not halted
    dbg_halt(0);
    dbg_halt(1);
    dbg_set_break(0, DBG_LOOP0 + 16, 4'b0001);
    dbg_set_break(1, DBG_LOOP1, 4'b0010);
    dbg_resume(0);
    dbg_resume(1);
    for (int pass = 0; pass < 3; pass++) begin
      dbg_wait_halted(0);
      dbg_expect_cause(0, HALT_BREAK);
      dbg_item_read(0, 16'd5, data);
      dbg_wait_halted(1);
      dbg_expect_cause(1, HALT_BREAK);
      dbg_item_read(1, 16'd5, data);
      dbg_resume(0);
      dbg_resume(1);
    end

    // a step from a breakpoint passes it, the loop comes back to it
    dbg_wait_halted(0);
    dbg_step(0);
    dbg_expect_cause(0, HALT_STEP);
    dbg_resume(0);
    dbg_wait_halted(0);
    dbg_expect_cause(0, HALT_BREAK);
    dbg_set_break(0, 32'h0, 4'b0000);
    dbg_resume(0);
    dbg_wait_halted(1);
    dbg_set_break(1, 32'h0, 4'b0000);
    dbg_resume(1);

    // the first packet of the handler of context 2
    dbg_set_break(2, DBG_HANDLER2, 4'b0100);
    for (int i = 0; i < 3; i++) begin
      repeat (30 + random_below(40)) tick();
      u_irq.set_level(DBG_SOURCE2, 1'b1);
      repeat (2) tick();
      u_irq.set_level(DBG_SOURCE2, 1'b0);
      dbg_wait_halted(2);
      dbg_expect_cause(2, HALT_BREAK);
      dbg_item_read(2, SEL_CSR + 16'(CSR_MCAUSE), data);
      dbg_item_read(2, SEL_CSR + 16'(CSR_MEPC), data);
      dbg_item_read(2, 16'd21, data);
      dbg_resume(2);
    end
    dbg_set_break(2, 32'h0, 4'b0000);

    // a breakpoint masked to another context never halts this one
    dbg_set_break(3, DBG_LOOP2, 4'b1000);
    repeat (300) tick();

    // ebreak halts context 3 only while DBG_CFG.EBREAK is set
    dbg_halt(3);
    host_write(dbg_reg(3, DBG_CFG), 32'h1);
    dbg_resume(3);
    dbg_wait_halted(3);
    dbg_expect_cause(3, HALT_EBREAK);
    dbg_resume(3);
    dbg_wait_halted(3);
    dbg_expect_cause(3, HALT_EBREAK);
    dbg_set_pc(3, DBG_EBREAK3 + 16);
    dbg_resume(3);
    dbg_wait_halted(3);
    host_write(dbg_reg(3, DBG_CFG), 32'h0);
    dbg_resume(3);
    repeat (200) tick();
    dbg_halt(3);
    dbg_item_read(3, SEL_CSR + 16'(CSR_MCAUSE), data);
    dbg_item_read(3, 16'd3, data);
    debug_finish();
  endtask

  // watchpoints on the store of a split secondary packet and on loads and stores of the primary.
  // the first packet after a resume or a step is not checked, so a resume goes on past the hit
  task automatic test_debug_watch();
    bit [31:0] data;
    debug_start(2);

    dbg_halt(1);
    dbg_set_watch(0, DBG_DATA1 + 8, 4'b0010, 1'b0, 1'b1);
    dbg_resume(1);
    for (int pass = 0; pass < 3; pass++) begin
      dbg_wait_halted(1);
      dbg_expect_cause(1, HALT_WATCH);
      dbg_mem_read(DBG_DATA1 + 8, data);
      dbg_item_read(1, 16'd5, data);
      dbg_item_read(1, 16'd6, data);
      dbg_item_read(1, 16'd7, data);
      if (pass == 1) begin
        dbg_step(1);
        dbg_expect_cause(1, HALT_STEP);
        dbg_mem_read(DBG_DATA1 + 8, data);
      end
      dbg_resume(1);
    end
    dbg_wait_halted(1);
    host_write(WP_BASE + 16'h4, 32'h0);
    dbg_resume(1);

    // loads only, then loads and stores, whose store in the packet after the load halts
    dbg_halt(0);
    dbg_set_watch(1, DBG_DATA0 + 4, 4'b0001, 1'b1, 1'b0);
    dbg_resume(0);
    for (int pass = 0; pass < 2; pass++) begin
      dbg_wait_halted(0);
      dbg_expect_cause(0, HALT_WATCH);
      dbg_item_read(0, 16'd10, data);
      dbg_resume(0);
    end
    dbg_wait_halted(0);
    dbg_set_watch(1, DBG_DATA0 + 4, 4'b0001, 1'b1, 1'b1);
    dbg_resume(0);
    dbg_wait_halted(0);
    dbg_expect_cause(0, HALT_WATCH);
    if (iss.pc[0] != DBG_LOAD0 + 16)
      dkd_tb_pkg::fail($sformatf("store watchpoint halted the primary at %08x, not at its store %08x", iss.pc[0],
                                 DBG_LOAD0 + 16));
    dbg_mem_read(DBG_DATA0 + 4, data);
    host_write(WP_BASE + 16'hC, 32'h0);
    dbg_resume(0);
    debug_finish();
  endtask

  // debug memory access to both tcms, the device region and every error
  task automatic test_debug_mem();
    bit [31:0] data;
    bit [31:0] addr;
    debug_start(2);
    dbg_halt(1);

    // tcm words of a halted and of a running context, with byte strobes
    for (int i = 0; i < 4; i++) dbg_mem_read(DBG_DATA1 + 4 * i, data);
    dbg_mem_write(DBG_DATA1 + 12, 32'hCAFE_0001);
    dbg_mem_read(DBG_DATA1 + 12, data);
    dbg_mem_write(DBG_DATA1 + 12, 32'h5500_7700, 4'b1010);
    dbg_mem_read(DBG_DATA1 + 12, data);
    for (int i = 0; i < 40; i++) begin
      addr = DTCM_BASE + 32'h8000 + 4 * random_below(2048);
      dbg_mem_write(addr, next_random(rng), 4'(random_below(15) + 1));
      dbg_mem_read(addr, data);
    end
    for (int i = 0; i < 8; i++) dbg_mem_read(32'h100 + 4 * i, data);
    dbg_mem_write(32'h0000_9000, 32'h0000_0013);
    dbg_mem_write(32'h0000_9004, 32'h1234_5678, 4'b0011);
    dbg_mem_read(32'h0000_9000, data);
    dbg_mem_read(32'h0000_9004, data);
    dbg_mem_read(32'h0000_FFFC, data);
    dbg_mem_write(32'h0003_FFFC, 32'h0BAD_F00D);
    dbg_mem_read(32'h0003_FFFC, data);

    // device and cacheable words over axi, uncached
    for (int i = 0; i < 8; i++) begin
      addr = DEV_BASE + 32'h0010_0000 + 4 * random_below(64);
      dbg_mem_write(addr, next_random(rng), 4'(random_below(15) + 1));
      dbg_mem_read(addr, data);
    end
    dbg_mem_write(32'h8000_1000, 32'h1357_9BDF);
    dbg_mem_read(32'h8000_1000, data);

    // errors: system registers, unmapped, axi error responses
    dbg_mem_read(SYS_BASE, data);
    dbg_mem_write(SYS_BASE + 32'h4, 32'h1);
    dbg_mem_read(32'h0001_0000, data);
    dbg_mem_write(32'h0005_0000, 32'h1);
    dbg_mem_read(32'h3FFF_FFFC, data);
    dbg_mem_read(DEV_SLVERR_LO + 32'h10, data);
    dbg_mem_write(DEV_SLVERR_LO + 32'h20, 32'h1);
    dbg_mem_read(DEV_DECERR_LO + 32'h10, data);
    dbg_mem_write(DEV_DECERR_LO + 32'h14, 32'h1);
    host_expect(DBG_MEM_ADDR, 32'hFFFF_FFFF, DEV_DECERR_LO + 32'h14);
    host_write(DBG_MEM_ADDR, 32'h0002_0003);
    host_expect(DBG_MEM_ADDR, 32'hFFFF_FFFF, 32'h0002_0000);
    dbg_mem_read(DBG_DATA1, data);
    dbg_resume(1);
    debug_finish();
  endtask

  // an interrupt that becomes pending while a context is halted, stepped with and without STEPIE
  task automatic test_debug_step_irq();
    bit [31:0] data;
    debug_start(3);
    for (int stepie = 0; stepie < 2; stepie++) begin
      repeat (50) tick();
      dbg_halt(2);
      host_write(dbg_reg(2, DBG_CFG), {30'd0, stepie[0], 1'b0});
      u_irq.set_level(DBG_SOURCE2, 1'b1);
      repeat (2) tick();
      u_irq.set_level(DBG_SOURCE2, 1'b0);
      repeat (20) tick();
      dbg_step(2);
      dbg_expect_cause(2, HALT_STEP);
      dbg_item_read(2, SEL_CSR + 16'(CSR_MCAUSE), data);
      dbg_item_read(2, SEL_CSR + 16'(CSR_MEPC), data);
      dbg_item_read(2, 16'd21, data);
      if (stepie == 1 && iss.pc[2] != DBG_HANDLER2)
        dkd_tb_pkg::fail($sformatf("step with STEPIE and an interrupt pending halted at %08x, not at the handler %08x",
                                   iss.pc[2], DBG_HANDLER2));
      if (stepie == 0 && iss.irqs[2] != 0)
        dkd_tb_pkg::fail("an interrupt was taken during a step without STEPIE");
      dbg_step(2);
      dbg_item_read(2, 16'd21, data);
      dbg_resume(2);
      repeat (100) tick();
      if (iss.irqs[2] != stepie + 1)
        dkd_tb_pkg::fail($sformatf("context 2 took %0d interrupts, expected %0d", iss.irqs[2], stepie + 1));
    end

    dbg_halt(2);
    for (int s = 0; s < 8; s++) dbg_step(2);
    dbg_resume(2);
    debug_finish();
  endtask

  // reset in the middle of a debug memory read, then debug accesses in the first cycle after reset
  task automatic test_debug_reset();
    bit [31:0] data;
    bit [31:0] rdata;
    bit slverr;
    bit ok;
    u_mem.configure(dkd_tb_pkg::seed + 3, 40, 50, 20, 40, 4);
    debug_start(2);
    host_write(DBG_MEM_ADDR, DEV_BASE + 32'h0020_0000);
    fork
      apb_call(1'b0, DBG_MEM_DATA, 32'h0, 4'h0, rdata, slverr, ok);
      begin
        while (!(s_apb_psel && s_apb_penable)) tick();
        repeat (3 + random_below(4)) tick();
        dkd_tb_pkg::checking = 0;
        rst_n <= 1'b0;
      end
    join
    if (ok) dkd_tb_pkg::fail("debug read across a reset completed");
    repeat (4) tick();
    u_mem.clear_memory();
    iss.forget_dtcm();
    iss.cmem.delete();
    iss.reset(1'b0, boot_addr);

    // first cycle after reset: a d-tcm word that no context writes, which the reset left alone
    iss.write_word(DBG_DATA0 + 8, debug_words[DBG_DATA0+8]);
    rst_n <= 1'b1;
    dbg_mem_read(DBG_DATA0 + 8, data);
    host_expect(dbg_reg(0, DBG_STATUS), 32'h0000_0071, 32'h41);
    dbg_item_read(0, SEL_CSR + 16'(CSR_MSTATUS), data);
    dbg_item_read(1, 16'd5, data);

    // the program again from its image
    u_mem.configure(dkd_tb_pkg::seed, 100, 100, 1, 3, 0);
    load_words(debug_words);
    dkd_tb_pkg::checking = 1;
    debug_start_context(0, boot_addr);
    debug_start_context(1, 32'h400);
    repeat (200) tick();
    debug_finish();
  endtask

  // debug traffic on the secondaries while the primary is timed: halts, register reads,
  // steps and d-tcm reads of the halted context's own data block (s0 of the random programs)
  bit debug_traffic_on = 0;
  bit debug_traffic_busy = 0;

  task automatic debug_traffic();
    bit [31:0] data;
    bit [31:0] base;
    int c;
    int steps;
    bit halted;
    debug_traffic_busy = 1;
    while (debug_traffic_on && !end_seen) begin
      repeat (100 + random_below(300)) tick();
      c = 1 + random_below(NCTX - 1);
      if (!debug_traffic_on || end_seen || iss.state[c] != ST_RUN || iss.retired[c] < 100) continue;
      // a halt is not held off by a partly issued packet, so it is awaited with the usual bound
      host_write(dbg_reg(c, DBG_CTRL), 32'h1);
      dbg_wait_halted(c);
      halted = 1;
      dbg_item_read(c, 16'd8, base);
      for (int i = 0; i < 3; i++) dbg_item_read(c, 16'(10 + random_below(8)), data);
      dbg_item_read(c, SEL_CSR + 16'(CSR_MEPC), data);
      dbg_item_read(c, SEL_CSR + 16'(CSR_MSTATUS), data);
      steps = random_below(4);
      for (int s = 0; s < steps && halted; s++) begin
        host_write(dbg_reg(c, DBG_CTRL), 32'h4);
        dbg_poll_halted(c, halted);
        if (halted) debug_steps++;
      end
      if (!halted) continue;
      // no i-tcm word here, because a primary that spins at full rate holds both banks and the read
      // would wait for as long as it spins
      for (int i = 0; i < 4; i++) dbg_mem_read(base + 4 * random_below(512), data);
      dbg_resume(c);
    end
    debug_traffic_busy = 0;
  endtask

  task automatic stop_debug_traffic();
    debug_traffic_on = 0;
    while (debug_traffic_busy) tick();
  endtask
