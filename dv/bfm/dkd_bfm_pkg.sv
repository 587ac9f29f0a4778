package dkd_bfm_pkg;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;

  // memory map and read ids of the master port
  localparam bit [31:0] CACHE_BASE = 32'h8000_0000;
  localparam int RID_PDEV = 6;
  localparam int RID_SDEV = 7;

  // testbench devices at the top of the device region
  localparam bit [31:0] DEV_TEST_END = 32'h7FFF_FFF0;
  localparam bit [31:0] DEV_IRQ_LO = 32'h7FFF_FFF8;
  localparam bit [31:0] DEV_IRQ_HI = 32'h7FFF_FFFC;
  localparam bit [31:0] DEV_FIFO = 32'h7FFF_FFE0;
  localparam bit [31:0] DEV_RECORD = 32'h7FFF_FFE4;
  localparam bit [31:0] DEV_FIFO_COUNT = 32'h7FFF_FFE8;
  localparam bit [31:0] DEV_DMA_ADDR = 32'h7FFF_FFD0;
  localparam bit [31:0] DEV_DMA_DATA = 32'h7FFF_FFD4;
  localparam bit [31:0] DEV_DMA_STRB = 32'h7FFF_FFD8;
  localparam bit [31:0] DEV_DMA_DONE = 32'h7FFF_FFDC;
  localparam bit [31:0] DEV_SLVERR_LO = 32'h7FFF_E000;
  localparam bit [31:0] DEV_SLVERR_HI = 32'h7FFF_EFFF;
  localparam bit [31:0] DEV_DECERR_LO = 32'h7FFF_D000;
  localparam bit [31:0] DEV_DECERR_HI = 32'h7FFF_DFFF;

  // one beat seen by the memory model, data and strobes on the bus lanes
  typedef struct packed {
    longint cycle;
    bit [31:0] addr;
    bit [2:0] size;
    bit [7:0] len;
    bit [7:0] id;
    bit [127:0] data;
    bit [15:0] strb;
    bit [1:0] resp;
  } beat_t;

  // address of beat n of a burst
  function automatic bit [31:0] beat_addr(bit [31:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst, int n);
    int unsigned bytes = 1 << size;
    int unsigned span = bytes * (int'(len) + 1);
    bit [31:0] aligned = (addr / bytes) * bytes;
    bit [31:0] base;
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: begin
        base = (addr / span) * span;
        return base + ((addr - base + n * bytes) % span);
      end
      default: return (n == 0) ? addr : aligned + n * bytes;
    endcase
  endfunction

  // bytes of beat n that carry data, as a lane mask of a bus of bus_bytes
  function automatic bit [15:0] beat_lanes(bit [31:0] beat, bit [2:0] size, int bus_bytes);
    int unsigned bytes = 1 << size;
    int unsigned container = (beat / bytes) * bytes;
    bit [15:0] mask = 0;
    for (int b = 0; b < bytes; b++)
      if (container + b >= beat) mask[(container + b) % bus_bytes] = 1;
    return mask;
  endfunction

  // xorshift, so every model keeps its own reproducible stream
  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

endpackage
