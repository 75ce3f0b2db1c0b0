// Upsets of the reset generator, the interrupt synchronizers, the APB subordinate and the error
// injector during a program run, compared with a fault-free run of the same build

  localparam int unsigned BusupStepA = 3;
  localparam int unsigned BusupStepB = 6;
  localparam int unsigned BusupStepC = 9;
  localparam int unsigned BusupOffset = 150;

  // Interrupt rounds of irq_fifo: one rise of line 0 every BusupIrqSpacing cycles. The long
  // pulse holds the line high while its synchronizer is upset.
  localparam int unsigned BusupIrqRounds = 8;
  localparam int unsigned BusupIrqSpacing = 7000;
  localparam int unsigned BusupIrqPulse = 2;
  localparam int unsigned BusupIrqLongPulse = 40;
  localparam int unsigned BusupIrqQuiet = 3000;
  localparam logic [31:0] BusupGoAddr = 32'h8000_0080;

  // Host transfers of the capture test: the last ITCM word, which no program reaches, and
  // INJ_SEL, which acts only while injection is on
  localparam logic [31:0] BusupItcmWord = ItcmBase + 4 * (ItcmWords - 1);
  localparam logic [31:0] BusupItcmData = 32'h5EA1_C0DE;
  localparam logic [31:0] BusupInjSel = 32'h0025_2513;

  // Valid bits of the injector's event and of its checkpoint request
  localparam int unsigned BusupErrValidBit = 0;
  localparam int unsigned BusupInjCkptValidBit = 22;

  // With +busup_dry every wait runs and nothing is planted, for the fault-free streams
  bit busup_dry;
  int unsigned busup_steps;
  int unsigned busup_number;
  int unsigned busup_events;
  int unsigned busup_rises;
  int unsigned busup_resets_before;
  int unsigned busup_rollbacks_before;
  logic [FlipWordW-1:0] busup_word;

  function automatic bit busup_owns(string name);
    return name inside {"reset_sync_upset", "irq_sync_upset", "apb_capture_upset",
                        "inject_event_upset"};
  endfunction

  task automatic busup_configure();
    if (!busup_owns(test_name)) return;
    busup_dry = $test$plusargs("busup_dry");
    case (test_name)
      "reset_sync_upset": flips_wanted = 3;
      "irq_sync_upset": flips_wanted = 4;
      "apb_capture_upset": flips_wanted = 7;
      "inject_event_upset": flips_wanted = 2;
      default: ;
    endcase
    if (busup_dry) flips_wanted = 0;
    if (test_name == "inject_event_upset") host_write(SafInjEnable, 32'h1);
  endtask

`define BUSUP_FLIP(PATH, BIT) \
      begin \
        busup_word = FlipWordW'(PATH) ^ (FlipWordW'(1) << (BIT)); \
        force PATH = type(PATH)'(busup_word); \
        #1ps; \
        release PATH; \
      end

  // Field offsets in the subordinate's triplicated capture and control registers
  localparam int unsigned BusupCaptureStrb = 0;
  localparam int unsigned BusupCaptureWdata = 4;
  localparam int unsigned BusupCaptureAddr = 36;
  localparam int unsigned BusupCaptureWrite = 68;
  localparam int unsigned BusupCtrlTarget = 1;
  localparam int unsigned BusupCtrlState = 3;

  // One copy of each triplicated group, a different copy for each flip
  task automatic busup_force(string flop, int unsigned bit_index);
    case (flop)
      "por_sync": `BUSUP_FLIP(dut.u_rst_gen.g_por[0].u_sync.sync_q, bit_index)
      "por_meta": `BUSUP_FLIP(dut.u_rst_gen.g_por[1].u_sync.meta_q, bit_index)
      "core_rst": `BUSUP_FLIP(dut.u_rst_gen.core_rst_c_q, bit_index)
      "irq_meta_a": `BUSUP_FLIP(dut.u_periph.u_irq_sync.g_chain[0].u_sync.meta_q, bit_index)
      "irq_sync_b": `BUSUP_FLIP(dut.u_periph.u_irq_sync.g_chain[1].u_sync.sync_q, bit_index)
      "irq_sync_c": `BUSUP_FLIP(dut.u_periph.u_irq_sync.g_chain[2].u_sync.sync_q, bit_index)
      "irq_meta_c": `BUSUP_FLIP(dut.u_periph.u_irq_sync.g_chain[2].u_sync.meta_q, bit_index)
      "apb_wdata": `BUSUP_FLIP(dut.u_periph.u_apb_sub.u_capture.copy_a_q, BusupCaptureWdata + bit_index)
      "apb_addr": `BUSUP_FLIP(dut.u_periph.u_apb_sub.u_capture.copy_b_q, BusupCaptureAddr + bit_index)
      "apb_state": `BUSUP_FLIP(dut.u_periph.u_apb_sub.u_ctrl.copy_b_q, BusupCtrlState + bit_index)
      "apb_target": `BUSUP_FLIP(dut.u_periph.u_apb_sub.u_ctrl.copy_c_q, BusupCtrlTarget + bit_index)
      "apb_strb": `BUSUP_FLIP(dut.u_periph.u_apb_sub.u_capture.copy_c_q, BusupCaptureStrb + bit_index)
      "apb_write": `BUSUP_FLIP(dut.u_periph.u_apb_sub.u_capture.copy_a_q, BusupCaptureWrite + bit_index)
      "inj_err": `BUSUP_FLIP(dut.u_periph.u_safety_unit.u_inject.u_err_valid.copy_a_q, bit_index)
      "inj_out": `BUSUP_FLIP(dut.u_periph.u_safety_unit.u_inject.u_inj.copy_b_q, bit_index)
      default: fail($sformatf("busup: no force for %s", flop));
    endcase
  endtask

`undef BUSUP_FLIP

  // One flip at the next falling edge, with the bookkeeping of a replay
  task automatic busup_plant(string unit, string flop, int unsigned bit_index);
    int unsigned errors_before = scoreboard.errors;
    if (busup_dry) return;
    uc2_now = '{unit: unit, flop: flop, field: "", bit_index: bit_index, flip_cycle: 0,
                detect_cycle: -1, detect_src: ERR_RESIDUE, detect_class: ECLS_LOG,
                rolled_back: 1'b0, safe: 1'b0, rewind_cycle: -1, rollback: 1'b0,
                core_reset: 1'b0, resume_cycle: -1};
    @(negedge clk);
    uc2_now.flip_cycle = cycle;
    uc2_armed = 1'b1;
    busup_force(flop, bit_index);
    $display("busup: %s bit %0d flipped at cycle %0d", flop, bit_index, cycle);
    repeat (20) @(posedge clk);
    uc2_armed = 1'b0;
    uc2_report(busup_number, uc2_now);
    void'(uc2_escaped(busup_number, errors_before, 1'b0));
    busup_number++;
  endtask

  task automatic busup_wait_step(int unsigned step);
    while (busup_steps < step) begin
      wait_irq_entry();
      busup_steps++;
    end
    repeat (BusupOffset) @(posedge clk);
  endtask

  // Every event that reaches the safety manager, its own sources included
  task automatic busup_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && por_done && dut.u_periph.u_safety_unit.u_collect.arrive != '0) begin
        busup_events++;
        $display("busup: error event %b at cycle %0d", dut.u_periph.u_safety_unit.u_collect.arrive,
                 cycle);
      end
    end
  endtask

  // Both stages of the power-on synchronizer and the core-complex reset, in three steps
  task automatic busup_reset();
    busup_wait_step(BusupStepA);
    busup_plant("reset_gen", "por_sync", 0);
    busup_wait_step(BusupStepB);
    busup_plant("reset_gen", "por_meta", 0);
    busup_wait_step(BusupStepC);
    busup_plant("reset_gen", "core_rst", 0);
  endtask

  // Line 0 of the external interrupts, with the program's handler sending one wheel command a
  // run. Odd rounds upset a synchronizer stage of that line while it is low, and round 5 while a
  // long pulse holds it high.
  task automatic busup_irq_pulse(int unsigned length);
    irq[0] <= 1'b1;
    repeat (length) @(posedge clk);
    irq[0] <= 1'b0;
    busup_rises++;
  endtask

  task automatic busup_irq();
    wait_ahb_write(MarkerAddr, 32'h1);
    for (int unsigned round = 0; round < BusupIrqRounds; round++) begin
      repeat (BusupIrqSpacing) @(posedge clk);
      if (round == 5) begin
        fork
          busup_irq_pulse(BusupIrqLongPulse);
        join_none
        repeat (BusupIrqLongPulse / 2) @(posedge clk);
        busup_plant("irq_sync", "irq_sync_c", 0);
        continue;
      end
      busup_irq_pulse(BusupIrqPulse);
      repeat (BusupIrqQuiet) @(posedge clk);
      case (round)
        1: busup_plant("irq_sync", "irq_meta_a", 0);
        3: busup_plant("irq_sync", "irq_sync_b", 0);
        7: busup_plant("irq_sync", "irq_meta_c", 0);
        default: ;
      endcase
    end
    repeat (BusupIrqSpacing) @(posedge clk);
    ahb.poke(BusupGoAddr, 32'h1);
  endtask

  // One host transfer with a flip in the first cycle of its access phase, where the subordinate
  // has captured the transfer and presents it to the target
  task automatic busup_transfer(bit write, logic [31:0] addr, logic [31:0] data, string flop,
                                int unsigned bit_index, output logic [31:0] rdata);
    fork
      if (write) host_write(addr, data);
      else host_read(addr, rdata);
      if (flop != "") begin
        @(posedge clk);
        wait (psel && penable);
        busup_plant("apb", flop, bit_index);
      end
    join
  endtask

  task automatic busup_apb_check(logic [31:0] addr, logic [31:0] expected, string flop,
                                 int unsigned bit_index);
    logic [31:0] value;
    busup_transfer(1'b0, addr, '0, flop, bit_index, value);
    if (value !== expected) begin
      fail($sformatf("busup: APB read %08h gave %08h, written %08h", addr, value, expected));
    end
  endtask

  task automatic busup_apb();
    logic [31:0] unused;
    busup_wait_step(BusupStepA);
    busup_transfer(1'b1, BusupItcmWord, BusupItcmData, "apb_wdata", 5, unused);
    busup_apb_check(BusupItcmWord, BusupItcmData, "", 0);
    busup_apb_check(BusupItcmWord, BusupItcmData, "apb_addr", 2);
    busup_transfer(1'b1, BusupItcmWord, ~BusupItcmData, "apb_strb", 0, unused);
    busup_apb_check(BusupItcmWord, ~BusupItcmData, "", 0);
    busup_wait_step(BusupStepB);
    busup_apb_check(BusupItcmWord, ~BusupItcmData, "apb_state", 1);
    busup_apb_check(BusupItcmWord, ~BusupItcmData, "apb_target", 0);
    busup_transfer(1'b1, BusupItcmWord, BusupItcmData, "apb_write", 0, unused);
    busup_apb_check(BusupItcmWord, BusupItcmData, "", 0);
    busup_wait_step(BusupStepC);
    busup_transfer(1'b1, SafInjSel, BusupInjSel, "apb_wdata", 8, unused);
    busup_apb_check(SafInjSel, BusupInjSel, "", 0);
  endtask

  // The injector's event valid bit and its checkpoint request, with injection on and nothing
  // fired
  task automatic busup_inject();
    busup_wait_step(BusupStepA);
    busup_plant("safety", "inj_err", BusupErrValidBit);
    busup_wait_step(BusupStepB);
    busup_plant("safety", "inj_out", BusupInjCkptValidBit);
  endtask

  task automatic busup_run(output bit handled);
    string wheel_path;
    string ahb_path;
    handled = busup_owns(test_name);
    if (!handled) return;
    if (!busup_dry) begin
      if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
        uc2_read_golden(wheel_path, ahb_path);
      end else begin
        fail("no fault-free wheel and AHB streams to compare with");
      end
    end
    busup_resets_before = core_resets_seen;
    busup_rollbacks_before = rollbacks_seen;
    fork
      busup_monitor();
      replay_monitor();
    join_none
    if (test_name == "irq_sync_upset") begin
      busup_irq();
      return;
    end
    fork
      run_fixed_sensors();
    join_none
    case (test_name)
      "reset_sync_upset": busup_reset();
      "apb_capture_upset": busup_apb();
      "inject_event_upset": busup_inject();
      default: ;
    endcase
    wait (ahb.mailbox_written);
  endtask

  // An outvoted upset leaves no trace: no error event, no rollback, no core reset, the handler
  // ran once per rise, and the streams equal the fault-free run
  task automatic busup_finish();
    if (!busup_owns(test_name)) return;
    finish_uc2();
    $display("MEASURE %s: %0d flips, %0d error events, %0d rollbacks, %0d core resets", test_name,
             uc2_flips.size(), busup_events, rollbacks_seen - busup_rollbacks_before,
             core_resets_seen - busup_resets_before);
    if (core_resets_seen != busup_resets_before) fail("busup: the upsets ended in a core reset");
    if (busup_events != 0) fail("busup: an error event followed the upsets");
    if (rollbacks_seen != busup_rollbacks_before) fail("busup: a rollback followed the upsets");
    if (test_name == "irq_sync_upset") begin
      $display("MEASURE %s: %0d rises, handler ran %0d times", test_name, busup_rises,
               ahb_word(ReportAddr));
      if (ahb_word(ReportAddr) != busup_rises) begin
        fail($sformatf("busup: handler ran %0d times for %0d rises", ahb_word(ReportAddr),
                       busup_rises));
      end
    end
  endtask
