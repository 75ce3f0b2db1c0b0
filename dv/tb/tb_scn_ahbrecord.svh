// AHB reads as the pins carried them and the main core's loads from AHB memory, and the model's
// judgement of the recovery waits from them

  // Reads in the order of the subordinate's record, with the cycles of their address phase and
  // the end of their data phase. A read the manager holds in its skid buffer or waiting address
  // phase is seen only once the pins take it.
  longint ahb_read_taken[$];
  longint ahb_read_done[$];
  int unsigned ahb_read_first_open;

  // Main-core data requests to AHB memory, as the core offers them and the data router takes them
  longint mem_load_issued[$];
  logic [31:0] mem_load_addr[$];
  bit ahb_record_running;

  task automatic ahb_record_watch();
    if (ahb_record_running) return;
    ahb_record_running = 1'b1;
    forever begin
      @(posedge clk);
      while (ahb_read_taken.size() < ahb.reads.size()) begin
        ahb_read_taken.push_back(cycle);
        ahb_read_done.push_back(-1);
      end
      for (int i = ahb_read_first_open; i < ahb.reads.size(); i++) begin
        if (ahb_read_done[i] < 0 && ahb.reads[i].done) ahb_read_done[i] = cycle;
      end
      while (ahb_read_first_open < ahb.reads.size() && ahb_read_done[ahb_read_first_open] >= 0) begin
        ahb_read_first_open++;
      end
      if (rst_n && por_done && !core_reset && dut.main_out.dreq.valid && dut.main_in.dreq_ready &&
          !dut.main_out.dreq.write &&
          addr_region(dut.main_out.dreq.addr, itcm_bytes(Build), dtcm_bytes(Build)) == REGION_AHB_MEM) begin
        mem_load_issued.push_back(cycle);
        mem_load_addr.push_back(dut.main_out.dreq.addr);
      end
    end
  endtask

  function automatic region_e ahb_read_region(int i);
    return addr_region(ahb.reads[i].addr, itcm_bytes(Build), dtcm_bytes(Build));
  endfunction

  // Regions of the reads taken on the pins before cycle since and not answered by cycle at
  function automatic void ahb_reads_open(longint since, longint at, output region_e open[$]);
    open.delete();
    for (int i = 0; i < ahb_read_taken.size(); i++) begin
      if (ahb_read_taken[i] < since && (ahb_read_done[i] < 0 || ahb_read_done[i] > at)) begin
        open.push_back(ahb_read_region(i));
      end
    end
  endfunction

  // A read that holds a recovery wait by the model and was answered within slack cycles of the
  // wait's end leaves the model's decision open
  function automatic int ahb_read_near_end(longint since, longint at, int unsigned slack);
    for (int i = 0; i < ahb_read_taken.size(); i++) begin
      if (ahb_read_taken[i] < since && model.load_holds_wait(ahb_read_region(i)) &&
          ahb_read_done[i] >= 0 && ahb_read_done[i] + slack >= at && ahb_read_done[i] <= at + slack) begin
        return i;
      end
    end
    return -1;
  endfunction

  // The main core's last AHB memory load issued before cycle at, and the first read of its
  // address that the pins completed after it, or -1
  function automatic int mem_load_before(longint at);
    int found = -1;
    foreach (mem_load_issued[i]) if (mem_load_issued[i] < at) found = i;
    return found;
  endfunction

  function automatic longint mem_load_answer(int load);
    for (int i = 0; i < ahb_read_taken.size(); i++) begin
      if (ahb.reads[i].addr == mem_load_addr[load] && ahb_read_taken[i] >= mem_load_issued[load] &&
          ahb_read_done[i] >= 0) begin
        return ahb_read_done[i];
      end
    end
    return -1;
  endfunction

  // Literals of two lengths in a conditional print with leading blanks under Verilator
  function automatic string rewind_name(bit rollback);
    if (rollback) return "rollback";
    return "retry";
  endfunction

  function automatic string relative_cycle(longint at, longint onset);
    return (at < onset) ? $sformatf("-%0d", onset - at) : $sformatf("+%0d", at - onset);
  endfunction

  // Whether the last AHB memory load issued before cycle at was still unanswered then, with a
  // line for the log
  function automatic bit mem_load_outstanding(longint at, longint onset, output string text);
    int load = mem_load_before(at);
    longint answer;
    if (load < 0) begin
      text = "no AHB memory load issued before it";
      return 1'b0;
    end
    answer = mem_load_answer(load);
    text = $sformatf("AHB memory load of %08h issued at %s, first read of it completed %s", mem_load_addr[load],
                     relative_cycle(mem_load_issued[load], onset),
                     answer < 0 ? "never" : $sformatf("at %s", relative_cycle(answer, onset)));
    return answer < 0 || answer > at;
  endfunction

  // Recovery waits for the model. A flag's retry waits from the cycle after the flag, up to 16
  // cycles, and a rollback's WAIT from the cycle after its request, up to 255 plus five data
  // phases of AHB_TIMEOUT (65,536 cycles each when it is 0). At the end of each
  // wait the model is told the reads the pins took before the wait began and had not answered,
  // and judges from their regions whether the wait ran out. A read that holds a wait by the model
  // and was answered within a few cycles of its end leaves the case undecided, which fails.
  localparam int unsigned RetryWaitCycles = 16;
  localparam int unsigned RestoreWaitCycles = 255;
  localparam int unsigned RestoreWaitPhases = 5;
  localparam int unsigned LoadJudgeSlack = 4;

  typedef struct {
    longint start;
    longint stop;
    bit     rollback;
    bit     judged;
    bit     expired;
  } recovery_wait_t;

  recovery_wait_t recovery_waits[$];
  int unsigned retry_waits_expired;
  int unsigned restore_waits_expired;

  task automatic recovery_wait_watch();
    bit request_q = 1'b0;
    fork
      ahb_record_watch();
    join_none
    forever begin
      @(posedge clk);
      foreach (recovery_waits[i]) begin
        if (!recovery_waits[i].judged && cycle >= recovery_waits[i].stop) begin
          region_e open[$];
          int near;
          recovery_waits[i].judged = 1'b1;
          ahb_reads_open(recovery_waits[i].start, recovery_waits[i].stop, open);
          if (recovery_waits[i].rollback) begin
            recovery_waits[i].expired = model.restore_wait_end(open, cycle);
            if (recovery_waits[i].expired) restore_waits_expired++;
          end else begin
            recovery_waits[i].expired = model.retry_wait_end(open, cycle);
            if (recovery_waits[i].expired) retry_waits_expired++;
          end
          near = ahb_read_near_end(recovery_waits[i].start, recovery_waits[i].stop, LoadJudgeSlack);
          if (near >= 0) begin
            fail($sformatf("undecided: the AHB read of %08h answered at cycle %0d, at the end of the %s wait, which ends at %0d",
                           ahb.reads[near].addr, ahb_read_done[near],
                           rewind_name(recovery_waits[i].rollback), recovery_waits[i].stop));
          end
        end
      end
      if (rst_n && por_done && scoreboard.enable && !core_reset) begin
        if (dut.flag.valid) begin
          recovery_waits.push_back('{start: cycle + 1, stop: cycle + 1 + RetryWaitCycles, rollback: 1'b0,
                                     judged: 1'b0, expired: 1'b0});
        end
        if (dut.rollback_req && !request_q) begin
          recovery_waits.push_back('{start: cycle + 1,
                                     stop: cycle + 1 + RestoreWaitCycles + RestoreWaitPhases *
                                           ((ahb_timeout_setting == 0) ? 65536 : ahb_timeout_setting),
                                     rollback: 1'b1,
                                     judged: 1'b0, expired: 1'b0});
        end
      end
      request_q = dut.rollback_req;
    end
  endtask
