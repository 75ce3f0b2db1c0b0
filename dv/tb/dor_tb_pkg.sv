// Testbench constants and helpers shared by the device models and the top testbench
package dor_tb_pkg;

  // Program result mailbox on the AHB device region
  localparam logic [31:0] MailboxAddr = 32'h8000_0000;
  localparam logic [31:0] MailboxPass = 32'h0000_0001;

  // A read-only device whose reads pop an incrementing value, to exercise replay
  localparam logic [31:0] FifoDevAddr = 32'h8000_0100;

  // Words on the AHB device region that test programs use to report figures
  localparam logic [31:0] ReportAddr = 32'h8000_0010;
  localparam logic [31:0] MarkerAddr = 32'h8000_0040;

  // Register blocks as the host sees them
  localparam logic [31:0] SysBase = 32'h2000_0000;
  localparam logic [31:0] SafetyBase = 32'h2000_1000;
  localparam logic [31:0] VicBase = 32'h2000_2000;
  localparam logic [31:0] TimerBase = 32'h2000_3000;
  localparam logic [31:0] SensorBase = 32'h2000_4000;
  localparam logic [31:0] ActuatorBase = 32'h2000_5000;

  localparam logic [31:0] SysId = SysBase + 32'h000;
  localparam logic [31:0] SysCkptCtrl = SysBase + 32'h010;
  localparam logic [31:0] SysAhbTimeout = SysBase + 32'h020;
  localparam logic [31:0] SysRun = SysBase + 32'h024;
  localparam logic [31:0] SysRetries = SysBase + 32'h030;
  localparam logic [31:0] SysRollbacks = SysBase + 32'h034;
  localparam logic [31:0] SysCoreResets = SysBase + 32'h038;
  localparam logic [31:0] SysCommits = SysBase + 32'h03C;
  localparam logic [31:0] SysTmrCorrections = SysBase + 32'h040;
  localparam logic [31:0] SysTmrStuck = SysBase + 32'h044;
  localparam logic [31:0] SysIdValue = 32'h444F_5201;

  localparam logic [31:0] SafStatus = SafetyBase + 32'h000;
  localparam logic [31:0] SafIrqEnable = SafetyBase + 32'h010;
  localparam logic [31:0] SafDrainBound = SafetyBase + 32'h018;
  localparam logic [31:0] SafRebootWindow = SafetyBase + 32'h01C;
  localparam logic [31:0] SafWdogCtrl = SafetyBase + 32'h030;
  localparam logic [31:0] SafWdogWindow = SafetyBase + 32'h034;
  localparam logic [31:0] SafWdogTimeout = SafetyBase + 32'h038;
  localparam logic [31:0] SafDlCtrl = SafetyBase + 32'h050;
  localparam logic [31:0] SafDlMisses = SafetyBase + 32'h058;
  localparam logic [31:0] SafInjEnable = SafetyBase + 32'h070;
  localparam logic [31:0] SafInjSel = SafetyBase + 32'h074;
  localparam logic [31:0] SafInjFire = SafetyBase + 32'h078;
  localparam logic [31:0] SafInjEvent = SafetyBase + 32'h07C;
  localparam logic [31:0] SafLogIndex = SafetyBase + 32'h080;
  localparam logic [31:0] SafLogFill = SafetyBase + 32'h084;
  localparam logic [31:0] SafLogLost = SafetyBase + 32'h08C;
  localparam logic [31:0] SafClassBase = SafetyBase + 32'h100;
  localparam logic [31:0] SafCountBase = SafetyBase + 32'h200;
  localparam logic [31:0] SafLogBase = SafetyBase + 32'h800;
  localparam int unsigned FaultLogDepth = 64;

  localparam logic [31:0] TimerCycleLo = TimerBase + 32'h000;
  localparam logic [31:0] TimerPeriodCount = TimerBase + 32'h018;

  localparam logic [31:0] SensorUart0Health = SensorBase + 32'h404;
  localparam logic [31:0] SensorUart0Count = SensorBase + 32'h408;

  // INJ_SEL targets and fields
  localparam int unsigned InjCoreMain = 0;
  localparam int unsigned InjCoreChecker = 1;
  localparam int unsigned InjComparator = 2;
  localparam int unsigned InjSensor = 6;

  function automatic logic [31:0] inj_sel(int unsigned target, int unsigned unit,
                                          int unsigned bit_index, int unsigned index);
    return 32'(target & 7) | (32'(unit & 7) << 4) | (32'(bit_index & 63) << 8) |
           (32'(index & 63) << 16);
  endfunction

  // Sensor and actuator line rate: 1 Mbaud at 64 MHz
  localparam int unsigned CyclesPerBit = 64;

  localparam logic [7:0] TrackerSync = 8'h7E;
  localparam logic [7:0] WheelSync = 8'hA5;

  // CRC-16/CCITT, polynomial 0x1021, initial value 0xFFFF, no reflection
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] data);
    crc = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16(byte unsigned bytes[$]);
    logic [15:0] crc = 16'hFFFF;
    foreach (bytes[i]) crc = crc16_byte(crc, bytes[i]);
    return crc;
  endfunction

endpackage
