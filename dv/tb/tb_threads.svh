  // scheduler interrupt latency on the joiners
  localparam int SCHED_ENTRY_DELAY = 2;

  int sched_latency_count = 0;

  // first handler issue of the context at or after the entry, -1 if none
  function automatic longint first_issue_after(int c, longint entry);
    foreach (`MERGE_WAIT.first_issue_cycles[c][i])
      if (`MERGE_WAIT.first_issue_cycles[c][i] >= entry) return `MERGE_WAIT.first_issue_cycles[c][i];
    return -1;
  endfunction

  function automatic bit first_issue_boosted_at(int c, longint issue);
    foreach (`MERGE_WAIT.first_issue_cycles[c][i])
      if (`MERGE_WAIT.first_issue_cycles[c][i] == issue) return `MERGE_WAIT.first_issue_boosted[c][i];
    return 0;
  endfunction

  task automatic report_sched_latency();
    dkd_tb_pkg::sched_entry_t record;
    longint issue;
    longint entry_best = 1000;
    longint entry_worst = -1;
    longint issue_best = 1000;
    longint issue_worst = -1;
    int timed = 0;
    int contexts = 0;
    bit [NCTX-1:0] seen = 0;

    foreach (dkd_tb_pkg::sched_entries[i]) begin
      record = dkd_tb_pkg::sched_entries[i];
      if (!record.timed) continue;
      issue = first_issue_after(record.ctx, record.entry);
      if (record.condition < 0 || issue < 0) begin
        dkd_tb_pkg::fail($sformatf("scheduler interrupt on context %0d at cycle %0d: condition cycle %0d, first issue %0d",
                                   record.ctx, record.entry, record.condition, issue));
        continue;
      end
      if (record.entry - record.condition != SCHED_ENTRY_DELAY)
        dkd_tb_pkg::fail($sformatf("scheduler interrupt on context %0d entered %0d cycles after its condition held at cycle %0d, specified %0d",
                                   record.ctx, record.entry - record.condition, record.condition,
                                   SCHED_ENTRY_DELAY));
      if (issue - record.condition > latency_limit)
        dkd_tb_pkg::fail($sformatf("scheduler interrupt on context %0d: first handler issue %0d cycles after its condition held at cycle %0d, requirement %0d",
                                   record.ctx, issue - record.condition, record.condition, latency_limit));
      if (!first_issue_boosted_at(record.ctx, issue))
        dkd_tb_pkg::fail($sformatf("scheduler interrupt on context %0d at cycle %0d: first handler packet issued without the boost",
                                   record.ctx, record.entry));
      if (record.entry - record.condition < entry_best) entry_best = record.entry - record.condition;
      if (record.entry - record.condition > entry_worst) entry_worst = record.entry - record.condition;
      if (issue - record.condition < issue_best) issue_best = issue - record.condition;
      if (issue - record.condition > issue_worst) issue_worst = issue - record.condition;
      seen[record.ctx] = 1'b1;
      timed++;
    end
    contexts = $countones(seen);
    $display("scheduler interrupt latency on %0d contexts over %0d timed entries of %0d: condition to entry %0d to %0d cycles (specified %0d), to the first issue of the handler %0d to %0d cycles (requirement: at most %0d)",
             contexts, timed, dkd_tb_pkg::sched_entries.size(), entry_best, entry_worst, SCHED_ENTRY_DELAY,
             issue_best, issue_worst, latency_limit);
    if (timed < sched_latency_count)
      dkd_tb_pkg::fail($sformatf("only %0d of %0d scheduler interrupts timed", timed, sched_latency_count));
  endtask

  // joins on halted threads, with halts and resumes that the program asks for
  // through a device word. Each new sequence number is served once
  localparam bit [31:0] HOST_REQUEST = 32'h4000_0F00;
  localparam int HOST_REQUESTS = 6;

  int host_served = 0;

  task automatic serve_host_requests();
    bit [31:0] request;
    bit [7:0] served = 0;
    while (!end_seen) begin
      request = u_mem_word(HOST_REQUEST);
      if (request[15:8] != served) begin
        served = request[15:8];
        case (request[7:4])
          4'd1: dbg_halt(int'(request[1:0]));
          4'd2: dbg_resume(int'(request[1:0]));
          default: dkd_tb_pkg::fail($sformatf("host request %08x has no action", request));
        endcase
        host_served++;
      end
      tick();
    end
  endtask

  task automatic test_thread_join_halt();
    reset_halted(8);
    reset_register_checks();
    load_image(image_path);
    dkd_tb_pkg::checking = 1;
    start_context(0, boot_addr);
    fork
      serve_host_requests();
    join_none
    wait_end();
    halt_all();
    final_checks();
    $display("host: %0d halt and resume requests served", host_served);
    if (host_served != HOST_REQUESTS)
      dkd_tb_pkg::fail($sformatf("%0d host requests served, the program makes %0d", host_served, HOST_REQUESTS));
  endtask
