// SPI sensor with three 16-bit big-endian axes: gyro or magnetometer, with injectable faults
module dor_spi_sensor #(
  parameter real LsbPerUnit = 10000.0
) (
  input  logic sclk_i,
  input  logic cs_ni,
  input  logic mosi_i,
  output logic miso_o
);

  // Settings, changed by the test
  bit   cpol = 1'b0;
  bit   cpha = 1'b0;
  real  value[3] = '{0.0, 0.0, 0.0};
  real  noise_lsb = 0.0;
  bit   stuck = 1'b0;
  bit   dropout = 1'b0;
  bit   [2:0] stuck_axes = '0;
  bit   [2:0] dropout_axes = '0;
  int   spike_axis = -1;
  shortint spike_value = 16'sh7000;

  // Observations
  shortint sent[3];
  shortint received[3];
  bit      sent_bad;
  byte unsigned command;
  int unsigned transfers;
  int unsigned bad_transfers;

  logic [7:0] stream[0:8];
  int unsigned bit_count;

  function automatic shortint quantize(real amount);
    real scaled = amount * LsbPerUnit;
    if (scaled > 32767.0) return 16'sh7FFF;
    if (scaled < -32768.0) return 16'sh8000;
    return shortint'($rtoi(scaled + (scaled >= 0.0 ? 0.5 : -0.5)));
  endfunction

  // Frame the sample when chip select falls
  always @(negedge cs_ni) begin
    automatic shortint axis[3];
    automatic bit bad = dropout || stuck || spike_axis >= 0 || stuck_axes != 0 || dropout_axes != 0;
    for (int a = 0; a < 3; a++) begin
      automatic int jitter = (noise_lsb > 0.0) ? $rtoi(($urandom_range(2000) / 1000.0 - 1.0) * noise_lsb) : 0;
      axis[a] = (stuck || stuck_axes[a]) ? sent[a] : shortint'(quantize(value[a]) + jitter);
      if (a == spike_axis) axis[a] = spike_value;
    end
    spike_axis = -1;
    sent = axis;
    foreach (received[a]) received[a] = (dropout || dropout_axes[a]) ? -16'sd1 : axis[a];
    sent_bad = bad;
    stream[0] = 8'hFF;
    for (int a = 0; a < 3; a++) begin
      stream[1+2*a] = axis[a][15:8];
      stream[2+2*a] = axis[a][7:0];
    end
    stream[7] = 8'h00;
    stream[8] = 8'h00;
    bit_count = 0;
    command = 0;
    transfers++;
    if (bad) bad_transfers++;
    if (!cpha) miso_o = dropout ? 1'b1 : stream[0][7];
  end

  function automatic logic out_bit(int unsigned index);
    if (dropout || index >= 72) return 1'b1;
    if (index >= 8 && index < 56 && dropout_axes[(index - 8) / 16]) return 1'b1;
    return stream[index/8][7-index%8];
  endfunction

  // Sample on the first edge of a bit in modes 0 and 2 and on the second in modes 1 and 3,
  // and shift out on the other edge
  always @(sclk_i) begin
    if (!cs_ni) begin
      automatic bit leading = (sclk_i != cpol);
      if (leading != cpha) begin
        if (bit_count < 8) command = {command[6:0], mosi_i};
        bit_count++;
      end else begin
        miso_o = out_bit(bit_count);
      end
    end
  end

  always @(posedge cs_ni) miso_o = 1'bz;

  initial miso_o = 1'bz;

endmodule
