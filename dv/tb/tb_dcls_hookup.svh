// Pins of dor_dcls_top, its clock, the DUT and the host and AHB models. Included by the RTL
// testbench and by the gate-level testbench, which defines TB_NETLIST first because the netlist
// has no parameters. Each testbench drives the reset and the interrupt lines itself.

  localparam build_e Build = DefaultBuild;
  localparam int unsigned NumSpi = num_spi(Build);
  localparam int unsigned NumGyro = num_gyros(Build);
  localparam int unsigned NumUart = num_uart(Build);
  localparam int unsigned NumWheel = num_wheels(Build);
  localparam int unsigned NumMtq = num_mtq(Build);
  localparam int unsigned NumMtqW = port_width(NumMtq);
  localparam realtime ClockPeriod = 15.625ns;

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic [31:0] haddr;
  logic [1:0] htrans;
  logic hwrite;
  logic [2:0] hsize;
  logic [2:0] hburst;
  logic [3:0] hprot;
  logic hmastlock;
  logic [31:0] hwdata;
  logic [31:0] hrdata;
  logic hready;
  logic hresp;

  logic [NumSpi-1:0] spi_sclk;
  logic [NumSpi-1:0] spi_cs_n;
  logic [NumSpi-1:0] spi_mosi;
  wire [NumSpi-1:0] spi_miso;
  logic [NumUart-1:0] uart_rx;
  logic [NumWheel-1:0] wheel_tx;
  logic [NumWheel-1:0] wheel_inhibit;
  logic [NumMtqW-1:0][3:0] mtq_gate;
  logic [NumExtIrq-1:0] irq;
  logic safe_mode;
  logic core_reset;
  logic fault;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  int unsigned cycle;
  always @(posedge clk) cycle++;

`ifdef TB_NETLIST
  dor_dcls_top dut (
`else
  dor_dcls_top #(
    .Build(Build)
  ) dut (
`endif
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .haddr_o        (haddr),
    .htrans_o       (htrans),
    .hwrite_o       (hwrite),
    .hsize_o        (hsize),
    .hburst_o       (hburst),
    .hprot_o        (hprot),
    .hmastlock_o    (hmastlock),
    .hwdata_o       (hwdata),
    .hrdata_i       (hrdata),
    .hready_i       (hready),
    .hresp_i        (hresp),
    .spi_sclk_o     (spi_sclk),
    .spi_cs_no      (spi_cs_n),
    .spi_mosi_o     (spi_mosi),
    .spi_miso_i     (spi_miso),
    .uart_rx_i      (uart_rx),
    .wheel_tx_o     (wheel_tx),
    .wheel_inhibit_o(wheel_inhibit),
    .mtq_gate_o     (mtq_gate),
    .irq_i          (irq),
    .safe_mode_o    (safe_mode),
    .core_reset_o   (core_reset),
    .fault_o        (fault)
  );

  dor_apb_host apb (
    .clk_i    (clk),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  dor_ahb_sub ahb (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .haddr_i (haddr),
    .htrans_i(htrans),
    .hwrite_i(hwrite),
    .hsize_i (hsize),
    .hwdata_i(hwdata),
    .hrdata_o(hrdata),
    .hready_o(hready),
    .hresp_o (hresp)
  );
