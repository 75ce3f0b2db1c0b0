// Closed loop with upsets

  // The campaign script plans the upsets, one per 10,000 cycles on average, and the testbench
  // draws none. The end attitude is taken at a fixed plant step after the program has ended, so
  // runs of different length compare at one time.
  localparam int unsigned LoopEndStep = 950;
  localparam real LoopToleranceDeg = 0.01;

  // The slew program sets the reboot window to its watchdog timeout and a quarter of its
  // 10,000-cycle control period, so an expiry after its first kick gets a core reset of its own
  localparam logic [31:0] LoopRebootWindow = 32'd22_500;
  localparam int unsigned LoopWdogTimeout = 20_000;

  typedef enum int unsigned {
    UPSET_ALU,
    UPSET_SHIFT,
    UPSET_MUL,
    UPSET_DIV,
    UPSET_REGFILE,
    UPSET_FLOP,
    NumUpsetKinds
  } loop_upset_e;

  bit loop_fault_free;
  bit loop_watchdog_only;
  int unsigned loop_upsets[NumUpsetKinds];
  int unsigned loop_upset_total;
  int unsigned loop_wdog_bites;
  real loop_end_q[4];
  int unsigned loop_end_step;
  longint loop_mailbox_step = -1;

  // First ERR_LOCKSTEP event after the upsets. The epoch unit's tag-order check gives 0x31 in
  // the top byte with the expected and the received tag, and the comparator gives a PC or an
  // address, which is never in that range.
  localparam logic [7:0] LoopOrderDetailTop = 8'h31;
  string loop_first_lockstep = "";
  logic [31:0] loop_first_lockstep_detail;
  longint loop_first_lockstep_cycle = -1;
  int unsigned loop_order_events;

  function automatic bit loop_test();
    return test_name == "loop";
  endfunction

  task automatic loop_configure();
    if (!loop_test()) return;
    loop_fault_free = $test$plusargs("fault_free");
    loop_watchdog_only = $test$plusargs("uc6_watchdog_only");
    ends_by_testbench = 1'b1;
    if (!closed_loop) fail("the loop test needs +plant");
    if (loop_watchdog_only && Build == BUILD_LARGE) fail("+uc6_watchdog_only is the small build's allowance");
    host_write(SafInjEnable, 32'h1);
    model.reboot_window = LoopRebootWindow;
  endtask

  // Error events into the recovery model, as in the use-case-2 runs: the model follows what the
  // safety manager saw and predicts the ladder and the fault log from it. This runs as a thread
  // of the test rather than a static process, so that the other tests keep their random streams.
  task automatic loop_follow_errors();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && scoreboard.enable && !core_reset) begin
        if (dut.err_events[ERR_LOCKSTEP].valid && loop_first_lockstep_cycle < 0) begin
          loop_first_lockstep_cycle = cycle;
          loop_first_lockstep_detail = dut.err_events[ERR_LOCKSTEP].detail;
        end
        if (dut.err_events[ERR_LOCKSTEP].valid &&
            dut.err_events[ERR_LOCKSTEP].detail[31:24] == LoopOrderDetailTop) begin
          loop_order_events++;
        end
        forward_error_events("uc6");
      end
    end
  endtask

  // The watchdog as the specification gives it, fed by the program's drained writes to the SAFETY
  // block. ERR_WDOG is raised inside the safety manager and never shows among the error inputs,
  // so its expiries reach the recovery model from here.
  task automatic loop_watchdog();
    localparam logic [RegAddrBits-1:0] CtrlOffset = RegAddrBits'(SafWdogCtrl);
    localparam logic [RegAddrBits-1:0] WindowOffset = RegAddrBits'(SafWdogWindow);
    localparam logic [RegAddrBits-1:0] TimeoutOffset = RegAddrBits'(SafWdogTimeout);
    localparam logic [RegAddrBits-1:0] KickOffset = RegAddrBits'(SafetyBase + 32'h03C);
    localparam logic [31:0] KickKey = 32'h4B1C_4B1C;
    bit enable = 1'b0;
    logic [31:0] window = '0;
    logic [31:0] timeout = 32'h0100_0000;
    logic [31:0] count = '0;
    logic [31:0] last_pc = '0;
    int unsigned last_retire = 0;
    forever begin
      reg_req_t request;
      @(posedge clk);
      request = dut.u_epoch_unit.reg_req_o;
      if (dut.vret.valid) begin
        last_pc = dut.vret.pc;
        last_retire = cycle;
      end
      if (!rst_n || !por_done || core_reset) begin
        count = '0;
        continue;
      end
      if (enable) count++;
      if (request.valid && dut.u_epoch_unit.reg_ready_i && request.write &&
          request.src == REG_SRC_DRAIN) begin
        unique case (request.addr)
          CtrlOffset: enable = request.wdata[0];
          WindowOffset: window = request.wdata;
          TimeoutOffset: timeout = request.wdata;
          KickOffset: begin
            if (enable && (request.wdata != KickKey || count < window)) begin
              $display("uc6 watchdog at cycle %0d: %s kick at count %0d", cycle,
                       (request.wdata != KickKey) ? "wrong-key" : "early", count);
              loop_wdog_bites++;
              model.raise(ERR_WDOG, (request.wdata != KickKey) ? 32'hC000_0000 : 32'h4000_0000,
                          32'hC000_0000, cycle);
            end
            count = '0;
          end
          default: ;
        endcase
      end
      if (enable && count >= timeout) begin
        $display("uc6 watchdog at cycle %0d: expired after %0d cycles, last verified retire pc %08h at cycle %0d",
                 cycle, count, last_pc, last_retire);
        loop_wdog_bites++;
        model.raise(ERR_WDOG, 32'h8000_0000 | timeout, '1, cycle);
        count = '0;
      end
    end
  endtask

  // As in the use-case-2 runs, the upset core's own assertions pause from a flop flip until the
  // first commit after a rollback or core reset, or until the window has passed with none. The
  // small build's window also covers a watchdog expiry, its only detector of a stopped core.
  int unsigned loop_paused[2];

  task automatic loop_pause_assertions(int unsigned core);
    int unsigned start = cycle;
    int unsigned window = (Build == BUILD_LARGE) ? Uc2Window : LoopWdogTimeout + Uc2Window;
    int unsigned recoveries = rollbacks_seen + core_resets_seen;
    if (loop_paused[core]++ == 0) uc2_core_assertions(core_name(core), 1'b0);
    while (cycle < start + window && rollbacks_seen + core_resets_seen == recoveries) begin
      @(posedge clk);
    end
    if (rollbacks_seen + core_resets_seen != recoveries) begin
      do @(posedge clk); while (!(dut.commit.valid && !core_reset));
    end
    repeat (20) @(posedge clk);
    if (--loop_paused[core] == 0) uc2_core_assertions(core_name(core), 1'b1);
  endtask

  // In the small build a core control upset has no detector but the watchdog, so with
  // +uc6_watchdog_only the program may run a wrong path from the upset until the watchdog's
  // core reset has ended. The scoreboard counts its differences apart, and the wheel frames sent
  // in that span may differ. Without a core reset within the timeout the span closes as well.
  task automatic loop_wrong_path_span();
    int unsigned start = cycle;
    int unsigned resets = core_resets_seen;
    for (int w = 0; w < NumWheel; w++) begin
      shortint frames[$];
      wheel_commands(w, frames);
      wheel_wrong_first[w] = frames.size();
    end
    scoreboard.wrong_path_allowed = 1'b1;
    while (cycle < start + LoopWdogTimeout + Uc2Window && core_resets_seen == resets) @(posedge clk);
    while (core_reset) @(posedge clk);
    scoreboard.wrong_path_allowed = 1'b0;
    for (int w = 0; w < NumWheel; w++) begin
      shortint frames[$];
      wheel_commands(w, frames);
      wheel_wrong_end[w] = frames.size();
    end
    $display("uc6 wrong path allowed from cycle %0d to %0d, %0d scoreboard differences", start, cycle,
             scoreboard.wrong_path_differences);
  endtask

  task automatic loop_flip_flop(int unsigned core, int unsigned index, int unsigned seed);
    string flop;
    int unsigned bit_index;
    flip_flop(core, index, seed, flop, bit_index);
    fork
      loop_pause_assertions(core);
    join_none
    if (loop_watchdog_only) begin
      fork
        loop_wrong_path_span();
      join_none
    end
    $display("uc6 upset %0d at cycle %0d: core %s flop %s bit %0d", loop_upset_total, cycle,
             core_name(core), flop, bit_index);
    loop_upsets[UPSET_FLOP]++;
    loop_upset_total++;
  endtask

  task automatic loop_inject(int unsigned core, loop_upset_e kind, int unsigned bit_index,
                             int unsigned reg_index);
    inj_unit_e units[UPSET_REGFILE+1] = '{INJ_ALU, INJ_SHIFT, INJ_MUL, INJ_DIV, INJ_REGFILE};
    $display("uc6 upset %0d at cycle %0d: core %s %s bit %0d%s", loop_upset_total, cycle,
             core_name(core), units[kind].name(), bit_index,
             (kind == UPSET_REGFILE) ? $sformatf(" x%0d", reg_index) : "");
    loop_upsets[kind]++;
    loop_upset_total++;
    fire_injection(inj_sel((core == 0) ? InjCoreMain : InjCoreChecker, int'(units[kind]),
                           bit_index, reg_index));
  endtask

  // The program has ended when it reports a pass. In the small build an upset can send the
  // program into its exit with a failure code, after which the watchdog reboots it and the slew
  // goes on, so such a report is counted and the upsets go on too.
  function automatic bit loop_passed();
    return ahb_write_index(MailboxAddr, MailboxPass) >= 0;
  endfunction

  // Upsets planned by the campaign script or logged by a campaign run, in cycle order, one
  // plusarg each: +uc6_upset0=CYCLE:CORE:WHAT:BIT with CORE main or checker and WHAT a flop name
  // as the log prints it, one of ALU, SHIFT, MUL, DIV, or xN for a register entry. Upsets
  // planned after the program has ended are left out.
  function automatic void loop_split(string text, output string fields[$]);
    int start = 0;
    fields.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ":") begin
        fields.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  task automatic loop_flop_index(int unsigned core, string name, output int index);
    string found;
    int unsigned bit_index;
    index = -1;
    uc2_dry = 1'b1;
    for (int i = 0; i < int'(Uc2Flops) && index < 0; i++) begin
      flip_flop(core, i, 0, found, bit_index);
      if (found == name) index = i;
    end
    uc2_dry = 1'b0;
  endtask

  // +uc6_plan=FILE takes the same plusargs from a file, one a line, as the script's plan
  // command prints them for a seed
  task automatic loop_plan(output string specs[$]);
    string path;
    specs.delete();
    if ($value$plusargs("uc6_plan=%s", path)) begin
      string line;
      int fd;
      if ($test$plusargs("uc6_upset0=")) begin
        fail("+uc6_plan and +uc6_upset0 together");
        return;
      end
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot read the upset plan %s", path));
        return;
      end
      while ($fgets(line, fd) > 0) begin
        string prefix = $sformatf("+uc6_upset%0d=", specs.size());
        while (line.len() > 0 && line[line.len() - 1] inside {"\n", "\r", " "}) begin
          line = line.substr(0, line.len() - 2);
        end
        if (line.len() == 0) continue;
        if (line.len() <= prefix.len() || line.substr(0, prefix.len() - 1) != prefix) begin
          fail($sformatf("line %0d of the upset plan %s reads %s, expected %s...", specs.size() + 1, path,
                         line, prefix));
          break;
        end
        specs.push_back(line.substr(prefix.len(), line.len() - 1));
      end
      $fclose(fd);
      $display("uc6 plan: %0d upsets from %s", specs.size(), path);
    end else begin
      for (int n = 0; ; n++) begin
        string spec;
        if (!$value$plusargs($sformatf("uc6_upset%0d=%%s", n), spec)) break;
        specs.push_back(spec);
      end
    end
    if (specs.size() == 0) fail("no upsets planned, a run with upsets takes +uc6_plan or +uc6_upset0");
  endtask

  task automatic loop_replay();
    string specs[$];
    loop_plan(specs);
    foreach (specs[n]) begin
      string spec = specs[n];
      string fields[$];
      int unsigned at;
      int unsigned core;
      int unsigned bit_index;
      loop_split(spec, fields);
      if (fields.size() != 4 || !(fields[1] inside {"main", "checker"})) begin
        fail($sformatf("unreadable upset %s", spec));
        return;
      end
      at = fields[0].atoi();
      core = (fields[1] == "main") ? 0 : 1;
      bit_index = fields[3].atoi();
      if (core > 0 && Build != BUILD_LARGE) begin
        fail($sformatf("upset %s names the checker core, which this build lacks", spec));
        return;
      end
      if (cycle >= at) fail($sformatf("upset %s comes after the one before it", spec));
      wait (cycle >= at);
      if (loop_passed()) break;
      case (fields[2])
        "ALU": loop_inject(core, UPSET_ALU, bit_index, 0);
        "SHIFT": loop_inject(core, UPSET_SHIFT, bit_index, 0);
        "MUL": loop_inject(core, UPSET_MUL, bit_index, 0);
        "DIV": loop_inject(core, UPSET_DIV, bit_index, 0);
        default: begin
          int index;
          if (fields[2][0] == "x") begin
            loop_inject(core, UPSET_REGFILE, bit_index, fields[2].substr(1, fields[2].len() - 1).atoi());
          end else begin
            loop_flop_index(core, fields[2], index);
            if (index < 0) begin
              fail($sformatf("no flop %s in the upset list", fields[2]));
              return;
            end
            @(negedge clk);
            loop_flip_flop(core, index, bit_index);
          end
        end
      endcase
    end
  endtask

  task automatic loop_run(output bit handled);
    handled = 1'b1;
    if (!loop_test()) begin
      handled = 1'b0;
      return;
    end
    fork
      loop_follow_errors();
      loop_watchdog();
    join_none
    if (!loop_fault_free) begin
      fork
        loop_replay();
      join_none
    end
    wait_ahb_write(MailboxAddr, MailboxPass);
    loop_mailbox_step = plant.steps;
    if (plant.steps >= LoopEndStep) fail($sformatf("program ended at plant step %0d, after the comparison point %0d", plant.steps, LoopEndStep));
    wait (plant.steps >= LoopEndStep);
    loop_end_q = plant.q;
    loop_end_step = plant.steps;
    run_done = 1'b1;
  endtask

  task automatic loop_write_attitude(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(fd, "%0d %.15f %.15f %.15f %.15f", loop_end_step, loop_end_q[0], loop_end_q[1],
              loop_end_q[2], loop_end_q[3]);
    $fclose(fd);
  endtask

  // Angle between the end attitude and the fault-free one, or -1 when that cannot be read
  function automatic real loop_deviation(string path);
    int fd = $fopen(path, "r");
    int step;
    real golden[4];
    if (fd == 0) begin
      fail($sformatf("no fault-free end attitude in %s", path));
      return -1.0;
    end
    if ($fscanf(fd, "%d %f %f %f %f", step, golden[0], golden[1], golden[2], golden[3]) != 5) begin
      $fclose(fd);
      fail($sformatf("unreadable fault-free end attitude in %s", path));
      return -1.0;
    end
    $fclose(fd);
    if (step != int'(loop_end_step)) begin
      fail($sformatf("end attitude taken at plant step %0d, the fault-free one at %0d", loop_end_step, step));
      return -1.0;
    end
    return plant.angle_to(golden);
  endfunction

  task automatic loop_finish();
    log_entry_t entries[$];
    shortint frames[$];
    logic [31:0] reboot_window;
    logic [31:0] wdog_enable;
    int unsigned failure_exits = 0;
    string path;
    real deviation = -1.0;
    if (!loop_test()) return;
    wheel_commands(0, frames);
    foreach (ahb.writes[i]) begin
      if (ahb.writes[i].addr == MailboxAddr && ahb.writes[i].data != MailboxPass) begin
        $display("uc6 program exit with code %08h", ahb.writes[i].data);
        failure_exits++;
      end
    end
    $display("MEASURE uc6 upsets: %0d in all, %0d ALU, %0d shifter, %0d multiplier, %0d divider, %0d register file, %0d core flops; %0d retries, %0d rollbacks, %0d core resets, %0d watchdog expiries, %0d frames to wheel 0, safe mode %0d, %0d failure exits",
             loop_upset_total, loop_upsets[UPSET_ALU], loop_upsets[UPSET_SHIFT], loop_upsets[UPSET_MUL],
             loop_upsets[UPSET_DIV], loop_upsets[UPSET_REGFILE], loop_upsets[UPSET_FLOP],
             model.retries, rollbacks_seen, core_resets_seen, loop_wdog_bites, frames.size(),
             safe_rise >= 0, failure_exits);

    // The recovery model takes the program's reboot window on trust, so check it was set
    host_read(SafRebootWindow, reboot_window);
    host_read(SafWdogCtrl, wdog_enable);
    if (reboot_window != LoopRebootWindow) begin
      fail($sformatf("REBOOT_WINDOW reads %0d, the model uses %0d", reboot_window, LoopRebootWindow));
    end
    if (wdog_enable[0] != 1'b1) fail("the program left the watchdog off");
    if ($value$plusargs("attitude_out=%s", path)) loop_write_attitude(path);
    if ($value$plusargs("attitude_in=%s", path)) begin
      deviation = loop_deviation(path);
      if (deviation >= 0.0) begin
        $display("MEASURE uc6: end attitude %0.6f deg from the fault-free run at plant step %0d (target %0.2f deg), program ended at step %0d",
                 deviation, loop_end_step, LoopToleranceDeg, loop_mailbox_step);
        if (deviation > LoopToleranceDeg && loop_watchdog_only && core_resets_seen > 0) begin
          $display("uc6 end attitude beyond the target after a watchdog reboot of the small build, which its requirements allow");
        end else if (deviation > LoopToleranceDeg) begin
          fail($sformatf("end attitude %0.6f deg from the fault-free run, more than %0.2f deg", deviation, LoopToleranceDeg));
        end
      end
    end else if (!loop_fault_free) begin
      fail("upsets without +attitude_in to compare with");
    end

    // A directed replay of upsets that retry or rollback must recover
    if ($test$plusargs("uc6_recover")) begin
      if (core_resets_seen > 0 || loop_wdog_bites > 0 || safe_rise >= 0) begin
        fail($sformatf("%0d core resets and %0d watchdog expiries where retry or rollback must recover",
                       core_resets_seen, loop_wdog_bites));
      end
      if (model.retries + rollbacks_seen == 0) fail("no retry and no rollback after the upsets");
    end
    // Which check reports a core upset first: the epoch unit's tag order or the comparator
    if ($value$plusargs("uc6_first_lockstep=%s", loop_first_lockstep)) begin
      if (!(loop_first_lockstep inside {"order", "compare"})) begin
        fail($sformatf("+uc6_first_lockstep=%s, expected order or compare", loop_first_lockstep));
      end else if (loop_first_lockstep_cycle < 0) begin
        fail("no ERR_LOCKSTEP event after the upset");
      end else begin
        bit order = (loop_first_lockstep_detail[31:24] == LoopOrderDetailTop);
        string source = "comparator";
        if (order) source = "tag order";
        $display("MEASURE uc6 first ERR_LOCKSTEP at cycle %0d, detail %08h (%s), %0d tag-order events",
                 loop_first_lockstep_cycle, loop_first_lockstep_detail, source, loop_order_events);
        if (order != (loop_first_lockstep == "order")) begin
          fail($sformatf("first ERR_LOCKSTEP detail %08h, expected the %s's", loop_first_lockstep_detail,
                         (loop_first_lockstep == "order") ? "tag-order check" : "comparator"));
        end
        if (loop_first_lockstep == "compare" && loop_order_events != 0) begin
          fail($sformatf("%0d tag-order events behind the comparator", loop_order_events));
        end
      end
    end
    // A small-build core upset that only the watchdog sees: at most one expiry, each ending in a
    // core reset, and no safe mode
    if (loop_watchdog_only) begin
      if (safe_rise >= 0) fail("safe mode after an upset that the watchdog must end with a core reset");
      if (loop_wdog_bites > 1 || core_resets_seen != loop_wdog_bites) begin
        fail($sformatf("%0d watchdog expiries and %0d core resets, one of each at most", loop_wdog_bites,
                       core_resets_seen));
      end
    end
    check_wheel_streams();
    check_fault_log(entries);
  endtask
