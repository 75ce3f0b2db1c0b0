// Unit testbench of the actuator output unit
`timescale 1ns / 1ps
`include "dor_tb_flip.svh"

module tb_actuator;

  // We take only the port types from the RTL packages and keep our own offsets, fields, reset
  // values and timing, so a wrong package constant cannot move the design and its checks together
  import dor_pkg::word_t;
  import dor_pkg::reg_req_t;
  import dor_pkg::reg_rsp_t;
  import dor_pkg::reg_src_e;
  import dor_pkg::REG_SRC_CORE;
  import dor_pkg::REG_SRC_DRAIN;
  import dor_pkg::REG_SRC_APB;
  import dor_pkg::err_event_t;

  // Builds
`ifdef DOR_BUILD_SMALL
  localparam int unsigned NumWheel = 2;
  localparam int unsigned NumMtq = 0;
`else
  localparam int unsigned NumWheel = 4;
  localparam int unsigned NumMtq = 3;
`endif
  localparam int unsigned NumMtqW = (NumMtq == 0) ? 1 : NumMtq;
  localparam int unsigned NumChannels = 8;
  localparam int unsigned MtqChannelBase = 4;
  localparam int unsigned MaxWheels = MtqChannelBase;
  localparam int unsigned MaxMtq = NumChannels - MtqChannelBase;

  // Register map
  localparam logic [3:0] BlockIndex = 4'h5;
  localparam logic [11:0] RegRelease = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegClamp = 12'h008;
  localparam logic [11:0] RegCheckErr = 12'h00C;
  localparam logic [11:0] RegBaudDiv = 12'h010;
  localparam logic [11:0] WheelBase = 12'h100;
  localparam logic [11:0] MtqBase = 12'h200;
  localparam int unsigned ChannelStride = 16;
  localparam logic [11:0] ChanCmd = 12'h0;
  localparam logic [11:0] ChanLimit = 12'h4;
  localparam logic [11:0] ChanApplied = 12'h8;
  localparam logic [11:0] ChanPwm = 12'hC;

  // Fields
  localparam int unsigned StatusSafeBit = 31;
  localparam int unsigned ClampSlewLsb = 16;
  localparam int unsigned LimitSlewLsb = 16;
  localparam int unsigned AppliedSeqLsb = 16;
  localparam int unsigned PwmDeadLsb = 16;
  localparam int unsigned DetailAppliedBit = 8;
  localparam int unsigned DetailAbandonBit = 9;
  localparam word_t ReleaseMask = 32'h0000_FFFF;
  localparam word_t StatusMask = 32'h8000_000F;
  localparam word_t ClampMask = 32'h00FF_00FF;
  localparam word_t CheckErrMask = 32'h0000_00FF;
  localparam word_t BaudDivMask = 32'h0000_0FFF;
  localparam word_t CmdMask = 32'h0000_FFFF;
  localparam word_t LimitMask = 32'hFFFF_FFFF;
  localparam word_t WheelAppliedMask = 32'h00FF_FFFF;
  localparam word_t MtqAppliedMask = 32'hFFFF_FFFF;
  localparam word_t PwmMask = 32'h00FF_FFFF;

  // Reset values
  localparam int unsigned BaudDivReset = 64;
  localparam int unsigned MagnitudeReset = 32'h7FFF;
  localparam int unsigned SlewReset = 32'hFFFF;
  localparam int unsigned PeriodReset = 6400;
  localparam int unsigned DeadTimeReset = 16;
  localparam word_t LimitReset = (SlewReset << LimitSlewLsb) | MagnitudeReset;
  localparam word_t PwmReset = (DeadTimeReset << PwmDeadLsb) | PeriodReset;

  // Wheel line and frames
  localparam logic [7:0] FrameSync = 8'hA5;
  localparam int unsigned FrameBytes = 7;
  localparam int unsigned CharBits = 10;
  localparam int unsigned MinBitTime = 8;
  localparam int unsigned GapBits = 32;

  // Torquer gates
  localparam int unsigned NumGates = 4;
  localparam int unsigned GateAHigh = 0;
  localparam int unsigned GateALow = 1;
  localparam int unsigned GateBHigh = 2;
  localparam int unsigned GateBLow = 3;

  // Widths of the stored words that the upsets aim at: two check bits under each command, and the
  // dead-time count under the gate flops of a leg
  localparam int unsigned CheckBits = 2;
  localparam int unsigned DeadTimeBits = 8;

  // Accepted windows at the pins. The idle line from the first cycle of a cut (or of safe mode)
  // to the next start bit must last 32 bit times and may run up to 2 cycles longer for the frame
  // start. A gate turns on after DEAD_TIME to DEAD_TIME + 2 cycles with its leg off.
  localparam int unsigned GapSlack = 2;
  localparam int unsigned DeadSlack = 2;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned FastDiv = MinBitTime;
  localparam int unsigned LastWheel = NumWheel - 1;
  localparam int unsigned AppliedDetail = 1 << DetailAppliedBit;
  localparam int unsigned AbandonDetail = 1 << DetailAbandonBit;

  logic clk;
  logic rst_n;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic safe_mode;
  logic [NumWheel-1:0] wheel_tx;
  logic [NumWheel-1:0] wheel_inhibit;
  logic [NumMtqW-1:0][NumGates-1:0] mtq_gate;
  err_event_t err;
  logic irq;

  int unsigned errors;
  int unsigned cycle;
  string test_name;

  dor_actuator_unit #(
      .NumWheel(NumWheel),
      .NumMtq  (NumMtq)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .safe_mode_i    (safe_mode),
      .wheel_tx_o     (wheel_tx),
      .wheel_inhibit_o(wheel_inhibit),
      .mtq_gate_o     (mtq_gate),
      .err_o          (err),
      .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #8 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $error("watchdog: test %s did not finish", test_name);
      $finish;
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  task automatic reg_access_strb(input logic write, input logic [11:0] addr, input word_t wdata,
                                 input logic [3:0] strb, input reg_src_e src, output word_t rdata,
                                 output logic rsp_err);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = {BlockIndex, addr};
    reg_req.wdata = wdata;
    reg_req.strb  = strb;
    reg_req.src   = src;
    @(negedge clk);
    reg_req.valid = 1'b0;
    if (!reg_rsp.valid) fail($sformatf("no response one cycle after request to %h", addr));
    rdata   = reg_rsp.rdata;
    rsp_err = reg_rsp.err;
  endtask

  task automatic reg_access(input logic write, input logic [11:0] addr, input word_t wdata,
                            input reg_src_e src, output word_t rdata, output logic rsp_err);
    reg_access_strb(write, addr, wdata, 4'hF, src, rdata, rsp_err);
  endtask

  task automatic wr(input logic [11:0] addr, input word_t wdata);
    word_t rdata;
    logic  rsp_err;
    reg_access(1'b1, addr, wdata, REG_SRC_DRAIN, rdata, rsp_err);
    if (rsp_err) fail($sformatf("write to %h refused", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output word_t rdata);
    logic rsp_err;
    reg_access(1'b0, addr, '0, REG_SRC_CORE, rdata, rsp_err);
    if (rsp_err) fail($sformatf("read of %h refused", addr));
  endtask

  function automatic logic [11:0] wheel_reg(int w, logic [11:0] r);
    return WheelBase + 12'(w * ChannelStride) + r;
  endfunction

  function automatic logic [11:0] mtq_reg(int m, logic [11:0] r);
    return MtqBase + 12'(m * ChannelStride) + r;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference models
  // ---------------------------------------------------------------------------

  function automatic logic [15:0] model_crc(logic [7:0] bytes[], int first, int count);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = first; i < first + count; i++) begin
      crc = crc ^ {bytes[i], 8'h00};
      for (int b = 0; b < 8; b++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // Limit rule: step to at most slew from the applied value, then clamp to +-magnitude
  function automatic int model_limit(int command, int previous, int magnitude, int slew,
                                     output bit slew_hit, output bit magnitude_hit);
    int value;
    value = command;
    if (value > previous + slew) value = previous + slew;
    if (value < previous - slew) value = previous - slew;
    slew_hit = (value != command);
    magnitude_hit = 1'b0;
    if (value > magnitude) begin
      value = magnitude;
      magnitude_hit = 1'b1;
    end
    if (value < -magnitude) begin
      value = -magnitude;
      magnitude_hit = 1'b1;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Wheel frame decoders
  // ---------------------------------------------------------------------------

  typedef struct {
    int          wheel;
    int          number;
    int          command;
    int          seq;
    bit          crc_ok;
    int unsigned start_cycle;
  } frame_t;

  frame_t frames[NumWheel][$];
  int unsigned stubs[NumWheel];
  int unsigned bit_time;

  for (genvar w = 0; w < NumWheel; w++) begin : gen_decoder
    initial begin
      logic [7:0] bytes[];
      logic [7:0] value;
      int count;
      int unsigned idle;
      int unsigned frame_start;
      bytes = new[FrameBytes];
      count = 0;
      wait (rst_n === 1'b1);
      forever begin
        // Wait for a start bit, dropping a partial frame after a long idle line
        idle = 0;
        while (wheel_tx[w] === 1'b1) begin
          @(posedge clk);
          idle++;
          if (count != 0 && idle > 12 * bit_time) begin
            stubs[w]++;
            count = 0;
          end
        end
        if (count == 0) frame_start = cycle;
        repeat (bit_time / 2) @(posedge clk);
        if (wheel_tx[w] !== 1'b0) continue;
        for (int b = 0; b < 8; b++) begin
          repeat (bit_time) @(posedge clk);
          value[b] = wheel_tx[w];
        end
        repeat (bit_time) @(posedge clk);
        if (wheel_tx[w] !== 1'b1) begin
          fail($sformatf("wheel %0d: framing error on its line", w));
        end
        if (count == 0 && value != FrameSync) continue;
        bytes[count] = value;
        count++;
        if (count == FrameBytes) begin
          frame_t frame;
          frame.wheel       = w;
          frame.number      = bytes[1];
          frame.command     = $signed({bytes[2], bytes[3]});
          frame.seq         = bytes[4];
          frame.crc_ok      = (model_crc(bytes, 1, 4) == {bytes[5], bytes[6]});
          frame.start_cycle = frame_start;
          frames[w].push_back(frame);
          count = 0;
        end
      end
    end
  end

  // Line edges, sampled at the falling clock edge so that no edge races the sample. Each entry
  // holds the cycle of the first sample at the new level.
  typedef struct {
    int unsigned cycle;
    logic        level;
  } line_edge_t;

  line_edge_t line_edges[NumWheel][$];
  logic [NumWheel-1:0] line_level = '1;

  always @(negedge clk) begin
    for (int w = 0; w < NumWheel; w++) begin
      if (wheel_tx[w] !== line_level[w]) begin
        line_edges[w].push_back('{cycle: cycle, level: wheel_tx[w]});
        line_level[w] = wheel_tx[w];
      end
    end
  end

  function automatic logic line_level_at(int w, int unsigned at);
    logic level;
    level = 1'b1;
    foreach (line_edges[w][i]) begin
      if (line_edges[w][i].cycle > at) break;
      level = line_edges[w][i].level;
    end
    return level;
  endfunction

  // First start of a low level after the given cycle, 0 if none
  function automatic int unsigned next_fall(int w, int unsigned after);
    foreach (line_edges[w][i]) begin
      if (line_edges[w][i].cycle > after && line_edges[w][i].level == 1'b0) begin
        return line_edges[w][i].cycle;
      end
    end
    return 0;
  endfunction

  function automatic bit has_edge(int w, int unsigned at, logic level);
    foreach (line_edges[w][i]) begin
      if (line_edges[w][i].cycle == at) return line_edges[w][i].level == level;
      if (line_edges[w][i].cycle > at) break;
    end
    return 1'b0;
  endfunction

  // Bit time and back-to-back characters of the first frame after the given cycle: the sync
  // byte's start bit lasts one bit time, and the start bits of the seven characters lie ten bit
  // times apart
  function automatic void check_char_timing(int w, int unsigned after, int unsigned bits);
    int unsigned start;
    start = next_fall(w, after);
    if (start == 0) begin
      fail($sformatf("wheel %0d: no start bit after cycle %0d", w, after));
      return;
    end
    if (!has_edge(w, start + bits, 1'b1)) begin
      fail($sformatf("wheel %0d: start bit at cycle %0d does not last %0d cycles", w, start, bits));
    end
    for (int k = 1; k < FrameBytes; k++) begin
      if (!has_edge(w, start + k * CharBits * bits, 1'b0)) begin
        fail($sformatf("wheel %0d: character %0d of the frame at cycle %0d does not start %0d cycles in",
                       w, k, start, k * CharBits * bits));
      end
    end
  endfunction

  // Idle line after a cut. The line is idle from cycle first_idle on, and the next start bit must
  // come at least the gap after first_idle and at most the gap and GapSlack after latest_idle
  // (the later of the cut and safe mode, where both happen).
  //
  // A start bit one cycle early still lies in that window, so a cut that names a kind must also
  // show the same cycles over the gap as the first cut of its kind. The gap counts from the cut,
  // so its length must not depend on where in a bit the cut lands.
  int gap_over[string];

  function automatic void check_gap(int w, int unsigned first_idle, int unsigned latest_idle,
                                    string what, string kind = "");
    int unsigned start;
    int unsigned gap;
    int over;
    gap = GapBits * bit_time;
    start = next_fall(w, first_idle);
    if (start == 0) begin
      fail($sformatf("wheel %0d: no start bit after the gap (%s)", w, what));
      return;
    end
    if (line_level_at(w, first_idle + 1) !== 1'b1) begin
      fail($sformatf("wheel %0d: line not idle after the cut at cycle %0d (%s)", w, first_idle, what));
    end
    if (start < first_idle + gap || start > latest_idle + gap + GapSlack) begin
      fail($sformatf("wheel %0d: start bit %0d cycles after the cut, gap %0d (%s)", w,
                     start - first_idle, gap, what));
    end
    over = int'(start - latest_idle) - int'(gap);
    if (kind != "") begin
      if (!gap_over.exists(kind)) begin
        gap_over[kind] = over;
      end else if (over != gap_over[kind]) begin
        fail($sformatf("wheel %0d: start bit %0d cycles over the gap, %0d after the first %s cut (%s)",
                       w, over, gap_over[kind], kind, what));
      end
    end
    $display("%s: wheel %0d idle %0d cycles after the cut, %0d after the later event, gap %0d",
             what, w, start - first_idle, start - latest_idle, gap);
  endfunction

  // The cycle at the given offset into bit bit_index (offset 0 is the bit's first cycle) of the
  // first frame that wheel w starts after the given cycle. Waits for that frame's start bit.
  task automatic frame_bit_cycle(int w, int unsigned after, int unsigned bit_index,
                                 int unsigned offset, output int unsigned at);
    int unsigned waited;
    waited = 0;
    while (next_fall(w, after) == 0 && waited < 70 * bit_time) begin
      @(posedge clk);
      waited++;
    end
    if (next_fall(w, after) == 0) fail($sformatf("wheel %0d: no frame after cycle %0d", w, after));
    at = next_fall(w, after) + bit_index * bit_time + offset;
  endtask

  // Offset of cycle at into its bit, in the first frame that wheel w starts after the given cycle
  function automatic int unsigned cycle_in_bit(int w, int unsigned after, int unsigned at);
    return (at - next_fall(w, after)) % bit_time;
  endfunction

  // Returns at the falling edge of the given cycle
  task automatic wait_cycle(int unsigned at);
    @(negedge clk);
    while (cycle < at) @(negedge clk);
    if (cycle != at) fail($sformatf("cycle %0d had passed when it was planned", at));
  endtask

  // Wait until every wheel has sent the given number of frames
  task automatic wait_frames(int expected[NumWheel], int unsigned timeout);
    int unsigned waited;
    bit done;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      done = 1'b1;
      for (int w = 0; w < NumWheel; w++) begin
        if (frames[w].size() < expected[w]) done = 1'b0;
      end
    end while (!done && waited < timeout);
    if (!done) fail("frames did not arrive in time");
  endtask

  task automatic wait_idle();
    word_t status;
    do begin
      rd(RegStatus, status);
    end while (status[NumWheel-1:0] != '0);
    // Let the decoders finish the last stop bit
    repeat (2 * bit_time) @(posedge clk);
  endtask

  function automatic void check_frame(int w, int command, int seq);
    frame_t frame;
    if (frames[w].size() == 0) begin
      fail($sformatf("wheel %0d: no frame", w));
      return;
    end
    frame = frames[w].pop_front();
    if (!frame.crc_ok) fail($sformatf("wheel %0d: CRC of frame is wrong", w));
    if (frame.number != w) fail($sformatf("wheel %0d: frame carries number %0d", w, frame.number));
    if (frame.command != command) begin
      fail($sformatf("wheel %0d: command %0d, expected %0d", w, frame.command, command));
    end
    if (frame.seq != (seq & 8'hFF)) begin
      fail($sformatf("wheel %0d: sequence %0d, expected %0d", w, frame.seq, seq & 8'hFF));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Gate monitors
  // ---------------------------------------------------------------------------

  int unsigned dead_time;
  int unsigned gate_dead_time[NumMtqW];
  int unsigned gate_high_cycles[NumMtqW][2];
  bit gate_seen_fault;

  // Every gate that turns on, with the cycles its leg was off before
  typedef struct {
    int unsigned cycle;
    int unsigned gate;
    int unsigned off_cycles;
  } gate_on_t;

  gate_on_t gate_ons[NumMtqW][$];

  for (genvar m = 0; m < NumMtqW; m++) begin : gen_gate_monitor
    for (genvar l = 0; l < 2; l++) begin : gen_leg
      localparam int unsigned HighBit = (l == 0) ? GateAHigh : GateBHigh;
      localparam int unsigned LowBit = (l == 0) ? GateALow : GateBLow;
      int unsigned off_cycles;
      logic high_prev;
      logic low_prev;

      always @(posedge clk) begin
        if (!rst_n) begin
          off_cycles <= 0;
          high_prev  <= 1'b0;
          low_prev   <= 1'b0;
        end else begin
          if (mtq_gate[m][HighBit] && mtq_gate[m][LowBit]) begin
            fail($sformatf("torquer %0d leg %0d: both gates on", m, l));
          end
          if ((mtq_gate[m][HighBit] && !high_prev) || (mtq_gate[m][LowBit] && !low_prev)) begin
            if (off_cycles < gate_dead_time[m]) begin
              fail($sformatf(
                   "torquer %0d leg %0d: gate on after %0d off cycles, dead time %0d",
                   m,
                   l,
                   off_cycles,
                   gate_dead_time[m]
                   ));
            end
            gate_ons[m].push_back('{
                cycle: cycle,
                gate: (mtq_gate[m][HighBit] && !high_prev) ? HighBit : LowBit,
                off_cycles: off_cycles
            });
          end
          if (safe_mode && mtq_gate[m] != '0) begin
            fail($sformatf("torquer %0d: gate on in safe mode", m));
          end
          off_cycles <= (mtq_gate[m][HighBit] || mtq_gate[m][LowBit]) ? 0 : off_cycles + 1;
          high_prev  <= mtq_gate[m][HighBit];
          low_prev   <= mtq_gate[m][LowBit];
          if (mtq_gate[m][HighBit]) gate_high_cycles[m][l]++;
        end
      end
    end
  end

  // PWM of one torquer at +0xC. The monitor takes the new dead time first, so a write while the
  // gates switch must only lower it.
  task automatic write_pwm(int m, int unsigned period, int unsigned dead);
    gate_dead_time[m] = dead;
    wr(mtq_reg(m, ChanPwm), word_t'((dead << PwmDeadLsb) | period));
  endtask

  // Safe pattern on the pins in the cycle safe mode is high
  always @(negedge clk) begin
    if (rst_n && safe_mode) begin
      if (wheel_inhibit != '1) fail("inhibit not asserted in safe mode");
      if (mtq_gate != '0) fail("gates on in safe mode");
    end
    if (rst_n && !safe_mode && wheel_inhibit != '0) fail("inhibit asserted outside safe mode");
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  int err_details[$];
  int unsigned irq_count;

  always @(posedge clk) begin
    if (rst_n && irq) irq_count++;
  end

  always @(posedge clk) begin
    if (rst_n && err.valid) err_details.push_back(int'(err.detail));
  end

  task automatic expect_errors(int expected[$]);
    repeat (4) @(posedge clk);
    if (err_details.size() != expected.size()) begin
      fail($sformatf(
           "%0d check errors, expected %0d (first detail %0d)",
           err_details.size(),
           expected.size(),
           err_details[0]
           ));
    end else begin
      foreach (expected[i]) begin
        if (err_details[i] != expected[i]) begin
          fail($sformatf(
               "check error %0d has detail %0d, expected %0d", i, err_details[i], expected[i]));
        end
      end
    end
    err_details.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  int applied_model[NumWheel];
  int seq_model[NumWheel];

  task automatic release_and_check(int commands[NumWheel], int magnitude[NumWheel],
                                   int slew[NumWheel]);
    int expected[NumWheel];
    int counts[NumWheel];
    bit slew_hit;
    bit magnitude_hit;
    word_t flags;
    logic [NumChannels-1:0] expect_slew;
    logic [NumChannels-1:0] expect_magnitude;
    int unsigned release_cycle;
    expect_slew = '0;
    expect_magnitude = '0;
    wr(RegClamp, 32'hFFFF_FFFF);
    for (int w = 0; w < NumWheel; w++) begin
      wr(wheel_reg(w, ChanLimit), {16'(slew[w]), 16'(magnitude[w])});
      wr(wheel_reg(w, ChanCmd), word_t'(commands[w]));
      expected[w] = model_limit(commands[w], applied_model[w], magnitude[w], slew[w], slew_hit,
                                magnitude_hit);
      expect_slew[w] = slew_hit;
      expect_magnitude[w] = magnitude_hit;
      counts[w] = frames[w].size() + 1;
    end
    wr(RegRelease, 32'h1);
    release_cycle = cycle;
    wait_frames(counts, 20 * 70 * bit_time);
    for (int w = 0; w < NumWheel; w++) begin
      check_char_timing(w, release_cycle, bit_time);
      check_frame(w, expected[w], seq_model[w]);
      seq_model[w]++;
      applied_model[w] = expected[w];
    end
    rd(RegClamp, flags);
    if (flags[NumChannels-1:0] != expect_magnitude) begin
      fail($sformatf(
           "magnitude clamp flags %b, expected %b", flags[NumChannels-1:0], expect_magnitude));
    end
    if (flags[ClampSlewLsb+:NumChannels] != expect_slew) begin
      fail($sformatf(
           "slew clamp flags %b, expected %b", flags[ClampSlewLsb+:NumChannels], expect_slew));
    end
    for (int w = 0; w < NumWheel; w++) begin
      word_t applied;
      rd(wheel_reg(w, ChanApplied), applied);
      if ($signed(applied[15:0]) != expected[w])
        fail($sformatf("wheel %0d applied %0d", w, $signed(applied[15:0])));
    end
    wait_idle();
  endtask

  task automatic test_limits();
    int commands[NumWheel];
    int magnitude[NumWheel];
    int slew[NumWheel];
    int rounds;
    // Directed: within limits, magnitude, slew up and down
    for (int w = 0; w < NumWheel; w++) begin
      commands[w]  = 100 * (w + 1);
      magnitude[w] = 32767;
      slew[w]      = 65535;
    end
    release_and_check(commands, magnitude, slew);
    for (int w = 0; w < NumWheel; w++) begin
      commands[w]  = (w % 2 == 0) ? 30000 : -30000;
      magnitude[w] = 20000;
      slew[w]      = (w < 2) ? 65535 : 5000;
    end
    release_and_check(commands, magnitude, slew);
    // Boundaries of both limits
    for (int k = 0; k < 4; k++) begin
      for (int w = 0; w < NumWheel; w++) begin
        magnitude[w] = 1000 + 10 * w;
        slew[w]      = 65535;
        case ((k + w) % 4)
          0: commands[w] = magnitude[w] + 1;
          1: commands[w] = -magnitude[w] - 1;
          2: commands[w] = magnitude[w];
          default: commands[w] = -magnitude[w];
        endcase
      end
      release_and_check(commands, magnitude, slew);
    end
    for (int k = 0; k < 4; k++) begin
      for (int w = 0; w < NumWheel; w++) begin
        magnitude[w] = 32767;
        slew[w]      = 100 + w;
        case ((k + w) % 4)
          0: commands[w] = applied_model[w] + slew[w] + 1;
          1: commands[w] = applied_model[w] - slew[w] - 1;
          2: commands[w] = applied_model[w] + slew[w];
          default: commands[w] = applied_model[w] - slew[w];
        endcase
      end
      release_and_check(commands, magnitude, slew);
    end
    // Random with fixed seed
    rounds = 12;
    for (int r = 0; r < rounds; r++) begin
      for (int w = 0; w < NumWheel; w++) begin
        commands[w]  = $signed(16'($urandom()));
        magnitude[w] = $urandom_range(0, 32767);
        slew[w]      = $urandom_range(0, 65535);
      end
      release_and_check(commands, magnitude, slew);
    end
    // Every release above ends with all wheels idle, one frame-done interrupt each
    if (irq_count != 10 + rounds) begin
      fail($sformatf("%0d frame-done interrupts, expected %0d", irq_count, 10 + rounds));
    end
  endtask

  // Register map at the unit's port
  task automatic expect_reg(logic [11:0] addr, word_t mask, word_t expected, string name);
    word_t value;
    rd(addr, value);
    if ((value & mask) != (expected & mask)) begin
      fail($sformatf("%s at %h reads %h, expected %h", name, addr, value & mask, expected & mask));
    end
  endtask

  task automatic check_reset_values(string when);
    $display("regs: reset values %s", when);
    expect_reg(RegRelease, ReleaseMask, 0, "RELEASE");
    expect_reg(RegStatus, StatusMask, 0, "STATUS");
    expect_reg(RegClamp, ClampMask, 0, "CLAMP");
    expect_reg(RegCheckErr, CheckErrMask, 0, "CHECK_ERR");
    expect_reg(RegBaudDiv, BaudDivMask, BaudDivReset, "BAUD_DIV");
    for (int w = 0; w < NumWheel; w++) begin
      expect_reg(wheel_reg(w, ChanCmd), CmdMask, 0, "wheel CMD");
      expect_reg(wheel_reg(w, ChanLimit), LimitMask, LimitReset, "wheel LIMIT");
      expect_reg(wheel_reg(w, ChanApplied), WheelAppliedMask, 0, "wheel APPLIED");
    end
    for (int m = 0; m < NumMtq; m++) begin
      expect_reg(mtq_reg(m, ChanCmd), CmdMask, 0, "torquer CMD");
      expect_reg(mtq_reg(m, ChanLimit), LimitMask, LimitReset, "torquer LIMIT");
      expect_reg(mtq_reg(m, ChanApplied), MtqAppliedMask, 0, "torquer APPLIED");
      expect_reg(mtq_reg(m, ChanPwm), PwmMask, PwmReset, "torquer PWM");
    end
  endtask

  // Offsets that the register tables do not list: the byte offsets inside listed registers,
  // the free words of each channel, wheels and torquers that the build does not have, and
  // offsets past the tables
  function automatic void unlisted_offsets(ref logic [11:0] offsets[$]);
    offsets = '{12'h001, 12'h002, 12'h003, 12'h006, 12'h00D, 12'h011, 12'h014, 12'h018, 12'h020,
                12'h0FC, 12'h140, 12'h1F0, 12'h2F0, 12'h300, 12'h400, 12'h800, 12'hFFC};
    for (int w = 0; w < MaxWheels; w++) begin
      if (w < NumWheel) begin
        offsets.push_back(wheel_reg(w, 12'h1));
        offsets.push_back(wheel_reg(w, 12'h6));
        offsets.push_back(wheel_reg(w, 12'hC));
        offsets.push_back(wheel_reg(w, 12'hD));
      end else begin
        offsets.push_back(wheel_reg(w, ChanCmd));
        offsets.push_back(wheel_reg(w, ChanLimit));
        offsets.push_back(wheel_reg(w, ChanApplied));
      end
    end
    for (int m = 0; m < MaxMtq; m++) begin
      if (m < NumMtq) begin
        offsets.push_back(mtq_reg(m, 12'h2));
        offsets.push_back(mtq_reg(m, 12'h9));
        offsets.push_back(mtq_reg(m, 12'hD));
        offsets.push_back(mtq_reg(m, 12'hE));
      end else begin
        offsets.push_back(mtq_reg(m, ChanCmd));
        offsets.push_back(mtq_reg(m, ChanLimit));
        offsets.push_back(mtq_reg(m, ChanApplied));
        offsets.push_back(mtq_reg(m, ChanPwm));
      end
    end
  endfunction

  task automatic release_regs(int commands[NumWheel], int unsigned bits, int seq);
    int counts[NumWheel];
    int unsigned release_cycle;
    for (int w = 0; w < NumWheel; w++) begin
      wr(wheel_reg(w, ChanCmd), word_t'(commands[w]));
      counts[w] = frames[w].size() + 1;
    end
    bit_time = bits;
    wr(RegRelease, 32'h1);
    release_cycle = cycle;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    for (int w = 0; w < NumWheel; w++) begin
      check_char_timing(w, release_cycle, bits);
      check_frame(w, commands[w], seq);
    end
  endtask

  // Reset values, unlisted offsets, field positions, read-only and write-one-to-clear registers,
  // the release count, STATUS, and BAUD_DIV below the minimum bit time
  task automatic test_regs();
    word_t value;
    word_t expect_clamp;
    logic rsp_err;
    logic [11:0] unlisted[$];
    int commands[NumWheel];
    int unsigned below_minimum[3] = '{0, 5, 7};
    int applied[NumWheel];
    int mtq_applied[$];
    int unsigned release_cycle;

    check_reset_values("after reset");

    // Unlisted offsets answer with an error to every requester and change nothing. A write goes
    // to the byte lanes of its offset, as a byte store would.
    unlisted_offsets(unlisted);
    foreach (unlisted[i]) begin
      logic [3:0] lanes;
      lanes = (unlisted[i][1:0] == 2'd0) ? 4'hF : 4'(1 << unlisted[i][1:0]);
      reg_access(1'b0, unlisted[i], '0, REG_SRC_CORE, value, rsp_err);
      if (!rsp_err) fail($sformatf("core read of unlisted offset %h answered without error", unlisted[i]));
      reg_access(1'b0, unlisted[i], '0, REG_SRC_APB, value, rsp_err);
      if (!rsp_err) fail($sformatf("host read of unlisted offset %h answered without error", unlisted[i]));
      reg_access_strb(1'b1, unlisted[i], 32'h0101_0101, lanes, REG_SRC_DRAIN, value, rsp_err);
      if (!rsp_err) fail($sformatf("write to unlisted offset %h answered without error", unlisted[i]));
    end
    $display("regs: %0d unlisted offsets", unlisted.size());
    repeat (3 * 70 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      if (frames[w].size() != 0) fail("a frame left after writes to unlisted offsets");
    end
    check_reset_values("after writes to unlisted offsets");

    // Fields of the read-write registers, with a value of its own in every channel and every
    // unlisted bit written as one
    wr(RegBaudDiv, 32'hFFFF_FFFF);
    expect_reg(RegBaudDiv, BaudDivMask, 32'hFFF, "BAUD_DIV");
    wr(RegBaudDiv, 32'hFFFF_F000 | 13);
    bit_time = 13;
    for (int w = 0; w < NumWheel; w++) begin
      wr(wheel_reg(w, ChanCmd), 32'hFFFF_0000 | (32'h8100 + w));
      wr(wheel_reg(w, ChanLimit), ((32'h4000 + 3 * w) << LimitSlewLsb) | (32'h1000 + w));
    end
    for (int m = 0; m < NumMtq; m++) begin
      wr(mtq_reg(m, ChanCmd), 32'hFFFF_0000 | (32'h7F00 + m));
      wr(mtq_reg(m, ChanLimit), ((32'h5000 + m) << LimitSlewLsb) | (32'h2000 + m));
      write_pwm(m, 900 + m, 30 + m);
    end
    expect_reg(RegBaudDiv, BaudDivMask, 13, "BAUD_DIV");
    for (int w = 0; w < NumWheel; w++) begin
      expect_reg(wheel_reg(w, ChanCmd), CmdMask, 32'h8100 + w, "wheel CMD");
      expect_reg(wheel_reg(w, ChanLimit), LimitMask,
                 ((32'h4000 + 3 * w) << LimitSlewLsb) | (32'h1000 + w), "wheel LIMIT");
    end
    for (int m = 0; m < NumMtq; m++) begin
      expect_reg(mtq_reg(m, ChanCmd), CmdMask, 32'h7F00 + m, "torquer CMD");
      expect_reg(mtq_reg(m, ChanLimit), LimitMask, ((32'h5000 + m) << LimitSlewLsb) | (32'h2000 + m),
                 "torquer LIMIT");
      expect_reg(mtq_reg(m, ChanPwm), PwmMask, ((30 + m) << PwmDeadLsb) | (900 + m), "torquer PWM");
      wr(mtq_reg(m, ChanPwm), 32'hFFFF_FFFF);
      expect_reg(mtq_reg(m, ChanPwm), PwmMask, PwmMask, "torquer PWM");
      write_pwm(m, PeriodReset, DeadTimeReset);
    end

    // Released writes to read-only registers are ignored without an error
    reg_access(1'b1, RegStatus, 32'hFFFF_FFFF, REG_SRC_DRAIN, value, rsp_err);
    if (rsp_err) fail("write to STATUS answered with an error");
    for (int w = 0; w < NumWheel; w++) begin
      reg_access(1'b1, wheel_reg(w, ChanApplied), 32'hFFFF_FFFF, REG_SRC_DRAIN, value, rsp_err);
      if (rsp_err) fail("write to a wheel's APPLIED answered with an error");
    end
    for (int m = 0; m < NumMtq; m++) begin
      reg_access(1'b1, mtq_reg(m, ChanApplied), 32'hFFFF_FFFF, REG_SRC_DRAIN, value, rsp_err);
      if (rsp_err) fail("write to a torquer's APPLIED answered with an error");
    end
    expect_reg(RegStatus, StatusMask, 0, "STATUS");
    for (int w = 0; w < NumWheel; w++) expect_reg(wheel_reg(w, ChanApplied), WheelAppliedMask, 0, "wheel APPLIED");
    for (int m = 0; m < NumMtq; m++) expect_reg(mtq_reg(m, ChanApplied), MtqAppliedMask, 0, "torquer APPLIED");
    expect_reg(RegRelease, ReleaseMask, 0, "RELEASE");

    // A release with a clamp of each kind. Wheel 0 hits its magnitude limit and wheel 1 its slew
    // limit, and in the large build torquer 1 and torquer 2 do the same.
    expect_clamp = 0;
    for (int w = 0; w < NumWheel; w++) begin
      wr(wheel_reg(w, ChanLimit), LimitReset);
      commands[w] = 7 + w;
      applied[w] = 7 + w;
    end
    wr(wheel_reg(0, ChanLimit), (SlewReset << LimitSlewLsb) | 100);
    commands[0] = 500;
    applied[0] = 100;
    expect_clamp |= 1 << 0;
    wr(wheel_reg(1, ChanLimit), (10 << LimitSlewLsb) | MagnitudeReset);
    commands[1] = -300;
    applied[1] = -10;
    expect_clamp |= 1 << (ClampSlewLsb + 1);
    for (int m = 0; m < NumMtq; m++) begin
      int duty;
      case (m)
        0: begin
          wr(mtq_reg(m, ChanLimit), LimitReset);
          duty = -102;
          mtq_applied.push_back(32'hFFFF_FF9A);
        end
        1: begin
          wr(mtq_reg(m, ChanLimit), (SlewReset << LimitSlewLsb) | 50);
          duty = 80;
          mtq_applied.push_back(32'd50);
          expect_clamp |= 1 << (MtqChannelBase + m);
        end
        default: begin
          wr(mtq_reg(m, ChanLimit), (20 << LimitSlewLsb) | MagnitudeReset);
          duty = -90;
          mtq_applied.push_back(32'hFFFF_FFEC);
          expect_clamp |= 1 << (ClampSlewLsb + MtqChannelBase + m);
        end
      endcase
      wr(mtq_reg(m, ChanCmd), word_t'(duty));
    end
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(commands[w]));
    wr(RegRelease, 32'h1);
    release_cycle = cycle;
    expect_reg(RegStatus, StatusMask, (1 << NumWheel) - 1, "STATUS while the frames go out");
    begin
      int counts[NumWheel];
      for (int w = 0; w < NumWheel; w++) counts[w] = 1;
      wait_frames(counts, 20 * 70 * bit_time);
    end
    wait_idle();
    for (int w = 0; w < NumWheel; w++) begin
      check_char_timing(w, release_cycle, 13);
      check_frame(w, applied[w], 0);
    end
    expect_reg(RegStatus, StatusMask, 0, "STATUS");
    expect_reg(RegRelease, ReleaseMask, 1, "RELEASE");
    expect_reg(RegClamp, ClampMask, expect_clamp, "CLAMP");
    for (int w = 0; w < NumWheel; w++) begin
      expect_reg(wheel_reg(w, ChanApplied), WheelAppliedMask,
                 (1 << AppliedSeqLsb) | (applied[w] & 32'hFFFF), "wheel APPLIED");
    end
    for (int m = 0; m < NumMtq; m++) begin
      expect_reg(mtq_reg(m, ChanApplied), MtqAppliedMask, mtq_applied[m], "torquer APPLIED");
    end

    // CLAMP clears only the bits written as one
    wr(RegClamp, 32'h0);
    expect_reg(RegClamp, ClampMask, expect_clamp, "CLAMP after writing zero");
    wr(RegClamp, 1 << (ClampSlewLsb + 1));
    expect_clamp &= ~(32'd1 << (ClampSlewLsb + 1));
    expect_reg(RegClamp, ClampMask, expect_clamp, "CLAMP after clearing one bit");
    wr(RegClamp, 32'hFFFF_FFFF);
    expect_reg(RegClamp, ClampMask, 0, "CLAMP after clearing every bit");

    // Frames at BAUD_DIV 13 and at values below the minimum, which act as the minimum
    for (int w = 0; w < NumWheel; w++) begin
      wr(wheel_reg(w, ChanLimit), LimitReset);
      commands[w] = -1000 - w;
    end
    release_regs(commands, 13, 1);
    foreach (below_minimum[i]) begin
      wr(RegBaudDiv, below_minimum[i]);
      expect_reg(RegBaudDiv, BaudDivMask, below_minimum[i], "BAUD_DIV");
      for (int w = 0; w < NumWheel; w++) commands[w] = 2000 * (i + 1) + w;
      release_regs(commands, MinBitTime, 2 + i);
    end
    expect_reg(RegRelease, ReleaseMask, 5, "RELEASE");

    // The safe-mode bit of STATUS
    @(negedge clk);
    safe_mode = 1'b1;
    expect_reg(RegStatus, 32'h1 << StatusSafeBit, 32'h1 << StatusSafeBit, "STATUS in safe mode");
    begin
      int counts[NumWheel];
      for (int w = 0; w < NumWheel; w++) counts[w] = 1;
      wait_frames(counts, (GapBits + 20 * 10) * bit_time);
    end
    wait_idle();
    for (int w = 0; w < NumWheel; w++) check_frame(w, 0, 5);
    @(negedge clk);
    safe_mode = 1'b0;
    expect_reg(RegStatus, StatusMask, 0, "STATUS after safe mode");
    for (int w = 0; w < NumWheel; w++) begin
      expect_reg(wheel_reg(w, ChanApplied), WheelAppliedMask, 6 << AppliedSeqLsb, "wheel APPLIED");
      if (frames[w].size() != 0) fail($sformatf("wheel %0d: more frames than releases", w));
    end
  endtask

  task automatic test_access();
    word_t rdata;
    logic  rsp_err;
    wr(wheel_reg(0, ChanCmd), 32'h0000_1234);
    // Host writes are refused and change nothing; reads pass
    reg_access(1'b1, wheel_reg(0, ChanCmd), 32'h0000_4321, REG_SRC_APB, rdata, rsp_err);
    if (!rsp_err) fail("host write to a command register was accepted");
    reg_access(1'b1, RegRelease, 32'h1, REG_SRC_APB, rdata, rsp_err);
    if (!rsp_err) fail("host write to RELEASE was accepted");
    reg_access(1'b1, wheel_reg(0, ChanLimit), 32'h0, REG_SRC_APB, rdata, rsp_err);
    if (!rsp_err) fail("host write to a limit register was accepted");
    reg_access(1'b0, wheel_reg(0, ChanCmd), '0, REG_SRC_APB, rdata, rsp_err);
    if (rsp_err || rdata[15:0] != 16'h1234) fail("host read of a staged command failed");
    reg_access(1'b0, 12'h0F0, '0, REG_SRC_CORE, rdata, rsp_err);
    if (!rsp_err) fail("read of an unmapped offset gave no error");
    rd(RegRelease, rdata);
    if (rdata != 0) fail("refused release was counted");
    repeat (3 * 70 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      if (frames[w].size() != 0) fail("a frame left without a release");
    end
  endtask

  task automatic test_queue();
    int counts[NumWheel];
    // Two releases during a frame give exactly one more frame, with the latest command
    wr(wheel_reg(0, ChanCmd), 32'd10);
    wr(RegRelease, 32'h1);
    repeat (20 * bit_time) @(posedge clk);
    wr(wheel_reg(0, ChanCmd), 32'd20);
    wr(RegRelease, 32'h1);
    wr(wheel_reg(0, ChanCmd), 32'd30);
    wr(RegRelease, 32'h1);
    for (int w = 0; w < NumWheel; w++) counts[w] = 2;
    wait_frames(counts, 10 * 70 * bit_time);
    wait_idle();
    repeat (3 * 70 * bit_time) @(posedge clk);
    check_frame(0, 10, 0);
    check_frame(0, 30, 1);
    if (frames[0].size() != 0) fail("wheel 0: more frames than releases allow");
    for (int w = 1; w < NumWheel; w++) begin
      check_frame(w, 0, 0);
      check_frame(w, 0, 1);
    end
  endtask

  // Safe mode with frames in flight, entered four times. Each entry lands in its own cycle of a
  // data bit of the third or fourth character, so a gap that goes on with the bit count of the
  // cut bit comes out short. The first entry follows reset, the others a release after leaving.
  localparam int unsigned SafeRounds = 4;

  task automatic test_safe();
    int unsigned entry_bit[SafeRounds] = '{25, 33, 24, 45};
    int unsigned entry_offset[SafeRounds] = '{BaudDivReset / 2, 0, BaudDivReset - 1,
                                              BaudDivReset / 2};
    int unsigned entry;
    int unsigned planned;
    int unsigned release_cycle;
    int unsigned inhibit_delay;
    int unsigned safe_frames_cycle;
    int counts[NumWheel];
    for (int round = 0; round < SafeRounds; round++) begin
      for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(1000 + 100 * round + w));
      for (int m = 0; m < NumMtq; m++) wr(mtq_reg(m, ChanCmd), 32'd3000);
      wr(RegRelease, 32'h1);
      release_cycle = cycle;

      // Safe mode cuts the frames in flight
      frame_bit_cycle(0, release_cycle, entry_bit[round], entry_offset[round], planned);
      wait_cycle(planned);
      safe_mode = 1'b1;
      entry = cycle;
      #1;
      if (wheel_tx != '1) fail("TX lines not idle in the cycle safe mode arrives");
      if (wheel_inhibit != '1) fail("inhibit not asserted in the cycle safe mode arrives");
      inhibit_delay = cycle - entry;
      for (int w = 0; w < NumWheel; w++) begin
        if (cycle_in_bit(w, release_cycle, entry) != entry_offset[round]) begin
          fail($sformatf("wheel %0d: safe mode in cycle %0d of a bit, planned %0d", w,
                         cycle_in_bit(w, release_cycle, entry), entry_offset[round]));
        end
      end

      // A zero frame after the gap
      for (int w = 0; w < NumWheel; w++) counts[w] = 1;
      wait_frames(counts, (GapBits + 12 * 10) * bit_time);
      safe_frames_cycle = cycle - entry;
      for (int w = 0; w < NumWheel; w++) begin
        check_gap(w, entry, entry, $sformatf("safe mode in cycle %0d of bit %0d", entry_offset[round],
                                             entry_bit[round]), "safe mode");
        check_char_timing(w, entry, BaudDivReset);
        check_frame(w, 0, 2 * round + 1);
      end
      for (int w = 0; w < NumWheel; w++) begin
        if (stubs[w] != round + 1) begin
          fail($sformatf("wheel %0d: %0d cut frames, expected %0d", w, stubs[w], round + 1));
        end
      end
      $display("safe mode: inhibit after %0d cycles, safe frames done %0d cycles after entry",
               inhibit_delay, safe_frames_cycle);

      // Releases are ignored while safe mode holds
      if (round == 0) begin
        wr(RegRelease, 32'h1);
        repeat (3 * 70 * bit_time) @(posedge clk);
        for (int w = 0; w < NumWheel; w++) begin
          if (frames[w].size() != 0) fail("a frame left on a release in safe mode");
        end
      end

      wait_idle();
      @(negedge clk);
      safe_mode = 1'b0;
      repeat (10) @(posedge clk);
      if (wheel_inhibit != '0) fail("inhibit held after safe mode ended");
    end

    // Nothing goes out when safe mode ends
    repeat (3 * 70 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      if (frames[w].size() != 0) fail($sformatf("wheel %0d: frame after safe mode ended", w));
    end
  endtask

  task automatic test_pwm();
    int duties[3] = '{400, -250, 0};
    int period = 1000;
    int periods = 6;
    if (NumMtq == 0) begin
      repeat (100) @(posedge clk);
      if (mtq_gate != '0) fail("torquer gates driven in a build without torquers");
      return;
    end
    dead_time = 20;
    for (int m = 0; m < NumMtq; m++) begin
      write_pwm(m, period, dead_time);
      wr(mtq_reg(m, ChanCmd), word_t'(duties[m%3]));
    end
    wr(RegRelease, 32'h1);
    repeat (2 * period) @(posedge clk);
    for (int m = 0; m < NumMtq; m++) gate_high_cycles[m] = '{0, 0};
    repeat (periods * period) @(posedge clk);
    for (int m = 0; m < NumMtq; m++) begin
      int duty;
      int expect_a;
      int expect_b;
      duty = duties[m%3];
      // Each period loses one dead time of high-side on-time
      expect_a = (duty > 0) ? periods * (duty - dead_time) : 0;
      expect_b = (duty < 0) ? periods * (-duty - dead_time) : 0;
      if (gate_high_cycles[m][0] > expect_a + 2 * periods || gate_high_cycles[m][0] + 2 * periods < expect_a
          || gate_high_cycles[m][1] > expect_b + 2 * periods
          || gate_high_cycles[m][1] + 2 * periods < expect_b) begin
        fail($sformatf(
             "torquer %0d: high-side cycles %0d/%0d, expected about %0d/%0d",
             m,
             gate_high_cycles[m][0],
             gate_high_cycles[m][1],
             expect_a,
             expect_b
             ));
      end
      if (duty == 0 && mtq_gate[m] != '0) fail($sformatf("torquer %0d: gates on at duty 0", m));
    end
    // Reverse every torquer in one release: the monitors check the dead time
    for (int m = 0; m < NumMtq; m++) wr(mtq_reg(m, ChanCmd), word_t'(-duties[m%3]));
    wr(RegRelease, 32'h1);
    repeat (3 * period) @(posedge clk);
    safe_mode = 1'b1;
    repeat (10) @(posedge clk);
    safe_mode = 1'b0;
    repeat (2 * period) @(posedge clk);

    // A PERIOD and DEAD_TIME of its own for each torquer, written at +0xC with every gate off
    for (int m = 0; m < NumMtq; m++) wr(mtq_reg(m, ChanCmd), 32'd0);
    wr(RegRelease, 32'h1);
    repeat (2 * period) @(posedge clk);
    if (mtq_gate != '0) fail("gates on at duty 0");
    for (int m = 0; m < NumMtq; m++) begin
      write_pwm(m, own_period(m), own_dead_time(m));
      wr(mtq_reg(m, ChanCmd), word_t'(own_duty(m)));
    end
    wr(RegRelease, 32'h1);
    repeat (2 * own_period(NumMtq - 1)) @(posedge clk);
    for (int m = 0; m < NumMtq; m++) gate_ons[m].delete();
    repeat (5 * own_period(NumMtq - 1)) @(posedge clk);
    for (int m = 0; m < NumMtq; m++) check_gate_timing(m, 5);
  endtask

  // Settings that differ between torquers, so that each one shows its own register
  function automatic int unsigned own_period(int m);
    return 700 + 150 * m;
  endfunction

  function automatic int unsigned own_dead_time(int m);
    return 10 + 7 * m;
  endfunction

  function automatic int own_duty(int m);
    return (m % 2 == 0) ? 260 + 40 * m : -260 - 40 * m;
  endfunction

  // The driven leg's high side turns on once a period, exactly PERIOD cycles apart, every gate
  // turns on after its leg was off for DEAD_TIME cycles (within DeadSlack), and the other high
  // side stays off
  function automatic void check_gate_timing(int m, int unsigned min_periods);
    int unsigned high_gate;
    int unsigned idle_gate;
    int unsigned last_on;
    int unsigned pulses;
    high_gate = (own_duty(m) > 0) ? GateAHigh : GateBHigh;
    idle_gate = (own_duty(m) > 0) ? GateBHigh : GateAHigh;
    last_on = 0;
    pulses = 0;
    foreach (gate_ons[m][i]) begin
      gate_on_t on;
      on = gate_ons[m][i];
      if (on.off_cycles < own_dead_time(m) || on.off_cycles > own_dead_time(m) + DeadSlack) begin
        fail($sformatf("torquer %0d: gate %0d on after %0d off cycles, DEAD_TIME %0d", m, on.gate,
                       on.off_cycles, own_dead_time(m)));
      end
      if (on.gate == idle_gate) fail($sformatf("torquer %0d: gate %0d on against the duty", m, on.gate));
      if (on.gate == high_gate) begin
        if (pulses > 0 && on.cycle - last_on != own_period(m)) begin
          fail($sformatf("torquer %0d: high side on %0d cycles after the last time, PERIOD %0d", m,
                         on.cycle - last_on, own_period(m)));
        end
        last_on = on.cycle;
        pulses++;
      end
    end
    if (pulses < min_periods) fail($sformatf("torquer %0d: %0d high-side pulses", m, pulses));
    $display("pwm: torquer %0d, %0d pulses, PERIOD %0d, DEAD_TIME %0d", m, pulses, own_period(m),
             own_dead_time(m));
  endfunction

  // The same bit of two copies of a triplicated register flipped at a falling edge, the only
  // upset that reaches a check. The vote takes the flipped value at once, and the next edge
  // writes it into the third copy unless the register is loaded.
  logic [255:0] two_word;
  int unsigned last_flip;

`define TB_UPSET_TWO(INST, BIT) \
    begin \
      @(negedge clk); \
      last_flip = cycle; \
      two_word = 256'(INST.copy_a_q) ^ (256'd1 << (BIT)); \
      force INST.copy_a_q = two_word; \
      force INST.copy_b_q = two_word; \
      #1; \
      release INST.copy_a_q; \
      release INST.copy_b_q; \
    end

  // Lowest bit of some fields in a copy of the transmitter's registers
  localparam int unsigned TxFrameSeqLsb = 1;
  localparam int unsigned TxSeqLsb = 10;
  localparam int unsigned TxFrameCmdLsb = 18;
  localparam int unsigned TxCrcLsb = 37;
  localparam int unsigned TxShiftLsb = 54;
  localparam int unsigned TxControlParityLsb = 64;
  localparam int unsigned TxBaudLsb = 72;

  task automatic test_check();
    int counts[NumWheel];
    int expected_err[$];
    word_t value;
    int unsigned cut;
    int unsigned release_cycle;
    // Two copies of a staged command upset alike: caught at release, the wheel gets zero
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(w == 1 ? 500 : 7));
    `TB_UPSET_TWO(dut.u_regs.gen_wheel_staged[1].u_staged, CheckBits + 3)
    wr(RegRelease, 32'h1);
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    for (int w = 0; w < NumWheel; w++) check_frame(w, (w == 1) ? 0 : 7, 0);
    expected_err = '{1};
    expect_errors(expected_err);
    rd(RegCheckErr, value);
    if (value[NumChannels-1:0] != 8'h02) fail($sformatf("CHECK_ERR %h", value));
    wr(RegCheckErr, 32'hFF);
    wr(wheel_reg(1, ChanCmd), 32'd7);

    // Two copies of the frame command of wheel 0 upset alike while its sync byte goes out: the
    // frame is cut and sent again from the applied command under the same number
    wr(wheel_reg(0, ChanCmd), 32'h0000_0102);
    wr(RegRelease, 32'h1);
    release_cycle = cycle;
    repeat (3 * bit_time) @(posedge clk);
    `TB_UPSET_TWO(dut.gen_wheel[0].u_tx.u_regs, TxFrameCmdLsb + CheckBits + 9)
    cut = next_fall(0, release_cycle) + 2 * CharBits * bit_time;
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, cut, "frame command");
    repeat (14 * bit_time) @(posedge clk);
    if (stubs[0] != 1) fail("wheel 0: frame with a flipped command was not cut");
    check_frame(0, 32'h0102, 1);
    for (int w = 1; w < NumWheel; w++) check_frame(w, 7, 1);
    expected_err = '{0};
    expect_errors(expected_err);

    // Two copies of an applied command upset alike while the wheel is idle: the command becomes
    // zero and goes out at once, and the next release starts again from zero
    `TB_UPSET_TWO(dut.gen_wheel[LastWheel].u_limit.u_applied, CheckBits)
    for (int w = 0; w < NumWheel; w++) counts[w] = (w == LastWheel) ? 1 : 0;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    repeat (14 * bit_time) @(posedge clk);
    check_frame(LastWheel, 0, 2);
    for (int w = 0; w < NumWheel; w++) begin
      if (frames[w].size() != 0) fail($sformatf("wheel %0d: frame after an applied upset", w));
    end
    expected_err = '{LastWheel + AppliedDetail};
    expect_errors(expected_err);
    rd(wheel_reg(LastWheel, ChanApplied), value);
    if (value[15:0] != 0) fail($sformatf("applied command %0d after its upset", value[15:0]));
    wr(wheel_reg(LastWheel, ChanLimit), {16'd50, 16'h7FFF});
    wr(wheel_reg(LastWheel, ChanCmd), 32'd900);
    wr(RegRelease, 32'h1);
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    check_frame(0, 32'h0102, 2);
    for (int w = 1; w < NumWheel; w++) check_frame(w, (w == LastWheel) ? 50 : 7, (w == LastWheel) ? 3 : 2);
    expect_errors('{});
    wr(RegCheckErr, 32'hFF);

    // Two copies of a held torquer duty upset alike: gates off for the period
`ifndef DOR_BUILD_SMALL
    begin
      dead_time = 4;
      write_pwm(0, 500, dead_time);
      wr(mtq_reg(0, ChanCmd), 32'd300);
      wr(RegRelease, 32'h1);
      repeat (1100) @(posedge clk);
      wait (dut.gen_mtq[0].u_pwm.period_q.count == 16'd10);
      `TB_UPSET_TWO(dut.gen_mtq[0].u_pwm.u_duty, CheckBits + 2)
      repeat (3) @(posedge clk);
      if (mtq_gate[0] != '0) fail("torquer 0: gates off after a duty check error");
      wait (dut.gen_mtq[0].u_pwm.period_q.count == 16'd0);
      wait (dut.gen_mtq[0].u_pwm.period_q.count == 16'd100);
      if (mtq_gate[0] == '0) fail("torquer 0: gates not back in the next period");
      wait_idle();
      expected_err = '{MtqChannelBase};
      expect_errors(expected_err);

      // Two copies of the applied duty upset alike: zero from the next period until the next
      // release
      wait (dut.gen_mtq[0].u_pwm.period_q.count == 16'd10);
      `TB_UPSET_TWO(dut.gen_mtq[0].u_limit.u_applied, CheckBits + 9)
      expected_err = '{MtqChannelBase + AppliedDetail};
      expect_errors(expected_err);
      repeat (2 * 500) @(posedge clk);
      gate_high_cycles[0] = '{0, 0};
      repeat (2 * 500) @(posedge clk);
      if (gate_high_cycles[0][0] != 0 || mtq_gate[0] != '0) begin
        fail("torquer 0: gates on after its applied duty was zeroed");
      end
      rd(mtq_reg(0, ChanApplied), value);
      if (value[15:0] != 0) fail($sformatf("applied duty %0d after its upset", value[15:0]));
      wr(RegRelease, 32'h1);
      repeat (2 * 500) @(posedge clk);
      gate_high_cycles[0] = '{0, 0};
      repeat (2 * 500) @(posedge clk);
      if (gate_high_cycles[0][0] < 2 * (300 - 4 - 2)) begin
        fail($sformatf("torquer 0: %0d high-side cycles after the release", gate_high_cycles[0][0]));
      end
      wait_idle();
      for (int w = 0; w < NumWheel; w++) frames[w].delete();
      expect_errors('{});
    end
`endif

    // A bad staged command is reported once, and again only after software has written it
    wait_idle();
    for (int w = 0; w < NumWheel; w++) frames[w].delete();
    wr(wheel_reg(0, ChanCmd), 32'd11);
    for (int round = 0; round < 2; round++) begin
      `TB_UPSET_TWO(dut.u_regs.gen_wheel_staged[0].u_staged, CheckBits + 5)
      wr(RegRelease, 32'h1);
      wait_idle();
      wr(RegRelease, 32'h1);
      wait_idle();
      expect_errors('{0});
      wr(wheel_reg(0, ChanCmd), 32'd11);
    end
    repeat (14 * bit_time) @(posedge clk);
    if (frames[0].size() != 4) fail($sformatf("wheel 0: %0d frames, expected 4", frames[0].size()));
    foreach (frames[0][i]) begin
      if (frames[0][i].command != 0) fail("wheel 0: a bad staged command was not sent as zero");
    end
  endtask

  // One bit of a transmitter register of wheel 0 flipped in two copies between two clock edges
  task automatic upset_wheel0(string flop, int unsigned bit_index);
    @(negedge clk);
    upset_wheel0_now(flop, bit_index);
  endtask

  function automatic int unsigned tx_field_lsb(string flop);
    case (flop)
      "shift": return TxShiftLsb;
      "crc": return TxCrcLsb;
      "baud": return TxBaudLsb;
      "frame_seq": return TxFrameSeqLsb;
      "seq": return TxSeqLsb;
      "control_parity": return TxControlParityLsb;
      default: return 0;
    endcase
  endfunction

  task automatic upset_wheel0_now(string flop, int unsigned bit_index);
    last_flip = cycle;
    case (flop)
      "shift", "crc", "baud", "frame_seq", "seq", "control_parity": begin
        two_word = 256'(dut.gen_wheel[0].u_tx.u_regs.copy_a_q) ^
            (256'd1 << (tx_field_lsb(flop) + bit_index));
        force dut.gen_wheel[0].u_tx.u_regs.copy_a_q = two_word;
        force dut.gen_wheel[0].u_tx.u_regs.copy_b_q = two_word;
        #1;
        release dut.gen_wheel[0].u_tx.u_regs.copy_a_q;
        release dut.gen_wheel[0].u_tx.u_regs.copy_b_q;
      end
      "applied": begin
        two_word = 256'(dut.gen_wheel[0].u_limit.u_applied.copy_a_q) ^ (256'd1 << (CheckBits + bit_index));
        force dut.gen_wheel[0].u_limit.u_applied.copy_a_q = two_word;
        force dut.gen_wheel[0].u_limit.u_applied.copy_b_q = two_word;
        #1;
        release dut.gen_wheel[0].u_limit.u_applied.copy_a_q;
        release dut.gen_wheel[0].u_limit.u_applied.copy_b_q;
      end
      "queue": begin
        two_word = 256'(dut.gen_wheel[0].u_tx.u_queue.copy_b_q) ^ (256'd1 << bit_index);
        force dut.gen_wheel[0].u_tx.u_queue.copy_b_q = two_word;
        #1 release dut.gen_wheel[0].u_tx.u_queue.copy_b_q;
      end
      default: fail($sformatf("no flop %s to flip", flop));
    endcase
  endtask

  // Upsets of the transmitter's own state: the frame in flight is cut, reported and sent again
  // after the idle gap, nothing wrong reaches the wheel, and a queued frame replaces the resend
  task automatic test_upset();
    string in_frame[4] = '{"shift", "crc", "baud", "frame_seq"};
    int unsigned bits[4] = '{6, 11, 10, 2};
    // The frame's sequence number is tested only as its byte enters the shift register, so that
    // frame is cut at the start of byte 4. The other checks act in the cycle after the flip.
    int unsigned cut_byte[4] = '{0, 0, 0, 4};
    // Gap lengths compared across the cuts of a kind. A byte-load cut always lands at a bit's
    // first cycle, so it has no kind.
    string gap_kind[4] = '{"shift register", "CRC", "frame state", ""};
    int unsigned cut;
    int unsigned planned;
    int unsigned release_cycle;
    int counts[NumWheel];
    int expected_err[$];
    int unsigned flip_cycle;
    frame_t queued;
    expected_err = '{0};

    // A flip in the frame in flight, during the command's high byte
    foreach (in_frame[k]) begin
      for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(100 * (k + 1) + w));
      wr(RegRelease, 32'h1);
      release_cycle = cycle;
      repeat (25 * bit_time) @(posedge clk);
      flip_cycle = cycle;
      upset_wheel0(in_frame[k], bits[k]);
      cut = (cut_byte[k] == 0) ? last_flip + 1
          : next_fall(0, release_cycle) + cut_byte[k] * CharBits * bit_time;
      for (int w = 0; w < NumWheel; w++) counts[w] = 1;
      wait_frames(counts, 30 * 70 * bit_time);
      wait_idle();
      check_gap(0, cut, cut, {in_frame[k], " upset"}, gap_kind[k]);
      repeat (14 * bit_time) @(posedge clk);
      if (stubs[0] != k + 1) fail($sformatf("wheel 0: frame not cut after a %s upset", in_frame[k]));
      if (frames[0].size() != 0 && frames[0][0].start_cycle < flip_cycle + GapBits * bit_time)
      begin
        fail($sformatf("wheel 0: resend %0d cycles after the cut, gap %0d",
                       frames[0][0].start_cycle - flip_cycle, GapBits * bit_time));
      end
      for (int w = 0; w < NumWheel; w++) check_frame(w, 100 * (k + 1) + w, k);
      expect_errors(expected_err);
    end

    // One copy of each queue flag upset while idle sends nothing and raises nothing
    for (int b = 0; b < 4; b++) begin
      upset_wheel0("queue", b);
      repeat (3 * 70 * bit_time) @(posedge clk);
      if (frames[0].size() != 0) fail($sformatf("wheel 0: frame sent by a queue copy upset, bit %0d", b));
      expect_errors('{});
    end

    // An upset sequence number is reported, and the count goes on from it
    upset_wheel0("seq", 4);
    expect_errors(expected_err);
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(-7 - w));
    wr(RegRelease, 32'h1);
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    check_frame(0, -7, 4 ^ 16);
    for (int w = 1; w < NumWheel; w++) check_frame(w, -7 - w, 4);

    // A release queued behind a cut frame goes out whole after the gap
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(900 + w));
    wr(RegRelease, 32'h1);
    repeat (5 * bit_time) @(posedge clk);
    wr(RegRelease, 32'h1);
    repeat (20 * bit_time) @(posedge clk);
    upset_wheel0("shift", 3);
    flip_cycle = cycle;
    cut = last_flip + 1;
    for (int w = 0; w < NumWheel; w++) counts[w] = (w == 0) ? 1 : 2;
    wait_frames(counts, 30 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, cut, "queued frame");
    queued = frames[0][0];
    if (queued.start_cycle < flip_cycle + GapBits * bit_time) begin
      fail($sformatf("wheel 0: queued frame started %0d cycles after the cut, gap %0d",
                     queued.start_cycle - flip_cycle, GapBits * bit_time));
    end
    check_frame(0, 900, (4 ^ 16) + 2);
    for (int w = 1; w < NumWheel; w++) begin
      check_frame(w, 900 + w, 5);
      check_frame(w, 900 + w, 6);
    end
    if (stubs[0] != $size(in_frame) + 1) fail("wheel 0: the frame before the queued one was not cut");
    expect_errors(expected_err);

    // The first three flips again, one cycle earlier than the middle of bit 25, so that the line
    // goes idle halfway into that bit and not at its start
    for (int k = 0; k < 3; k++) begin
      for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(1100 + 100 * k + w));
      wr(RegRelease, 32'h1);
      release_cycle = cycle;
      frame_bit_cycle(0, release_cycle, 25, bit_time / 2 - 1, planned);
      wait_cycle(planned);
      upset_wheel0_now(in_frame[k], bits[k]);
      cut = last_flip + 1;
      if (cycle_in_bit(0, release_cycle, cut) != bit_time / 2) begin
        fail($sformatf("wheel 0: %s cut in cycle %0d of a bit, planned %0d", in_frame[k],
                       cycle_in_bit(0, release_cycle, cut), bit_time / 2));
      end
      for (int w = 0; w < NumWheel; w++) counts[w] = 1;
      wait_frames(counts, 30 * 70 * bit_time);
      wait_idle();
      check_gap(0, cut, cut, $sformatf("%s upset, cut in cycle %0d of bit 25", in_frame[k],
                                       bit_time / 2), gap_kind[k]);
      repeat (14 * bit_time) @(posedge clk);
      if (stubs[0] != $size(in_frame) + 2 + k) begin
        fail($sformatf("wheel 0: frame not cut after a %s upset in the middle of a bit", in_frame[k]));
      end
      check_frame(0, 1100 + 100 * k, (4 ^ 16) + 3 + k);
      for (int w = 1; w < NumWheel; w++) check_frame(w, 1100 + 100 * k + w, 7 + k);
      expect_errors(expected_err);
    end
  endtask

  // One copy of a triplicated register flipped between two edges. The voted value must not
  // move, and after the next edge the copy must hold the voted value again.
  logic [63:0] copy_word;
  logic [63:0] voted_word;
  logic [255:0] tmr_word;
  logic [255:0] tmr_voted;
  int unsigned copy_upsets;

  // A frame takes 70 bit times of 8 cycles, so these upsets span most of it
  localparam int unsigned TxCopyUpsets = 16;
  localparam int unsigned TxCopySpacing = 30;

`define TB_UPSET_COPY(REG, COPY, BIT, NAME) \
  begin \
    @(negedge clk); \
    voted_word = 64'(REG.q_o); \
    copy_word  = 64'(REG.COPY) ^ (64'd1 << (BIT)); \
    force REG.COPY = copy_word; \
    #1 release REG.COPY; \
    if (64'(REG.q_o) != voted_word) fail({NAME, ": voted value moved by one copy"}); \
    @(posedge clk); \
    #1; \
    if (REG.COPY != REG.q_o) fail({NAME, ": upset copy not rewritten"}); \
    copy_upsets++; \
  end

  // Upsets of one copy of every triplicated group while frames and periods run: frames,
  // gate timing and flags must be those of a run without upsets
  task automatic test_tmr();
    int commands[NumWheel];
    int counts[NumWheel];
    int expected[NumWheel];
    int period = 1000;
    int duty = 400;
    int periods = 12;
    int unsigned window_start;
    bit slew_hit;
    bit magnitude_hit;
    word_t value;
    copy_upsets = 0;
    dead_time = 20;
    for (int w = 0; w < NumWheel; w++) begin
      wr(wheel_reg(w, ChanLimit), {16'hFFFF, 16'(1000 + w)});
      commands[w] = 2000 - 3000 * (w % 2);
      expected[w] = model_limit(commands[w], 0, 1000 + w, 32'hFFFF, slew_hit, magnitude_hit);
      wr(wheel_reg(w, ChanCmd), word_t'(commands[w]));
    end
    for (int m = 0; m < NumMtq; m++) begin
      wr(mtq_reg(m, ChanLimit), {16'hFFFF, 16'd2000});
      write_pwm(m, period, dead_time);
      wr(mtq_reg(m, ChanCmd), word_t'(duty));
    end
    wr(RegRelease, 32'h1);
    repeat (2 * period) @(posedge clk);
    for (int m = 0; m < NumMtq; m++) gate_high_cycles[m] = '{0, 0};
    window_start = cycle;

    // Settings, flags and the release pulse
    `TB_UPSET_COPY(dut.u_regs.u_baud_div, copy_b_q, 1, "BAUD_DIV")
    `TB_UPSET_COPY(dut.u_regs.gen_wheel_limit[0].u_limit, copy_a_q, 5, "wheel 0 LIMIT")
    `TB_UPSET_COPY(dut.u_regs.gen_wheel_limit[LastWheel].u_limit, copy_c_q, 20, "last wheel LIMIT")
    `TB_UPSET_COPY(dut.u_regs.u_check_err, copy_b_q, 0, "CHECK_ERR")
    `TB_UPSET_COPY(dut.u_release, copy_a_q, 0, "release pulse")
`ifndef DOR_BUILD_SMALL
    `TB_UPSET_COPY(dut.u_regs.gen_mtq_settings[0].u_limit, copy_c_q, 3, "torquer 0 LIMIT")
    `TB_UPSET_COPY(dut.u_regs.gen_mtq_settings[0].u_pwm_cfg, copy_a_q, 4, "torquer 0 PWM")
    `TB_UPSET_COPY(dut.u_regs.gen_mtq_settings[NumMtq-1].u_pwm_cfg, copy_b_q, 18, "last torquer PWM")

    // Period counter and gates, during the on-time and after it
    wait (dut.gen_mtq[0].u_pwm.period_q.count == 16'd100);
    `TB_UPSET_COPY(dut.gen_mtq[0].u_pwm.u_period, copy_b_q, 9, "period counter")
    `TB_UPSET_COPY(dut.gen_mtq[0].u_pwm.gen_leg[0].u_leg, copy_c_q, DeadTimeBits + 1, "leg A high gate")
    `TB_UPSET_COPY(dut.gen_mtq[0].u_pwm.gen_leg[1].u_leg, copy_a_q, DeadTimeBits, "leg B low gate")
    wait (dut.gen_mtq[0].u_pwm.period_q.count == 16'd600);
    `TB_UPSET_COPY(dut.gen_mtq[0].u_pwm.gen_leg[0].u_leg, copy_b_q, 2, "leg A dead-time count")
    `TB_UPSET_COPY(dut.gen_mtq[0].u_pwm.gen_leg[0].u_leg, copy_a_q, DeadTimeBits, "leg A low gate")
`endif

    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    repeat (3 * 70 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      check_frame(w, expected[w], 0);
      if (frames[w].size() != 0) fail($sformatf("wheel %0d: frame sent by a copy upset", w));
    end
    if (cycle > window_start + periods * period) fail("gate window too short for the test");
    while (cycle < window_start + periods * period) @(posedge clk);
    for (int m = 0; m < NumMtq; m++) begin
      if (gate_high_cycles[m][0] > periods * (duty - dead_time) + 2 * periods
          || gate_high_cycles[m][0] + 2 * periods < periods * (duty - dead_time)
          || gate_high_cycles[m][1] != 0) begin
        fail($sformatf("torquer %0d: high-side cycles %0d/%0d, expected about %0d/0", m,
                       gate_high_cycles[m][0], gate_high_cycles[m][1],
                       periods * (duty - dead_time)));
      end
    end

    // Staged and applied commands, held duties and the transmitter registers while a second
    // frame goes out: one copy of each, then random bits of the transmitter copies
    for (int w = 0; w < NumWheel; w++) begin
      commands[w] = 300 - 200 * w;
      wr(wheel_reg(w, ChanCmd), word_t'(commands[w]));
      expected[w] = model_limit(commands[w], expected[w], 1000 + w, 32'hFFFF, slew_hit,
                                magnitude_hit);
    end
    `TB_UPSET_COPY(dut.u_regs.gen_wheel_staged[0].u_staged, copy_b_q, CheckBits + 7,
                   "wheel 0 staged command")
    `TB_UPSET_COPY(dut.u_regs.gen_wheel_staged[LastWheel].u_staged, copy_c_q, 0,
                   "last wheel staged check bit")
    wr(RegRelease, 32'h1);
    `TB_UPSET_COPY(dut.gen_wheel[0].u_limit.u_applied, copy_c_q, CheckBits + 10, "wheel 0 applied command")
    `TB_UPSET_COPY(dut.gen_wheel[LastWheel].u_limit.u_applied, copy_a_q, 1,
                   "last wheel applied check bit")
`ifndef DOR_BUILD_SMALL
    `TB_UPSET_COPY(dut.u_regs.gen_mtq_staged[0].u_staged, copy_a_q, CheckBits + 3, "torquer 0 staged duty")
    `TB_UPSET_COPY(dut.gen_mtq[0].u_limit.u_applied, copy_b_q, CheckBits + 8, "torquer 0 applied duty")
    `TB_UPSET_COPY(dut.gen_mtq[NumMtq-1].u_pwm.u_duty, copy_c_q, CheckBits + 2, "last torquer held duty")
`endif
    for (int k = 0; k < TxCopyUpsets; k++) begin
      repeat (TxCopySpacing) @(negedge clk);
      `DOR_TB_UPSET_VOTED(dut.gen_wheel[0].u_tx.u_regs, k % 3, tmr_word, tmr_voted,
                          "wheel 0 transmitter registers")
      `DOR_TB_UPSET_VOTED(dut.gen_wheel[LastWheel].u_tx.u_regs, (k + 1) % 3, tmr_word, tmr_voted,
                          "last transmitter registers")
      copy_upsets += 2;
    end
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    repeat (3 * 70 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      check_frame(w, expected[w], 1);
      if (frames[w].size() != 0) fail($sformatf("wheel %0d: frame sent by a copy upset", w));
    end
    expect_errors('{});

    rd(RegCheckErr, value);
    if (value != 0) fail($sformatf("CHECK_ERR %h after copy upsets", value));
    rd(RegBaudDiv, value);
    if (value != FastDiv) fail($sformatf("BAUD_DIV %0d after a copy upset", value));
    $display("tmr: %0d copies upset", copy_upsets);
  endtask

  // Upsets of the triplicated report flags, one copy every few cycles. Slots: limiter flags of
  // the first and last wheel, the unit's report queue, the transmitter reports of the first and
  // last wheel, CLAMP, and in the large build the first torquer's limiter flags and PWM check.
  localparam int unsigned ReportSlots = (NumMtq > 0) ? 8 : 6;
  localparam int unsigned ReportSpacing = 7;

  bit           report_active;
  int unsigned  report_upsets;
  logic [255:0] report_word;
  logic [255:0] report_voted;

`define TB_REPORT_UPSET(INST, WHAT) \
      `DOR_TB_UPSET_VOTED(INST, (report_upsets / ReportSlots) % 3, report_word, report_voted, WHAT)

  always @(negedge clk) begin
    if (report_active) begin
      case (report_upsets % ReportSlots)
        0: `TB_REPORT_UPSET(dut.gen_wheel[0].u_limit.u_flags, "wheel 0 limiter flags")
        1: `TB_REPORT_UPSET(dut.gen_wheel[LastWheel].u_limit.u_flags, "last wheel limiter flags")
        2: `TB_REPORT_UPSET(dut.u_report, "report queue")
        3: `TB_REPORT_UPSET(dut.gen_wheel[0].u_tx.u_report, "wheel 0 transmitter report")
        4: `TB_REPORT_UPSET(dut.gen_wheel[LastWheel].u_tx.u_report, "last transmitter report")
        5: `TB_REPORT_UPSET(dut.u_regs.u_clamp, "CLAMP")
`ifndef DOR_BUILD_SMALL
        6: `TB_REPORT_UPSET(dut.gen_mtq[0].u_limit.u_flags, "torquer 0 limiter flags")
        7: `TB_REPORT_UPSET(dut.gen_mtq[0].u_pwm.u_check_err, "torquer 0 PWM check")
`endif
        default: ;
      endcase
      report_upsets++;
      repeat (ReportSpacing - 1) @(negedge clk);
    end
  end

`undef TB_REPORT_UPSET

  // The limiter test with report flags upset throughout: the same frames, clamp flags and
  // interrupts, and no check error
  task automatic test_report_upset();
    word_t value;
    report_upsets = 0;
    report_active = 1'b1;
    test_limits();
    report_active = 1'b0;
    repeat (2 * ReportSpacing) @(posedge clk);
    if (report_upsets < 3 * ReportSlots) fail($sformatf("only %0d upsets", report_upsets));
    rd(RegCheckErr, value);
    if (value != 0) fail($sformatf("CHECK_ERR %h after report upsets", value));
    $display("report_upset: %0d copies upset", report_upsets);
  endtask

  // Resends of wheel 0: a second cut in a row is given up, a release or safe mode during the
  // gap replaces the resend, and an applied command that fails its check goes out as zero
  task automatic test_resend();
    int counts[NumWheel];
    int unsigned cut;
    int unsigned entry;
    int unsigned release_cycle;
    int unsigned planned;

    // Resend cut as well: given up, and the next release goes out as usual
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(300 + w));
    wr(RegRelease, 32'h1);
    repeat (25 * bit_time) @(posedge clk);
    upset_wheel0("shift", 4);
    cut = last_flip + 1;
    wait (dut.gen_wheel[0].u_tx.resent_q);
    repeat (25 * bit_time) @(posedge clk);
    upset_wheel0("shift", 4);
    for (int w = 0; w < NumWheel; w++) counts[w] = (w == 0) ? 0 : 1;
    wait_frames(counts, 30 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, cut, "resend");
    repeat (3 * 70 * bit_time) @(posedge clk);
    if (frames[0].size() != 0) fail("wheel 0: a frame after two cuts in a row");
    if (stubs[0] != 2) fail($sformatf("wheel 0: %0d cut frames, expected 2", stubs[0]));
    for (int w = 1; w < NumWheel; w++) check_frame(w, 300 + w, 0);
    expect_errors('{0, AbandonDetail});
    wr(RegRelease, 32'h1);
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 20 * 70 * bit_time);
    wait_idle();
    for (int w = 0; w < NumWheel; w++) check_frame(w, 300 + w, 1);

    // A release during the gap wins over the resend
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(400 + w));
    wr(RegRelease, 32'h1);
    repeat (25 * bit_time) @(posedge clk);
    upset_wheel0("shift", 4);
    cut = last_flip + 1;
    repeat (5 * bit_time) @(posedge clk);
    wr(wheel_reg(0, ChanCmd), 32'd450);
    wr(RegRelease, 32'h1);
    for (int w = 0; w < NumWheel; w++) counts[w] = (w == 0) ? 1 : 2;
    wait_frames(counts, 30 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, cut, "release in the gap");
    repeat (3 * 70 * bit_time) @(posedge clk);
    check_frame(0, 450, 3);
    if (frames[0].size() != 0) fail("wheel 0: resend sent beside the newer release");
    for (int w = 1; w < NumWheel; w++) begin
      check_frame(w, 400 + w, 2);
      check_frame(w, 400 + w, 3);
    end
    expect_errors('{0});

    // Safe mode during the gap drops the resend, and nothing follows when it ends
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(500 + w));
    wr(RegRelease, 32'h1);
    repeat (25 * bit_time) @(posedge clk);
    upset_wheel0("shift", 4);
    cut = last_flip + 1;
    repeat (5 * bit_time) @(posedge clk);
    @(negedge clk);
    safe_mode = 1'b1;
    entry = cycle;
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 30 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, entry, "safe mode in the gap");
    for (int w = 1; w < NumWheel; w++) check_gap(w, entry, entry, "safe mode", "safe mode");
    for (int w = 0; w < NumWheel; w++) check_frame(w, 0, 5);
    @(negedge clk);
    safe_mode = 1'b0;
    repeat (3 * 70 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      if (frames[w].size() != 0) fail($sformatf("wheel %0d: frame after safe mode ended", w));
    end
    expect_errors('{0});

    // An applied command that fails its check during the gap goes out as zero
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(600 + w));
    wr(RegRelease, 32'h1);
    repeat (25 * bit_time) @(posedge clk);
    upset_wheel0("shift", 4);
    cut = last_flip + 1;
    repeat (5 * bit_time) @(posedge clk);
    upset_wheel0("applied", 3);
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 30 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, cut, "applied check in the gap");
    repeat (3 * 70 * bit_time) @(posedge clk);
    check_frame(0, 0, 7);
    for (int w = 1; w < NumWheel; w++) check_frame(w, 600 + w, 6);
    expect_errors('{0, AppliedDetail});

    // A failed check in the cycle a frame was to start keeps that frame queued for the gap's end
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(700 + w));
    wr(RegRelease, 32'h1);
    if (!dut.release_q) fail("the frame start cycle was missed");
    upset_wheel0_now("control_parity", 0);
    cut = last_flip + 1;
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 30 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, cut, "check at the frame start");
    repeat (3 * 70 * bit_time) @(posedge clk);
    check_frame(0, 700, 8);
    for (int w = 1; w < NumWheel; w++) check_frame(w, 700 + w, 7);
    expect_errors('{0});

    // Safe mode in the gap again, with the cut in cycle bit_time / 2 of bit 25 and safe mode in
    // cycle bit_time - 2 of bit 31, where the other wheels send a data bit
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(800 + w));
    wr(RegRelease, 32'h1);
    release_cycle = cycle;
    frame_bit_cycle(0, release_cycle, 25, bit_time / 2 - 1, planned);
    wait_cycle(planned);
    upset_wheel0_now("shift", 4);
    cut = last_flip + 1;
    frame_bit_cycle(0, release_cycle, 31, bit_time - 2, planned);
    wait_cycle(planned);
    safe_mode = 1'b1;
    entry = cycle;
    if (cycle_in_bit(0, release_cycle, cut) != bit_time / 2) fail("wheel 0: cut not in the middle of a bit");
    for (int w = 1; w < NumWheel; w++) begin
      if (cycle_in_bit(w, release_cycle, entry) != bit_time - 2) begin
        fail($sformatf("wheel %0d: safe mode in cycle %0d of a bit, planned %0d", w,
                       cycle_in_bit(w, release_cycle, entry), bit_time - 2));
      end
    end
    for (int w = 0; w < NumWheel; w++) counts[w] = 1;
    wait_frames(counts, 30 * 70 * bit_time);
    wait_idle();
    check_gap(0, cut, entry, "safe mode in the gap of a cut in the middle of a bit");
    for (int w = 1; w < NumWheel; w++) begin
      check_gap(w, entry, entry, $sformatf("safe mode in cycle %0d of bit 31", bit_time - 2),
                "safe mode");
    end
    check_frame(0, 0, 10);
    for (int w = 1; w < NumWheel; w++) check_frame(w, 0, 9);
    @(negedge clk);
    safe_mode = 1'b0;
    repeat (3 * 70 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      if (frames[w].size() != 0) fail($sformatf("wheel %0d: frame after safe mode ended", w));
    end
    expect_errors('{0});
  endtask

  // Power-on reset in the middle of a frame, and an access in its first cycle
  task automatic test_reset();
    word_t value;
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(77));
    wr(RegRelease, 32'h1);
    repeat (25 * bit_time) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (wheel_tx != '1) fail("TX lines not idle during reset");
    if (mtq_gate != '0) fail("gates on during reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = {BlockIndex, RegBaudDiv};
    reg_req.strb = 4'hF;
    reg_req.src = REG_SRC_APB;
    @(negedge clk);
    reg_req.valid = 1'b0;
    if (!reg_rsp.valid || reg_rsp.err || reg_rsp.rdata != BaudDivReset) begin
      fail($sformatf(
           "first access after reset: valid %0d err %0d data %h",
           reg_rsp.valid,
           reg_rsp.err,
           reg_rsp.rdata
           ));
    end
    rd(wheel_reg(0, ChanApplied), value);
    if (value != 0) fail("applied command survived reset");
    rd(wheel_reg(0, ChanLimit), value);
    if (value != LimitReset) fail("limit reset value wrong");
    bit_time = BaudDivReset;
    repeat (20 * bit_time) @(posedge clk);
    for (int w = 0; w < NumWheel; w++) begin
      if (stubs[w] != 1) fail($sformatf("wheel %0d: cut frame count %0d", w, stubs[w]));
      if (frames[w].size() != 0) fail("a frame completed across reset");
    end
    // Normal traffic resumes with sequence numbers from zero
    for (int w = 0; w < NumWheel; w++) wr(wheel_reg(w, ChanCmd), word_t'(5));
    wr(RegRelease, 32'h1);
    begin
      int counts[NumWheel];
      for (int w = 0; w < NumWheel; w++) counts[w] = 1;
      wait_frames(counts, 12 * 70 * bit_time);
    end
    for (int w = 0; w < NumWheel; w++) check_frame(w, 5, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    errors    = 0;
    cycle     = 0;
    irq_count = 0;
    safe_mode = 1'b0;
    reg_req   = '0;
    dead_time = DeadTimeReset;
    foreach (gate_dead_time[m]) gate_dead_time[m] = DeadTimeReset;
    bit_time  = BaudDivReset;
    for (int w = 0; w < NumWheel; w++) begin
      applied_model[w] = 0;
      seq_model[w]     = 0;
      stubs[w]         = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "limits";
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Access in the first cycle after reset
    if (!(test_name inside {"safe", "regs"})) begin
      wr(RegBaudDiv, FastDiv);
      bit_time = FastDiv;
    end

    case (test_name)
      "limits": test_limits();
      "access": test_access();
      "queue":  test_queue();
      "safe":   test_safe();
      "pwm":    test_pwm();
      "check":  test_check();
      "reset":  test_reset();
      "upset":  test_upset();
      "tmr":    test_tmr();
      "resend": test_resend();
      "report_upset": test_report_upset();
      "regs":   test_regs();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    if (err_details.size() != 0 && !(test_name inside {"check", "upset", "resend"})) begin
      fail("unexpected check errors");
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
