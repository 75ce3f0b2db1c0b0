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
  int unsigned frames_truncated;
  int unsigned frame_start;
  int unsigned edges;

  always @(posedge clk_i) edges++;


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

  // Any payload; crc_flip is XORed into the CRC, and a frame cut after cut_after bytes (counting
  // the sync byte) leaves the line idle in mid-frame. cut_after of 0 sends the whole frame.
  task automatic send_frame(byte unsigned payload[$], logic [15:0] crc_flip,
                            int unsigned cut_after);
    byte unsigned bytes[$];
    byte unsigned body[$];
    logic [15:0] crc;
    body.push_back(payload.size());
    foreach (payload[i]) body.push_back(payload[i]);
    crc = crc16(body) ^ crc_flip;
    bytes.push_back(TrackerSync);
    foreach (body[i]) bytes.push_back(body[i]);
    bytes.push_back(crc[15:8]);
    bytes.push_back(crc[7:0]);
    if (cut_after != 0 && cut_after < bytes.size()) begin
      bytes = bytes[0:cut_after-1];
      frames_truncated++;
    end else if (crc_flip != 0) begin
      frames_corrupted++;
    end
    // Start on a falling clock edge, so the rising-edge count that stamps it is never in a race
    @(negedge clk_i);
    frame_start = edges;
    foreach (bytes[i]) send_byte(bytes[i]);
    frames_sent++;
  endtask

endmodule
