// Top-level scenarios of tb_dcls_top: host access, fault planting, monitors and the model checks

  bit por_done;
  bit reset_done;
  longint time_offset;          // TIMER CYCLE_LO minus the testbench cycle
  semaphore apb_lock = new(1);

  // Host access; every transfer is checked for an error response
  task automatic host_write(logic [31:0] addr, logic [31:0] data);
    logic err;
    apb_lock.get();
    apb.write(addr, data, err);
    apb_lock.put();
    if (err) fail($sformatf("APB write %08h=%08h answered with an error", addr, data));
  endtask

  task automatic host_read(logic [31:0] addr, output logic [31:0] data);
    logic err;
    apb_lock.get();
    apb.read(addr, data, err);
    apb_lock.put();
    if (err) fail($sformatf("APB read %08h answered with an error", addr));
  endtask

  // The timer counts from the power-on release; the register is sampled two cycles into the
  // transfer, so one read fixes the offset to within a cycle
  task automatic calibrate_time();
    logic [31:0] value;
    longint start_cycle = cycle;
    host_read(TimerCycleLo, value);
    time_offset = longint'(value) - (start_cycle + 2);
  endtask

  function automatic longint stamp_to_cycle(logic [31:0] stamp);
    return longint'(stamp) - time_offset;
  endfunction

  task automatic set_class(err_src_e src, int unsigned value);
    host_write(SafClassBase + 4 * int'(src), value);
    model.set_class(src, value);
  endtask

  task automatic start_cores();
    host_write(SysRun, 32'h1);
  endtask

  // With log_read_flags set, word 3 of every entry is read, not only of those whose word 0
  // flags a double error. With log_doubles_planted set, a double error is the model's to judge.
  bit log_read_flags;
  bit log_doubles_planted;

  // Fault log, oldest entry first
  task automatic read_fault_log(output log_entry_t entries[$], output int unsigned lost);
    logic [31:0] fill;
    logic [31:0] index;
    logic [31:0] lost_word;
    int unsigned first;
    entries.delete();
    host_read(SafLogFill, fill);
    host_read(SafLogIndex, index);
    host_read(SafLogLost, lost_word);
    lost = lost_word;
    first = (fill[6:0] >= FaultLogDepth) ? index[5:0] : 0;
    for (int unsigned i = 0; i < fill[6:0] && i < FaultLogDepth; i++) begin
      log_entry_t entry;
      logic [31:0] info;
      int unsigned slot = (first + i) % FaultLogDepth;
      host_read(SafLogBase + 16 * slot, info);
      host_read(SafLogBase + 16 * slot + 4, entry.detail);
      host_read(SafLogBase + 16 * slot + 8, entry.stamp);
      entry.src = err_src_e'(info[4:0]);
      entry.cls = err_class_e'(info[10:8]);
      entry.seq = info[31:16];
      entry.detail_bad = info[15];
      entry.any_double = info[14];
      entry.double_error = '0;
      entry.stamp_known = 1'b0;
      entry.seq_known = 1'b0;
      if (info[14] || log_read_flags) begin
        logic [31:0] flags;
        host_read(SafLogBase + 16 * slot + 12, flags);
        entry.double_error = flags[2:0];
        if (flags[31:3] != '0) fail($sformatf("fault log entry %0d word 3 reads %08h", slot, flags));
      end
      if (info[14] && !log_doubles_planted) begin
        fail($sformatf("fault log entry %0d reads a double error", slot));
      end
      entries.push_back(entry);
    end
  endtask

  task automatic check_fault_log(output log_entry_t entries[$]);
    int unsigned lost;
    read_fault_log(entries, lost);
    foreach (entries[i]) begin
      $display("log %2d: %s class %0d detail %08h time %0d", i, source_name(entries[i].src),
               entries[i].cls, entries[i].detail, stamp_to_cycle(entries[i].stamp));
    end
    void'(model.compare_log(entries, lost));
  endtask

  task automatic check_counter(logic [31:0] addr, int unsigned expected, string name);
    logic [31:0] value;
    host_read(addr, value);
    if (value != expected) fail($sformatf("%s reads %0d, the model predicts %0d", name, value, expected));
  endtask

  // Last log entry of a source, or -1
  function automatic int last_entry(log_entry_t entries[$], err_src_e src);
    int found = -1;
    foreach (entries[i]) if (entries[i].src == src) found = i;
    return found;
  endfunction

  // First log entry of a source, or -1
  function automatic int first_entry(log_entry_t entries[$], err_src_e src);
    foreach (entries[i]) if (entries[i].src == src) return i;
    return -1;
  endfunction

  // Recovery events into the model: retries and rollbacks from the rewind stream, commits, and
  // the verified stream for restarts
  bit restart_pending;
  int unsigned rollbacks_seen;
  int unsigned core_resets_seen;
  longint core_reset_rise;
  longint core_reset_fall[$];
  longint safe_rise = -1;
  bit expect_store_drop;

  // A rollback whose restore check failed rewinds again before its restore. That is the same
  // rollback, so only the first rewind goes to the model.
  bit rollback_unrestored;

  always @(posedge clk) begin
    if (rst_n && por_done && scoreboard.enable && !core_reset) begin
      // An entry verified in the cycle of a rollback's rewind is undone by it, so the entry is
      // judged before the rewind
      if (dut.vret.valid && dut.vret.cls == CLS_IRQ) model.irq_entry(dut.vret.tag, cycle);
      if (dut.rewind.valid && !dut.rewind.rollback) model.retry(dut.rewind.tag, cycle);
      if (dut.rewind.valid && dut.rewind.rollback && !rollback_unrestored) begin
        model.rollback_seen(cycle);
        restart_pending = 1'b1;
        rollbacks_seen++;
      end
      if (dut.rewind.valid && dut.rewind.rollback) rollback_unrestored = 1'b1;
      if (dut.restore.valid || dut.err_events[ERR_CKPT_RESTORE].valid) rollback_unrestored = 1'b0;
      if (dut.vret.valid) begin
        if (restart_pending) model.restarted();
        restart_pending = 1'b0;
        model.verified(dut.vret.tag);
      end
      if (dut.commit.valid) model.commit(dut.commit.tag);
    end else begin
      rollback_unrestored = 1'b0;
    end
  end

  // Error events of this cycle into the recovery model, in source order, as the safety manager
  // sees them. Residue flags reach the model through the retries on the rewind stream. With a
  // label, each event is also printed under it.
  function automatic void forward_error_events(string label = "");
    for (int s = 0; s < NumErrSrc; s++) begin
      err_src_e source = err_src_e'(s);
      if (dut.err_events[s].valid && source != ERR_RESIDUE) begin
        if (label != "") begin
          $display("%s event at cycle %0d: %s detail %08h", label, cycle, source.name(),
                   dut.err_events[s].detail);
        end
        model.raise(source, dut.err_events[s].detail, '1, cycle);
      end
    end
  endfunction

  always @(posedge core_reset) begin
    if (por_done && rst_n) begin
      core_reset_rise = cycle;
      core_resets_seen++;
      model.drain_end(expect_store_drop);
    end
  end

  // Only a release of a reset that the ladder ordered opens the reboot window; the first release
  // by SYS.RUN does not
  always @(negedge core_reset) begin
    if (por_done && rst_n && scoreboard.enable && model.state == LADDER_HOLD) begin
      core_reset_fall.push_back(cycle);
      model.core_reset_released(cycle);
    end
  end

  // Safe pattern: inhibit every wheel, every gate low and the wheel lines idle, in the cycle safe
  // mode is asserted
  logic [NumWheel-1:0] wheel_tx_q;
  always @(posedge clk) begin
    if (rst_n && por_done) begin
      if (safe_mode && safe_rise < 0) safe_rise = cycle;
      if (safe_mode && !(&wheel_inhibit)) fail("safe mode without every wheel inhibited");
      if (safe_mode && mtq_gate != '0) fail("safe mode with a torquer gate on");
      if (safe_mode && safe_rise == cycle && !(&wheel_tx)) fail("wheel line not idle when safe mode rose");
      if (safe_mode && safe_rise >= 0 && cycle > safe_rise + 2 && !core_reset) begin
        fail("safe mode with the core complex out of reset");
      end
    end
  end

  // The AHB manager takes no request while the core complex is in reset, after the cycle it
  // starts. It only finishes what it holds, which is the waiting address phase and at most one
  // store from its skid buffer, because AHB-Lite lets no address phase be withdrawn.
  logic core_reset_q;
  int unsigned reset_address_phases;
  always @(posedge clk) begin
    core_reset_q <= core_reset;
    if (!core_reset) reset_address_phases = 0;
    if (rst_n && por_done && core_reset && core_reset_q) begin
      if (dut.ahb_req.valid && dut.ahb_ready) fail("AHB request taken during a core reset");
      if (htrans == 2'b10 && hready) reset_address_phases++;
      if (reset_address_phases > 2) fail("more AHB transfers during a core reset than the manager held");
    end
  end

  // The APB is never ready while the power-on reset is asserted
  always @(posedge clk) begin
    if (!rst_n && pready) fail("PREADY high during power-on reset");
  end

  // Index of the first AHB write to an address with a given value, or -1
  function automatic int ahb_write_index(logic [31:0] addr, logic [31:0] data);
    foreach (ahb.writes[i]) if (ahb.writes[i].addr == addr && ahb.writes[i].data == data) return i;
    return -1;
  endfunction

  // Under Verilator a wait wakes only on the variables named in its expression, never on those
  // read inside a called function, so we look once a cycle
  task automatic wait_ahb_write(logic [31:0] addr, logic [31:0] data);
    while (ahb_write_index(addr, data) < 0) @(posedge clk);
  endtask

  function automatic logic [31:0] ahb_word(logic [31:0] addr);
    return ahb.memory.exists(addr[31:2]) ? ahb.memory[addr[31:2]] : 32'h0;
  endfunction

  task automatic fire_injection(logic [31:0] select);
    host_write(SafInjSel, select);
    host_write(SafInjFire, 32'h1);
  endtask

  // Wheel streams, reached through constant generate indices
  function automatic void wheel_commands(int w, output shortint commands[$]);
    case (w)
      0: commands = g_wheel[0].wheel.commands;
      1: commands = g_wheel[1].wheel.commands;
`ifndef DOR_BUILD_SMALL
      2: commands = g_wheel[2].wheel.commands;
      3: commands = g_wheel[3].wheel.commands;
`endif
      default: commands = {};
    endcase
  endfunction

  function automatic int unsigned wheel_crc_errors(int w);
    case (w)
      0: return g_wheel[0].wheel.crc_errors;
      1: return g_wheel[1].wheel.crc_errors;
`ifndef DOR_BUILD_SMALL
      2: return g_wheel[2].wheel.crc_errors;
      3: return g_wheel[3].wheel.crc_errors;
`endif
      default: return 0;
    endcase
  endfunction

  // Expected frames from the committed actuator stores: every release sends one frame per wheel
  // with its staged command (limits stay at full scale in these tests)
  function automatic void expected_wheel_stream(int w, output shortint commands[$]);
    shortint staged = 0;
    commands.delete();
    foreach (scoreboard.committed_act[i]) begin
      logic [31:0] offset = scoreboard.committed_act[i].addr & 32'hFFF;
      if (offset == 32'h100 + 32'h10 * w) staged = shortint'(scoreboard.committed_act[i].data[15:0]);
      if (offset == 32'h000) commands.push_back(staged);
    end
  endfunction

  // Frames of each wheel that a small-build wrong path may have sent, first and one past the last
  int unsigned wheel_wrong_first[NumWheel];
  int unsigned wheel_wrong_end[NumWheel];

  function automatic void check_wheel_streams();
    for (int w = 0; w < NumWheel; w++) begin
      shortint seen[$];
      shortint want[$];
      wheel_commands(w, seen);
      expected_wheel_stream(w, want);
      if (seen.size() != want.size()) begin
        fail($sformatf("wheel %0d received %0d frames, the committed releases give %0d", w,
                       seen.size(), want.size()));
      end
      foreach (want[i]) begin
        if (i >= wheel_wrong_first[w] && i < wheel_wrong_end[w]) begin
          if (i < seen.size() && seen[i] != want[i]) begin
            $display("wheel %0d frame %0d command %0d, expected %0d, sent on the allowed wrong path", w, i,
                     seen[i], want[i]);
          end
        end else if (i < seen.size() && seen[i] != want[i]) begin
          fail($sformatf("wheel %0d frame %0d command %0d, expected %0d", w, i, seen[i], want[i]));
        end
      end
    end
  endfunction

  // Open-loop sensors for the fault runs: each gyro read k gets a fixed rate, and a tracker frame
  // with a fixed attitude follows every other sample set. A frame (6,400 cycles) ends at least
  // 1,000 cycles away from any latch, so a retry delay cannot change which frame is latched.
  task automatic run_fixed_sensors();
    int unsigned k = 0;
    forever begin
      real rate[3];
      real quaternion[4];
      @(posedge spi_cs_n[0]);
      k++;
      for (int a = 0; a < 3; a++) rate[a] = 0.02 * $sin(0.7 * k + 1.3 * a);
      for (int g = 0; g < NumGyro; g++) set_gyro(g, rate);
      quaternion = '{0.99, 0.05 * $sin(0.3 * k), 0.05 * $cos(0.3 * k), 0.1};
      if (k % 2 == 0) fork
        begin
          repeat (1000) @(posedge clk);
          g_tracker[0].tracker.send_attitude(quaternion, 1'b0);
        end
      join_none
    end
  endtask

  // Stream of wheel commands of a fault-free run, written by one run and read by the next
  task automatic write_stream(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    for (int w = 0; w < NumWheel; w++) begin
      shortint seen[$];
      wheel_commands(w, seen);
      foreach (seen[i]) $fdisplay(fd, "%0d %0d", w, seen[i]);
    end
    $fclose(fd);
  endtask

  task automatic compare_stream(string path);
    int fd = $fopen(path, "r");
    int w;
    int value;
    shortint golden[NumWheel][$];
    if (fd == 0) begin
      fail($sformatf("no fault-free stream in %s", path));
      return;
    end
    while ($fscanf(fd, "%d %d", w, value) == 2) golden[w].push_back(shortint'(value));
    $fclose(fd);
    for (int wheel = 0; wheel < NumWheel; wheel++) begin
      shortint seen[$];
      wheel_commands(wheel, seen);
      if (seen != golden[wheel]) begin
        fail($sformatf("wheel %0d stream differs from the fault-free run (%0d frames, %0d expected)",
                       wheel, seen.size(), golden[wheel].size()));
      end
    end
  endtask

  localparam logic [31:0] AhbTimeoutCycles = 32'd64;
  // AHB_TIMEOUT as the host last wrote it, which sets the rollback's wait for busy loads
  int unsigned ahb_timeout_setting = 256;
  localparam logic [31:0] WdogTimeoutCycles = 32'd4000;
  localparam logic [31:0] WdogPhaseTimeout = 32'd20000;

  // ERR_WDOG detail: cause in bits 31:30, the count in bits 29:0
  localparam logic [31:0] WdogEarly = 32'h4000_0000;
  localparam logic [31:0] WdogLate = 32'h8000_0000;
  localparam logic [31:0] WdogBadKey = 32'hC000_0000;
  localparam logic [31:0] WdogCauseMask = 32'hC000_0000;

  // A device load behind a buffered device store waits for one epoch commit and one drain,
  // tens of cycles; a round that waits for the watchdog instead takes far longer
  localparam int unsigned PollRoundLimit = 400;

  // Settings written before the cores start
  task automatic configure();
    if (ckpt_off) begin
      host_write(SysCkptCtrl, 32'h0);
      scoreboard.ckpt_off = 1'b1;
      model.set_ckpt_enable(1'b0);
    end
    case (test_name)
      "irq_retry", "irq_upset", "uc1", "uc3", "ckpt_switch": host_write(SafInjEnable, 32'h1);
      "hready": begin
        ahb.stuck_addr = 32'h8000_0300;
        ahb.stuck_enable = 1'b1;
        scoreboard.allow_unsent = 1'b1;
        expect_store_drop = 1'b1;
        model.safe_store_drop = 1'b1;
        ends_by_testbench = 1'b1;
        host_write(SysAhbTimeout, AhbTimeoutCycles);
        ahb_timeout_setting = AhbTimeoutCycles;
        host_write(SafDrainBound, 32'd300);
        host_write(SafWdogTimeout, WdogTimeoutCycles);
        host_write(SafWdogCtrl, 32'h1);
      end
      "safe_frame": begin
        ends_by_testbench = 1'b1;
        wheeltx_watch_safe();
        host_write(SafInjEnable, 32'h1);
        set_class(ERR_INJECT, int'(ECLS_SAFE));
      end
      "ahb_errors": begin
        ahb.error_lo = 32'h4000_8000;
        ahb.error_hi = 32'h4000_80FF;
      end
      "wdog": begin
        host_write(SafWdogWindow, 32'd2000);
        host_write(SafWdogTimeout, WdogPhaseTimeout);
        host_write(SafRebootWindow, 32'h0);
        host_write(SafWdogCtrl, 32'h1);
        model.reboot_window = 0;
      end
      "reset_core", "reset_ahb": begin
        host_write(SafInjEnable, 32'h1);
        set_class(ERR_INJECT, int'(ECLS_RESET));
      end
      default: ;
    endcase
    if (test_name inside {"uc3", "sensors"}) ends_by_testbench = 1'b1;
    configure_groups();
  endtask

  // Scenario threads, started with the cores
  task automatic run_scenario();
    case (test_name)
      "irq_retry": scenario_irq_retry();
      "hready": scenario_hready();
      "irq_upset": scenario_irq_upset();
      "safe_frame": scenario_safe_frame();
      "ahb_errors": model.raise(ERR_AHB_STORE, 32'h4000_8010, '1, cycle);
      "apb_race": scenario_apb_race();
      "wdog": scenario_wdog();
      "reset_por": scenario_reset_por();
      "reset_core": scenario_reset_core();
      "reset_ahb": scenario_reset_ahb();
      "overhead": scenario_overhead();
      "uc1": scenario_uc1();
      "uc3": scenario_uc3();
      "ckpt_switch": scenario_ckpt_switch();
      "sensors": scenario_sensors();
      "program", "poll", "itcm_patch", "random_init": ;
      default: begin
        bit handled;
        run_groups(handled);
        if (!handled) fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  // DR-02: flips in the interrupt handler, with checkpointing off
  int unsigned injections;

  task automatic scenario_irq_retry();
    forever begin
      @(posedge clk);
      if (dut.vret.valid && dut.vret.cls == CLS_IRQ) begin
        repeat (40) @(posedge clk);
        fire_injection(inj_sel(InjCoreMain, int'(INJ_ALU), $urandom_range(31), 0));
        model.inject_result();
        injections++;
      end
    end
  endtask

  // DR-03: a released store hangs on the AHB. The timeout is logged, the stalled program stops
  // kicking, the core reset drops the stuck stores, and the second expiry inside the reboot
  // window enters safe mode.
  task automatic scenario_hready();
    wait (ahb.stuck);
    model.ahb_timeout(32'h8000_0300, cycle);
    model.raise(ERR_WDOG, WdogLate | WdogTimeoutCycles, '1, cycle);
    wait (core_reset_fall.size() == 1);
    model.raise(ERR_WDOG, WdogLate | WdogTimeoutCycles, '1, cycle);
    wait (safe_mode);
    repeat (20) @(posedge clk);
    run_done = 1'b1;
  endtask

  // DR-05: flips just before and after control ticks; each tick must be taken once
  task automatic scenario_irq_upset();
    longint first;
    wait_irq_entry();
    first = cycle;
    for (int k = 1; k <= 10; k++) begin
      longint fire_at = first + k * 3000 - 30 + (k * 7) % 40;
      while (cycle < fire_at) @(posedge clk);
      if (Build == BUILD_LARGE && k % 2 == 1) begin
        fire_injection(inj_sel(InjComparator, 0, k % 32, 0));
        model.lockstep_mismatch(cycle);
      end else begin
        fire_injection(inj_sel(InjCoreMain, int'(INJ_ALU), (5 * k) % 32, 0));
        model.inject_result();
      end
      injections++;
    end
  endtask

  task automatic wait_irq_entry();
    do @(posedge clk); while (!(dut.vret.valid && dut.vret.cls == CLS_IRQ));
  endtask

  // DR-09: safe mode with a wheel frame in flight
  longint safe_request;

  task automatic scenario_safe_frame();
    wait (g_wheel[0].wheel.good_frames >= 1);
    @(negedge wheel_tx[0]);
    repeat (1500) @(posedge clk);
    safe_request = cycle;
    host_write(SafInjEvent, 32'h00D0_9D09);
    model.raise(ERR_INJECT, 32'h00D0_9D09, '1, cycle);
    wait (safe_mode);
    repeat (8000) @(posedge clk);
    run_done = 1'b1;
  endtask

  // APB traffic on TCM words and a VIC register while the core works on its own
  localparam logic [31:0] HostWords = 32'h1000_5000;
  localparam logic [31:0] CoreSlots = 32'h1000_4000;
  int unsigned host_transfers;

  task automatic scenario_apb_race();
    logic [31:0] slot_seen[16];
    foreach (slot_seen[i]) slot_seen[i] = 0;
    wait_ahb_write(MarkerAddr, 32'h1);
    while (ahb_write_index(MarkerAddr, 32'h2) < 0) begin
      int unsigned j = $urandom_range(63);
      int unsigned slot = $urandom_range(15);
      logic [31:0] value = $urandom();
      logic [31:0] data;
      host_write(HostWords + 4 * j, value);
      host_read(HostWords + 4 * j, data);
      if (data != value) fail($sformatf("host DTCM word %0d reads %08h, wrote %08h", j, data, value));
      host_read(CoreSlots + 4 * slot, data);
      if (data < slot_seen[slot] || data > 200) begin
        fail($sformatf("core slot %0d reads %0d after %0d", slot, data, slot_seen[slot]));
      end
      slot_seen[slot] = data;
      host_read(ItcmBase + 4 * j, data);
      if (!$isunknown(image[j]) && data != image[j]) begin
        fail($sformatf("ITCM word %0d reads %08h, image %08h", j, data, image[j]));
      end
      value = value & 32'h7777_7777;
      host_write(VicBase + 32'h24, value);
      host_read(VicBase + 32'h24, data);
      if (data != value) fail($sformatf("VIC PRIO1 reads %08h, wrote %08h", data, value));
      host_transfers += 8;
    end
  endtask

  // Watchdog: early kick, wrong key, no kick, each a core reset; then two missed deadlines
  task automatic scenario_wdog();
    // The early and wrong-key kicks come at a count the program does not fix; the late expiry
    // is at the timeout exactly
    logic [31:0] details[3] = '{WdogEarly, WdogBadKey, WdogLate | WdogPhaseTimeout};
    logic [31:0] masks[3] = '{WdogCauseMask, WdogCauseMask, '1};
    for (int phase = 0; phase < 3; phase++) begin
      model.raise(ERR_WDOG, details[phase], masks[phase], cycle);
      wait (core_reset_fall.size() == phase + 1);
    end
    model.raise(ERR_DEADLINE, 32'd1, '1, cycle);
    model.raise(ERR_DEADLINE, 32'd2, '1, cycle);
  endtask

  // Power-on reset in mid-traffic, and a transfer waiting across its release

  task automatic scenario_reset_por();
    logic [31:0] data;
    repeat (3000) @(posedge clk);
    por_done = 1'b0;
    #3ns rst_n = 1'b0;
    scoreboard.power_on_reset();
    model.power_on_reset();
    ahb.clear_mailbox();
    repeat (6) @(posedge clk);
    fork
      begin
        host_read(SysId, data);
        if (data != SysIdValue) fail($sformatf("SYS.ID read across the reset gave %08h", data));
      end
      begin
        repeat (2) @(posedge clk);
        #3ns rst_n = 1'b1;
      end
    join
    por_done = 1'b1;

    // The TCMs clear themselves after every power-on reset, so the host loads the image again
    host_read(ItcmBase, data);
    if (data != 0) fail($sformatf("ITCM word 0 reads %08h after the power-on clearing", data));
    host_read(SysRun, data);
    if (data != 0) fail("SYS.RUN survived the power-on reset");
    if (!dor_iss_dpi_init(Build == BUILD_SMALL)) $fatal(1, "reference model did not restart");
    if (dor_iss_dpi_load_hex(program_path, ItcmBase) != 0) $fatal(1, "reference model reload failed");
    load_image(program_path, fill);
    calibrate_time();
    configure();
    start_cores();
    reset_done = 1'b1;
  endtask

  // Core-complex reset alone, with host accesses during it and in the first cycle after it
  task automatic scenario_reset_core();
    logic [31:0] data;
    repeat (1500) @(posedge clk);
    host_write(SafInjEvent, 32'hC0DE_0001);
    model.raise(ERR_INJECT, 32'hC0DE_0001, '1, cycle);
    wait (core_reset);
    host_read(SysId, data);
    if (data != SysIdValue) fail("SYS.ID read during the core reset failed");
    if (!core_reset) begin
      fail("the core reset ended before a host read inside it completed");
      return;
    end
    @(negedge core_reset);
    host_read(ItcmBase, data);
    if (data != image[0]) fail("ITCM read in the first cycle after the core reset failed");
    reset_done = 1'b1;
  endtask

  // Core-complex reset while an AHB transfer waits in its address phase behind a stretched data
  // phase. With slow data phases the error is injected while an address phase waits, the reset
  // comes a few cycles later, and the subordinate then holds the data phase four cycles into the
  // reset. Its checker sees whether the manager keeps the address phase on the bus until HREADY.
  task automatic scenario_reset_ahb();
    logic [31:0] waiting_addr;
    repeat (1500) @(posedge clk);
    ahb.wait_min = 30;
    ahb.wait_max = 30;
    @(negedge clk iff (htrans == 2'b10 && !hready && !hresp));
    host_write(SafInjEvent, 32'hC0DE_0002);
    model.raise(ERR_INJECT, 32'hC0DE_0002, '1, cycle);
    @(negedge clk iff dut.core_reset_req);
    waiting_addr = haddr;
    if (htrans == 2'b10 && !hready && !hresp) begin
      ahb.hold = 1'b1;
      wait (core_reset);
      repeat (4) @(negedge clk);
      ahb.hold = 1'b0;
      $display("reset_ahb: core reset in cycle %0d with an address phase to %08h waiting", cycle,
               waiting_addr);
    end else begin
      fail("no address phase waiting when the core reset came");
    end
    @(negedge core_reset);
    ahb.wait_min = ahb_wait_min;
    ahb.wait_max = ahb_wait_max;
    reset_done = 1'b1;
  endtask

  // Fault-free control steps with checkpointing on and then off
  task automatic scenario_overhead();
    wait_ahb_write(MarkerAddr, 32'h1);
    host_write(SysCkptCtrl, 32'h0);
    scoreboard.ckpt_off = 1'b1;
    model.set_ckpt_enable(1'b0);
    ahb.poke(32'h8000_0080, 32'h1);
  endtask

  // Use case 1: single-bit flips in results and registers during the control law
  int unsigned flips_wanted;
  int unsigned flips;
  int unsigned flips_retried;
  int unsigned flips_masked;
  int unsigned flips_rolled_back;
  string escapes[$];

  int unsigned flip_target = InjCoreMain;

  initial begin
    void'($value$plusargs("flips=%d", flips_wanted));
    void'($value$plusargs("flip_target=%d", flip_target));
  end

  // Campaign plan: +uc1_flipN=OFFSET:UNIT:BIT:REGISTER for flips 0, 1 and so on, with UNIT one
  // of ALU, MUL, DIV and REGFILE. Nothing is drawn then, so a campaign seed replays on any later
  // testbench.
  typedef struct {
    int unsigned offset;
    inj_unit_e   unit;
    int unsigned bit_index;
    int unsigned reg_index;
  } uc1_plan_t;

  function automatic void uc1_read_plan(output uc1_plan_t plan[$]);
    plan.delete();
    for (int n = 0; ; n++) begin
      string spec;
      string fields[$];
      inj_unit_e unit;
      if (!$value$plusargs($sformatf("uc1_flip%0d=%%s", n), spec)) break;
      loop_split(spec, fields);
      if (fields.size() == 4) begin
        case (fields[1])
          "ALU": unit = INJ_ALU;
          "MUL": unit = INJ_MUL;
          "DIV": unit = INJ_DIV;
          "REGFILE": unit = INJ_REGFILE;
          default: fields.delete();
        endcase
      end
      if (fields.size() != 4) begin
        fail($sformatf("unreadable planned flip %s", spec));
        break;
      end
      plan.push_back('{fields[0].atoi(), unit, fields[2].atoi(), fields[3].atoi()});
    end
  endfunction

  // With +uc1_only=N every wait of the run is kept but only flip N is fired
  int uc1_only = -1;

  task automatic scenario_uc1();
    uc1_plan_t plan[$];
    void'($value$plusargs("uc1_only=%d", uc1_only));
    uc1_read_plan(plan);
    if (plan.size() > 0) flips_wanted = plan.size();
    fork
      run_fixed_sensors();
    join_none
    wait_irq_entry();
    for (int i = 0; i < flips_wanted && !ahb.mailbox_written; i++) begin
      inj_unit_e units[4] = '{INJ_ALU, INJ_MUL, INJ_DIV, INJ_REGFILE};
      inj_unit_e unit = (plan.size() > 0) ? plan[i].unit : units[$urandom_range(3)];
      int unsigned bit_index = (plan.size() > 0) ? plan[i].bit_index : $urandom_range(33);
      int unsigned reg_index = (plan.size() > 0) ? plan[i].reg_index : $urandom_range(31, 1);
      int unsigned retries_before;
      int unsigned rollbacks_before;
      int unsigned resets_before;

      // One flip in each control step, at a random point of its first few hundred cycles
      wait_irq_entry();
      repeat ((plan.size() > 0) ? plan[i].offset : $urandom_range(200)) @(posedge clk);
      $display("uc1 flip %0d: %s bit %0d x%0d at cycle %0d", i, unit.name(), bit_index, reg_index, cycle);
      retries_before = model.retries;
      rollbacks_before = rollbacks_seen;
      resets_before = core_resets_seen;
      if (uc1_only >= 0 && i != uc1_only) begin
        $display("uc1 flip %0d not fired", i);
        repeat (3000) @(posedge clk);
        continue;
      end
      fire_injection(inj_sel(flip_target, int'(unit), bit_index, reg_index));
      flips++;
      repeat (3000) @(posedge clk);
      if (core_resets_seen != resets_before) begin
        flips_rolled_back++;
        escapes.push_back($sformatf("%s bit %0d x%0d: core reset", unit.name(), bit_index, reg_index));
      end else if (rollbacks_seen != rollbacks_before) begin
        flips_rolled_back++;
        escapes.push_back($sformatf("%s bit %0d x%0d: rolled back", unit.name(), bit_index, reg_index));
      end else if (model.retries != retries_before) begin
        flips_retried++;
      end else begin
        flips_masked++;
        escapes.push_back($sformatf("%s bit %0d x%0d: no flag", unit.name(), bit_index, reg_index));
      end
    end
  endtask

  // DR-02: a lockstep mismatch right after checkpointing is switched back on. Until the first
  // commit after the switch there is no checkpoint, so the model expects a core reset.
  task automatic scenario_ckpt_switch();
    repeat (3000) @(posedge clk);
    host_write(SysCkptCtrl, 32'h1);
    scoreboard.ckpt_off = 1'b0;
    model.set_ckpt_enable(1'b1);
    fire_injection(inj_sel(InjComparator, 0, 7, 0));
    model.lockstep_mismatch(cycle);
    if (model.state == LADDER_DRAIN) wait (core_reset_fall.size() == 1);
    reset_done = 1'b1;
  endtask

  // Use case 3: a stuck adder bit, held by firing the ALU flip without a break
  longint stuck_start = -1;

  task automatic scenario_uc3();
    model.stuck_fault = 1'b1;
    fork
      run_fixed_sensors();
    join_none
    repeat (10000) @(posedge clk);
    host_write(SafInjSel, inj_sel(InjCoreMain, int'(INJ_ALU), 3, 0));
    stuck_start = cycle;
    while (!safe_mode) host_write(SafInjFire, 32'h1);
    repeat (20) @(posedge clk);
    run_done = 1'b1;
  endtask

  // Checks after the run
  task automatic finish_scenario();
    log_entry_t entries[$];
    string stream_path;
    case (test_name)
      "poll": begin
        $display("MEASURE poll: 48 store-then-poll rounds in %0d cycles", ahb_word(ReportAddr));
        if (ahb_word(ReportAddr) > 48 * PollRoundLimit) fail("store-then-poll rounds slower than their bound");
        check_fault_log(entries);
      end
      "irq_retry", "irq_upset": begin
        $display("MEASURE %s: %0d injections, %0d retries, %0d rollbacks, %0d interrupts",
                 test_name, injections, model.retries, model.rollbacks, scoreboard.interrupts);
        if (model.pending_injections != 0) begin
          fail($sformatf("%0d flips were never retried", model.pending_injections));
        end
        if (model.unmatched_retries != 0) fail("retry without a planted flip");
        if (scoreboard.interrupts != ahb_word(ReportAddr)) begin
          fail($sformatf("%0d interrupt entries verified, the handler ran %0d times",
                         scoreboard.interrupts, ahb_word(ReportAddr)));
        end
        check_counter(SysRetries, model.retries, "SYS.RETRIES");
        check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
        check_fault_log(entries);
      end
      "hready", "uc3": finish_escalation();
      "safe_frame": begin
        $display("MEASURE safe_frame: host write to safe pattern %0d cycles (limit 2000)",
                 safe_rise - safe_request);
        if (safe_rise < 0 || safe_rise - safe_request > 2000) fail("safe pattern later than 2,000 cycles");
        for (int w = 0; w < NumWheel; w++) begin
          shortint seen[$];
          wheel_commands(w, seen);
          if (seen.size() == 0 || seen[$] != 0) fail($sformatf("wheel %0d got no zero frame after safe mode", w));
          if (wheel_crc_errors(w) != 0) fail($sformatf("wheel %0d saw a bad CRC", w));
        end
        wheeltx_check_gaps();
        check_fault_log(entries);
      end
      "ahb_errors": begin
        logic [31:0] value;
        check_fault_log(entries);
        host_read(SafCountBase + 4 * int'(ERR_AHB_STORE), value);
        if (value != 1) fail($sformatf("COUNT[ERR_AHB_STORE] is %0d", value));
      end
      "wdog": begin
        int third;
        check_fault_log(entries);
        check_counter(SysCoreResets, 3, "SYS.CORE_RESETS");
        if (ahb_word(ReportAddr + 4) != 2) fail($sformatf("DL_MISSES is %0d", ahb_word(ReportAddr + 4)));
        third = last_entry(entries, ERR_WDOG);
        if (third >= 0 && core_reset_fall.size() >= 3) begin
          longint late = stamp_to_cycle(entries[third].stamp) - core_reset_fall[1];
          $display("MEASURE wdog: late expiry %0d cycles after the reboot (timeout %0d)", late,
                   WdogPhaseTimeout);
          if (late < WdogPhaseTimeout - 2 || late > WdogPhaseTimeout + 4) fail("late expiry off its timeout");
        end
      end
      "reset_core", "reset_ahb": begin
        if (!reset_done) fail("the program ended before the core reset was made");
        check_fault_log(entries);
        check_counter(SysCoreResets, 1, "SYS.CORE_RESETS");
      end
      "ckpt_switch": begin
        if (!reset_done) fail("the program ended before the mismatch was handled");
        $display("MEASURE ckpt_switch: %0d rollbacks, %0d core resets after the switch",
                 model.rollbacks, model.core_resets);
        check_fault_log(entries);
        check_counter(SysRollbacks, model.rollbacks, "SYS.ROLLBACKS");
        check_counter(SysCoreResets, model.core_resets, "SYS.CORE_RESETS");
      end
      "reset_por": begin
        if (!reset_done) fail("the program ended before the power-on reset was made");
        check_fault_log(entries);
      end
      "apb_race": begin
        $display("MEASURE apb_race: %0d host transfers during the core's run", host_transfers);
        if (host_transfers == 0) fail("the host made no transfer while the core ran");
        check_fault_log(entries);
      end
      "program", "itcm_patch", "random_init": check_fault_log(entries);
      "overhead": begin
        real on = real'(ahb_word(ReportAddr));
        real off = real'(ahb_word(ReportAddr + 4));
        real ratio = (off > 0.0) ? on / off : 0.0;
        $display("MEASURE overhead: 16 control steps in %0d cycles with checkpointing, %0d without, ratio %0.4f (target 1.04)",
                 ahb_word(ReportAddr), ahb_word(ReportAddr + 4), ratio);
        if (off == 0.0 || ratio > 1.04) fail("checkpointing overhead above 104 %");
        check_fault_log(entries);
      end
      "uc1": begin
        real recovered;
        repeat (6000) @(posedge clk);
        recovered = (flips == 0) ? 100.0 : 100.0 * (flips - flips_rolled_back) / flips;
        $display("MEASURE uc1: %0d flips, %0d retried, %0d without a flag, %0d rolled back or reset, %0.1f %% without rollback (target 99 %%)",
                 flips, flips_retried, flips_masked, flips_rolled_back, recovered);
        foreach (escapes[i]) $display("uc1 escape: %s", escapes[i]);
        if (uc1_only < 0 && flips != flips_wanted) fail($sformatf("%0d of %0d flips planted before the program ended", flips, flips_wanted));
        if (recovered < 99.0) fail("fewer than 99 % of the flips recovered without rollback");
        if ($value$plusargs("stream_out=%s", stream_path)) write_stream(stream_path);
        if ($value$plusargs("stream_in=%s", stream_path)) compare_stream(stream_path);
        check_wheel_streams();
        check_fault_log(entries);
      end
      default: finish_groups();
    endcase
  endtask

  // Escalation runs end in safe mode: the log must match the model and safe mode must follow its
  // last event within the manager's latency
  task automatic finish_escalation();
    log_entry_t entries[$];
    longint cause_cycle;
    check_fault_log(entries);
    if (model.safe_entries != 1) fail("the model predicts no safe-mode entry");
    if (safe_rise < 0) begin
      fail("safe mode never entered");
      return;
    end
    if (entries.size() > 0) begin
      longint latency;
      int cause = entries.size() - 1;
      while (cause > 0 && entries[cause].src inside {ERR_STORE_DROP, ERR_RESIDUE}) cause--;
      cause_cycle = stamp_to_cycle(entries[cause].stamp);
      latency = safe_rise - cause_cycle;
      $display("MEASURE %s: safe mode %0d cycles after %s", test_name, latency,
               entries[cause].src.name());
      if (latency < SafeLatencyMin - 1 || latency > SafeLatencyMax + 1) fail("safe-mode latency off the model");
    end
    // The rebooted program stalls on the hung bus, before or after its first kick, so the
    // expiry comes at least one timeout after the reboot; the log detail fixes the count itself
    if (test_name == "hready" && core_reset_fall.size() >= 1) begin
      longint expiry = safe_rise - core_reset_fall[0];
      $display("MEASURE hready: safe mode %0d cycles after the reboot (watchdog %0d)", expiry,
               WdogTimeoutCycles);
      if (expiry < WdogTimeoutCycles) fail("watchdog expired before a full timeout after the reboot");
    end

    // A stuck bit in a sleeping core changes nothing, so the onset is its first flagged result
    if (test_name inside {"uc3", "uc3_worst", "uc3_irq", "uc3_ahb_load",
                         "uc3_ahb_load_alone"} && entries.size() > 0) begin
      int first = first_entry(entries, ERR_RESIDUE);
      longint onset = stamp_to_cycle(entries[first < 0 ? 0 : first].stamp);
      $display("MEASURE %s: safe pattern %0d cycles after the first flagged result (target 2000), %0d after the flips began",
               test_name, safe_rise - onset, safe_rise - stuck_start);
      if (safe_rise - onset > 2000) fail("safe pattern later than 2,000 cycles after fault onset");
    end
    if (!fault) fail("fault summary low in safe mode");
  endtask

  // Use case 4: noisy gyros with spikes, stuck values and dropouts, and corrupted tracker
  // frames. The checks, the stale count and the vote are modelled here from the sensor unit's
  // description and compared with the snapshot after every sample set.
  localparam int unsigned SensorTicks = 40;
  localparam int unsigned SensorPeriod = 4000;
  localparam shortint RangeLimit = 20000;
  localparam int unsigned RateLimit = 3000;
  localparam int unsigned StuckReads = 4;
  localparam int unsigned StaleTicks = 1;

  typedef struct {
    bit          has_ref[3];
    shortint     ref_value[3];
    shortint     last_raw[3];
    int unsigned repeats[3];
    int unsigned since_good;
    bit          stale;
    int unsigned range_bad;
    int unsigned rate_bad;
    int unsigned stuck_bad;
    int unsigned stale_entries;
    bit          axis_good[3];
  } gyro_state_t;

  gyro_state_t gyro_model[3];

  function automatic void gyro_sent(int g, output shortint sent[3]);
    case (g)
      0: sent = g_spi[0].sensor.sent;
`ifndef DOR_BUILD_SMALL
      1: sent = g_spi[1].sensor.sent;
      2: sent = g_spi[2].sensor.sent;
`endif
      default: sent = '{0, 0, 0};
    endcase
  endfunction

  // A dropout holds MISO high, so every data byte reads as ones whatever the model framed
  function automatic void gyro_received(int g, output shortint raw[3]);
    bit dropout;
    case (g)
      0: dropout = g_spi[0].sensor.dropout;
`ifndef DOR_BUILD_SMALL
      1: dropout = g_spi[1].sensor.dropout;
      2: dropout = g_spi[2].sensor.dropout;
`endif
      default: dropout = 1'b0;
    endcase
    gyro_sent(g, raw);
    if (dropout) raw = '{-1, -1, -1};
  endfunction

  function automatic void gyro_faults(int g, bit stuck, bit dropout, int spike_axis);
    case (g)
      0: begin
        g_spi[0].sensor.noise_lsb = 3.0;
        g_spi[0].sensor.stuck = stuck;
        g_spi[0].sensor.dropout = dropout;
        g_spi[0].sensor.spike_axis = spike_axis;
      end
`ifndef DOR_BUILD_SMALL
      1: begin
        g_spi[1].sensor.noise_lsb = 3.0;
        g_spi[1].sensor.stuck = stuck;
        g_spi[1].sensor.dropout = dropout;
        g_spi[1].sensor.spike_axis = spike_axis;
      end
      2: begin
        g_spi[2].sensor.noise_lsb = 3.0;
        g_spi[2].sensor.stuck = stuck;
        g_spi[2].sensor.dropout = dropout;
        g_spi[2].sensor.spike_axis = spike_axis;
      end
`endif
      default: ;
    endcase
  endfunction

  // One checked sample of gyro g, as the unit must judge it
  function automatic void model_sample(int g, shortint raw[3]);
    bit all_ones = raw[0] == -1 && raw[1] == -1 && raw[2] == -1;
    bit good = 1'b1;
    bit range_fail = 1'b0;
    bit rate_fail = 1'b0;
    bit stuck_fail = 1'b0;
    bit stale_now;
    // The tick counts first, so a channel one tick short of a good sample is stale from the
    // tick until its sample arrives, and that counts as an entry
    gyro_model[g].since_good++;
    stale_now = gyro_model[g].since_good > StaleTicks;
    if (stale_now && !gyro_model[g].stale) gyro_model[g].stale_entries++;
    for (int a = 0; a < 3; a++) begin
      bit axis_range = raw[a] < -RangeLimit || raw[a] > RangeLimit;
      int step = int'(raw[a]) - int'(gyro_model[g].ref_value[a]);
      bit axis_rate = gyro_model[g].has_ref[a] && !stale_now &&
                      (step > int'(RateLimit) || -step > int'(RateLimit));
      bit axis_stuck;
      gyro_model[g].repeats[a] = (raw[a] == gyro_model[g].last_raw[a]) ? gyro_model[g].repeats[a] + 1 : 1;
      gyro_model[g].last_raw[a] = raw[a];
      axis_stuck = all_ones || gyro_model[g].repeats[a] >= StuckReads;
      gyro_model[g].axis_good[a] = !axis_range && !axis_rate && !axis_stuck;
      if (gyro_model[g].axis_good[a]) begin
        gyro_model[g].has_ref[a] = 1'b1;
        gyro_model[g].ref_value[a] = raw[a];
      end
      good &= gyro_model[g].axis_good[a];
      range_fail |= axis_range;
      rate_fail |= axis_rate;
      stuck_fail |= axis_stuck;
    end
    if (range_fail) gyro_model[g].range_bad++;
    if (rate_fail) gyro_model[g].rate_bad++;
    if (stuck_fail) gyro_model[g].stuck_bad++;
    if (good) gyro_model[g].since_good = 0;
    gyro_model[g].stale = gyro_model[g].since_good > StaleTicks;
  endfunction

  // Median of three, floor mean of two, the single value, or zero
  function automatic void model_vote(int axis, output shortint value, output int unsigned kind);
    int votes[$];
    for (int g = 0; g < NumGyro; g++) begin
      shortint raw[3];
      gyro_received(g, raw);
      if (gyro_model[g].axis_good[axis] && !gyro_model[g].stale) votes.push_back(raw[axis]);
    end
    kind = votes.size();
    case (votes.size())
      // The median is picked by compares, because the queue sort of Verilator 5.052 orders
      // negative ints after positive ones
      3: begin
        int low = (votes[0] < votes[1]) ? votes[0] : votes[1];
        int high = (votes[0] < votes[1]) ? votes[1] : votes[0];
        value = shortint'((votes[2] < low) ? low : (votes[2] > high) ? high : votes[2]);
      end
      2: value = shortint'((votes[0] + votes[1]) >>> 1);
      1: value = shortint'(votes[0]);
      default: value = 0;
    endcase
  endfunction

  task automatic scenario_sensors();
    int unsigned frames_bad = 0;
    int unsigned frames_good = 0;
    int unsigned vote_errors = 0;
    int stale_tick = -1;
    int dropout_start = (NumGyro > 1) ? 25 : 30;
    logic [31:0] enable = 32'h100;
    for (int g = 0; g < NumGyro; g++) begin
      logic [31:0] channel = SensorBase + 32'h100 + 32'h20 * g;
      enable |= 32'h1 << g;
      host_write(channel + 32'h04, {16'(RangeLimit), 16'(-RangeLimit)});
      host_write(channel + 32'h08, {8'(StaleTicks), 8'(StuckReads), 16'(RateLimit)});
    end
    host_write(SensorBase, enable);
    host_write(TimerBase + 32'h014, SensorPeriod);
    host_write(TimerBase + 32'h010, 32'h1);

    for (int k = 0; k < SensorTicks; k++) begin
      real rate[3];
      logic [31:0] flags;
      logic [31:0] vote_xy;
      logic [31:0] vote_z;
      logic [31:0] vote_status;
      logic [31:0] data;

      // Stimulus of this tick
      for (int a = 0; a < 3; a++) rate[a] = 0.05 * $sin(0.2 * k + a);
      for (int g = 0; g < NumGyro; g++) begin
        int spike = (k == 10 && g == NumGyro - 1) ? 0 : -1;
        bit stuck = g == NumGyro - 1 && k >= 15 && k < 22;
        bit dropout = g == 0 && k >= dropout_start && k < dropout_start + 4;
        set_gyro(g, rate);
        gyro_faults(g, stuck, dropout, spike);
      end

      // One sample set: every gyro read ends, then the vote
      @(negedge spi_cs_n[0]);
      for (int g = 0; g < NumGyro; g++) wait (spi_cs_n[g] === 1'b1);
      repeat (20) @(posedge clk);
      for (int g = 0; g < NumGyro; g++) begin
        shortint raw[3];
        gyro_received(g, raw);
        model_sample(g, raw);
      end

      // Tracker frame on every other tick, every fourth one with a bad CRC
      if (k % 2 == 0) begin
        bit corrupt = (k % 8) == 4;
        if (corrupt) frames_bad++;
        else frames_good++;
        fork
          g_tracker[0].tracker.send_attitude('{0.99, 0.1, 0.05, 0.0}, corrupt);
        join_none
      end

      // Snapshot against the model
      host_read(SensorBase + 32'h008, data);
      host_read(SensorBase + 32'h010, vote_xy);
      host_read(SensorBase + 32'h014, vote_z);
      host_read(SensorBase + 32'h018, vote_status);
      for (int a = 0; a < 3; a++) begin
        shortint want;
        int unsigned kind;
        shortint seen = (a == 0) ? vote_xy[15:0] : (a == 1) ? vote_xy[31:16] : vote_z[15:0];
        model_vote(a, want, kind);
        if (int'(seen) - int'(want) > 1 || int'(want) - int'(seen) > 1 ||
            vote_status[2*a+:2] != 2'(kind)) begin
          vote_errors++;
          fail($sformatf("tick %0d axis %0d: vote %0d kind %0d, model %0d kind %0d", k, a, seen,
                         vote_status[2*a+:2], want, kind));
        end
      end
      for (int g = 0; g < NumGyro; g++) begin
        host_read(SensorBase + 32'h100 + 32'h20 * g + 32'h18, flags);
        if (flags[4] != gyro_model[g].stale) begin
          fail($sformatf("tick %0d gyro %0d: stale flag %0b, model %0b", k, g, flags[4],
                         gyro_model[g].stale));
        end
        if (flags[2:0] != {gyro_model[g].axis_good[2], gyro_model[g].axis_good[1], gyro_model[g].axis_good[0]}) begin
          fail($sformatf("tick %0d gyro %0d: good axes %03b, model %b%b%b", k, g, flags[2:0],
                         gyro_model[g].axis_good[2], gyro_model[g].axis_good[1],
                         gyro_model[g].axis_good[0]));
        end
      end
      if (stale_tick < 0 && k >= dropout_start && gyro_model[0].stale) stale_tick = k;
    end

    // Health counters and frame counts
    repeat (8000) @(posedge clk);
    for (int g = 0; g < NumGyro; g++) begin
      logic [31:0] health;
      host_read(SensorBase + 32'h100 + 32'h20 * g + 32'h0C, health);
      if (health[7:0] != gyro_model[g].range_bad || health[15:8] != gyro_model[g].rate_bad ||
          health[23:16] != gyro_model[g].stuck_bad || health[31:24] != gyro_model[g].stale_entries) begin
        fail($sformatf("gyro %0d health %08h, model range %0d rate %0d stuck %0d stale %0d", g,
                       health, gyro_model[g].range_bad, gyro_model[g].rate_bad,
                       gyro_model[g].stuck_bad, gyro_model[g].stale_entries));
      end
    end
    begin
      logic [31:0] health;
      logic [31:0] count;
      host_read(SensorUart0Health, health);
      host_read(SensorUart0Count, count);
      if (health[7:0] != frames_bad) fail($sformatf("%0d CRC errors counted, %0d sent", health[7:0], frames_bad));
      if (count[15:0] != frames_good) fail($sformatf("%0d good frames counted, %0d sent", count[15:0], frames_good));
    end
    $display("MEASURE uc4: %0d sample sets, %0d vote errors, %0d bad frames sent and counted, stale %0d tick(s) after the dropout began (limit 2)",
             SensorTicks, vote_errors, frames_bad, stale_tick - dropout_start + 1);
    if (stale_tick < 0 || stale_tick - dropout_start + 1 > 2) fail("stale flag later than two periods");
    run_done = 1'b1;
  endtask
