// Magnetorquer H-bridge: flags shoot-through and measures the signed duty
module dor_mtq_model (
  input logic       clk_i,
  input logic [3:0] gate_i
);

  localparam int unsigned AHigh = 0;
  localparam int unsigned ALow = 1;
  localparam int unsigned BHigh = 2;
  localparam int unsigned BLow = 3;

  int unsigned shoot_through;
  int unsigned drive_cycles;
  longint signed drive_sum;
  int unsigned powered_cycles;

  always @(posedge clk_i) begin
    if ((gate_i[AHigh] && gate_i[ALow]) || (gate_i[BHigh] && gate_i[BLow])) shoot_through++;
    if (gate_i[AHigh] && gate_i[BLow] && !gate_i[ALow] && !gate_i[BHigh]) drive_sum += 1;
    if (gate_i[BHigh] && gate_i[ALow] && !gate_i[AHigh] && !gate_i[BLow]) drive_sum -= 1;
    if (gate_i != 4'b0000) powered_cycles++;
    drive_cycles++;
  end

  // Signed duty since the last call, from -1 to 1
  function automatic real take_duty();
    real duty = (drive_cycles == 0) ? 0.0 : real'(drive_sum) / drive_cycles;
    drive_sum = 0;
    drive_cycles = 0;
    return duty;
  endfunction

endmodule
