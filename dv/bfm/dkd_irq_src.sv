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

  // a regular pulse train, expanded one change at a time as the cycles pass
  typedef struct {
    int source;
    longint next;
    longint period;
    longint width;
    longint left;
    bit high;
  } train_t;

  change_t schedule[$];
  change_t requests[$];
  train_t trains[$];
  longint cycle = 0;
  int errors = 0;

  initial irq_src = 64'h0;

  // +irq_train=source,first,period,width,count
  initial begin
    string text;
    int source;
    longint first;
    longint period;
    longint width;
    longint count;
    if ($value$plusargs("irq_train=%s", text)) begin
      if ($sscanf(text, "%d,%d,%d,%d,%d", source, first, period, width, count) == 5)
        add_train(source, first, period, width, count);
      else begin
        $display("ERROR +irq_train=%s, expected source,first,period,width,count", text);
        errors++;
      end
    end
  end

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

  // count pulses of width cycles on one source, rising at first, first + period and so on
  function automatic void add_train(int source, longint first, longint period, longint width, longint count);
    train_t train;
    if (source < 0 || source > 63 || first < 0 || width < 1 || period <= width || count < 1) begin
      $display("ERROR interrupt train on source %0d: first %0d, period %0d, width %0d, count %0d", source, first,
               period, width, count);
      errors++;
      return;
    end
    train.source = source;
    train.next = first;
    train.period = period;
    train.width = width;
    train.left = count;
    train.high = 0;
    trains.push_back(train);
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
    foreach (trains[i]) begin
      while (trains[i].left > 0 && trains[i].next <= cycle) begin
        next[trains[i].source] = !trains[i].high;
        if (trains[i].high) begin
          trains[i].next += trains[i].period - trains[i].width;
          trains[i].left--;
        end else trains[i].next += trains[i].width;
        trains[i].high = !trains[i].high;
      end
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
