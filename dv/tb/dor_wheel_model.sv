// Reaction wheel: decodes command frames, checks the CRC, honours inhibit and integrates speed
module dor_wheel_model
  import dor_tb_pkg::*;
#(
  parameter int unsigned WheelNumber = 0
) (
  input logic clk_i,
  input logic rx_i,
  input logic inhibit_i
);

  // Settings
  int unsigned cycles_per_bit = CyclesPerBit;
  real max_torque = 0.01;
  real inertia = 1.0e-3;

  // State and observations
  shortint command;
  byte unsigned last_sequence;
  real speed;
  int unsigned good_frames;
  int unsigned crc_errors;
  int unsigned framing_errors;
  int unsigned wrong_wheel;
  int unsigned bad_sync;
  int unsigned inhibited_cycles;
  int unsigned cut_frames;
  shortint commands[$];
  byte unsigned sequences[$];

  byte unsigned frame[$];

  function automatic real torque();
    return inhibit_i ? 0.0 : max_torque * command / 32767.0;
  endfunction

  function automatic void integrate(real dt);
    speed += torque() / inertia * dt;
  endfunction

  // 8N1 receiver, sampling mid-bit
  initial begin
    speed = 0.0;
    command = 0;
    forever begin
      byte unsigned data;
      @(negedge rx_i);
      repeat (cycles_per_bit / 2) @(posedge clk_i);
      if (rx_i) continue;
      for (int b = 0; b < 8; b++) begin
        repeat (cycles_per_bit) @(posedge clk_i);
        data[b] = rx_i;
      end
      repeat (cycles_per_bit) @(posedge clk_i);
      if (!rx_i) begin
        framing_errors++;
        frame.delete();
        continue;
      end
      take_byte(data);
    end
  end

  function automatic void take_byte(byte unsigned data);
    if (frame.size() == 0 && data != WheelSync) begin
      bad_sync++;
      return;
    end
    frame.push_back(data);
    if (frame.size() == 7) begin
      byte unsigned body[$] = frame[1:4];
      logic [15:0] crc = crc16(body);
      if (crc != {frame[5], frame[6]}) begin
        crc_errors++;
      end else if (frame[1] != WheelNumber) begin
        wrong_wheel++;
      end else begin
        command = {frame[2], frame[3]};
        last_sequence = frame[4];
        commands.push_back(command);
        sequences.push_back(last_sequence);
        good_frames++;
      end
      frame.delete();
    end
  endfunction

  // A frame cut short by safe mode leaves a stub that the next sync restarts
  always @(posedge inhibit_i) frame.delete();

  // A line idle for 16 bit times ends any partial frame
  int unsigned idle_cycles;
  always @(posedge clk_i) begin
    idle_cycles = rx_i ? idle_cycles + 1 : 0;
    if (idle_cycles == 16 * cycles_per_bit && frame.size() > 0) begin
      cut_frames++;
      frame.delete();
    end
  end

  always @(posedge clk_i) if (inhibit_i) inhibited_cycles++;

endmodule
