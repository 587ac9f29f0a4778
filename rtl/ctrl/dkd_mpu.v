`include "dkd_defs.vh"

module dkd_mpu (
    input wire clk,
    input wire rst_n,
    input wire m_mode,

    // csr write, bit 4 of the index selects mpucfg
    input wire                    we,
    input wire [`DKD_MPU_IDX_W:0] windex,
    input wire [   `DKD_XLEN-1:0] wdata,

    // csr reads for the pipeline and for debug
    input  wire [`DKD_MPU_IDX_W:0] rindex,
    output wire [   `DKD_XLEN-1:0] rdata,
    input  wire [`DKD_MPU_IDX_W:0] dbg_rindex,
    output wire [   `DKD_XLEN-1:0] dbg_rdata,

    // fetch check on the packet address
    input  wire [`DKD_MPU_ADDR] fetch_addr,
    output wire                 fetch_fault,

    // load and store check on the access address
    input  wire [`DKD_MPU_ADDR] data_addr,
    output wire                 load_fault,
    output wire                 store_fault
);

  localparam integer NReg = `DKD_MPU_NREG;
  localparam integer IdxW = `DKD_MPU_IDX_W;
  localparam integer XLen = `DKD_XLEN;
  localparam integer Gran = `DKD_MPU_GRAN;
  localparam integer GranW = XLen - Gran;

  reg [GranW-1:0] base_reg[0:NReg-1];
  reg [GranW-1:0] limit_reg[0:NReg-1];
  reg [NReg-1:0] read_reg;
  reg [NReg-1:0] write_reg;
  reg [NReg-1:0] exec_reg;
  reg [NReg-1:0] enable_reg;
  reg [NReg-1:0] lock_reg;

  // region writes, a locked region keeps both words until reset
  wire [IdxW-1:0] wregion = windex[IdxW-1:0];
  wire wcfg = windex[IdxW];
  integer n;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg   <= {NReg{1'b0}};
      write_reg  <= {NReg{1'b0}};
      exec_reg   <= {NReg{1'b0}};
      enable_reg <= {NReg{1'b0}};
      lock_reg   <= {NReg{1'b0}};
      for (n = 0; n < NReg; n = n + 1) begin
        base_reg[n]  <= {GranW{1'b0}};
        limit_reg[n] <= {GranW{1'b0}};
      end
    end else if (we && !lock_reg[wregion]) begin
      if (wcfg) begin
        limit_reg[wregion]  <= wdata[`DKD_MPU_LIMIT];
        read_reg[wregion]   <= wdata[`DKD_MPU_R];
        write_reg[wregion]  <= wdata[`DKD_MPU_W];
        exec_reg[wregion]   <= wdata[`DKD_MPU_X];
        enable_reg[wregion] <= wdata[`DKD_MPU_EN];
        lock_reg[wregion]   <= wdata[`DKD_MPU_L];
      end else begin
        base_reg[wregion] <= wdata[`DKD_MPU_ADDR];
      end
    end
  end

  // csr read views
  function automatic [XLen-1:0] view;
    input [IdxW:0] index;
    reg [XLen-1:0] word;
    begin
      word = {XLen{1'b0}};
      if (index[IdxW]) begin
        word[`DKD_MPU_LIMIT] = limit_reg[index[IdxW-1:0]];
        word[`DKD_MPU_R] = read_reg[index[IdxW-1:0]];
        word[`DKD_MPU_W] = write_reg[index[IdxW-1:0]];
        word[`DKD_MPU_X] = exec_reg[index[IdxW-1:0]];
        word[`DKD_MPU_EN] = enable_reg[index[IdxW-1:0]];
        word[`DKD_MPU_L] = lock_reg[index[IdxW-1:0]];
      end else begin
        word[`DKD_MPU_ADDR] = base_reg[index[IdxW-1:0]];
      end
      view = word;
    end
  endfunction

  assign rdata = view(rindex);
  assign dbg_rdata = view(dbg_rindex);

  // matches, m mode sees only the locked regions
  reg [NReg-1:0] fetch_hit;
  reg [NReg-1:0] data_hit;

  always @(*) begin
    for (n = 0; n < NReg; n = n + 1) begin
      fetch_hit[n] = enable_reg[n] && (!m_mode || lock_reg[n])
          && (fetch_addr >= base_reg[n]) && (fetch_addr <= limit_reg[n]);
      data_hit[n] = enable_reg[n] && (!m_mode || lock_reg[n])
          && (data_addr >= base_reg[n]) && (data_addr <= limit_reg[n]);
    end
  end

  // the lowest matching region decides, no match faults only in u mode
  reg fetch_deny;
  reg load_deny;
  reg store_deny;

  always @(*) begin
    fetch_deny = !m_mode;
    load_deny  = !m_mode;
    store_deny = !m_mode;
    for (n = NReg - 1; n >= 0; n = n - 1) begin
      if (fetch_hit[n]) begin
        fetch_deny = !exec_reg[n];
      end
      if (data_hit[n]) begin
        load_deny  = !read_reg[n];
        store_deny = !write_reg[n];
      end
    end
  end

  assign fetch_fault = fetch_deny;
  assign load_fault  = load_deny;
  assign store_fault = store_deny;

endmodule
