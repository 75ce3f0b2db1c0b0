// Use case 2 scenario of tb_dcls_top: single flop upsets during the control law

  // A flip writes the flop at the falling edge, so it holds the wrong value until the next
  // rising edge loads it again. We write instead of forcing, because Verilator reads every
  // variable that is forced anywhere through its force table in every evaluation of every test.
  // Bits are drawn from one of three populations (+uc2_population): every flop bit of both cores
  // (core, the default), the control flops of the units outside the cores that decide what
  // leaves the block, one unit after the other drawn with equal weight (block), or the earlier
  // list of 50 core registers (legacy), which keeps old seeds flipping the same flops.
  localparam int unsigned FlipWordW = 4096;
  localparam int unsigned Uc2Flops = 50;
  localparam int unsigned Uc2CoreUnits = 2;
  localparam int unsigned Uc2StepOffset = 800;
  localparam int unsigned Uc2Window = 3000;
  localparam int unsigned Uc2WorstTarget = 400;
  localparam int unsigned Uc2MedianTarget = 200;

  logic [FlipWordW-1:0] flip_word;

  // With +uc2_only=N every draw and wait of the run is kept but only flip N is applied, so a
  // difference can be charged to that one flip
  bit uc2_dry;
  int uc2_only = -1;

  // Register table of the populations, generated from the elaborated design. Each register is
  // flipped at its own width, and an enum register takes the flipped word through a cast to its
  // own type.
`define FLOP_FLIP_AS(PATH, NAME, WIDTH, VALUE) \
    begin \
      name = NAME; \
      if ($bits(PATH) != WIDTH) begin \
        fail($sformatf("%s is %0d bits wide, the flop list says %0d: regenerate it", NAME, $bits(PATH), WIDTH)); \
      end \
      if (!uc2_dry) PATH = VALUE; \
    end
`define FLOP_FLIP(PATH, NAME, WIDTH) \
    `FLOP_FLIP_AS(PATH, NAME, WIDTH, WIDTH'(PATH) ^ (WIDTH'(1) << bit_index))
`define FLOP_FLIP_ENUM(PATH, NAME, WIDTH) \
    `FLOP_FLIP_AS(PATH, NAME, WIDTH, type(PATH)'(WIDTH'(PATH) ^ (WIDTH'(1) << bit_index)))

`include "tb_uc2_flops.svh"

`undef FLOP_FLIP_ENUM
`undef FLOP_FLIP
`undef FLOP_FLIP_AS

  // Every flip of the register table runs in one process, the flip server at the end of
  // tb_dcls_top.sv. Verilator inlines a function at each caller, and the table has about a
  // thousand registers, so it is called from there alone.
  int unsigned flip_request_register;
  int unsigned flip_request_bit;
  string flip_request_name;
  bit flip_requested;

  task automatic flip_register(int unsigned register, int unsigned bit_index, output string name);
    wait (!flip_requested);
    flip_request_register = register;
    flip_request_bit = bit_index;
    flip_requested = 1'b1;
    wait (!flip_requested);
    name = flip_request_name;
  endtask

  // Earlier hand-picked list. The shifted one is context-determined, so it takes the register's
  // width from the assignment.
`define UC2_FLIP(PATH, NAME) \
    begin \
      name = NAME; \
      bit_index = seed % $bits(PATH); \
      if (!uc2_dry) PATH = PATH ^ (1'b1 << bit_index); \
    end

`define UC2_FLOPS(CORE) \
      0: `UC2_FLIP(CORE.u_ex.ex_q, "ex_q") \
      1: `UC2_FLIP(CORE.u_wb.mem_q, "mem_q") \
      2: `UC2_FLIP(CORE.u_wb.wb_q, "wb_q") \
      3: `UC2_FLIP(CORE.tag_q, "tag_q") \
      4: `UC2_FLIP(CORE.halted_q, "halted_q") \
      5: `UC2_FLIP(CORE.after_serial_q, "after_serial_q") \
      6: `UC2_FLIP(CORE.u_wb.retired_q, "retired_q") \
      7: `UC2_FLIP(CORE.wfi_q, "wfi_q") \
      8: `UC2_FLIP(CORE.u_wb.flag_seen_q, "flag_seen_q") \
      9: `UC2_FLIP(CORE.u_ex.ex_issued_q, "ex_issued_q") \
      10: `UC2_FLIP(CORE.u_ex.div_started_q, "div_started_q") \
      11: `UC2_FLIP(CORE.u_ex.div_done_q, "div_done_q") \
      12: `UC2_FLIP(CORE.u_ex.div_result_q, "div_result_q") \
      13: `UC2_FLIP(CORE.u_ex.div_err_q, "div_err_q") \
      14: `UC2_FLIP(CORE.u_wb.discard_q, "discard_q") \
      15: `UC2_FLIP(CORE.u_wb.rsp_fifo_q, "rsp_fifo_q") \
      16: `UC2_FLIP(CORE.u_wb.rsp_head_q, "rsp_head_q") \
      17: `UC2_FLIP(CORE.u_wb.rsp_count_q, "rsp_count_q") \
      18: `UC2_FLIP(CORE.u_fetch.buf_q, "u_fetch.buf_q") \
      19: `UC2_FLIP(CORE.u_fetch.head_q, "u_fetch.head_q") \
      20: `UC2_FLIP(CORE.u_fetch.count_q, "u_fetch.count_q") \
      21: `UC2_FLIP(CORE.u_fetch.pc_q, "u_fetch.pc_q") \
      22: `UC2_FLIP(CORE.u_fetch.fetch_addr_q, "u_fetch.fetch_addr_q") \
      23: `UC2_FLIP(CORE.u_fetch.skip_q, "u_fetch.skip_q") \
      24: `UC2_FLIP(CORE.u_fetch.pend_q, "u_fetch.pend_q") \
      25: `UC2_FLIP(CORE.u_fetch.running_q, "u_fetch.running_q") \
      26: `UC2_FLIP(CORE.u_regfile.regs_q, "u_regfile.regs_q") \
      27: `UC2_FLIP(CORE.u_csr.state_q, "u_csr.state_q") \
      28: `UC2_FLIP(CORE.u_ex.u_mul.valid_q, "u_mul.valid_q") \
      29: `UC2_FLIP(CORE.u_ex.u_mul.partial_low_q, "u_mul.partial_low_q") \
      30: `UC2_FLIP(CORE.u_ex.u_mul.partial_high_q, "u_mul.partial_high_q") \
      31: `UC2_FLIP(CORE.u_ex.u_mul.a_neg_q, "u_mul.a_neg_q") \
      32: `UC2_FLIP(CORE.u_ex.u_mul.b_neg_q, "u_mul.b_neg_q") \
      33: `UC2_FLIP(CORE.u_ex.u_mul.product_neg_q, "u_mul.product_neg_q") \
      34: `UC2_FLIP(CORE.u_ex.u_mul.high_half_q, "u_mul.high_half_q") \
      35: `UC2_FLIP(CORE.u_ex.u_mul.operand_err_q, "u_mul.operand_err_q") \
      36: `UC2_FLIP(CORE.u_ex.u_div.count_q, "u_div.count_q") \
      37: `UC2_FLIP(CORE.u_ex.u_div.dividend_q, "u_div.dividend_q") \
      38: `UC2_FLIP(CORE.u_ex.u_div.want_remainder_q, "u_div.want_remainder_q") \
      39: `UC2_FLIP(CORE.u_ex.u_div.quotient_neg_q, "u_div.quotient_neg_q") \
      40: `UC2_FLIP(CORE.u_ex.u_div.remainder_neg_q, "u_div.remainder_neg_q") \
      41: `UC2_FLIP(CORE.u_ex.u_div.div_zero_q, "u_div.div_zero_q") \
      42: `UC2_FLIP(CORE.u_ex.u_div.overflow_q, "u_div.overflow_q") \
      43: `UC2_FLIP(CORE.u_ex.u_div.operand_err_q, "u_div.operand_err_q") \
      44: `UC2_FLIP(CORE.u_ex.u_div.divisor_q, "u_div.divisor_q") \
      45: `UC2_FLIP(CORE.u_ex.u_div.divisor3_q, "u_div.divisor3_q") \
      46: `UC2_FLIP(CORE.u_ex.u_div.work_q, "u_div.work_q") \
      47: `UC2_FLIP(CORE.u_ex.u_div.remainder_q, "u_div.remainder_q") \
      48: `UC2_FLIP(CORE.u_ex.u_div.result_q, "u_div.result_q") \
      49: `UC2_FLIP(CORE.u_ex.u_div.err_q, "u_div.err_q")

  // Flip one bit of flop index in core 0 (main) or 1 (checker); seed picks the bit
  task automatic flip_flop(int unsigned core, int unsigned index, int unsigned seed,
                           output string name, output int unsigned bit_index);
    name = "";
    bit_index = 0;
    if (core == 0) begin
      case (index)
        `UC2_FLOPS(dut.u_core_main)
        default: ;
      endcase
    end
`ifndef DOR_BUILD_SMALL
    else begin
      case (index)
        `UC2_FLOPS(dut.gen_checker.u_core_checker)
        default: ;
      endcase
    end
`endif
    if (name == "") fail($sformatf("no flop %0d in core %0d", index, core));
    else #1ps;
    if (core == 0 && name == "tag_q" && !uc2_dry) core_tag_flips++;
  endtask

`undef UC2_FLOPS
`undef UC2_FLIP

  // Flip population bit bit_number: the run holding it gives the register and the bit
  task automatic flip_population_bit(int unsigned bit_number, output string unit,
                                     output string flop, output string field,
                                     output int unsigned bit_index);
    int unsigned low = 0;
    int unsigned high = FlopRuns - 1;
    while (low < high) begin
      int unsigned middle = (low + high + 1) / 2;
      if (FlopRunStart[middle] <= bit_number) low = middle;
      else high = middle - 1;
    end
    bit_index = FlopRunFirst[low] + (bit_number - FlopRunStart[low]);
    field = flop_run_field(low);
    unit = flop_unit_name(flop_register_unit(FlopRunRegister[low]));
    flip_register(FlopRunRegister[low], bit_index, flop);
    if (flop == "") fail($sformatf("population bit %0d names no register of this build", bit_number));
  endtask

  // Population bit of the next flip; the block population weighs its units equally
  function automatic int unsigned uc2_draw_bit(string population);
    int unsigned unit;
    if (population == "block") begin
      unit = Uc2CoreUnits + $urandom_range(FlopUnits - Uc2CoreUnits - 1);
      return FlopUnitBase[unit] + $urandom_range(FlopUnitBits[unit] - 1);
    end
    unit = (Build == BUILD_LARGE) ? Uc2CoreUnits - 1 : 0;
    return $urandom_range(FlopUnitBase[unit] + FlopUnitBits[unit] - 1);
  endfunction

  // One flip and what the design did with it
  typedef struct {
    string       unit;
    string       flop;
    string       field;
    int unsigned bit_index;
    longint      flip_cycle;
    longint      detect_cycle;
    err_src_e    detect_src;
    err_class_e  detect_class;
    longint      rewind_cycle;
    bit          rollback;
    bit          rolled_back;
    bit          safe;
    bit          core_reset;
    longint      resume_cycle;
  } uc2_flip_t;

  uc2_flip_t uc2_flips[$];
  uc2_flip_t uc2_now;
  bit uc2_armed;
  int unsigned uc2_escapes;
  int unsigned uc2_slow;
  longint uc2_latencies[$];

  // Error events into the recovery model, in source order, as the safety manager sees them.
  // Which error a flop upset raises cannot be predicted, so the model follows the events and
  // predicts the ladder, the rollbacks and the fault log from them. Residue flags reach the
  // model through the retries on the rewind stream.
  always @(posedge clk) begin
    if (test_name == "uc2" && rst_n && por_done && scoreboard.enable && !core_reset) begin
      forward_error_events();
    end
  end

  // Detection, rewind and the first commit after it, for the flip in progress
  always @(posedge clk) begin
    if (uc2_armed && rst_n) begin
      if (uc2_now.detect_cycle < 0 && !core_reset) begin
        for (int s = NumErrSrc - 1; s >= 0; s--) begin
          if (dut.err_events[s].valid) begin
            uc2_now.detect_cycle = cycle;
            uc2_now.detect_src = err_src_e'(s);
          end
        end
      end

      // The highest class of the window decides the response that the flip must get. The
      // classes are the recovery model's, which follows every CLASS write of the test.
      if (!core_reset) begin
        for (int s = 0; s < NumErrSrc; s++) begin
          if (dut.err_events[s].valid && model.source_class[s] > uc2_now.detect_class) begin
            uc2_now.detect_class = model.source_class[s];
          end
        end
      end
      if (dut.rewind.valid && dut.rewind.rollback && uc2_now.detect_cycle >= 0) uc2_now.rolled_back = 1'b1;
      if (safe_mode) uc2_now.safe = 1'b1;
      if (core_reset && uc2_now.rewind_cycle < 0) uc2_now.rewind_cycle = cycle;
      if (core_reset) uc2_now.core_reset = 1'b1;
      if (uc2_now.detect_cycle >= 0 && uc2_now.rewind_cycle < 0 && dut.rewind.valid) begin
        uc2_now.rewind_cycle = cycle;
        uc2_now.rollback = dut.rewind.rollback;
      end
      if (uc2_now.rewind_cycle >= 0 && uc2_now.resume_cycle < 0 && cycle > uc2_now.rewind_cycle &&
          !core_reset && dut.commit.valid) begin
        uc2_now.resume_cycle = cycle;
      end
    end
  end

  // Fault-free streams of the golden run: wheel commands come from the use-case-1 code, AHB
  // writes are kept here as address, data and strobes
  shortint uc2_golden_wheel[NumWheel][$];
  logic [31:0] uc2_golden_ahb[$][3];
  bit uc2_have_golden;

  task automatic uc2_read_golden(string wheel_path, string ahb_path);
    int fd;
    int w;
    int value;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] strb;
    fd = $fopen(wheel_path, "r");
    if (fd == 0) begin
      fail($sformatf("no fault-free wheel stream in %s", wheel_path));
      return;
    end
    while ($fscanf(fd, "%d %d", w, value) == 2) uc2_golden_wheel[w].push_back(shortint'(value));
    $fclose(fd);
    fd = $fopen(ahb_path, "r");
    if (fd == 0) begin
      fail($sformatf("no fault-free AHB writes in %s", ahb_path));
      return;
    end
    while ($fscanf(fd, "%h %h %h", addr, data, strb) == 3) uc2_golden_ahb.push_back('{addr, data, strb});
    $fclose(fd);
    uc2_have_golden = 1'b1;
  endtask

  task automatic uc2_write_ahb(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    foreach (ahb.writes[i]) begin
      $fdisplay(fd, "%08h %08h %1h", ahb.writes[i].addr, ahb.writes[i].data, ahb.writes[i].strb);
    end
    $fclose(fd);
  endtask

  // First difference between what the pins carried so far and the golden run, or ""
  function automatic string uc2_difference(bit complete);
    for (int w = 0; w < NumWheel; w++) begin
      shortint seen[$];
      wheel_commands(w, seen);
      foreach (seen[i]) begin
        if (i >= uc2_golden_wheel[w].size()) return $sformatf("wheel %0d frame %0d beyond the golden %0d", w, i, uc2_golden_wheel[w].size());
        if (seen[i] != uc2_golden_wheel[w][i]) begin
          return $sformatf("wheel %0d frame %0d command %0d, golden %0d", w, i, seen[i], uc2_golden_wheel[w][i]);
        end
      end
      if (complete && seen.size() != uc2_golden_wheel[w].size()) begin
        return $sformatf("wheel %0d received %0d frames, golden %0d", w, seen.size(), uc2_golden_wheel[w].size());
      end
      if (wheel_crc_errors(w) != 0) return $sformatf("wheel %0d saw %0d bad CRCs", w, wheel_crc_errors(w));
    end
    foreach (ahb.writes[i]) begin
      if (i >= uc2_golden_ahb.size()) return $sformatf("AHB write %0d to %08h beyond the golden %0d", i, ahb.writes[i].addr, uc2_golden_ahb.size());
      if (ahb.writes[i].addr != uc2_golden_ahb[i][0] || ahb.writes[i].data != uc2_golden_ahb[i][1] ||
          32'(ahb.writes[i].strb) != uc2_golden_ahb[i][2]) begin
        return $sformatf("AHB write %0d %08h=%08h (%b), golden %08h=%08h", i, ahb.writes[i].addr,
                         ahb.writes[i].data, ahb.writes[i].strb, uc2_golden_ahb[i][0], uc2_golden_ahb[i][1]);
      end
    end
    if (complete && ahb.writes.size() != uc2_golden_ahb.size()) begin
      return $sformatf("%0d AHB writes, golden %0d", ahb.writes.size(), uc2_golden_ahb.size());
    end
    return uc2_pwm_difference(complete);
  endfunction

  // Campaign plan: +uc2_flipN=OFFSET:UNIT:REGISTER:BIT for flips 0, 1 and so on, drawn by the
  // campaign script. Flip N goes OFFSET cycles into the first control step that starts after the
  // window of flip N-1, as a drawn flip would. The testbench draws nothing then, so a campaign
  // seed gives the same flips on any later testbench.
  typedef struct {
    int unsigned offset;
    string       unit;
    string       flop;
    int unsigned bit_index;
  } uc2_plan_t;

  uc2_plan_t uc2_plan[$];

  function automatic void uc2_read_plan();
    for (int n = 0; ; n++) begin
      string spec;
      string fields[$];
      if (!$value$plusargs($sformatf("uc2_flip%0d=%%s", n), spec)) break;
      loop_split(spec, fields);
      if (fields.size() != 4) begin
        fail($sformatf("unreadable planned flip %s", spec));
        break;
      end
      uc2_plan.push_back('{fields[0].atoi(), fields[1], fields[2], fields[3].atoi()});
    end
  endfunction

  // Flip a planned register bit; the run of the flop list that holds the bit names its field
  task automatic flip_planned(uc2_plan_t flip, output string unit, output string flop,
                              output string field, output int unsigned bit_index);
    int register = flop_register_find(flip.unit, flip.flop);
    unit = flip.unit;
    flop = "";
    field = "";
    bit_index = flip.bit_index;
    if (register < 0) begin
      fail($sformatf("no register %s in the %s unit of the flop list", flip.flop, flip.unit));
      return;
    end
    for (int unsigned run = 0; run < FlopRuns; run++) begin
      int unsigned length = ((run + 1 < FlopRuns) ? FlopRunStart[run + 1] : FlopBits) - FlopRunStart[run];
      if (FlopRunRegister[run] == register && flip.bit_index >= FlopRunFirst[run] &&
          flip.bit_index < FlopRunFirst[run] + length) begin
        field = flop_run_field(run);
      end
    end
    if (field == "") begin
      fail($sformatf("bit %0d of %s %s is no flop of the list", flip.bit_index, flip.unit, flip.flop));
      return;
    end
    flip_register(register, flip.bit_index, flop);
    if (flop == "") fail($sformatf("%s %s is not in this build", flip.unit, flip.flop));
  endtask

  // Torquer gate pulses: each line's pulse widths in cycles, repeats of one width taken once,
  // so that a recovery that moves a release by some cycles changes nothing here
  int unsigned uc2_pwm[NumMtqW * 4][$];
  int unsigned uc2_golden_pwm[NumMtqW * 4][$];
  int unsigned uc2_gate_width[NumMtqW * 4];
  bit uc2_have_golden_pwm;

  function automatic void uc2_close_pulse(int line);
    if (uc2_gate_width[line] == 0) return;
    if (uc2_pwm[line].size() == 0 || uc2_pwm[line][$] != uc2_gate_width[line]) begin
      uc2_pwm[line].push_back(uc2_gate_width[line]);
    end
    uc2_gate_width[line] = 0;
  endfunction

  task automatic uc2_watch_gates();
    forever begin
      @(posedge clk);
      for (int line = 0; line < NumMtqW * 4; line++) begin
        if (mtq_gate[line / 4][line % 4]) uc2_gate_width[line]++;
        else uc2_close_pulse(line);
      end
    end
  endtask

  // A gate still on at the end counts as a pulse of the width it has so far
  function automatic void uc2_close_gates();
    for (int line = 0; line < NumMtqW * 4; line++) uc2_close_pulse(line);
  endfunction

  task automatic uc2_write_pwm(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    for (int line = 0; line < NumMtqW * 4; line++) begin
      foreach (uc2_pwm[line][i]) $fdisplay(fd, "%0d %0d", line, uc2_pwm[line][i]);
    end
    $fclose(fd);
  endtask

  task automatic uc2_read_pwm(string path);
    int fd = $fopen(path, "r");
    int line;
    int width;
    if (fd == 0) begin
      fail($sformatf("no fault-free gate pulses in %s", path));
      return;
    end
    while ($fscanf(fd, "%d %d", line, width) == 2) uc2_golden_pwm[line].push_back(width);
    $fclose(fd);
    uc2_have_golden_pwm = 1'b1;
  endtask

  function automatic string uc2_pwm_difference(bit complete);
    if (!uc2_have_golden_pwm) return "";
    for (int line = 0; line < NumMtqW * 4; line++) begin
      foreach (uc2_pwm[line][i]) begin
        if (i >= uc2_golden_pwm[line].size() || uc2_pwm[line][i] != uc2_golden_pwm[line][i]) begin
          return $sformatf("torquer %0d gate %0d pulse %0d of %0d cycles, golden %0d", line / 4,
                           line % 4, i, uc2_pwm[line][i],
                           (i < uc2_golden_pwm[line].size()) ? int'(uc2_golden_pwm[line][i]) : -1);
        end
      end
      if (complete && uc2_pwm[line].size() != uc2_golden_pwm[line].size()) begin
        return $sformatf("torquer %0d gate %0d gave %0d pulse widths, golden %0d", line / 4,
                         line % 4, uc2_pwm[line].size(), uc2_golden_pwm[line].size());
      end
    end
    return "";
  endfunction

  // One flip per control step, at a random point of its first cycles, then a wait until the
  // commits have resumed or the window has passed
  task automatic scenario_uc2();
    string wheel_path;
    string ahb_path;
    string pwm_path;
    string population = "core";
    int unsigned core_limit = (Build == BUILD_LARGE) ? 1 : 0;
    void'($value$plusargs("uc2_population=%s", population));
    void'($value$plusargs("uc2_only=%d", uc2_only));
    uc2_read_plan();
    if (uc2_plan.size() > 0) flips_wanted = uc2_plan.size();
    if (population != "core" && population != "block" && population != "legacy") begin
      fail($sformatf("unknown flip population %s", population));
      return;
    end
    if ($value$plusargs("stream_in=%s", wheel_path) && $value$plusargs("ahb_in=%s", ahb_path)) begin
      uc2_read_golden(wheel_path, ahb_path);
    end else if (flips_wanted > 0) begin
      fail("flips without +stream_in and +ahb_in to compare with");
    end
    fork
      run_fixed_sensors();
    join_none
    if ($value$plusargs("pwm_in=%s", pwm_path)) uc2_read_pwm(pwm_path);
    if (uc2_have_golden_pwm || $test$plusargs("pwm_out=")) begin
      fork
        uc2_watch_gates();
      join_none
    end
    wait_irq_entry();
    for (int i = 0; i < flips_wanted && !ahb.mailbox_written; i++) begin
      int unsigned core = 0;
      int unsigned index = 0;
      int unsigned seed = 0;
      int unsigned bit_number = 0;
      int unsigned errors_before;
      int unsigned resets_before;
      int unsigned safe_before;

      // The legacy draws come in their old order, so old seeds repeat their flips
      if (uc2_plan.size() == 0 && population == "legacy") begin
        core = $urandom_range(core_limit);
        index = $urandom_range(Uc2Flops - 1);
        seed = $urandom();
      end else if (uc2_plan.size() == 0) begin
        bit_number = uc2_draw_bit(population);
      end

      wait_irq_entry();
      repeat ((uc2_plan.size() > 0) ? uc2_plan[i].offset : $urandom_range(Uc2StepOffset)) @(posedge clk);
      if (ahb.mailbox_written) break;
      errors_before = scoreboard.errors;
      resets_before = model.core_resets;
      safe_before = model.safe_entries;
      uc2_now = '{unit: "", flop: "", field: "", bit_index: 0, flip_cycle: 0, detect_cycle: -1,
                  detect_src: ERR_RESIDUE, detect_class: ECLS_LOG, rewind_cycle: -1, rollback: 1'b0,
                  rolled_back: 1'b0, safe: 1'b0, core_reset: 1'b0, resume_cycle: -1};
      @(negedge clk);
      uc2_now.flip_cycle = cycle;
      uc2_armed = 1'b1;
      uc2_dry = (uc2_only >= 0) && (i != uc2_only);
      if (uc2_plan.size() > 0) begin
        flip_planned(uc2_plan[i], uc2_now.unit, uc2_now.flop, uc2_now.field, uc2_now.bit_index);
      end else if (population == "legacy") begin
        uc2_now.unit = (core == 0) ? "main" : "checker";
        flip_flop(core, index, seed, uc2_now.flop, uc2_now.bit_index);
        uc2_now.field = uc2_now.flop;
      end else begin
        flip_population_bit(bit_number, uc2_now.unit, uc2_now.flop, uc2_now.field,
                            uc2_now.bit_index);
      end

      uc2_core_assertions(uc2_now.unit, 1'b0);

      while (cycle < uc2_now.flip_cycle + Uc2Window && uc2_now.resume_cycle < 0) @(posedge clk);
      repeat (20) @(posedge clk);
      uc2_core_assertions(uc2_now.unit, 1'b1);
      uc2_armed = 1'b0;

      // The ladder raises its own rollback failure when the budget is spent, and the model
      // tells when that leads to a core reset or safe mode
      if (model.core_resets > resets_before && uc2_now.detect_class < ECLS_RESET) uc2_now.detect_class = ECLS_RESET;
      if (model.safe_entries > safe_before) uc2_now.detect_class = ECLS_SAFE;
      if (uc2_dry) $display("uc2 flip %0d not applied: %s", i, uc2_flip_name(uc2_now));
      else uc2_report(i, uc2_now);

      // Any new difference on the pins or from the scoreboard belongs to this flip
      if (uc2_escaped(i, errors_before, 1'b0)) break;
    end

    // A flip can also surface after its window, when the program fails or ends. It is charged
    // to the last flip, and the escape line says so.
    wait (ahb.mailbox_written);
    if (uc2_escapes == 0 && uc2_flips.size() > 0) void'(uc2_escaped(uc2_flips.size() - 1, 0, 1'b1));
  endtask

  // The upset core's own assertions check invariants of the very state the flip corrupts, so
  // they pause from the flip until the core has been recovered or the window has passed. Every
  // other unit's assertions stay on.
  task automatic uc2_core_assertions(string unit, bit enable);
    if (unit == "main") begin
      if (enable) $asserton(0, dut.u_core_main);
      else $assertoff(0, dut.u_core_main);
    end
`ifndef DOR_BUILD_SMALL
    if (unit == "checker") begin
      if (enable) $asserton(0, dut.gen_checker.u_core_checker);
      else $assertoff(0, dut.gen_checker.u_core_checker);
    end
`endif
  endtask

  function automatic string core_name(int unsigned core);
    return (core == 0) ? "main" : "checker";
  endfunction

  function automatic string uc2_flip_name(uc2_flip_t flip);
    return $sformatf("%s %s bit %0d field %s", flip.unit, flip.flop, flip.bit_index, flip.field);
  endfunction

  function automatic bit uc2_escaped(int unsigned number, int unsigned errors_before, bit late);
    string seen = uc2_have_golden ? uc2_difference(1'b0) : "";
    if (seen == "" && scoreboard.errors != errors_before) seen = "scoreboard found a difference to the reference model";
    if (seen == "") return 1'b0;
    uc2_escapes++;
    fail($sformatf("uc2 escape%s: flip %0d %s cycle %0d: %s", late ? " after the last window" : "",
                   number, uc2_flip_name(uc2_now), uc2_now.flip_cycle, seen));
    return 1'b1;
  endfunction

  // The response that the safety chapter gives the highest class of the flip's events: a log
  // class is only logged, a retry class is rewound by the recovery unit, a rollback class rolls
  // back, a reset class resets the core and a safe class enters safe mode. A recovery must
  // resume commits within the window.
  function automatic string uc2_departure(uc2_flip_t flip);
    bit rewound = flip.rewind_cycle >= 0 && !flip.core_reset;
    if (flip.detect_cycle < 0) return flip.core_reset ? "core reset without an error event" : "";
    unique case (flip.detect_class)
      ECLS_LOG, ECLS_RETRY, ECLS_ROLLBACK: begin
        if (flip.safe) return "safe mode after a lower class";
        if (flip.core_reset) return "core reset after a lower class";
      end
      ECLS_RESET: if (!flip.core_reset && !flip.safe) return "no core reset after a reset-class event";
      ECLS_SAFE: if (!flip.safe) return "no safe mode after a safe-class event";
      default: return "class out of range";
    endcase
    unique case (flip.detect_class)
      ECLS_LOG: if (rewound) return "rewound after a log-class event";
      ECLS_RETRY: begin
        if (!rewound) return "detected, never rewound";
        if (flip.rolled_back) return "rolled back after a retry-class event";
      end
      ECLS_ROLLBACK: begin
        if (!rewound) return "detected, never rewound";
        if (!flip.rolled_back) return "retried, not rolled back";
      end
      default: ;
    endcase
    if (flip.rewind_cycle >= 0 && flip.resume_cycle < 0 && !flip.safe) return "rewound, no commit within the window";
    return "";
  endfunction

  function automatic void uc2_report(int unsigned number, uc2_flip_t flip);
    string outcome;
    string departure = uc2_departure(flip);
    longint latency = -1;
    uc2_flips.push_back(flip);
    if (flip.detect_cycle < 0 && !flip.core_reset) outcome = "no error event";
    else if (departure != "") outcome = departure;
    else if (flip.safe) outcome = "safe mode";
    else if (flip.rewind_cycle < 0) outcome = "logged, no rewind";
    else begin
      latency = flip.resume_cycle - flip.detect_cycle;
      outcome = flip.core_reset ? "core reset" : flip.rolled_back ? "rolled back" : "retried";
    end
    if (flip.detect_cycle >= 0) begin
      outcome = $sformatf("%s %0d cycles after the flip, class %s, %s", flip.detect_src.name(),
                          flip.detect_cycle - flip.flip_cycle, flip.detect_class.name(), outcome);
    end
    $display("MEASURE uc2 flip %0d: %s at cycle %0d, %s, latency %0d", number, uc2_flip_name(flip),
             flip.flip_cycle, outcome, latency);
    if (latency >= 0) uc2_latencies.push_back(latency);
    if (departure != "") fail($sformatf("flip %0d (%s): %s", number, uc2_flip_name(flip), outcome));
    if (latency >= longint'(Uc2WorstTarget)) begin
      uc2_slow++;
      fail($sformatf("flip %0d (%s): commit resumed %0d cycles after detection (target under %0d)",
                     number, uc2_flip_name(flip), latency, Uc2WorstTarget));
    end
  endfunction

  // Checks after the run: whole streams, the fault log and the latency summary
  task automatic finish_uc2();
    log_entry_t entries[$];
    string path;
    string seen;
    longint sorted[$];
    longint median = -1;
    longint worst = -1;
    int unsigned detected = 0;
    int unsigned rolled_back = 0;
    int unsigned retried = 0;
    int unsigned resets = 0;

    repeat (6000) @(posedge clk);
    foreach (uc2_flips[i]) begin
      if (uc2_flips[i].detect_cycle >= 0) detected++;
      if (uc2_flips[i].core_reset) resets++;
      else if (uc2_flips[i].rewind_cycle >= 0 && uc2_flips[i].rollback) rolled_back++;
      else if (uc2_flips[i].rewind_cycle >= 0) retried++;
    end
    sorted = uc2_latencies;
    sorted.sort();
    if (sorted.size() > 0) begin
      median = sorted[sorted.size() / 2];
      worst = sorted[$];
    end
    $display("MEASURE uc2: %0d flips, %0d detected, %0d rolled back, %0d retried, %0d core resets, %0d without an event, %0d escapes, latency median %0d worst %0d cycles (targets %0d and %0d)",
             uc2_flips.size(), detected, rolled_back, retried, resets, uc2_flips.size() - detected,
             uc2_escapes, median, worst, Uc2MedianTarget, Uc2WorstTarget);
    if (uc2_only < 0 && uc2_flips.size() != flips_wanted) begin
      fail($sformatf("%0d of %0d flips planted before the program ended", uc2_flips.size(), flips_wanted));
    end

    uc2_close_gates();
    if ($value$plusargs("stream_out=%s", path)) write_stream(path);
    if ($value$plusargs("ahb_out=%s", path)) uc2_write_ahb(path);
    if ($value$plusargs("pwm_out=%s", path)) uc2_write_pwm(path);
    if (uc2_have_golden) begin
      seen = uc2_difference(1'b1);
      if (seen != "") fail($sformatf("streams differ from the fault-free run: %s", seen));
    end
    check_wheel_streams();
    check_fault_log(entries);
    uc2_tmr_report();
  endtask

  // The triplication reports at the end of the run, for the campaign script, which knows the
  // flips that hit a copy of a triplicated register. A design without the registers answers
  // with an error, which only the script holds against the run, so the tests that end here do
  // not fail on it.
  task automatic uc2_tmr_report();
    logic [31:0] corrections;
    logic [31:0] stuck;
    logic corrections_err;
    logic stuck_err;
    apb_lock.get();
    apb.read(SysTmrCorrections, corrections, corrections_err);
    apb.read(SysTmrStuck, stuck, stuck_err);
    apb_lock.put();
    if (corrections_err || stuck_err) begin
      $display("MEASURE uc2 tmr: TMR_CORRECTIONS and TMR_STUCK answered with an error");
    end else begin
      $display("MEASURE uc2 tmr: TMR_CORRECTIONS %0d, TMR_STUCK %08h", corrections, stuck);
    end
  endtask
