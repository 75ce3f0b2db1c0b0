// Top-level testbench: loads a program over APB, runs it against the reference model and,
// with +plant, closes the attitude loop through the sensor and actuator models
`timescale 1ns / 1ps

module tb_dcls_top;
  import dor_pkg::*;
  import dor_build_pkg::*;
  import dor_tb_pkg::*;
  import dor_iss_pkg::*;
  import dor_tlm_pkg::*;

`include "tb_dcls_hookup.svh"

  localparam int unsigned ItcmWords = itcm_bytes(Build) / 4;
  localparam int unsigned DtcmWords = dtcm_bytes(Build) / 4;

  // Plant scale: one plant step every PlantStepCycles, and plant time runs TimeScale times
  // faster than chip time so that a slew fits a short simulation
  localparam int unsigned PlantStepCycles = 640;
  localparam real TimeScale = 640.0;
  localparam real CycleSeconds = 15.625e-9;

  // Scoreboard on the verified retire stream and the epoch events
  dor_scoreboard scoreboard (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .core_reset_i    (core_reset),
    .core_reset_req_i(dut.core_reset_req),
    .ahb_req_i       (dut.ahb_req),
    .ahb_ready_i     (dut.ahb_ready),
    .vret_i          (dut.vret),
    .commit_i        (dut.commit),
    .rewind_i        (dut.rewind)
  );

  // AHB writes as they complete on the pins
  int unsigned ahb_seen;
  always @(posedge clk) begin
    while (ahb_seen < ahb.writes.size()) begin
      scoreboard.check_ahb_write(ahb.writes[ahb_seen].addr, ahb.writes[ahb_seen].data,
                                 ahb.writes[ahb_seen].strb);
      ahb_seen++;
    end
  end

`include "tb_dcls_devices.svh"

  dor_plant plant ();

  // Image loading over APB
  logic [31:0] image[ItcmWords];

  // The words are counted in the file. A two-state simulator reads no X from the entries that
  // $readmemh leaves alone, so it would take the whole ITCM for the image and load all of it.
  function automatic int unsigned image_words(string path);
    int fd = $fopen(path, "r");
    int unsigned words = 0;
    string line;
    logic [31:0] word;
    if (fd == 0) $fatal(1, "cannot open program image %s", path);
    while ($fgets(line, fd) > 0) if ($sscanf(line, "%h", word) == 1) words++;
    $fclose(fd);
    return words;
  endfunction

  task automatic load_image(string path, bit fill);
    logic err;
    int unsigned last;
    foreach (image[i]) image[i] = 'x;
    $readmemh(path, image);
    last = image_words(path);
    if (last == 0) $fatal(1, "empty program image %s", path);
    if (last > ItcmWords) $fatal(1, "program image %s is larger than the ITCM", path);
    for (int unsigned i = 0; i < (fill ? ItcmWords : last); i++) begin
      apb.write(ItcmBase + 4 * i, $isunknown(image[i]) ? 32'h0 : image[i], err);
      if (err) $fatal(1, "APB error writing ITCM word %0d", i);
    end
    if (fill) begin
      for (int unsigned i = 0; i < DtcmWords; i++) begin
        apb.write(DtcmBase + 4 * i, 32'h0, err);
        if (err) $fatal(1, "APB error writing DTCM word %0d", i);
      end
    end
    $display("loaded %0d words of %s", last, path);
  endtask

  // Closed loop: plant steps, sensor values, wheel torques
  real target[4];

  task automatic run_plant();
    forever begin
      real torque[3];
      real dt = PlantStepCycles * CycleSeconds * TimeScale;
      repeat (PlantStepCycles) @(posedge clk);
      torque = '{0.0, 0.0, 0.0};
      for (int w = 0; w < NumWheel && w < 3; w++) begin
        torque[w] = -wheel_torque(w);
      end
      plant.step(dt, torque);
      for (int g = 0; g < NumGyro; g++) set_gyro(g, plant.omega);
    end
  endtask

  function automatic real wheel_torque(int w);
    real value = 0.0;
    for (int i = 0; i < NumWheel; i++) if (i == w) value = wheel_value(i);
    return value;
  endfunction

  // Generate blocks are indexed by constants only
  function automatic real wheel_value(int w);
    case (w)
      0: return g_wheel[0].wheel.torque();
      1: return g_wheel[1].wheel.torque();
`ifndef DOR_BUILD_SMALL
      2: return g_wheel[2].wheel.torque();
      3: return g_wheel[3].wheel.torque();
`endif
      default: return 0.0;
    endcase
  endfunction

  function automatic void set_gyro(int g, real rate[3]);
    case (g)
      0: g_spi[0].sensor.value = rate;
`ifndef DOR_BUILD_SMALL
      1: g_spi[1].sensor.value = rate;
      2: g_spi[2].sensor.value = rate;
`endif
      default: ;
    endcase
  endfunction

  task automatic run_tracker();
    forever begin
      g_tracker[0].tracker.send_attitude(plant.q, 1'b0);
      repeat (1000) @(posedge clk);
    end
  endtask

  // Test sequence
  string program_path;
  string test_name = "program";
  int unsigned max_cycles = 2_000_000;
  int unsigned ahb_wait_min = 0;
  int unsigned ahb_wait_max = 0;
  real tolerance_deg = 0.5;
  bit closed_loop;
  bit fill;
  bit ckpt_off;
  bit passed;
  bit ends_by_testbench;
  bit run_done;
  int unsigned test_errors;
  // Flips of the main core's tag register, the one upset that the epoch unit's tag-order check
  // reports
  int unsigned core_tag_flips;

  dor_recovery_model model = new();

  function automatic void fail(string text);
    test_errors++;
    $error("%s", text);
  endfunction

`include "tb_dcls_scenarios.svh"
`include "tb_uc2_flips.svh"
`include "tb_dcls_groups.svh"

  // The epoch unit's tag-order event belongs to a moved core tag, so a run that planted no flip
  // of the main core's tag register must not see one
  int unsigned tag_order_events;
  always @(posedge clk) begin
    if (rst_n && dut.u_epoch_unit.err_order_o.valid) begin
      tag_order_events++;
      $display("tag-order event at cycle %0d, detail %08h", cycle,
               dut.u_epoch_unit.err_order_o.detail);
    end
  end

  initial begin
    // Power comes up with the reset released and the reset then falls, so every flop sees the
    // asserting edge whatever state it started in
    rst_n = 1'b1;
    irq = '0;
    #1 rst_n = 1'b0;
    // Assertions are held off through the power-on reset. Before the first clock edge a flop
    // whose asynchronous reset net starts low sees no edge and keeps its random start value in
    // simulation, although silicon holds it in reset, so an assertion sampled there would read
    // state that never exists.
    $assertoff;
    if (!$value$plusargs("prog=%s", program_path)) $fatal(1, "no +prog=IMAGE given");
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("ahb_wait_min=%d", ahb_wait_min));
    void'($value$plusargs("ahb_wait_max=%d", ahb_wait_max));
    closed_loop = $test$plusargs("plant");
    fill = $test$plusargs("fill");
    ckpt_off = $test$plusargs("ckpt_off");
    ahb.wait_min = ahb_wait_min;
    ahb.wait_max = ahb_wait_max;

    if (!dor_iss_dpi_init(Build == BUILD_SMALL)) $fatal(1, "reference model did not start");
    if (dor_iss_dpi_load_hex(program_path, ItcmBase) != 0) begin
      $fatal(1, "reference model cannot load %s", program_path);
    end

    repeat (20) @(posedge clk);
    $asserton;
    rst_n <= 1'b1;
    por_done = 1'b1;

    // Host-only tests keep the core complex in reset, which is where software must be while
    // the host latches sensor snapshots
    if (test_name != "sensors") load_image(program_path, fill);
    calibrate_time();
    configure();
    scoreboard.enable = 1'b1;
    if (test_name != "sensors") start_cores();

    if (closed_loop) begin
      // Slew of ten degrees about z, or about x with fewer than three wheels, as the control law
      // commands
      if (NumWheel >= 3) target = '{0.99619470, 0.0, 0.0, 0.08715574};
      else target = '{0.99619470, 0.08715574, 0.0, 0.0};
      plant.reset_state('{1.0, 0.0, 0.0, 0.0}, '{0.0, 0.0, 0.0});
      fork
        run_plant();
        run_tracker();
      join_none
    end

    fork
      begin
        fork
          if (test_name == "uc2") scenario_uc2();
          else run_scenario();
        join_none
        if (ends_by_testbench) wait (run_done);
        else wait (ahb.mailbox_written);
      end
      begin
        repeat (max_cycles) @(posedge clk);
        fail($sformatf("cycle watchdog: no result after %0d cycles", max_cycles));
      end
    join_any

    // Let a host transfer in flight finish first, so that no scenario is stopped holding the bus
    fork
      apb_lock.get();
      repeat (25000) @(posedge clk);
    join_any
    disable fork;
    apb_lock = new(1);
    repeat (200) @(posedge clk);

    // Stores that the AHB manager still holds after a core reset or safe-mode entry are written
    // at the subordinate's pace, up to three of them
    for (int n = 0; n < 4000 && !scoreboard.allow_unsent && scoreboard.released_stores.size() > 0; n++) begin
      @(posedge clk);
    end

    scoreboard.final_check();
    if (ahb.protocol_errors != 0) fail($sformatf("%0d AHB-Lite protocol errors", ahb.protocol_errors));
    if (tag_order_events > 0 && core_tag_flips == 0) begin
      fail($sformatf("%0d tag-order events with no moved core tag planted", tag_order_events));
    end
    if (test_name == "uc2") finish_uc2();
    else finish_scenario();
    model.report();
    foreach (model.errors[i]) fail($sformatf("model: %s", model.errors[i]));
    passed = (ends_by_testbench || (ahb.mailbox_written && ahb.mailbox_value == MailboxPass)) &&
             scoreboard.errors == 0 && test_errors == 0;
    if (ahb.mailbox_written && ahb.mailbox_value != MailboxPass) begin
      fail($sformatf("program reported failure code %08h", ahb.mailbox_value));
      passed = 1'b0;
    end
    if (closed_loop) begin
      automatic real error_deg = plant.angle_to(target);
      $display("plant: %0.1f s, attitude error %0.4f deg, rates %0.5f %0.5f %0.5f rad/s",
               plant.time_s, error_deg, plant.omega[0], plant.omega[1], plant.omega[2]);
      for (int w = 0; w < NumWheel && w < 3; w++) check_wheel(w);
      if (error_deg > tolerance_deg) begin
        $error("attitude error %0.4f deg exceeds %0.2f deg", error_deg, tolerance_deg);
        passed = 1'b0;
      end
    end
    if (passed) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  function automatic void check_wheel(int w);
    int unsigned crc_errors;
    int unsigned good;
    case (w)
      0: begin
        crc_errors = g_wheel[0].wheel.crc_errors;
        good = g_wheel[0].wheel.good_frames;
      end
      1: begin
        crc_errors = g_wheel[1].wheel.crc_errors;
        good = g_wheel[1].wheel.good_frames;
      end
`ifndef DOR_BUILD_SMALL
      2: begin
        crc_errors = g_wheel[2].wheel.crc_errors;
        good = g_wheel[2].wheel.good_frames;
      end
      3: begin
        crc_errors = g_wheel[3].wheel.crc_errors;
        good = g_wheel[3].wheel.good_frames;
      end
`endif
      default: begin
        crc_errors = 0;
        good = 0;
      end
    endcase
    if (crc_errors != 0) $error("wheel %0d saw %0d frames with a bad CRC", w, crc_errors);
    if (good == 0) $error("wheel %0d received no command", w);
  endfunction

  // Shoot-through on any torquer fails the test at once
  always @(posedge clk) begin
    if (rst_n && NumMtq > 0 && g_mtq[0].mtq.shoot_through != 0) begin
      $error("magnetorquer 0 shoot-through");
    end
  end

  // Flip server of the register table (tb_uc2_flips.svh). A flip that named a register takes
  // 1 ps, so the caller goes on once the design has seen it. This process is declared last
  // because static processes take their random seeds in declaration order, and a process
  // declared earlier would change the flips that every seed draws.
  initial begin
    forever begin
      wait (flip_requested);
      flop_flip(flip_request_register, flip_request_bit, flip_request_name);
      if (flip_request_name != "") #1ps;
      flip_requested = 1'b0;
    end
  end

endmodule
