// SPI manager: one programmed read per start, any of the four SPI modes.
//
// We send the command byte then zeros for the data bytes, toggling SCLK every
// half period, and shift MISO in on the sampling edges of the chosen mode.
// The received data is left-aligned so that data byte 0 lands in the top byte.
// A new start is taken only while idle. The settings that a read needs are copied
// at its start into a triplicated register, which neither a register write nor a
// single upset can change during the read. The transfer state, the shift register
// included, is triplicated too, since the data of a read is checked only for
// range, rate and repeats.
`include "dor_assert.svh"

module dor_spi_mgr
  import dor_periph_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    start_i,
  input  spi_cfg_t                cfg_i,
  output logic                    busy_o,
  output logic                    done_o,
  output logic     [SpiDataW-1:0] data_o,
  output logic                    sclk_o,
  output logic                    cs_no,
  output logic                    mosi_o,
  input  logic                    miso_i,
  output logic                    tmr_mismatch_o
);

  localparam int unsigned BitCountW = $clog2((SpiMaxData + 1) * ByteW * 2 + 1);

  typedef enum logic [1:0] {
    SPI_IDLE,
    SPI_SETUP,
    SPI_XFER,
    SPI_HOLD
  } spi_state_e;

  spi_state_e state_q, state_d;
  // Copy mismatches of the triplicated registers
  logic cfg_mismatch;
  logic xfer_mismatch;

  assign tmr_mismatch_o = cfg_mismatch || xfer_mismatch;

  // Settings that the transfer still needs after its start
  typedef struct packed {
    logic [SpiHalfW-1:0]  half_period;
    logic                 cpha;
    logic [SpiCountW-1:0] num_bytes;
  } xfer_cfg_t;

  localparam xfer_cfg_t XferCfgReset = '{
      half_period: SpiCfgReset.half_period,
      cpha: SpiCfgReset.cpha,
      num_bytes: SpiCfgReset.num_bytes
  };

  xfer_cfg_t cfg_q;
  xfer_cfg_t cfg_d;
  logic cfg_load;
  logic [SpiHalfW-1:0] half_count_q, half_count_d;
  logic [BitCountW-1:0] edge_q, edge_d;
  logic [BitCountW-1:0] last_edge;
  logic [ByteW-1:0] command_q, command_d;
  logic [SpiDataW-1:0] shift_q, shift_d;
  logic sclk_q, sclk_d;
  logic cs_n_q, cs_n_d;
  logic mosi_q, mosi_d;
  logic done_q, done_d;
  logic [SpiHalfW-1:0] half_len;
  logic half_end;
  logic sample_edge;
  logic shift_edge;
  logic [SpiCountW-1:0] num_bytes;

  // Clamped settings
  assign num_bytes = (cfg_q.num_bytes > SpiCountW'(SpiMaxData)) ? SpiCountW'(SpiMaxData)
                                                                 : cfg_q.num_bytes;
  assign half_len  = (cfg_q.half_period < SpiHalfW'(SpiHalfMin)) ? SpiHalfW'(SpiHalfMin)
                                                                 : cfg_q.half_period;
  assign last_edge = BitCountW'((32'(num_bytes) + 1) * ByteW * 2 - 1);
  assign half_end = (half_count_q == half_len - 1'b1);

  // Edge e toggles SCLK. Modes 0 and 2 sample on even edges, 1 and 3 on odd ones.
  assign sample_edge = (edge_q[0] == cfg_q.cpha);
  assign shift_edge = !sample_edge;

  always_comb begin
    state_d      = state_q;
    half_count_d = half_count_q;
    edge_d       = edge_q;
    command_d    = command_q;
    shift_d      = shift_q;
    sclk_d       = sclk_q;
    cs_n_d       = cs_n_q;
    mosi_d       = mosi_q;
    done_d       = 1'b0;

    unique case (state_q)
      SPI_IDLE: begin
        sclk_d = cfg_i.cpol;
        if (start_i) begin
          command_d    = cfg_i.command;
          half_count_d = '0;
          edge_d       = '0;
          cs_n_d       = 1'b0;
          state_d      = SPI_SETUP;
          // Mode 0 and 2 put the first bit out with chip select
          mosi_d       = cfg_i.cpha ? 1'b0 : cfg_i.command[ByteW-1];
          if (!cfg_i.cpha) begin
            command_d = cfg_i.command << 1;
          end
        end
      end

      SPI_SETUP: begin
        half_count_d = half_count_q + 1'b1;
        if (half_end) begin
          half_count_d = '0;
          state_d      = SPI_XFER;
          sclk_d       = !sclk_q;
          if (cfg_q.cpha) begin
            mosi_d    = command_q[ByteW-1];
            command_d = command_q << 1;
          end else begin
            shift_d = {shift_q[SpiDataW-2:0], miso_i};
          end
        end
      end

      SPI_XFER: begin
        half_count_d = half_count_q + 1'b1;
        if (half_end) begin
          half_count_d = '0;
          if (edge_q == last_edge) begin
            state_d = SPI_HOLD;
          end else begin
            edge_d = edge_q + 1'b1;
            sclk_d = !sclk_q;
            // edge_q + 1 is the edge taken now, so its kind is the opposite of edge_q
            if (shift_edge) begin
              shift_d = {shift_q[SpiDataW-2:0], miso_i};
            end else begin
              mosi_d    = command_q[ByteW-1];
              command_d = command_q << 1;
            end
          end
        end
      end

      SPI_HOLD: begin
        half_count_d = half_count_q + 1'b1;
        cs_n_d       = 1'b1;
        if (half_end) begin
          half_count_d = '0;
          mosi_d       = 1'b0;
          done_d       = 1'b1;
          state_d      = SPI_IDLE;
        end
      end

      default: state_d = SPI_IDLE;
    endcase
  end

  // Transfer copy of the settings
  assign cfg_load = (state_q == SPI_IDLE) && start_i;
  assign cfg_d = '{half_period: cfg_i.half_period, cpha: cfg_i.cpha, num_bytes: cfg_i.num_bytes};

  dor_tmr_reg #(
    .Width     ($bits(xfer_cfg_t)),
    .ResetValue(XferCfgReset)
  ) u_cfg (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (cfg_load),
    .d_i       (cfg_d),
    .q_o       (cfg_q),
    .mismatch_o(cfg_mismatch)
  );

  // Transfer state
  //
  // SCLK, chip select and MOSI leave through the voter. One upset copy never moves the voted
  // value, so the pins see no glitch from it.
  typedef struct packed {
    spi_state_e           state;
    logic [SpiHalfW-1:0]  half_count;
    logic [BitCountW-1:0] edge_count;
    logic [ByteW-1:0]     command;
    logic [SpiDataW-1:0]  shift;
    logic                 sclk;
    logic                 cs_n;
    logic                 mosi;
    logic                 done;
  } xfer_state_t;

  localparam xfer_state_t XferStateReset = '{
      state: SPI_IDLE,
      half_count: '0,
      edge_count: '0,
      command: '0,
      shift: '0,
      sclk: 1'b0,
      cs_n: 1'b1,
      mosi: 1'b0,
      done: 1'b0
  };

  xfer_state_t xfer_q;
  xfer_state_t xfer_d;

  assign xfer_d = '{
          state: state_d,
          half_count: half_count_d,
          edge_count: edge_d,
          command: command_d,
          shift: shift_d,
          sclk: sclk_d,
          cs_n: cs_n_d,
          mosi: mosi_d,
          done: done_d
      };

  dor_tmr_reg #(
    .Width     ($bits(xfer_state_t)),
    .ResetValue(XferStateReset)
  ) u_xfer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (xfer_d),
    .q_o       (xfer_q),
    .mismatch_o(xfer_mismatch)
  );

  assign state_q      = xfer_q.state;
  assign half_count_q = xfer_q.half_count;
  assign edge_q       = xfer_q.edge_count;
  assign command_q    = xfer_q.command;
  assign shift_q      = xfer_q.shift;
  assign sclk_q       = xfer_q.sclk;
  assign cs_n_q       = xfer_q.cs_n;
  assign mosi_q       = xfer_q.mosi;
  assign done_q       = xfer_q.done;

  // Left-align the data bytes
  always_comb begin
    data_o = shift_q << (ByteW * (SpiMaxData - 32'(num_bytes)));
  end

  assign busy_o = (state_q != SPI_IDLE);
  assign done_o = done_q;
  assign sclk_o = sclk_q;
  assign cs_no  = cs_n_q;
  assign mosi_o = mosi_q;

  `DOR_ASSERT(StartOnlyWhenIdle_A, start_i |-> state_q == SPI_IDLE)
  `DOR_ASSERT(SelectedInXfer_A, (state_q == SPI_XFER) |-> !cs_n_q)
  `DOR_ASSERT(DoneEndsTransfer_A, done_q |-> cs_n_q)
  `DOR_ASSERT_KNOWN(ChipSelectKnown_A, cs_n_q)

endmodule
