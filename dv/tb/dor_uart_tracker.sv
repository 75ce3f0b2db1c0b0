// Star tracker: sends attitude frames over an 8N1 UART line
module dor_uart_tracker
  import dor_tb_pkg::*;
(
  input  logic clk_i,
  output logic tx_o
);

  int unsigned cycles_per_bit = CyclesPerBit;
  int unsigned frames_sent;
  int unsigned frames_corrupted;

  initial tx_o = 1'b1;

  task automatic send_byte(byte unsigned data);
    logic [9:0] line = {1'b1, data, 1'b0};
    for (int b = 0; b < 10; b++) begin
      tx_o = line[b];
      repeat (cycles_per_bit) @(posedge clk_i);
    end
  endtask

  // Quaternion scalar first, each Q15 high byte first; a corrupted frame has a wrong CRC
  task automatic send_attitude(real quaternion[4], bit corrupt);
    byte unsigned body[$];
    logic [15:0] crc;
    body.push_back(8);
    for (int i = 0; i < 4; i++) begin
      real clipped = (quaternion[i] > 0.99997) ? 0.99997 : quaternion[i];
      shortint q15 = shortint'($rtoi(clipped * 32768.0));
      body.push_back(q15[15:8]);
      body.push_back(q15[7:0]);
    end
    crc = crc16(body);
    if (corrupt) begin
      crc = crc ^ 16'h0400;
      frames_corrupted++;
    end
    send_byte(TrackerSync);
    foreach (body[i]) send_byte(body[i]);
    send_byte(crc[15:8]);
    send_byte(crc[7:0]);
    frames_sent++;
  endtask

endmodule
