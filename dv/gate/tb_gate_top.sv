// Gate-level testbench: the synthesized top from unknown state, driven and observed at its pins
`timescale 1ns / 1ps

module tb_gate_top;
  import dor_pkg::*;
  import dor_build_pkg::*;
  import dor_tb_pkg::*;

  localparam int unsigned ResetCycles = 20;

`define TB_NETLIST
`include "tb_dcls_hookup.svh"
`include "tb_dcls_devices.svh"
`undef TB_NETLIST

  localparam int unsigned ItcmWords = itcm_bytes(Build) / 4;

  // Board pull-ups hold MISO high between transfers
  for (genvar s = 0; s < NumSpi; s++) begin : g_pullup
    pullup (spi_miso[s]);
  end

  // Unknown outputs, sampled mid-cycle from the first edge after the power-on reset is released
  typedef struct {
    string       name;
    int unsigned seen;
    int          first;
  } x_record_t;

  x_record_t x_outputs[string];
  bit released;

  function automatic void note_x(string name, logic unknown);
    if (!unknown) return;
    if (!x_outputs.exists(name)) x_outputs[name] = '{name: name, seen: 0, first: cycle};
    x_outputs[name].seen++;
  endfunction

  always @(negedge clk) begin
    if (released) begin
      note_x("prdata_o", $isunknown(prdata));
      note_x("pready_o", $isunknown(pready));
      note_x("pslverr_o", $isunknown(pslverr));
      note_x("haddr_o", $isunknown(haddr));
      note_x("htrans_o", $isunknown(htrans));
      note_x("hwrite_o", $isunknown(hwrite));
      note_x("hsize_o", $isunknown(hsize));
      note_x("hburst_o", $isunknown(hburst));
      note_x("hprot_o", $isunknown(hprot));
      note_x("hmastlock_o", $isunknown(hmastlock));
      note_x("hwdata_o", $isunknown(hwdata));
      note_x("spi_sclk_o", $isunknown(spi_sclk));
      note_x("spi_cs_no", $isunknown(spi_cs_n));
      note_x("spi_mosi_o", $isunknown(spi_mosi));
      note_x("wheel_tx_o", $isunknown(wheel_tx));
      note_x("wheel_inhibit_o", $isunknown(wheel_inhibit));
      note_x("mtq_gate_o", $isunknown(mtq_gate));
      note_x("safe_mode_o", $isunknown(safe_mode));
      note_x("core_reset_o", $isunknown(core_reset));
      note_x("fault_o", $isunknown(fault));
    end
  end

  int unsigned start_unknown;

  function automatic int unsigned unknown_bits();
    logic [255:0] outputs;
    int unsigned count = 0;
    outputs = {prdata, pready, pslverr, haddr, htrans, hwrite, hsize, hburst, hprot, hmastlock,
               hwdata, spi_sclk, spi_cs_n, spi_mosi, wheel_tx, wheel_inhibit, mtq_gate, safe_mode,
               core_reset, fault};
    foreach (outputs[i]) if ($isunknown(outputs[i])) count++;
    return count;
  endfunction

  // Unknown outputs at the end of the power-on reset, reported but not judged
  task automatic report_reset_outputs();
    string names[$];
    if ($isunknown(prdata)) names.push_back("prdata_o");
    if ($isunknown({pready, pslverr})) names.push_back("pready_o/pslverr_o");
    if ($isunknown({haddr, htrans, hwrite, hsize, hburst, hprot, hmastlock})) names.push_back("AHB control");
    if ($isunknown(hwdata)) names.push_back("hwdata_o");
    if ($isunknown({spi_sclk, spi_cs_n, spi_mosi})) names.push_back("SPI");
    if ($isunknown({wheel_tx, wheel_inhibit, mtq_gate})) names.push_back("actuator pins");
    if ($isunknown({safe_mode, core_reset, fault})) names.push_back("status pins");
    $display("outputs unknown at the end of the power-on reset: %0d%s", names.size(),
             names.size() ? {" (", names[0], names.size() > 1 ? " and more)" : ")"} : "");
  endtask

  // Host access
  int unsigned test_errors;

  function automatic void fail(string text);
    test_errors++;
    $error("%s", text);
  endfunction

  task automatic host_write(logic [31:0] addr, logic [31:0] data);
    logic err;
    apb.write(addr, data, err);
    if (err) fail($sformatf("APB write %08h=%08h answered with an error", addr, data));
  endtask

  task automatic host_read(logic [31:0] addr, output logic [31:0] data);
    logic err;
    apb.read(addr, data, err);
    if (err) fail($sformatf("APB read %08h answered with an error", addr));
  endtask

  logic [31:0] image[ItcmWords];

  task automatic load_image(string path);
    int unsigned last = 0;
    foreach (image[i]) image[i] = 'x;
    $readmemh(path, image);
    foreach (image[i]) if (!$isunknown(image[i])) last = i + 1;
    if (last == 0) $fatal(1, "empty program image %s", path);
    for (int unsigned i = 0; i < last; i++) begin
      host_write(ItcmBase + 4 * i, $isunknown(image[i]) ? 32'h0 : image[i]);
    end
    $display("loaded %0d words of %s at cycle %0d", last, path, cycle);
  endtask

  // Safe pattern: every wheel inhibited and every gate low while safe mode is asserted, the wheel
  // lines idle in the cycle it rises, and the core complex in reset two cycles later
  int safe_rise = -1;

  always @(negedge clk) begin
    if (released && safe_mode === 1'b1) begin
      if (safe_rise < 0) begin
        safe_rise = cycle;
        if (wheel_tx !== '1) fail("wheel line not idle when safe mode rose");
      end
      if (wheel_inhibit !== '1) fail("safe mode without every wheel inhibited");
      if (mtq_gate !== '0) fail("safe mode with a torquer gate on");
      if (cycle > safe_rise + 2 && core_reset !== 1'b1) fail("safe mode with the core complex out of reset");
    end
  end

  // Tests
  string program_path;
  string test_name = "program";
  int unsigned max_cycles = 200_000;

  task automatic run_program();
    host_write(SysRun, 32'h1);
    wait (ahb.mailbox_written);
    if (ahb.mailbox_value != MailboxPass) begin
      fail($sformatf("program reported failure code %08h", ahb.mailbox_value));
    end
    $display("program passed at cycle %0d", cycle);
  endtask

  // A safe-mode request by the host while a wheel frame is on the line
  task automatic run_safe_frame();
    int unsigned requested;
    host_write(SafInjEnable, 32'h1);
    host_write(SafClassBase + 4 * int'(ERR_INJECT), int'(ECLS_SAFE));
    host_write(SysRun, 32'h1);
    wait (g_wheel[0].wheel.good_frames >= 1);
    @(negedge wheel_tx[0]);
    repeat (1500) @(posedge clk);
    requested = cycle;
    host_write(SafInjEvent, 32'h00D0_9D09);
    fork
      wait (safe_mode === 1'b1);
      begin
        repeat (200) @(posedge clk);
        fail("no safe mode within 200 cycles of the request");
      end
    join_any
    disable fork;
    $display("safe mode %0d cycles after the request", cycle - requested);
    repeat (2000) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      if (g_wheel_crc_errors(w) != 0) fail($sformatf("wheel %0d saw a frame with a bad CRC", w));
    end
  endtask

  function automatic int unsigned g_wheel_crc_errors(int w);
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

  initial begin
    // Every input known from time zero; the power-on reset falls at once and every register,
    // cell and macro starts unknown
    rst_n = 1'b1;
    irq = '0;
    #0.5 start_unknown = unknown_bits();
    $display("output bits unknown before the power-on reset: %0d", start_unknown);
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("prog=%s", program_path)) $fatal(1, "no +prog=IMAGE given");
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    report_reset_outputs();
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    released = 1'b1;

    fork
      begin
        load_image(program_path);
        case (test_name)
          "program": run_program();
          "safe_frame": run_safe_frame();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        repeat (max_cycles) @(posedge clk);
        fail($sformatf("cycle watchdog: no result after %0d cycles", max_cycles));
      end
    join_any
    disable fork;

    // A simulator that starts registers at a known value would make the check meaningless
    if (start_unknown == 0) fail("no output was unknown before the reset, so the run did not start from X");
    foreach (x_outputs[name]) begin
      fail($sformatf("%s unknown in %0d cycles after reset release, first at cycle %0d", name,
                     x_outputs[name].seen, x_outputs[name].first));
    end
    $display("outputs checked for unknown values over %0d cycles after reset release",
             cycle - ResetCycles - 1);
    if (test_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
