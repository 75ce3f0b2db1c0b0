// AHB-Lite subordinate: memory, mailbox and a popping device, with wait states, errors and a stuck HREADY
module dor_ahb_sub
  import dor_tb_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [31:0] haddr_i,
  input  logic [1:0]  htrans_i,
  input  logic        hwrite_i,
  input  logic [2:0]  hsize_i,
  input  logic [31:0] hwdata_i,
  output logic [31:0] hrdata_o,
  output logic        hready_o,
  output logic        hresp_o
);

  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned cycle;
    bit          err;
  } write_t;

  // Reads in the order of their address phases; done is set when the data phase ends
  typedef struct {
    logic [31:0] addr;
    bit          done;
    bit          err;
  } read_t;

  // Settings, changed by the test
  int unsigned wait_min = 0;
  int unsigned wait_max = 0;
  logic [31:0] error_lo = 32'hFFFF_FFFF;
  logic [31:0] error_hi = 32'h0000_0000;
  logic [31:0] stuck_addr = 32'h0000_0000;
  bit stuck_enable = 1'b0;
  // Keeps a data phase waiting while set; set it only while HREADY is low
  bit hold = 1'b0;
  // The popping device, and one word whose reads take their own wait states when set
  logic [31:0] fifo_addr = FifoDevAddr;
  logic [31:0] slow_read_addr = 32'h0000_0000;
  int slow_read_wait = -1;

  // Observations
  logic [31:0] memory[logic [29:0]];
  write_t writes[$];
  read_t reads[$];
  bit mailbox_written;
  logic [31:0] mailbox_value;
  int unsigned fifo_pops;
  int unsigned read_count;
  int unsigned write_count;
  int unsigned error_count;
  bit stuck;
  int unsigned cycle;

  typedef enum logic [1:0] {
    IDLE,
    DATA,
    ERROR_FIRST,
    ERROR_SECOND
  } phase_e;

  phase_e phase;
  logic [31:0] data_addr;
  logic data_write;
  logic [2:0] data_size;
  int unsigned wait_left;

  function automatic logic [3:0] lanes(logic [31:0] addr, logic [2:0] size);
    unique case (size)
      3'd0: return 4'b0001 << addr[1:0];
      3'd1: return 4'b0011 << {addr[1], 1'b0};
      default: return 4'b1111;
    endcase
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    if (addr[31:2] == fifo_addr[31:2]) return 32'hF1F0_0000 + fifo_pops;
    if (memory.exists(addr[31:2])) return memory[addr[31:2]];
    return 32'h0000_0000;
  endfunction

  // Testbench access to the model
  function automatic void poke(logic [31:0] addr, logic [31:0] data);
    memory[addr[31:2]] = data;
  endfunction

  function automatic void clear_mailbox();
    mailbox_written = 1'b0;
  endfunction

  function automatic bit in_error_range(logic [31:0] addr);
    return addr >= error_lo && addr <= error_hi;
  endfunction

  // Address and data phases
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase <= IDLE;
      hready_o <= 1'b1;
      hresp_o <= 1'b0;
      hrdata_o <= '0;
      wait_left = 0;
      stuck <= 1'b0;
      cycle = 0;
    end else begin
      cycle++;

      // Data phase ends in this edge when HREADY was high
      if (phase == DATA && hready_o) begin
        if (data_write) begin
          logic [3:0] strb;
          logic [31:0] old_word;
          strb = lanes(data_addr, data_size);
          old_word = memory.exists(data_addr[31:2]) ? memory[data_addr[31:2]] : '0;
          for (int b = 0; b < 4; b++) begin
            if (strb[b]) old_word[8*b+:8] = hwdata_i[8*b+:8];
          end
          memory[data_addr[31:2]] = old_word;
          writes.push_back('{addr: data_addr, data: hwdata_i, strb: strb, cycle: cycle, err: 1'b0});
          write_count++;
          if (data_addr == MailboxAddr) begin
            mailbox_written = 1'b1;
            mailbox_value = hwdata_i;
          end
        end else begin
          read_count++;
          if (data_addr[31:2] == fifo_addr[31:2]) fifo_pops++;
          if (reads.size() > 0) reads[$].done = 1'b1;
        end
        phase <= IDLE;
      end
      if (phase == ERROR_SECOND) begin
        if (!data_write && reads.size() > 0) reads[$].done = 1'b1;
        phase <= IDLE;
      end

      // A write answered with ERROR still left the manager; its data is on the bus now
      if (phase == ERROR_FIRST && data_write) begin
        writes.push_back('{addr: data_addr, data: hwdata_i, strb: lanes(data_addr, data_size),
                           cycle: cycle, err: 1'b1});
      end

      // New address phase
      if (hready_o && htrans_i[1]) begin
        data_addr = haddr_i;
        data_write = hwrite_i;
        data_size = hsize_i;
        wait_left = (wait_max > wait_min) ? wait_min + $urandom_range(wait_max - wait_min)
                                          : wait_min;
        if (!hwrite_i && slow_read_wait >= 0 && haddr_i[31:2] == slow_read_addr[31:2]) begin
          wait_left = slow_read_wait;
        end
        if (stuck_enable && haddr_i[31:2] == stuck_addr[31:2]) stuck <= 1'b1;
        if (!hwrite_i) reads.push_back('{addr: haddr_i, done: 1'b0, err: in_error_range(haddr_i)});
        if (in_error_range(haddr_i)) begin
          phase <= ERROR_FIRST;
          hready_o <= 1'b0;
          hresp_o <= 1'b1;
          error_count++;
        end else begin
          phase <= DATA;
          hresp_o <= 1'b0;
          hready_o <= (wait_left == 0) && !(stuck_enable && haddr_i[31:2] == stuck_addr[31:2]);
          hrdata_o <= hwrite_i ? 32'hDEAD_DA7A : read_word(haddr_i);
        end
      end else if (phase == ERROR_FIRST) begin
        phase <= ERROR_SECOND;
        hready_o <= 1'b1;
      end else if (phase == DATA && !hready_o) begin
        if (wait_left > 0) wait_left--;
        hready_o <= (wait_left == 0) && !stuck && !hold;
        if (!data_write) hrdata_o <= read_word(data_addr);
      end else begin
        hready_o <= !stuck;
        hresp_o <= 1'b0;
      end
    end
  end

  // AHB-Lite rule on the manager: an address phase seen with HREADY low is driven unchanged
  // until HREADY is high. The first cycle of an ERROR response, where a manager may cancel, and
  // the power-on reset, which resets this model too, are the only exceptions.
  int unsigned protocol_errors;
  logic        waiting;
  logic [31:0] waiting_addr;
  logic        waiting_write;
  logic [2:0]  waiting_size;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting <= 1'b0;
    end else begin
      if (waiting && (htrans_i != 2'b10 || haddr_i != waiting_addr || hwrite_i != waiting_write ||
                      hsize_i != waiting_size)) begin
        protocol_errors++;
        $error("AHB address phase to %08h (write %0b) changed while HREADY was low: HTRANS %02b HADDR %08h",
               waiting_addr, waiting_write, htrans_i, haddr_i);
      end
      waiting       <= htrans_i == 2'b10 && !hready_o && !hresp_o;
      waiting_addr  <= haddr_i;
      waiting_write <= hwrite_i;
      waiting_size  <= hsize_i;
    end
  end

endmodule
