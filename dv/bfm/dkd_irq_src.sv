module dkd_irq_src (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        dev_write,
    input  logic [63:0] dev_data,
    output logic [63:0] irq_src
);

  typedef struct {
    longint cycle;
    int source;
    bit level;
  } change_t;

  change_t schedule[$];
  change_t requests[$];
  longint cycle = 0;
  int errors = 0;

  initial irq_src = 64'h0;

  // lines of three decimal numbers: cycle source level
  function automatic void load(string path);
    int fd;
    int got;
    longint at;
    int source;
    int level;
    longint previous = 0;
    change_t change;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open interrupt schedule %s", path);
      errors++;
      return;
    end
    while (!$feof(fd)) begin
      got = $fscanf(fd, "%d %d %d\n", at, source, level);
      if (got <= 0) break;
      if (got != 3 || source < 0 || source > 63 || level < 0 || level > 1 || at < previous) begin
        $display("ERROR interrupt schedule %s: bad line after cycle %0d", path, previous);
        errors++;
        break;
      end
      change.cycle = at;
      change.source = source;
      change.level = level[0];
      schedule.push_back(change);
      previous = at;
    end
    $fclose(fd);
  endfunction

  // cycle 0 is the first cycle with rst_n high
  always @(posedge clk) begin
    bit [63:0] next;
    next = irq_src;
    cycle = rst_n ? cycle + 1 : 0;
    if (dev_write) next = dev_data;
    while (schedule.size() != 0 && schedule[0].cycle <= cycle) begin
      next[schedule[0].source] = schedule[0].level;
      void'(schedule.pop_front());
    end
    while (requests.size() != 0) begin
      next[requests[0].source] = requests[0].level;
      void'(requests.pop_front());
    end
    irq_src <= next;
  end

  // takes effect at the next clock edge
  function automatic void set_level(int source, bit level);
    change_t change;
    change.cycle = 0;
    change.source = source;
    change.level = level;
    requests.push_back(change);
  endfunction

endmodule
