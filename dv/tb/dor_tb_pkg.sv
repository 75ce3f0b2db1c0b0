// Testbench constants and helpers shared by the device models and the top testbench
package dor_tb_pkg;

  // Program result mailbox on the AHB device region
  localparam logic [31:0] MailboxAddr = 32'h8000_0000;
  localparam logic [31:0] MailboxPass = 32'h0000_0001;

  // A read-only device whose reads pop an incrementing value, to exercise replay
  localparam logic [31:0] FifoDevAddr = 32'h8000_0100;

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
