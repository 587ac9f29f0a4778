`include "dkd_defs.vh"

module dkd_stbuf (
    input wire clk,
    input wire rst_n,

    // entry from ex2
    input wire                  push,
    input wire [`DKD_SEQ_W-1:0] push_seq,
    input wire [           1:0] push_region,
    input wire [          31:0] push_addr,
    input wire [          31:0] push_data,
    input wire [           3:0] push_strb,
    input wire [           1:0] push_size,
    input wire [           6:0] push_check,

    // commit and flush of this context
    input wire                  cm_valid,
    input wire [`DKD_SEQ_W-1:0] cm_seq,
    input wire                  fl_kill_all,
    input wire                  fl_kill_young,
    input wire [`DKD_SEQ_W-1:0] fl_seq,

    // drain of the oldest entry
    input  wire        pop,
    output wire        head_valid,
    output wire [ 1:0] head_region,
    output wire [31:0] head_addr,
    output wire [31:0] head_data,
    output wire [ 3:0] head_strb,
    output wire [ 1:0] head_size,
    output wire [ 6:0] head_check,

    // forwarding lookup for the load in ex2
    input  wire [31:2] fwd_addr,
    input  wire [ 3:0] fwd_strb,
    output reg         fwd_hit,
    output reg         fwd_full,
    output reg  [31:0] fwd_data,

    // overlap with committed entries, for the load waiting at wb
    input  wire [31:2] wait_addr,
    input  wire [ 3:0] wait_strb,
    output wire        wait_overlap,

    // status
    output wire [2:0] free_cnt,
    output wire       empty,
    output wire       cm_any,
    output wire       cm_io
);

  localparam integer Depth = 4;
  localparam integer SeqW = `DKD_SEQ_W;
  // region bit 1 marks the device-like regions, the d-tcm and the cacheable
  // region forward
  localparam integer IoBit = 1;

  reg [Depth-1:0] valid_reg;
  reg [Depth-1:0] committed_reg;
  reg [Depth*SeqW-1:0] seq_reg;
  reg [Depth*2-1:0] region_reg;
  reg [Depth*32-1:0] addr_reg;
  reg [Depth*32-1:0] data_reg;
  reg [Depth*4-1:0] strb_reg;
  reg [Depth*2-1:0] size_reg;
  reg [Depth*7-1:0] check_reg;

  `include "dkd_seq.vh"

  // commit and kill per entry
  reg [Depth-1:0] committed_now;
  reg [Depth-1:0] keep;
  integer i;

  always @* begin
    for (i = 0; i < Depth; i = i + 1) begin
      committed_now[i] = committed_reg[i] | (cm_valid & (seq_reg[i*SeqW+:SeqW] == cm_seq));
      keep[i] = valid_reg[i] &
          (committed_now[i] | ~(fl_kill_all |
                                (fl_kill_young & younger(seq_reg[i*SeqW+:SeqW], fl_seq))));
    end
  end

  // The next state is formed for both a drain and no drain, and pop only
  // selects between the two at the end. pop comes from the D-TCM bank
  // arbitration, which waits for the address of the load in EX1.
  reg [Depth-1:0] stay_valid;
  reg [Depth-1:0] shift_valid;
  reg [Depth-1:0] shift_committed;
  reg [Depth-1:0] push_stay;
  reg [Depth-1:0] push_shift;
  reg stay_done;
  reg shift_done;

  always @* begin
    stay_valid = keep;
    shift_valid = keep >> 1;
    shift_committed = committed_now >> 1;
    stay_done = 1'b0;
    shift_done = 1'b0;
    for (i = 0; i < Depth; i = i + 1) begin
      push_stay[i] = push && !stay_done && !stay_valid[i];
      push_shift[i] = push && !shift_done && !shift_valid[i];
      stay_done = stay_done | push_stay[i];
      shift_done = shift_done | push_shift[i];
    end
  end

  // shift out the drained entry, then append
  reg [Depth-1:0] valid_next;
  reg [Depth-1:0] committed_next;
  reg [Depth*SeqW-1:0] seq_next;
  reg [Depth*2-1:0] region_next;
  reg [Depth*32-1:0] addr_next;
  reg [Depth*32-1:0] data_next;
  reg [Depth*4-1:0] strb_next;
  reg [Depth*2-1:0] size_next;
  reg [Depth*7-1:0] check_next;
  integer above;

  always @* begin
    for (i = 0; i < Depth; i = i + 1) begin
      above = (i < Depth - 1) ? i + 1 : i;
      valid_next[i] = pop ? (shift_valid[i] | push_shift[i]) : (stay_valid[i] | push_stay[i]);
      committed_next[i] = pop ? (shift_committed[i] & ~push_shift[i]) :
          (committed_now[i] & ~push_stay[i]);
      seq_next[i*SeqW+:SeqW] = pop ? (push_shift[i] ? push_seq : seq_reg[above*SeqW+:SeqW]) :
          (push_stay[i] ? push_seq : seq_reg[i*SeqW+:SeqW]);
      region_next[i*2+:2] = pop ? (push_shift[i] ? push_region : region_reg[above*2+:2]) :
          (push_stay[i] ? push_region : region_reg[i*2+:2]);
      addr_next[i*32+:32] = pop ? (push_shift[i] ? push_addr : addr_reg[above*32+:32]) :
          (push_stay[i] ? push_addr : addr_reg[i*32+:32]);
      data_next[i*32+:32] = pop ? (push_shift[i] ? push_data : data_reg[above*32+:32]) :
          (push_stay[i] ? push_data : data_reg[i*32+:32]);
      strb_next[i*4+:4] = pop ? (push_shift[i] ? push_strb : strb_reg[above*4+:4]) :
          (push_stay[i] ? push_strb : strb_reg[i*4+:4]);
      size_next[i*2+:2] = pop ? (push_shift[i] ? push_size : size_reg[above*2+:2]) :
          (push_stay[i] ? push_size : size_reg[i*2+:2]);
      check_next[i*7+:7] = pop ? (push_shift[i] ? push_check : check_reg[above*7+:7]) :
          (push_stay[i] ? push_check : check_reg[i*7+:7]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {Depth{1'b0}};
      committed_reg <= {Depth{1'b0}};
    end else begin
      valid_reg <= valid_next;
      committed_reg <= committed_next & valid_next;
    end
  end

  always @(posedge clk) begin
    seq_reg <= seq_next;
    region_reg <= region_next;
    addr_reg <= addr_next;
    data_reg <= data_next;
    strb_reg <= strb_next;
    size_reg <= size_next;
    check_reg <= check_next;
  end

  // head
  assign head_valid  = valid_reg[0] & committed_reg[0];
  assign head_region = region_reg[1:0];
  assign head_addr   = addr_reg[31:0];
  assign head_data   = data_reg[31:0];
  assign head_strb   = strb_reg[3:0];
  assign head_size   = size_reg[1:0];
  assign head_check  = check_reg[6:0];

  // memory entries that share bytes with a word
  reg [Depth-1:0] fwd_match;
  reg [Depth-1:0] wait_match;

  always @* begin
    for (i = 0; i < Depth; i = i + 1) begin
      fwd_match[i] = valid_reg[i] && !region_reg[i*2+IoBit] &&
          (addr_reg[i*32+2+:30] == fwd_addr) && ((strb_reg[i*4+:4] & fwd_strb) != 4'd0);
      wait_match[i] = valid_reg[i] && committed_now[i] && !region_reg[i*2+IoBit] &&
          (addr_reg[i*32+2+:30] == wait_addr) && ((strb_reg[i*4+:4] & wait_strb) != 4'd0);
    end
  end

  // youngest match forwards, later entries sit at higher index
  always @* begin
    fwd_hit  = 1'b0;
    fwd_full = 1'b0;
    fwd_data = data_reg[31:0];
    for (i = 0; i < Depth; i = i + 1) begin
      if (fwd_match[i]) begin
        fwd_hit  = 1'b1;
        fwd_full = ((strb_reg[i*4+:4] & fwd_strb) == fwd_strb);
        fwd_data = data_reg[i*32+:32];
      end
    end
  end

  assign wait_overlap = |wait_match;

  // status
  reg [2:0] used;
  always @* begin
    used = 3'd0;
    for (i = 0; i < Depth; i = i + 1) begin
      used = used + {2'd0, valid_reg[i]};
    end
  end

  localparam [31:0] DepthWord = Depth;
  localparam [2:0] DepthCount = DepthWord[2:0];

  assign free_cnt = DepthCount - used;
  assign empty = ~valid_reg[0];

  reg [Depth-1:0] io_entry;
  always @* begin
    for (i = 0; i < Depth; i = i + 1) begin
      io_entry[i] = region_reg[i*2+IoBit];
    end
  end

  assign cm_any = |(valid_reg & committed_now);
  assign cm_io  = |(valid_reg & committed_now & io_entry);

endmodule
