// Doric-DCLS top: lockstep core complex, TCMs, epoch store buffer, safety
// manager and the sensor and actuator periphery on one clock.
`include "dor_assert.svh"

module dor_dcls_top
  import dor_pkg::*;
  import dor_build_pkg::*;
#(
  parameter build_e Build = DefaultBuild,
  localparam int unsigned NumSpi   = num_spi(Build),
  localparam int unsigned NumUart  = num_uart(Build),
  localparam int unsigned NumWheel = num_wheels(Build),
  localparam int unsigned NumMtqW  = port_width(num_mtq(Build))
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // APB4 subordinate
  input  logic                        psel_i,
  input  logic                        penable_i,
  input  logic                        pwrite_i,
  input  logic [31:0]                 paddr_i,
  input  logic [31:0]                 pwdata_i,
  input  logic [3:0]                  pstrb_i,
  input  logic [2:0]                  pprot_i,
  output logic [31:0]                 prdata_o,
  output logic                        pready_o,
  output logic                        pslverr_o,

  // AHB-Lite manager
  output logic [31:0]                 haddr_o,
  output logic [1:0]                  htrans_o,
  output logic                        hwrite_o,
  output logic [2:0]                  hsize_o,
  output logic [2:0]                  hburst_o,
  output logic [3:0]                  hprot_o,
  output logic                        hmastlock_o,
  output logic [31:0]                 hwdata_o,
  input  logic [31:0]                 hrdata_i,
  input  logic                        hready_i,
  input  logic                        hresp_i,

  // SPI sensor channels
  output logic [NumSpi-1:0]           spi_sclk_o,
  output logic [NumSpi-1:0]           spi_cs_no,
  output logic [NumSpi-1:0]           spi_mosi_o,
  input  logic [NumSpi-1:0]           spi_miso_i,

  // Star-tracker UART receivers
  input  logic [NumUart-1:0]          uart_rx_i,

  // Reaction wheels
  output logic [NumWheel-1:0]         wheel_tx_o,
  output logic [NumWheel-1:0]         wheel_inhibit_o,

  // Magnetorquer H-bridges: high and low gate of leg A, then of leg B
  output logic [NumMtqW-1:0][3:0]     mtq_gate_o,

  // External interrupts, VIC sources 16 to 31
  input  logic [NumExtIrq-1:0]        irq_i,

  // Status
  output logic                        safe_mode_o,
  output logic                        core_reset_o,
  output logic                        fault_o
);

endmodule
