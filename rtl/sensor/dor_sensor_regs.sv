// Register block of the sensor unit with the snapshot copies that software reads.
//
// Configuration registers are triplicated and feed the channels directly. A latch (a read of
// SNAP_LATCH or CTRL.LATCH written as one) copies every live sample, the vote
// and the good star-tracker frames into the snapshot in one cycle, and every
// snapshot register reads that frozen copy until the next latch. Responses
// leave exactly one cycle after the request. Sample and star-tracker words keep
// their check bits in the snapshot and are corrected on the way out.
`include "dor_assert.svh"

module dor_sensor_regs
  import dor_pkg::*;
  import dor_periph_pkg::*;
#(
  parameter int unsigned NumSpi  = 4,
  parameter int unsigned NumUart = 2
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  reg_req_t                          reg_req_i,
  output reg_rsp_t                          reg_rsp_o,
  output logic              [   NumSpi-1:0] spi_enable_o,
  output logic              [  NumUart-1:0] uart_enable_o,
  output spi_cfg_t          [   NumSpi-1:0] spi_cfg_o,
  output sensor_check_cfg_t [   NumSpi-1:0] check_cfg_o,
  output uart_cfg_t         [  NumUart-1:0] uart_cfg_o,
  output logic                              latch_o,
  output logic              [   NumSpi-1:0] spi_health_clear_o,
  output logic              [  NumUart-1:0] uart_health_clear_o,
  output logic              [  NumUart-1:0] uart_count_clear_o,
  input  logic              [   NumSpi-1:0] spi_busy_i,
  input  sensor_sample_t    [   NumSpi-1:0] sample_i,
  input  spi_health_t       [   NumSpi-1:0] spi_health_i,
  input  vote_result_t                      vote_i,
  input  logic              [FrameCntW-1:0] set_seq_i,
  input  tracker_frame_t    [  NumUart-1:0] frame_i,
  input  uart_health_t      [  NumUart-1:0] uart_health_i,
  input  uart_count_t       [  NumUart-1:0] uart_count_i,
  output logic                              tmr_mismatch_o
);

  localparam int unsigned SpiChanW = 3;
  localparam int unsigned UartChanW = 3;
  localparam int unsigned WordSelW = 3;
  localparam int unsigned SpiPageHi = 8;
  localparam int unsigned UartRegionLsb = 10;

  // Field layout of SPI_CFG, VOTE_STATUS and SNAP_FLAGS
  function automatic word_t spi_cfg_word(spi_cfg_t cfg);
    word_t word;
    word        = '0;
    word[7:0]   = cfg.command;
    word[11:8]  = cfg.num_bytes;
    word[12]    = cfg.cpol;
    word[13]    = cfg.cpha;
    word[23:16] = cfg.half_period;
    return word;
  endfunction

  function automatic spi_cfg_t spi_cfg_from(word_t word);
    spi_cfg_t cfg;
    logic unused_bits;
    unused_bits     = ^{word[31:24], word[15:14]};
    cfg.command     = word[7:0];
    cfg.num_bytes   = word[11:8];
    cfg.cpol        = word[12];
    cfg.cpha        = word[13];
    cfg.half_period = word[23:16];
    return cfg;
  endfunction

  function automatic word_t uart_cfg_word(uart_cfg_t cfg);
    word_t word;
    word               = '0;
    word[BaudDivW-1:0] = cfg.baud_div;
    word[31:16]        = cfg.gap_limit;
    return word;
  endfunction

  function automatic uart_cfg_t uart_cfg_from(word_t word);
    uart_cfg_t cfg;
    logic unused_bits;
    unused_bits   = ^word[15:BaudDivW];
    cfg.baud_div  = word[BaudDivW-1:0];
    cfg.gap_limit = word[31:16];
    return cfg;
  endfunction

  function automatic word_t sample_flags(sample_flags_t flags);
    word_t word;
    word        = '0;
    word[2:0]   = flags.axis_good;
    word[3]     = &flags.axis_good;
    word[4]     = flags.stale;
    word[5]     = flags.fresh;
    word[6]     = flags.valid;
    word[10:8]  = flags.range_fail;
    word[14:12] = flags.rate_fail;
    word[18:16] = flags.stuck_fail;
    return word;
  endfunction

  function automatic word_t vote_status(vote_kind_e [NumAxes-1:0] kind);
    word_t word;
    word = '0;
    for (int a = 0; a < NumAxes; a++) begin
      word[2*a+:2] = kind[a];
      word[8+a]    = (kind[a] == VOTE_SINGLE);
      word[12+a]   = (kind[a] == VOTE_NONE);
    end
    return word;
  endfunction

  // Copy mismatches of the triplicated registers
  logic enables_mismatch;
  logic [NumSpi-1:0] spi_cfg_mismatch;
  logic [NumSpi-1:0] check_cfg_mismatch;
  logic [NumUart-1:0] uart_cfg_mismatch;
  logic [NumSpi-1:0] flags_mismatch;
  logic snap_vote_mismatch;
  logic snap_seq_mismatch;
  logic [NumUart-1:0] info_mismatch;
  logic rsp_mismatch;

  assign tmr_mismatch_o = |{enables_mismatch, spi_cfg_mismatch, check_cfg_mismatch,
                            uart_cfg_mismatch, flags_mismatch, snap_vote_mismatch,
                            snap_seq_mismatch, info_mismatch, rsp_mismatch};

  // Request decode, same access for every requester
  logic unused_src;

  assign unused_src = ^reg_req_i.src;

  reg_off_t offset;
  logic is_read;
  logic is_write;
  logic in_global;
  logic in_spi;
  logic in_uart;
  logic [SpiChanW-1:0] spi_chan;
  logic [UartChanW-1:0] uart_chan;
  reg_off_t spi_reg;
  reg_off_t uart_reg;

  assign offset    = reg_req_i.addr[RegOffW-1:0];
  assign is_read   = reg_req_i.valid && !reg_req_i.write;
  assign is_write  = reg_req_i.valid && reg_req_i.write;
  assign in_global = (offset < SensSpiBase);
  assign in_spi    = (offset[RegOffW-1:SpiPageHi] == SensSpiBase[RegOffW-1:SpiPageHi]);
  assign in_uart   = (offset[RegOffW-1:UartRegionLsb] == SensUartBase[RegOffW-1:UartRegionLsb]);
  assign spi_chan  = offset[SensSpiStrideW+:SpiChanW];
  assign uart_chan = offset[SensUartStrideW+:UartChanW];
  assign spi_reg   = offset & reg_off_t'((1 << SensSpiStrideW) - 1);
  assign uart_reg  = offset & reg_off_t'((1 << SensUartStrideW) - 1);

  // Latch on a read of SNAP_LATCH or on CTRL.LATCH
  logic latch;

  assign latch = (is_read && offset == SensSnapLatch)
                 || (is_write && offset == SensCtrl && reg_req_i.strb[3]
                     && reg_req_i.wdata[CtrlLatchBit]);

  // Configuration
  //
  // The enables and every channel's settings sit in triplicated registers. Each copy loads the
  // _d value every cycle, which is the voted value unless a write changes it, so an upset copy
  // is outvoted at once and rewritten at the next edge.
  localparam int unsigned SpiEnW = CtrlUartEnLsb - CtrlSpiEnLsb;
  localparam int unsigned UartEnW = 4;

  typedef struct packed {
    logic [UartEnW-1:0] uart;
    logic [SpiEnW-1:0]  spi;
  } enables_t;

  enables_t                        enables_q;
  enables_t                        enables_d;
  word_t                           ctrl_word;
  spi_cfg_t          [ NumSpi-1:0] spi_cfg_q;
  sensor_check_cfg_t [ NumSpi-1:0] check_cfg_q;
  uart_cfg_t         [NumUart-1:0] uart_cfg_q;

  always_comb begin
    ctrl_word                         = '0;
    ctrl_word[CtrlSpiEnLsb+:SpiEnW]   = enables_q.spi;
    ctrl_word[CtrlUartEnLsb+:UartEnW] = enables_q.uart;
  end

  word_t ctrl_wdata;
  logic  unused_ctrl;

  assign ctrl_wdata  = apply_strb(ctrl_word, reg_req_i.wdata, reg_req_i.strb);
  assign unused_ctrl = ^ctrl_wdata[XLEN-1:CtrlUartEnLsb+UartEnW];

  always_comb begin
    enables_d = enables_q;
    if (is_write && offset == SensCtrl) begin
      enables_d.spi  = ctrl_wdata[CtrlSpiEnLsb+:SpiEnW];
      enables_d.uart = ctrl_wdata[CtrlUartEnLsb+:UartEnW];
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(enables_t)),
    .ResetValue('0)
  ) u_enables (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (enables_d),
    .q_o       (enables_q),
    .mismatch_o(enables_mismatch)
  );

  for (genvar c = 0; c < NumSpi; c++) begin : gen_spi_cfg
    logic              chan_write;
    spi_cfg_t          spi_cfg_d;
    sensor_check_cfg_t check_cfg_d;

    assign chan_write = is_write && in_spi && spi_chan == SpiChanW'(c);

    always_comb begin
      spi_cfg_d   = spi_cfg_q[c];
      check_cfg_d = check_cfg_q[c];
      if (chan_write) begin
        unique case (spi_reg)
          SensSpiCfg: begin
            spi_cfg_d = spi_cfg_from(
                apply_strb(spi_cfg_word(spi_cfg_q[c]), reg_req_i.wdata, reg_req_i.strb));
          end
          SensSpiRange: begin
            check_cfg_d.range = apply_strb(check_cfg_q[c].range, reg_req_i.wdata, reg_req_i.strb);
          end
          SensSpiCheck: begin
            check_cfg_d.limits = apply_strb(check_cfg_q[c].limits, reg_req_i.wdata, reg_req_i.strb);
          end
          default: ;
        endcase
      end
    end

    dor_tmr_reg #(
      .Width     ($bits(spi_cfg_t)),
      .ResetValue(SpiCfgReset)
    ) u_spi_cfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (spi_cfg_d),
      .q_o       (spi_cfg_q[c]),
      .mismatch_o(spi_cfg_mismatch[c])
    );

    dor_tmr_reg #(
      .Width     ($bits(sensor_check_cfg_t)),
      .ResetValue(SensorCheckReset)
    ) u_check_cfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (check_cfg_d),
      .q_o       (check_cfg_q[c]),
      .mismatch_o(check_cfg_mismatch[c])
    );
  end

  for (genvar u = 0; u < NumUart; u++) begin : gen_uart_cfg
    logic      chan_write;
    uart_cfg_t uart_cfg_d;

    assign chan_write = is_write && in_uart && uart_chan == UartChanW'(u)
                        && uart_reg == SensUartCfg;
    assign uart_cfg_d = chan_write ? uart_cfg_from(
        apply_strb(uart_cfg_word(uart_cfg_q[u]), reg_req_i.wdata, reg_req_i.strb)
    ) : uart_cfg_q[u];

    dor_tmr_reg #(
      .Width     ($bits(uart_cfg_t)),
      .ResetValue(UartCfgReset)
    ) u_uart_cfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (uart_cfg_d),
      .q_o       (uart_cfg_q[u]),
      .mismatch_o(uart_cfg_mismatch[u])
    );
  end

  for (genvar c = 0; c < NumSpi; c++) begin : gen_spi_out
    assign spi_enable_o[c] = enables_q.spi[c];
    assign spi_health_clear_o[c] = is_write && in_spi && spi_chan == SpiChanW'(c)
                                   && spi_reg == SensSpiHealth;
  end

  for (genvar u = 0; u < NumUart; u++) begin : gen_uart_out
    assign uart_enable_o[u] = enables_q.uart[u];
    assign uart_health_clear_o[u] = is_write && in_uart && uart_chan == UartChanW'(u)
                                    && uart_reg == SensUartHealth;
    assign uart_count_clear_o[u] = is_write && in_uart && uart_chan == UartChanW'(u)
                                   && uart_reg == SensUartCount;
  end

  assign spi_cfg_o   = spi_cfg_q;
  assign check_cfg_o = check_cfg_q;
  assign uart_cfg_o  = uart_cfg_q;
  assign latch_o     = latch;

  // Snapshot
  sample_words_t [NumSpi-1:0] snap_sample_q;
  sample_flags_t [NumSpi-1:0] snap_flags_q;
  vote_result_t snap_vote_q;
  logic [FrameCntW-1:0] snap_seq_q;
  frame_words_t [NumUart-1:0] snap_frame_q;
  frame_info_t [NumUart-1:0] snap_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_sample_q <= '0;
      snap_frame_q  <= '0;
    end else if (latch) begin
      for (int c = 0; c < NumSpi; c++) begin
        snap_sample_q[c] <= sample_i[c].words;
      end
      for (int u = 0; u < NumUart; u++) begin
        snap_frame_q[u] <= frame_i[u].words;
      end
    end
  end

  // The flags, the vote and its set count decide what software does with the words, so they
  // are triplicated
  for (genvar c = 0; c < NumSpi; c++) begin : gen_snap_flags
    dor_tmr_reg #(
      .Width     ($bits(sample_flags_t)),
      .ResetValue('0)
    ) u_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (latch),
      .d_i       (sample_i[c].flags),
      .q_o       (snap_flags_q[c]),
      .mismatch_o(flags_mismatch[c])
    );
  end

  dor_tmr_reg #(
    .Width     ($bits(vote_result_t)),
    .ResetValue('0)
  ) u_snap_vote (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (latch),
    .d_i       (vote_i),
    .q_o       (snap_vote_q),
    .mismatch_o(snap_vote_mismatch)
  );

  dor_tmr_reg #(
    .Width     (FrameCntW),
    .ResetValue('0)
  ) u_snap_seq (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (latch),
    .d_i       (set_seq_i),
    .q_o       (snap_seq_q),
    .mismatch_o(snap_seq_mismatch)
  );

  for (genvar u = 0; u < NumUart; u++) begin : gen_snap_info
    dor_tmr_reg #(
      .Width     ($bits(frame_info_t)),
      .ResetValue('0)
    ) u_info (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (latch),
      .d_i       (frame_i[u].info),
      .q_o       (snap_info_q[u]),
      .mismatch_o(info_mismatch[u])
    );
  end

  // Read mux
  word_t       rdata;
  logic        mapped;
  logic        coded;
  word_t       coded_data;
  word_check_t coded_check;

  always_comb begin
    rdata       = '0;
    mapped      = 1'b0;
    coded       = 1'b0;
    coded_data  = '0;
    coded_check = '0;

    if (in_global) begin
      mapped = 1'b1;
      unique case (offset)
        SensCtrl:       rdata = ctrl_word;
        SensStatus: begin
          rdata[7:0] = 8'(spi_busy_i);
          for (int c = 0; c < NumSpi; c++) begin
            rdata[8+c] = sample_i[c].flags.stale;
          end
          rdata[31:16] = set_seq_i;
        end
        SensSnapLatch:  rdata = word_t'(set_seq_i);
        SensSnapSeq:    rdata = word_t'(snap_seq_q);
        SensVoteXy:     rdata = {snap_vote_q.axis[1], snap_vote_q.axis[0]};
        SensVoteZ:      rdata = word_t'(snap_vote_q.axis[2]);
        SensVoteStatus: rdata = vote_status(snap_vote_q.kind);
        SensVoteTime:   rdata = snap_vote_q.stamp;
        default:        mapped = 1'b0;
      endcase
    end

    for (int c = 0; c < NumSpi; c++) begin
      if (in_spi && spi_chan == SpiChanW'(c)) begin
        mapped = 1'b1;
        unique case (spi_reg)
          SensSpiCfg:    rdata = spi_cfg_word(spi_cfg_q[c]);
          SensSpiRange:  rdata = check_cfg_q[c].range;
          SensSpiCheck:  rdata = check_cfg_q[c].limits;
          SensSpiHealth: rdata = spi_health_i[c];
          SensSpiSnapXy: begin
            coded       = 1'b1;
            coded_data  = {snap_sample_q[c].axis[1], snap_sample_q[c].axis[0]};
            coded_check = snap_sample_q[c].check.xy;
          end
          SensSpiSnapZ: begin
            coded       = 1'b1;
            coded_data  = {snap_sample_q[c].extra, snap_sample_q[c].axis[2]};
            coded_check = snap_sample_q[c].check.z;
          end
          SensSpiFlags:  rdata = sample_flags(snap_flags_q[c]);
          SensSpiTime: begin
            coded       = 1'b1;
            coded_data  = snap_sample_q[c].stamp;
            coded_check = snap_sample_q[c].check.stamp;
          end
          default:       mapped = 1'b0;
        endcase
      end
    end

    for (int u = 0; u < NumUart; u++) begin
      if (in_uart && uart_chan == UartChanW'(u)) begin
        mapped = 1'b1;
        if (uart_reg >= SensUartData && uart_reg < SensUartData + reg_off_t'(FrameMaxLen)) begin
          coded       = 1'b1;
          coded_data  = snap_frame_q[u].payload[uart_reg[WordSelW+1:2]*4+:4];
          coded_check = snap_frame_q[u].payload_check[uart_reg[WordSelW+1:2]];
        end else begin
          unique case (uart_reg)
            SensUartCfg:    rdata = uart_cfg_word(uart_cfg_q[u]);
            SensUartHealth: rdata = uart_health_i[u];
            SensUartCount:  rdata = uart_count_i[u];
            SensUartInfo: begin
              rdata[FrameLenW-1:0] = snap_info_q[u].length;
              rdata[8]             = snap_info_q[u].valid;
              rdata[9]             = snap_info_q[u].fresh;
            end
            SensUartTime: begin
              coded       = 1'b1;
              coded_data  = snap_frame_q[u].stamp;
              coded_check = snap_frame_q[u].stamp_check;
            end
            default:        mapped = 1'b0;
          endcase
        end
      end
    end
  end

  // Sample and frame words are corrected after the mux, so one decoder serves every channel. A
  // double error gives an error response rather than a wrong word.
  word_t coded_fixed;
  word_t rsp_data;
  logic  coded_single;
  logic  coded_double;
  logic  unused_coded_single;

  dor_secded_dec u_frame_dec (
    .data_i  (coded_data),
    .check_i (coded_check),
    .data_o  (coded_fixed),
    .single_o(coded_single),
    .double_o(coded_double)
  );

  assign unused_coded_single = coded_single;
  assign rsp_data = coded ? coded_fixed : rdata;

  dor_reg_rsp u_reg_rsp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (reg_req_i.valid),
    .write_i       (reg_req_i.write),
    .rdata_i       (rsp_data),
    .err_i         (!mapped || (coded && coded_double)),
    .rsp_o         (reg_rsp_o),
    .tmr_mismatch_o(rsp_mismatch)
  );

  `DOR_ASSERT(ResponseOneCycleLater_A, reg_req_i.valid |=> reg_rsp_o.valid)
  `DOR_ASSERT(NoResponseWithoutRequest_A, !reg_req_i.valid |=> !reg_rsp_o.valid)
  `DOR_ASSERT(LatchFreezesSeq_A, latch |=> snap_seq_q == $past(set_seq_i))
  `DOR_ASSERT_KNOWN(RequestValidKnown_A, reg_req_i.valid)

endmodule
