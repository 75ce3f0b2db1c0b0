// Types, register offsets and helpers of the sensor and actuator units
package dor_periph_pkg;

  import dor_pkg::*;

  // Common widths
  localparam int unsigned RegOffW = 12;
  localparam int unsigned ByteW = 8;
  localparam int unsigned AxisW = 16;
  localparam int unsigned NumAxes = 3;
  localparam int unsigned CntW = 8;
  localparam int unsigned Crc16W = 16;
  localparam int unsigned MaxPeriph = 8;

  typedef logic [ByteW-1:0] byte_t;
  typedef logic [Crc16W-1:0] crc16_t;
  typedef logic [CntW-1:0] health_cnt_t;
  typedef logic signed [AxisW-1:0] axis_t;
  typedef logic [RegOffW-1:0] reg_off_t;

  // CRC-16/CCITT as used by the star tracker and the wheels
  localparam crc16_t Crc16Poly = 16'h1021;
  localparam crc16_t Crc16Init = 16'hFFFF;

  // UART bit time at 1 Mbaud and 64 MHz
  localparam int unsigned BaudDivW = 12;
  localparam int unsigned BaudDivReset = 64;
  localparam int unsigned BaudDivMin = 8;

  // ---------------------------------------------------------------------------
  // Sensor unit
  // ---------------------------------------------------------------------------

  // SPI read: a command byte then up to eight data bytes
  localparam int unsigned SpiMaxData = 8;
  localparam int unsigned SpiDataW = SpiMaxData * ByteW;
  localparam int unsigned SpiCountW = 4;
  localparam int unsigned SpiHalfW = 8;
  localparam int unsigned SpiHalfMin = 2;
  localparam int unsigned GyroBytes = 6;

  typedef struct packed {
    logic [SpiHalfW-1:0]  half_period;  // SCLK half period in cycles
    logic                 cpha;
    logic                 cpol;
    logic [SpiCountW-1:0] num_bytes;    // data bytes after the command
    byte_t                command;
  } spi_cfg_t;

  // Per-channel check limits, shared by the three axes, in register layout
  typedef struct packed {
    axis_t maximum;
    axis_t minimum;
  } sensor_range_t;

  typedef struct packed {
    health_cnt_t      stale_ticks;
    health_cnt_t      stuck_count;  // 0 disables the repeat count
    logic [AxisW-1:0] rate;
  } sensor_limits_t;

  typedef struct packed {
    sensor_range_t  range;
    sensor_limits_t limits;
  } sensor_check_cfg_t;

  // Sample and frame words carry the SECDED (39,32) check bits of the TCMs to the register read
  localparam int unsigned WordCheckW = 7;

  typedef logic [WordCheckW-1:0] word_check_t;

  // Flags of one checked sample
  typedef struct packed {
    logic               valid;       // at least one transfer completed
    logic               fresh;       // new since the last latch
    logic               stale;
    logic [NumAxes-1:0] range_fail;
    logic [NumAxes-1:0] rate_fail;
    logic [NumAxes-1:0] stuck_fail;
    logic [NumAxes-1:0] axis_good;
  } sample_flags_t;

  // Check bits of the three words that software reads: x and y, z and extra, stamp
  typedef struct packed {
    word_check_t stamp;
    word_check_t z;
    word_check_t xy;
  } sample_check_t;

  typedef struct packed {
    sample_check_t                 check;
    logic [NumAxes-1:0][AxisW-1:0] axis;   // x, y, z
    logic [AxisW-1:0]              extra;  // data bytes 6 and 7
    word_t                         stamp;
  } sample_words_t;

  // One checked sample of an SPI channel
  typedef struct packed {
    sample_flags_t flags;
    sample_words_t words;
  } sensor_sample_t;

  typedef struct packed {
    health_cnt_t stale;
    health_cnt_t stuck;
    health_cnt_t rate;
    health_cnt_t range;
  } spi_health_t;

  // Voter result per axis
  typedef enum logic [1:0] {
    VOTE_NONE   = 2'd0,  // no good sample: invalid
    VOTE_SINGLE = 2'd1,  // one good sample: degraded
    VOTE_MEAN   = 2'd2,
    VOTE_MEDIAN = 2'd3
  } vote_kind_e;

  typedef struct packed {
    vote_kind_e [NumAxes-1:0]      kind;
    logic [NumAxes-1:0][AxisW-1:0] axis;
    word_t                         stamp;
  } vote_result_t;

  // Star-tracker frames
  localparam byte_t TrackerSync = 8'h7E;
  localparam int unsigned FrameMaxLen = 32;
  localparam int unsigned FrameLenW = 6;
  localparam int unsigned FrameWords = FrameMaxLen / 4;
  localparam int unsigned GapW = 16;
  localparam int unsigned GapReset = 1280;

  typedef struct packed {
    logic [BaudDivW-1:0] baud_div;
    logic [GapW-1:0]     gap_limit;
  } uart_cfg_t;

  typedef struct packed {
    logic                 valid;
    logic                 fresh;
    logic [FrameLenW-1:0] length;
  } frame_info_t;

  typedef struct packed {
    word_check_t [FrameWords-1:0]      payload_check;
    word_check_t                       stamp_check;
    word_t                             stamp;
    logic [FrameMaxLen-1:0][ByteW-1:0] payload;
  } frame_words_t;

  typedef struct packed {
    frame_info_t  info;
    frame_words_t words;
  } tracker_frame_t;

  typedef struct packed {
    health_cnt_t timeout;
    health_cnt_t overrun;
    health_cnt_t framing;
    health_cnt_t crc;
  } uart_health_t;

  localparam int unsigned FrameCntW = 16;

  typedef struct packed {
    logic [FrameCntW-1:0] junk;
    logic [FrameCntW-1:0] good;
  } uart_count_t;

  // Sensor register map (byte offsets in the block)
  localparam reg_off_t SensCtrl = 12'h000;
  localparam reg_off_t SensStatus = 12'h004;
  localparam reg_off_t SensSnapLatch = 12'h008;
  localparam reg_off_t SensSnapSeq = 12'h00C;
  localparam reg_off_t SensVoteXy = 12'h010;
  localparam reg_off_t SensVoteZ = 12'h014;
  localparam reg_off_t SensVoteStatus = 12'h018;
  localparam reg_off_t SensVoteTime = 12'h01C;

  localparam reg_off_t SensSpiBase = 12'h100;
  localparam int unsigned SensSpiStrideW = 5;
  localparam reg_off_t SensSpiCfg = 12'h000;
  localparam reg_off_t SensSpiRange = 12'h004;
  localparam reg_off_t SensSpiCheck = 12'h008;
  localparam reg_off_t SensSpiHealth = 12'h00C;
  localparam reg_off_t SensSpiSnapXy = 12'h010;
  localparam reg_off_t SensSpiSnapZ = 12'h014;
  localparam reg_off_t SensSpiFlags = 12'h018;
  localparam reg_off_t SensSpiTime = 12'h01C;

  localparam reg_off_t SensUartBase = 12'h400;
  localparam int unsigned SensUartStrideW = 7;
  localparam reg_off_t SensUartCfg = 12'h000;
  localparam reg_off_t SensUartHealth = 12'h004;
  localparam reg_off_t SensUartCount = 12'h008;
  localparam reg_off_t SensUartInfo = 12'h00C;
  localparam reg_off_t SensUartTime = 12'h010;
  localparam reg_off_t SensUartData = 12'h040;

  // CTRL fields
  localparam int unsigned CtrlSpiEnLsb = 0;
  localparam int unsigned CtrlUartEnLsb = 8;
  localparam int unsigned CtrlLatchBit = 31;

  // Register reset values
  localparam spi_cfg_t SpiCfgReset = '{
      half_period: SpiHalfW'(4),
      cpha: 1'b0,
      cpol: 1'b0,
      num_bytes: SpiCountW'(GyroBytes),
      command: 8'h00
  };

  localparam sensor_check_cfg_t SensorCheckReset = '{
      range: '{maximum: 16'sh7FFF, minimum: 16'sh8000},
      limits: '{stale_ticks: 8'd1, stuck_count: 8'd0, rate: 16'hFFFF}
  };

  localparam uart_cfg_t UartCfgReset = '{
      baud_div: BaudDivW'(BaudDivReset),
      gap_limit: GapW'(GapReset)
  };

  // ---------------------------------------------------------------------------
  // Actuator unit
  // ---------------------------------------------------------------------------

  localparam int unsigned CmdW = 16;
  localparam int unsigned CheckW = 2;
  localparam int unsigned PeriodW = 16;
  localparam int unsigned DeadW = 8;
  localparam int unsigned SeqW = 8;

  // A command or duty with one even-parity bit per byte
  typedef struct packed {
    logic signed [CmdW-1:0] value;
    logic [CheckW-1:0]      check;
  } act_word_t;

  function automatic logic [CheckW-1:0] act_check_bits(logic [CmdW-1:0] value);
    return {^value[CmdW-1:ByteW], ^value[ByteW-1:0]};
  endfunction

  function automatic act_word_t act_word(logic [CmdW-1:0] value);
    act_word_t word;
    word.value = value;
    word.check = act_check_bits(value);
    return word;
  endfunction

  function automatic logic act_word_ok(act_word_t word);
    return word.check == act_check_bits(word.value);
  endfunction

  localparam act_word_t ActZero = '{value: '0, check: '0};

  typedef struct packed {
    logic [CmdW-1:0] slew;       // largest step per release
    logic [CmdW-1:0] magnitude;  // largest absolute value
  } act_limit_t;

  localparam act_limit_t ActLimitReset = '{slew: 16'hFFFF, magnitude: 16'h7FFF};

  typedef struct packed {
    logic [DeadW-1:0]   dead_time;
    logic [PeriodW-1:0] period;
  } pwm_cfg_t;

  localparam pwm_cfg_t PwmCfgReset = '{dead_time: 8'd16, period: 16'd6400};

  // Torquer gate bits inside mtq_gate_o[m]
  localparam int unsigned GateAHigh = 0;
  localparam int unsigned GateALow = 1;
  localparam int unsigned GateBHigh = 2;
  localparam int unsigned GateBLow = 3;
  localparam int unsigned NumGates = 4;

  // Wheel frame
  localparam byte_t WheelSync = 8'hA5;
  localparam int unsigned WheelFrameBytes = 7;
  localparam int unsigned SafeGapBits = 32;

  // Channel numbers in flags and error details: wheels from 0, torquers from 4
  localparam int unsigned MaxWheel = 4;
  localparam int unsigned MaxMtq = 4;
  localparam int unsigned NumActChan = MaxWheel + MaxMtq;
  localparam int unsigned ActChanW = $clog2(NumActChan);

  // Error detail bits: an applied value that failed its check and was set to zero, and a wheel
  // frame cut a second time in a row and not sent again
  localparam int unsigned ActDetailAppliedBit = 8;
  localparam int unsigned ActDetailAbandonBit = 9;

  // Actuator register map
  localparam reg_off_t ActRelease = 12'h000;
  localparam reg_off_t ActStatus = 12'h004;
  localparam reg_off_t ActClamp = 12'h008;
  localparam reg_off_t ActCheckErr = 12'h00C;
  localparam reg_off_t ActBaudDiv = 12'h010;

  localparam reg_off_t ActWheelBase = 12'h100;
  localparam int unsigned ActStrideW = 4;
  localparam reg_off_t ActChanCmd = 12'h000;
  localparam reg_off_t ActChanLimit = 12'h004;
  localparam reg_off_t ActChanApplied = 12'h008;
  localparam reg_off_t ActChanPwm = 12'h00C;
  localparam reg_off_t ActMtqBase = 12'h200;

  // Status and flag fields
  localparam int unsigned StatusSafeBit = 31;
  localparam int unsigned ClampSlewLsb = 16;

  // Byte-lane write of a register
  function automatic word_t apply_strb(word_t old_value, word_t new_value, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[b*ByteW+:ByteW] = strb[b] ? new_value[b*ByteW+:ByteW] : old_value[b*ByteW+:ByteW];
    end
    return result;
  endfunction

  // Saturating health counter step
  function automatic health_cnt_t sat_inc(health_cnt_t count, logic enable);
    return (enable && count != '1) ? count + 1'b1 : count;
  endfunction

endpackage
