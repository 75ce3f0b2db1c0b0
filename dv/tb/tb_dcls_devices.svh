// Device models on the sensor and actuator pins of dor_dcls_top, shared by the RTL and the
// gate-level testbench. Included after tb_dcls_hookup.svh.

  // Sensors: gyros first, the magnetometer last
  for (genvar s = 0; s < NumSpi; s++) begin : g_spi
    dor_spi_sensor #(
      .LsbPerUnit((s < NumGyro) ? 10000.0 : 1.0e9)
    ) sensor (
      .sclk_i(spi_sclk[s]),
      .cs_ni (spi_cs_n[s]),
      .mosi_i(spi_mosi[s]),
      .miso_o(spi_miso[s])
    );
  end

  for (genvar u = 0; u < NumUart; u++) begin : g_tracker
    dor_uart_tracker tracker (
      .clk_i(clk),
      .tx_o (uart_rx[u])
    );
  end

  for (genvar w = 0; w < NumWheel; w++) begin : g_wheel
    dor_wheel_model #(
      .WheelNumber(w)
    ) wheel (
      .clk_i    (clk),
      .rx_i     (wheel_tx[w]),
      .inhibit_i(wheel_inhibit[w])
    );
  end

  for (genvar m = 0; m < NumMtqW; m++) begin : g_mtq
    dor_mtq_model mtq (
      .clk_i (clk),
      .gate_i(mtq_gate[m])
    );
  end
