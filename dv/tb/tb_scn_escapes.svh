// Directed tests of lockstep and recovery escapes, each replaying flop upsets of the use-case-2
// campaign during the short control law

  // One upset: core 0 (main) or 1 (checker), flop index of flip_flop(), bit, and the time as
  // cycles after the verified entry of a control-step interrupt
  typedef struct {
    int unsigned core;
    int unsigned index;
    int unsigned bit_index;
    int unsigned step;
    int unsigned offset;
  } esc_flip_t;

  localparam int unsigned EscFlopTag = 3;
  localparam int unsigned EscFlopHalted = 4;
  localparam int unsigned EscFlopFlagSeen = 8;
  localparam int unsigned EscFlopRspCount = 17;
  localparam int unsigned EscFlopSerial = 5;
  localparam int unsigned EscFlopIssued = 9;
  localparam int unsigned EscFlopFetchCount = 20;
  localparam int unsigned EscFlopFetchAddr = 22;
  localparam int unsigned EscFlopFetchPend = 24;

  // Signature flops, outside the campaign's list: the core's register and the comparator's
  // delay line
  localparam int unsigned EscFlopSignature = 100;
  localparam int unsigned EscFlopSigDelay = 101;

  esc_flip_t esc_plan[$];
  int unsigned esc_rollbacks_expected;
  int unsigned esc_steps;
  longint esc_step_cycle[$];
  int unsigned esc_resets_before;

  function automatic bit escapes_owns(string name);
    return name inside {"fetch_hold_addr", "fetch_hold_pend", "idle_upset_halt", "idle_upset_fetch",
                        "idle_upset_tag", "idle_serial_upset", "idle_signature_upset",
                        "idle_count_upset", "signature_heal_match"};
  endfunction

  // Flips of the campaign runs that escaped, each with the rollbacks it must cost. The first
  // upset of each idle_upset case lands after the control step, while the cores wait for the
  // next tick. The last three cases upset flops there that heal at once, which must cost
  // nothing, and the fetch count, which must be caught.
  function automatic void escapes_plan(string name);
    esc_rollbacks_expected = 1;
    case (name)
      "fetch_hold_addr": esc_plan = '{'{0, EscFlopFetchAddr, 9, 9, 454}};
      "fetch_hold_pend": esc_plan = '{'{0, EscFlopFetchPend, 2, 7, 241}};
      "idle_upset_halt": begin
        esc_plan = '{'{0, EscFlopFlagSeen, 0, 4, 708}, '{1, EscFlopHalted, 0, 5, 282}};
        esc_rollbacks_expected = 2;
      end
      "idle_upset_fetch": begin
        esc_plan = '{'{0, EscFlopFlagSeen, 0, 5, 755}, '{1, EscFlopFetchAddr, 3, 6, 188}};
        esc_rollbacks_expected = 2;
      end
      "idle_upset_tag": begin
        esc_plan = '{'{1, EscFlopRspCount, 1, 7, 514}, '{0, EscFlopTag, 6, 8, 76}};
        esc_rollbacks_expected = 2;
      end
      "idle_serial_upset": begin
        esc_plan = '{'{1, EscFlopSerial, 0, 4, 708}};
        esc_rollbacks_expected = 0;
      end
      "idle_signature_upset": begin
        esc_plan = '{'{1, EscFlopSignature, 5, 4, 708}, '{0, EscFlopSigDelay, 17, 5, 755}};
        esc_rollbacks_expected = 0;
      end
      "idle_count_upset": esc_plan = '{'{1, EscFlopFetchCount, 0, 4, 708}};

      // The main core's issued flag stays set into an empty EX for two cycles, and the
      // signatures differ while two device loads are matched
      "signature_heal_match": begin
        esc_plan = '{'{0, EscFlopIssued, 0, 6, 78}};
        esc_rollbacks_expected = 0;
      end
      default: esc_plan = {};
    endcase
  endfunction

  // Error events into the recovery model, and the control-step interrupt entries
  task automatic escapes_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && !core_reset) forward_error_events();
      if (dut.vret.valid && dut.vret.cls == CLS_IRQ) begin
        esc_steps++;
        esc_step_cycle.push_back(cycle);
      end
    end
  endtask

  logic [31:0] esc_word;

  // The upset lands on the falling edge, as in the campaign
  task automatic escapes_plant(esc_flip_t flip);
    string name;
    int unsigned bit_index = flip.bit_index;
    wait (esc_steps >= flip.step);
    while (cycle < esc_step_cycle[flip.step-1] + flip.offset) @(posedge clk);
    @(negedge clk);
    case (flip.index)
      EscFlopSignature: begin
        name = "state_sig_q";
`ifndef DOR_BUILD_SMALL
        esc_word = dut.gen_checker.u_core_checker.state_sig_q ^ (32'd1 << bit_index);
        dut.gen_checker.u_core_checker.state_sig_q = esc_word;
        #1ps;
`endif
      end
      EscFlopSigDelay: begin
        name = "lockstep sig_q[1]";
`ifndef DOR_BUILD_SMALL
        esc_word = dut.u_lockstep.gen_lockstep.sig_q[1] ^ (32'd1 << bit_index);
        dut.u_lockstep.gen_lockstep.sig_q[1] = esc_word;
        #1ps;
`endif
      end
      default: flip_flop(flip.core, flip.index, flip.bit_index, name, bit_index);
    endcase
    $display("escapes: %s of the %s core, bit %0d, flipped at cycle %0d", name,
             (flip.core == 0) ? "main" : "checker", bit_index, cycle);
  endtask

  task automatic scenario_escapes();
    string wheel_path;
    string ahb_path;
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else begin
      fail("no fault-free wheel and AHB streams to compare with");
    end
    esc_resets_before = core_resets_seen;
    fork
      run_fixed_sensors();
      escapes_monitor();
    join_none
    foreach (esc_plan[i]) escapes_plant(esc_plan[i]);
    wait (ahb.mailbox_written);
  endtask

  // Every upset must be recovered without a core reset, whose reboot would lose a control step
  task automatic escapes_check();
    log_entry_t entries[$];
    string seen;
    repeat (6000) @(posedge clk);
    $display("MEASURE %s: %0d rollbacks (%0d expected), %0d core resets", test_name,
             rollbacks_seen, esc_rollbacks_expected, core_resets_seen - esc_resets_before);
    if (core_resets_seen != esc_resets_before) fail("the upsets ended in a core reset");
    if (rollbacks_seen != esc_rollbacks_expected) fail("the upsets cost another number of rollbacks");
    if (uc2_have_golden) begin
      seen = uc2_difference(1'b1);
      if (seen != "") fail($sformatf("streams differ from the fault-free run: %s", seen));
    end
    check_wheel_streams();
    check_fault_log(entries);
  endtask

  task automatic escapes_configure();
    if (escapes_owns(test_name)) escapes_plan(test_name);
  endtask

  task automatic escapes_run(output bit handled);
    handled = escapes_owns(test_name);
    if (handled) scenario_escapes();
  endtask

  task automatic escapes_finish();
    if (escapes_owns(test_name)) escapes_check();
  endtask
