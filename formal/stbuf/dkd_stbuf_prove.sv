`include "dkd_defs.vh"

module dkd_stbuf_prove (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  push,
    input wire [`DKD_SEQ_W-1:0] push_seq,
    input wire [           1:0] push_region,
    input wire [           2:0] push_word,
    input wire [           3:0] push_strb,
    input wire [           1:0] push_size,
    input wire                  cm_valid,
    input wire [`DKD_SEQ_W-1:0] cm_seq,
    input wire                  fl_kill_all,
    input wire                  fl_kill_young,
    input wire [`DKD_SEQ_W-1:0] fl_seq,
    input wire                  pass,
    input wire                  pop,
    input wire [           2:0] fwd_word,
    input wire [           3:0] fwd_strb,
    input wire [           2:0] wait_word,
    input wire [           3:0] wait_strb
);

  localparam integer Depth = 4;
  localparam integer SeqW = `DKD_SEQ_W;
  localparam [SeqW-1:0] Window = 1 << (SeqW - 1);

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Addresses vary in bits 31, 3 and 2 only, and every push carries a running
  // tag as data. The buffer compares whole word addresses and only moves data,
  // so a wrong entry shows as a wrong tag.
  function automatic [31:0] word_addr(input [2:0] word);
    word_addr = {word[2], 27'd0, word[1:0], 2'b00};
  endfunction

  reg [3:0] tag_reg;
  wire [31:0] push_addr = word_addr(push_word);
  wire [31:0] push_data = {28'd0, tag_reg};
  wire [6:0] push_check = {3'd0, ~tag_reg};
  wire [31:2] fwd_addr = word_addr(fwd_word) >> 2;
  wire [31:2] wait_addr = word_addr(wait_word) >> 2;

  wire head_valid;
  wire [1:0] head_region;
  wire [31:0] head_addr;
  wire [31:0] head_data;
  wire [3:0] head_strb;
  wire [1:0] head_size;
  wire [6:0] head_check;
  wire fwd_hit;
  wire fwd_full;
  wire [31:0] fwd_data;
  wire wait_overlap;
  wire [2:0] free_cnt;
  wire empty;
  wire cm_any;
  wire cm_io;

  dkd_stbuf u_stbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (push),
      .push_seq     (push_seq),
      .push_region  (push_region),
      .push_addr    (push_addr),
      .push_data    (push_data),
      .push_strb    (push_strb),
      .push_size    (push_size),
      .push_check   (push_check),
      .cm_valid     (cm_valid),
      .cm_seq       (cm_seq),
      .fl_kill_all  (fl_kill_all),
      .fl_kill_young(fl_kill_young),
      .fl_seq       (fl_seq),
      .pop          (pop),
      .head_valid   (head_valid),
      .head_region  (head_region),
      .head_addr    (head_addr),
      .head_data    (head_data),
      .head_strb    (head_strb),
      .head_size    (head_size),
      .head_check   (head_check),
      .fwd_addr     (fwd_addr),
      .fwd_strb     (fwd_strb),
      .fwd_hit      (fwd_hit),
      .fwd_full     (fwd_full),
      .fwd_data     (fwd_data),
      .wait_addr    (wait_addr),
      .wait_strb    (wait_strb),
      .wait_overlap (wait_overlap),
      .free_cnt     (free_cnt),
      .empty        (empty),
      .cm_any       (cm_any),
      .cm_io        (cm_io)
  );

  function automatic younger(input [SeqW-1:0] seq, input [SeqW-1:0] ref_seq);
    reg [SeqW-1:0] distance;
    begin
      distance = seq - ref_seq;
      younger  = (distance != {SeqW{1'b0}}) && (distance <= Window);
    end
  endfunction

  // packets of the context: issue_reg is the next one to leave EX2, commit_reg
  // the oldest one not committed
  reg [SeqW-1:0] issue_reg;
  reg [SeqW-1:0] commit_reg;
  wire [SeqW-1:0] in_flight = issue_reg - commit_reg;
  wire [SeqW-1:0] commit_next = commit_reg + {{(SeqW - 1) {1'b0}}, cm_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg  <= {SeqW{1'b0}};
      commit_reg <= {SeqW{1'b0}};
      tag_reg    <= 4'd0;
    end else begin
      commit_reg <= commit_next;
      if (fl_kill_all) begin
        issue_reg <= commit_next;
      end else if (fl_kill_young) begin
        issue_reg <= fl_seq + 1'b1;
      end else if (pass) begin
        issue_reg <= issue_reg + 1'b1;
      end
      if (push) begin
        tag_reg <= tag_reg + 1'b1;
      end
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      // a store enters in EX2 as its packet leaves EX2, in program order
      if (push) assume (pass && push_seq == issue_reg);
      // a flush empties EX2, so no store enters in the cycle of a flush
      if (fl_kill_all || fl_kill_young) assume (!pass);
      // packets commit in program order, each once, after leaving EX2
      if (cm_valid) assume (cm_seq == commit_reg && in_flight != {SeqW{1'b0}});
      // a younger flush is caused by a packet still in flight or by the one
      // committing, and at most eight packets of a context are in flight
      if (fl_kill_young) assume ((fl_seq - commit_reg + 1'b1) <= in_flight);
      if (fl_kill_young && cm_valid) assume (fl_seq != commit_reg - 1'b1);
      assume (in_flight < Window);
      // a store issues only when its context has a free entry
      if (push) assume (free_cnt != 3'd0 || pop);
      // the drain takes only the committed head
      if (pop) assume (head_valid);
    end
  end

  // reference buffer in program order, entry 0 the oldest
  reg [2:0] ref_count;
  reg [Depth-1:0] ref_cm;
  reg [SeqW-1:0] ref_seq[0:Depth-1];
  reg [1:0] ref_region[0:Depth-1];
  reg [2:0] ref_word[0:Depth-1];
  reg [3:0] ref_tag[0:Depth-1];
  reg [3:0] ref_strb[0:Depth-1];

  reg [2:0] keep_count;
  reg [2:0] after_pop;
  reg [Depth-1:0] cm_now;
  reg gap;
  integer i;

  always @(*) begin
    keep_count = 3'd0;
    gap = 1'b0;
    for (i = 0; i < Depth; i = i + 1) begin
      cm_now[i] = ref_cm[i] || (cm_valid && ref_seq[i] == cm_seq);
      if (i < ref_count) begin
        if (cm_now[i] || !(fl_kill_all || (fl_kill_young && younger(ref_seq[i], fl_seq)))) begin
          if (keep_count != i) gap = 1'b1;
          keep_count = keep_count + 1'b1;
        end
      end
    end
    after_pop = keep_count - {2'b00, pop};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= 3'd0;
      ref_cm    <= {Depth{1'b0}};
    end else begin
      ref_count <= after_pop + {2'b00, push};
      for (i = 0; i < Depth; i = i + 1) begin
        if (pop && i < Depth - 1) begin
          ref_cm[i]     <= cm_now[i+1];
          ref_seq[i]    <= ref_seq[i+1];
          ref_region[i] <= ref_region[i+1];
          ref_word[i]   <= ref_word[i+1];
          ref_tag[i]    <= ref_tag[i+1];
          ref_strb[i]   <= ref_strb[i+1];
        end else begin
          ref_cm[i] <= cm_now[i];
        end
        if (push && i == after_pop) begin
          ref_cm[i]     <= 1'b0;
          ref_seq[i]    <= push_seq;
          ref_region[i] <= push_region;
          ref_word[i]   <= push_word;
          ref_tag[i]    <= tag_reg;
          ref_strb[i]   <= push_strb;
        end
      end
    end
  end

  // expected forwarding from the youngest matching memory entry, and the
  // overlap with committed ones
  reg exp_hit;
  reg exp_full;
  reg [3:0] exp_tag;
  reg [2:0] exp_index;
  reg exp_overlap;
  reg exp_cm_any;
  reg exp_cm_io;

  always @(*) begin
    exp_hit = 1'b0;
    exp_full = 1'b0;
    exp_tag = 4'd0;
    exp_index = 3'd0;
    exp_overlap = 1'b0;
    exp_cm_any = 1'b0;
    exp_cm_io = 1'b0;
    for (i = 0; i < Depth; i = i + 1) begin
      if (i < ref_count) begin
        if (!ref_region[i][1] && ref_word[i] == fwd_word && (ref_strb[i] & fwd_strb) != 4'd0) begin
          exp_hit = 1'b1;
          exp_full = (ref_strb[i] & fwd_strb) == fwd_strb;
          exp_tag = ref_tag[i];
          exp_index = i[2:0];
        end
        if (cm_now[i] && !ref_region[i][1] && ref_word[i] == wait_word &&
            (ref_strb[i] & wait_strb) != 4'd0) begin
          exp_overlap = 1'b1;
        end
        if (cm_now[i]) begin
          exp_cm_any = 1'b1;
          exp_cm_io  = exp_cm_io | ref_region[i][1];
        end
      end
    end
  end

  // only the bits that vary are compared
  wire head_ok = {head_addr[31], head_addr[3:2]} == ref_word[0] && head_data[3:0] == ref_tag[0] &&
      head_check[3:0] == ~ref_tag[0] && head_strb == ref_strb[0] && head_region == ref_region[0];

  always @(*) begin
    if (!init_reg && rst_n) begin
      // kills take uncommitted entries from the young end only
      assert (!gap);
      // drain order and content: the head is the oldest entry once committed
      assert (head_valid == (ref_count != 3'd0 && ref_cm[0]));
      assert (!head_valid || head_ok);
      // no entry appears or is lost
      assert (free_cnt == 3'd4 - ref_count);
      assert (empty == (ref_count == 3'd0));
      // forwarding from the youngest match
      assert (fwd_hit == exp_hit);
      assert (!exp_hit || (fwd_data[3:0] == exp_tag && fwd_full == exp_full));
      assert (wait_overlap == exp_overlap);
      assert (cm_any == exp_cm_any && cm_io == exp_cm_io);
    end
  end

  // reachability: a committed entry drains after a kill of younger entries,
  // and a younger match forwards over an older one
  reg killed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      killed_reg <= 1'b0;
    end else if ((fl_kill_young || fl_kill_all) && keep_count != ref_count && keep_count != 3'd0 &&
                 cm_now[0]) begin
      killed_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      cover (killed_reg && pop && ref_count == 3'd3);
      cover (exp_hit && exp_index == 3'd3 && ref_word[0] == fwd_word && !ref_region[0][1]);
    end
  end

endmodule
