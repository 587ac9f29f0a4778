module dkd_pktbuf #(
    parameter integer WIDTH   = 353,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = 3,
    parameter integer NEXT_W  = 28
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire               head_valid,
    output wire [  WIDTH-1:0] head_data,
    output wire [ NEXT_W-1:0] head_next,
    output wire [COUNT_W-1:0] count
);

  // the head register is followed by a small queue
  localparam integer BodyDepth = DEPTH - 1;
  localparam integer PtrW = (BodyDepth > 1) ? $clog2(BodyDepth) : 1;
  localparam [31:0] BodyLastWord = BodyDepth - 1;
  localparam [PtrW-1:0] BodyLast = BodyLastWord[PtrW-1:0];

  reg head_valid_reg;
  reg [WIDTH-1:0] head_data_reg;
  reg [WIDTH-1:0] body_reg[0:BodyDepth-1];
  reg [PtrW-1:0] body_rd_reg;
  reg [PtrW-1:0] body_wr_reg;
  reg [COUNT_W-1:0] body_count_reg;

  wire body_empty = (body_count_reg == {COUNT_W{1'b0}});
  wire head_load = ~head_valid_reg | pop;
  wire from_body = head_load & ~body_empty;
  wire push_to_head = head_load & body_empty & push;
  wire push_to_body = push & ~push_to_head;

  // head register
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid_reg <= 1'b0;
    end else if (head_load) begin
      head_valid_reg <= ~body_empty | push;
    end
  end

  always @(posedge clk) begin
    if (from_body) begin
      head_data_reg <= body_reg[body_rd_reg];
    end else if (push_to_head) begin
      head_data_reg <= push_data;
    end
  end

  // queue behind the head
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      body_rd_reg <= {PtrW{1'b0}};
      body_wr_reg <= {PtrW{1'b0}};
      body_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push_to_body) begin
        body_wr_reg <= (body_wr_reg == BodyLast) ? {PtrW{1'b0}} : body_wr_reg + 1'b1;
      end
      if (from_body) begin
        body_rd_reg <= (body_rd_reg == BodyLast) ? {PtrW{1'b0}} : body_rd_reg + 1'b1;
      end
      if (push_to_body & ~from_body) begin
        body_count_reg <= body_count_reg + 1'b1;
      end else if (from_body & ~push_to_body) begin
        body_count_reg <= body_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_to_body) begin
      body_reg[body_wr_reg] <= push_data;
    end
  end

  assign head_valid = head_valid_reg;
  assign head_data  = head_data_reg;

  // low bits of the entry that will be the head in the next cycle
  wire [NEXT_W-1:0] body_next = body_reg[body_rd_reg][NEXT_W-1:0];

  wire [NEXT_W-1:0] new_next = push_to_head ? push_data[NEXT_W-1:0] : head_data_reg[NEXT_W-1:0];

  assign head_next = from_body ? body_next : new_next;
  assign count     = body_count_reg + {{(COUNT_W - 1) {1'b0}}, head_valid_reg};

endmodule
