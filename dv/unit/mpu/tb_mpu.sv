`include "dkd_defs.vh"

module tb_mpu;

  localparam int NReg = 16;
  localparam int Rounds = 400;
  localparam int ChecksPerRound = 200;

  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic        m_mode;
  logic        we;
  logic [ 4:0] windex;
  logic [31:0] wdata;
  logic [ 4:0] rindex;
  logic [31:0] rdata;
  logic [ 4:0] dbg_rindex;
  logic [31:0] dbg_rdata;
  logic [31:5] fetch_addr;
  logic        fetch_fault;
  logic [31:5] data_addr;
  logic        load_fault;
  logic        store_fault;

  dkd_mpu u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .m_mode     (m_mode),
      .we         (we),
      .windex     (windex),
      .wdata      (wdata),
      .rindex     (rindex),
      .rdata      (rdata),
      .dbg_rindex (dbg_rindex),
      .dbg_rdata  (dbg_rdata),
      .fetch_addr (fetch_addr),
      .fetch_fault(fetch_fault),
      .data_addr  (data_addr),
      .load_fault (load_fault),
      .store_fault(store_fault)
  );

  // model of the region rules
  logic [31:0] model_addr[NReg];
  logic [31:0] model_cfg[NReg];
  int errors = 0;
  int checks = 0;
  int denied = 0;
  int allowed = 0;
  int overlaps = 0;

  function automatic void model_reset();
    for (int n = 0; n < NReg; n++) begin
      model_addr[n] = '0;
      model_cfg[n]  = '0;
    end
  endfunction

  function automatic void model_write(input logic [4:0] index, input logic [31:0] value);
    int n = index[3:0];
    if (model_cfg[n][4]) return;
    if (index[4]) model_cfg[n] = value;
    else model_addr[n] = value & ~32'h1F;
  endfunction

  function automatic logic [31:0] model_read(input logic [4:0] index);
    return index[4] ? model_cfg[index[3:0]] : model_addr[index[3:0]];
  endfunction

  // returns 1 when the access is allowed; perm is 0 read, 1 write, 2 execute
  function automatic bit model_allows(input logic [31:0] address, input int perm,
                                      input bit machine);
    for (int n = 0; n < NReg; n++) begin
      logic [26:0] granule = address[31:5];
      logic [26:0] first = model_addr[n][31:5];
      logic [26:0] last = model_cfg[n][31:5];
      bit enabled = model_cfg[n][3];
      bit locked = model_cfg[n][4];
      if (!enabled || (machine && !locked)) continue;
      if (granule < first || granule > last) continue;
      return model_cfg[n][perm];
    end
    return machine;
  endfunction

  // accesses that two enabled regions match with different permissions
  function automatic bit model_overlap(input logic [31:0] address);
    int first = -1;
    for (int n = 0; n < NReg; n++) begin
      if (model_cfg[n][3] && address[31:5] >= model_addr[n][31:5]
          && address[31:5] <= model_cfg[n][31:5]) begin
        if (first < 0) first = n;
        else if (model_cfg[n][2:0] != model_cfg[first][2:0]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // addresses near region edges are the interesting ones
  function automatic logic [31:0] pick_address();
    int n = $urandom_range(NReg - 1);
    case ($urandom_range(5))
      0: return $urandom();
      1: return model_addr[n] + $urandom_range(31);
      2: return model_addr[n] - 32 + $urandom_range(31);
      3: return {model_cfg[n][31:5], 5'd0} + $urandom_range(31);
      4: return {model_cfg[n][31:5], 5'd0} + 32 + $urandom_range(31);
      default: return {model_addr[n][31:16], 16'(($urandom() & 32'hFFFF))};
    endcase
  endfunction

  function automatic logic [31:0] pick_base();
    case ($urandom_range(3))
      0: return $urandom();
      1: return 32'h0002_0000 + ($urandom() & 32'h1_FFE0);
      2: return 32'hFFFF_FFE0 - ($urandom() & 32'h3FF);
      default: return $urandom() & 32'h3FF;
    endcase
  endfunction

  task automatic write_csr(input logic [4:0] index, input logic [31:0] value);
    @(negedge clk);
    we = 1'b1;
    windex = index;
    wdata = value;
    @(negedge clk);
    we = 1'b0;
    model_write(index, value);
  endtask

  task automatic check_reads();
    for (int index = 0; index < 2 * NReg; index++) begin
      rindex = 5'(index);
      dbg_rindex = 5'(2 * NReg - 1 - index);
      #1;
      checks++;
      if (rdata !== model_read(rindex) || dbg_rdata !== model_read(dbg_rindex)) begin
        errors++;
        $display("read mismatch: index %0d got %h/%h expected %h/%h", index, rdata, dbg_rdata,
                 model_read(rindex), model_read(dbg_rindex));
      end
    end
  endtask

  task automatic check_accesses();
    for (int k = 0; k < ChecksPerRound; k++) begin
      logic [31:0] fetch_byte = pick_address();
      logic [31:0] data_byte = pick_address();
      bit machine = ($urandom_range(3) == 0);
      m_mode = machine;
      fetch_addr = fetch_byte[31:5];
      data_addr = data_byte[31:5];
      #1;
      checks++;
      if (fetch_fault !== !model_allows(fetch_byte, 2, machine) ||
          load_fault !== !model_allows(data_byte, 0, machine) ||
          store_fault !== !model_allows(data_byte, 1, machine)) begin
        errors++;
        if (errors < 20) begin
          $display("check mismatch: m %0d fetch %h -> %0d, data %h -> load %0d store %0d", machine,
                   fetch_byte, fetch_fault, data_byte, load_fault, store_fault);
        end
      end
      if (model_overlap(data_byte)) overlaps++;
      if (load_fault) denied++;
      else allowed++;
    end
  endtask

  initial begin
    m_mode = 1'b1;
    we = 1'b0;
    windex = '0;
    wdata = '0;
    rindex = '0;
    dbg_rindex = '0;
    fetch_addr = '0;
    data_addr = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // reset state: u mode reaches nothing, m mode everything
    check_reads();
    check_accesses();

    for (int round = 0; round < Rounds; round++) begin
      // a reset now and then clears the locks
      if (round % 50 == 49) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        model_reset();
      end
      repeat ($urandom_range(1, 6)) begin
        automatic int n = $urandom_range(NReg - 1);
        automatic int other = $urandom_range(NReg - 1);
        automatic logic [31:0] base = pick_base();
        automatic logic [31:0] span = ($urandom_range(3) == 0) ? $urandom() : ($urandom() & 32'hFFF);
        automatic logic [31:0] limit = base + span;
        automatic logic [31:0] cfg;
        // half the time overlap another region
        if ($urandom_range(1) == 0) begin
          base = model_addr[other] + (($urandom() & 32'h7) << 5) - 32'h80;
          limit = {model_cfg[other][31:5], 5'd0} + (($urandom() & 32'h7) << 5) - 32'h80;
        end
        cfg = {limit[31:5], 5'($urandom())};
        if ($urandom_range(7) != 0) cfg[4] = 1'b0;
        write_csr(5'(n), base | 32'($urandom_range(31)));
        write_csr(5'(16 + n), cfg);
      end
      check_reads();
      check_accesses();
    end

    $display("mpu: %0d checks, %0d loads denied, %0d allowed, %0d on overlaps", checks, denied,
             allowed, overlaps);
    if (errors != 0) $fatal(1, "mpu: %0d mismatches", errors);
    if (denied < Rounds || allowed < Rounds || overlaps < Rounds) begin
      $fatal(1, "mpu: too few allowed, denied or overlapping accesses");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
