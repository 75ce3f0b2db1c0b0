// APB4 subordinate and register fabric testbench
`include "dor_tb_flip.svh"
`timescale 1ns / 1ps

module tb_apb_regbus;
  import dor_pkg::*;

  localparam int unsigned          ItcmBytes  = 32768;
  localparam int unsigned          DtcmBytes  = 32768;
  localparam int unsigned          NumBlocks  = NumDevBlocks;
  localparam logic [NumBlocks-1:0] Populated  = 6'b10_1111;
  localparam int unsigned          ApbMaxWait = 16;
  localparam int unsigned          RegWords   = 16;
  localparam logic [11:0]          ErrOffset  = 12'h0FC;
  localparam word_t                BadTcmAddr = 32'h0000_0040;
  localparam longint               Watchdog   = 300000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #7.8125 clk = ~clk;

  // APB pins
  logic        psel, penable, pwrite;
  logic [31:0] paddr, pwdata, prdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready, pslverr;

  tcm_req_t    itcm_req, dtcm_req;
  logic        itcm_ready, dtcm_ready;
  tcm_rsp_t    itcm_rsp, dtcm_rsp;
  reg_req_t    apb_reg_req, data_req;
  logic        apb_reg_ready, data_ready;
  reg_rsp_t    apb_reg_rsp, data_rsp;
  reg_req_t [NumBlocks-1:0] block_req;
  reg_rsp_t [NumBlocks-1:0] block_rsp;

  dor_apb_sub #(
    .ItcmBytes(ItcmBytes),
    .DtcmBytes(DtcmBytes)
  ) u_apb (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .paddr_i     (paddr),
    .pwdata_i    (pwdata),
    .pstrb_i     (pstrb),
    .pprot_i     (pprot),
    .prdata_o    (prdata),
    .pready_o    (pready),
    .pslverr_o   (pslverr),
    .itcm_req_o  (itcm_req),
    .itcm_ready_i(itcm_ready),
    .itcm_rsp_i  (itcm_rsp),
    .dtcm_req_o  (dtcm_req),
    .dtcm_ready_i(dtcm_ready),
    .dtcm_rsp_i  (dtcm_rsp),
    .reg_req_o   (apb_reg_req),
    .reg_ready_i (apb_reg_ready),
    .reg_rsp_i   (apb_reg_rsp)
  );

  dor_regbus #(
    .NumBlocks (NumBlocks),
    .Populated (Populated),
    .ApbMaxWait(ApbMaxWait)
  ) u_regbus (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .data_req_i  (data_req),
    .data_ready_o(data_ready),
    .data_rsp_o  (data_rsp),
    .apb_req_i   (apb_reg_req),
    .apb_ready_o (apb_reg_ready),
    .apb_rsp_o   (apb_reg_rsp),
    .block_req_o (block_req),
    .block_rsp_i (block_rsp)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: test did not finish");
  end

  function automatic word_t merge(word_t old_data, word_t new_data, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[b*8+:8] = strb[b] ? new_data[b*8+:8] : old_data[b*8+:8];
    end
    return result;
  endfunction

  // Register blocks: a few words each, one offset that answers with an error
  word_t block_regs[NumBlocks][RegWords];
  int    block_order[$];
  word_t apb_block_rdata[$];

  for (genvar b = 0; b < NumBlocks; b++) begin : g_block
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        block_rsp[b] <= '0;
      end else begin
        block_rsp[b] <= '0;
        if (block_req[b].valid) begin
          int index;
          index = int'(block_req[b].addr[5:2]);
          block_order.push_back(b * 1000 + int'(block_req[b].src));
          if (!Populated[b]) fail($sformatf("request reached missing block %0d", b));
          if (block_req[b].addr[11:0] == ErrOffset) begin
            block_rsp[b] <= '{valid: 1'b1, rdata: '0, err: 1'b1};
          end else begin
            block_rsp[b] <= '{valid: 1'b1, rdata: block_regs[b][index], err: 1'b0};
            if (block_req[b].src == REG_SRC_APB && !block_req[b].write) begin
              apb_block_rdata.push_back(block_regs[b][index]);
            end
            if (block_req[b].write) begin
              block_regs[b][index] = merge(block_regs[b][index], block_req[b].wdata,
                                           block_req[b].strb);
            end
          end
        end
      end
    end
  end

  // TCM ports: random ready, data two cycles after the grant
  word_t    tcm_mem[2][word_t];
  tcm_rsp_t tcm_pipe[2][2];

  function automatic word_t tcm_read(int tcm, word_t addr);
    word_t key;
    key = {addr[31:2], 2'b00};
    return tcm_mem[tcm].exists(key) ? tcm_mem[tcm][key] : ~key;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itcm_ready <= 1'b0;
      dtcm_ready <= 1'b0;
      tcm_pipe   <= '{default: '0};
    end else begin
      tcm_pipe[0][1] <= tcm_pipe[0][0];
      tcm_pipe[1][1] <= tcm_pipe[1][0];
      tcm_pipe[0][0] <= '0;
      tcm_pipe[1][0] <= '0;
      if (itcm_req.valid && itcm_ready) begin
        if (itcm_req.addr >= ItcmBytes) fail("ITCM offset out of range");
        if (itcm_req.write) begin
          tcm_mem[0][{itcm_req.addr[31:2], 2'b00}] = merge(tcm_read(0, itcm_req.addr),
                                                         itcm_req.wdata, itcm_req.strb);
        end else begin
          tcm_pipe[0][0] <= '{valid: 1'b1, rdata: tcm_read(0, itcm_req.addr),
                              ecc_err: itcm_req.addr == BadTcmAddr};
        end
      end
      if (dtcm_req.valid && dtcm_ready) begin
        if (dtcm_req.addr >= DtcmBytes) fail("DTCM offset out of range");
        if (dtcm_req.write) begin
          tcm_mem[1][{dtcm_req.addr[31:2], 2'b00}] = merge(tcm_read(1, dtcm_req.addr),
                                                         dtcm_req.wdata, dtcm_req.strb);
        end else begin
          tcm_pipe[1][0] <= '{valid: 1'b1, rdata: tcm_read(1, dtcm_req.addr), ecc_err: 1'b0};
        end
      end
      itcm_ready <= ($urandom_range(3) != 0);
      dtcm_ready <= ($urandom_range(3) != 0);
    end
  end

  assign itcm_rsp = tcm_pipe[0][1];
  assign dtcm_rsp = tcm_pipe[1][1];

  // Data side: device loads and drains, one response a cycle after acceptance
  int    data_rsp_due[$];
  bit    data_traffic;
  bit    data_manual;

  always @(posedge clk) begin
    if (rst_n) begin
      if (data_rsp.valid) begin
        if (data_rsp_due.size() == 0 || data_rsp_due[0] != cycle) fail("data-side response timing");
        if (data_rsp_due.size() != 0) void'(data_rsp_due.pop_front());
      end else if (data_rsp_due.size() != 0 && data_rsp_due[0] <= cycle) begin
        fail("data-side response missing");
        void'(data_rsp_due.pop_front());
      end
      if (data_req.valid && data_ready) data_rsp_due.push_back(int'(cycle) + 1);
      if (!data_manual && (!data_req.valid || data_ready)) begin
        data_req <= '0;
        if (data_traffic && $urandom_range(99) < 70) begin
          data_req.valid <= 1'b1;
          data_req.write <= $urandom_range(1);
          data_req.addr  <= {4'($urandom_range(NumBlocks - 1)), 6'd0, 4'($urandom_range(3)), 2'b00};
          data_req.wdata <= $urandom();
          data_req.strb  <= 4'hF;
          data_req.src   <= $urandom_range(1) ? REG_SRC_CORE : REG_SRC_DRAIN;
        end
      end
    end else begin
      if (!data_manual) data_req <= '0;
      data_rsp_due.delete();
    end
  end

  // APB host
  task automatic apb_access(bit write, word_t addr, word_t wdata, logic [3:0] strb,
                            output word_t rdata, output bit slverr, output int waits);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (!pready);
    rdata  = prdata;
    slverr = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Fewest wait states seen, per kind of access
  int min_wait[string];

  function automatic void note_wait(string kind, int wait_states);
    if (!min_wait.exists(kind) || wait_states < min_wait[kind]) min_wait[kind] = wait_states;
  endfunction

  // Expected outcome of one APB access, from the memory map and the models
  task automatic check_access(bit write, word_t addr, word_t wdata, logic [3:0] strb);
    word_t   rdata, expected;
    bit      slverr, expect_err;
    int      waits;
    region_e region;
    int      block;
    region = addr_region(addr, ItcmBytes, DtcmBytes);
    block  = int'(addr[15:12]);
    expect_err = 1'b0;
    expected = '0;
    case (region)
      REGION_ITCM: begin
        expected = tcm_read(0, addr[14:0]);
        expect_err = !write && ({addr[31:2], 2'b00} == BadTcmAddr);
      end
      REGION_DTCM: expected = tcm_read(1, {17'd0, addr[14:0]});
      REGION_DEV: begin
        expect_err = (block >= NumBlocks) || !Populated[block] || (addr[11:0] == ErrOffset);
        if (!expect_err) expected = block_regs[block][addr[5:2]];
      end
      default: expect_err = 1'b1;
    endcase
    // A write that enables no byte to a mapped address changes nothing and ends without error
    if (write && strb == '0 && region inside {REGION_ITCM, REGION_DTCM, REGION_DEV}) begin
      expect_err = 1'b0;
    end
    apb_access(write, addr, wdata, strb, rdata, slverr, waits);
    case (region)
      REGION_ITCM, REGION_DTCM: if (!write || strb != 0) note_wait(write ? "tcm write" : "tcm read", waits - 1);
      REGION_DEV: if (!write || strb != 0) note_wait("register", waits - 1);
      default: note_wait("refused", waits - 1);
    endcase
    if (slverr != expect_err) begin
      fail($sformatf("%s %08h: PSLVERR %0b, expected %0b", write ? "write" : "read", addr, slverr,
                     expect_err));
    end
    if (!write && !expect_err && region == REGION_DEV) begin
      if (apb_block_rdata.size() == 0) fail("APB register read never reached its block");
      else expected = apb_block_rdata.pop_front();
    end
    if (!write && !expect_err && rdata != expected) begin
      fail($sformatf("read %08h: %08h, expected %08h", addr, rdata, expected));
    end
    if (write && !expect_err && region == REGION_DTCM && strb != 0) begin
      if (tcm_read(1, {17'd0, addr[14:0]}) != merge(expected, wdata, strb)) begin
        fail($sformatf("DTCM write %08h did not land", addr));
      end
    end
  endtask

  function automatic word_t random_addr();
    case ($urandom_range(7))
      0, 1: return {17'd0, 13'($urandom_range(8191)), 2'b00} & 32'h0000_7FFC;
      2: return DtcmBase + {$urandom_range(8191), 2'b00};
      3, 4: return DevBase + {$urandom_range(NumBlocks), 12'h000} + {$urandom_range(3), 2'b00};
      5: return DevBase + {$urandom_range(NumBlocks - 1), 12'h000} + ErrOffset;
      6: return AhbMemBase + {$urandom_range(255), 2'b00};
      default: return $urandom_range(1) ? 32'h0000_8000 : 32'h3000_0000;
    endcase
  endfunction

  task automatic test_random();
    data_traffic = 1'b1;
    for (int i = 0; i < 1500; i++) begin
      check_access($urandom_range(1), random_addr(), $urandom(),
                   $urandom_range(3) == 0 ? 4'($urandom()) : 4'hF);
    end
    data_traffic = 1'b0;
    // Wait states without contention, as documented
    if (min_wait["tcm read"] != 3 || min_wait["tcm write"] != 1 || min_wait["register"] != 2
        || min_wait["refused"] != 0) begin
      fail($sformatf("wait states: TCM read %0d, TCM write %0d, register %0d, refused %0d",
                     min_wait["tcm read"], min_wait["tcm write"], min_wait["register"],
                     min_wait["refused"]));
    end
  endtask

  // Upsets: one copy of a triplicated register takes a flipped bit at a falling edge in every
  // cycle, the fabric's response route while a response is pending and the subordinate's
  // transfer state and captured transfer, the fabric's ready flag and the APB wait count while
  // a transfer is in flight. Every access must be answered as without them.
  logic [255:0] upset_word;
  int upsets = 0;

  task automatic upset_copy(int unsigned group, int unsigned copy);
    case (group * 3 + copy)
      0: `DOR_TB_FLIP_COPY(u_regbus.u_route.copy_a_q, upset_word)
      1: `DOR_TB_FLIP_COPY(u_regbus.u_route.copy_b_q, upset_word)
      2: `DOR_TB_FLIP_COPY(u_regbus.u_route.copy_c_q, upset_word)
      3: `DOR_TB_FLIP_COPY(u_apb.u_capture.copy_a_q, upset_word)
      4: `DOR_TB_FLIP_COPY(u_apb.u_capture.copy_b_q, upset_word)
      5: `DOR_TB_FLIP_COPY(u_apb.u_capture.copy_c_q, upset_word)
      6: `DOR_TB_FLIP_COPY(u_apb.u_ctrl.copy_a_q, upset_word)
      7: `DOR_TB_FLIP_COPY(u_apb.u_ctrl.copy_b_q, upset_word)
      8: `DOR_TB_FLIP_COPY(u_apb.u_ctrl.copy_c_q, upset_word)
      9: `DOR_TB_FLIP_COPY(u_regbus.u_active.copy_a_q, upset_word)
      10: `DOR_TB_FLIP_COPY(u_regbus.u_active.copy_b_q, upset_word)
      11: `DOR_TB_FLIP_COPY(u_regbus.u_active.copy_c_q, upset_word)
      12: `DOR_TB_FLIP_COPY(u_regbus.u_apb_wait.copy_a_q, upset_word)
      13: `DOR_TB_FLIP_COPY(u_regbus.u_apb_wait.copy_b_q, upset_word)
      default: `DOR_TB_FLIP_COPY(u_regbus.u_apb_wait.copy_c_q, upset_word)
    endcase
  endtask

  task automatic upset_loop();
    forever begin
      @(negedge clk);
      if (u_regbus.rsp_pending_q) begin
        upset_copy(0, upsets % 3);
        upsets++;
      end else if (psel) begin
        upset_copy(1 + (upsets / 3) % 4, upsets % 3);
        upsets++;
      end
    end
  endtask

  // One copy of the read data register takes a flipped bit at the falling edge of every cycle
  // with PREADY high in a read. PRDATA must not move, and the host must read the right word.
  logic [255:0] rdata_word;
  logic [31:0]  rdata_before;
  int rdata_upsets = 0;

  task automatic rdata_upset_loop();
    forever begin
      @(negedge clk);
      if (psel && penable && pready && !pwrite) begin
        rdata_before = prdata;
        case (rdata_upsets % 3)
          0: `DOR_TB_FLIP_COPY(u_apb.u_rdata.copy_a_q, rdata_word)
          1: `DOR_TB_FLIP_COPY(u_apb.u_rdata.copy_b_q, rdata_word)
          default: `DOR_TB_FLIP_COPY(u_apb.u_rdata.copy_c_q, rdata_word)
        endcase
        if (prdata !== rdata_before) begin
          fail($sformatf("PRDATA moved from %08h to %08h with one copy flipped", rdata_before,
                         prdata));
        end
        rdata_upsets++;
      end
    end
  endtask

  task automatic test_upset();
    fork
      upset_loop();
      rdata_upset_loop();
    join_none
    test_random();
    disable fork;
    $display("upset: %0d upsets, %0d of them in the read data", upsets + rdata_upsets,
             rdata_upsets);
    if (upsets < 1000) fail($sformatf("only %0d upsets planted", upsets));
    if (rdata_upsets < 500) fail($sformatf("only %0d read data upsets planted", rdata_upsets));
  endtask

  // The APB wait count of one copy raised to the hold-off limit in the cycle a data-side write
  // and an APB write meet on one register: the data side must still go first
  localparam int unsigned ArbUpsetWait = ApbMaxWait;

  task automatic arb_upset();
    @(negedge clk);
    upset_word = 256'(ArbUpsetWait);
    case (upsets % 3)
      0: force u_regbus.u_apb_wait.copy_a_q = upset_word[$bits(u_regbus.u_apb_wait.copy_a_q)-1:0];
      1: force u_regbus.u_apb_wait.copy_b_q = upset_word[$bits(u_regbus.u_apb_wait.copy_b_q)-1:0];
      default: force u_regbus.u_apb_wait.copy_c_q = upset_word[$bits(u_regbus.u_apb_wait.copy_c_q)-1:0];
    endcase
    #0.1;
    release u_regbus.u_apb_wait.copy_a_q;
    release u_regbus.u_apb_wait.copy_b_q;
    release u_regbus.u_apb_wait.copy_c_q;
    upsets++;
  endtask

  // A data-side access and an APB access to one register presented in the same cycle
  task automatic test_order(bit upset);
    word_t rdata;
    bit    slverr;
    int    waits;
    data_traffic = 1'b0;
    data_manual = 1'b1;
    for (int n = 0; n < 20; n++) begin
      word_t addr;
      addr = DevBase + {4'(n % 4), 12'h000} + 32'h8;
      block_order.delete();
      fork
        apb_access(1'b1, addr, 32'hA000_0000 + n, 4'hF, rdata, slverr, waits);
        begin
          // Present the data-side write in the cycle the APB request reaches the fabric
          repeat (2) @(posedge clk);
          data_req <= '{valid: 1'b1, write: 1'b1, addr: 16'(addr), wdata: 32'hD000_0000 + n,
                        strb: 4'hF, src: REG_SRC_DRAIN};
          if (upset) arb_upset();
          @(posedge clk);
          data_req <= '0;
        end
      join
      repeat (2) @(posedge clk);
      if (block_order.size() != 2 || block_order[0] != (n % 4) * 1000 + int'(REG_SRC_DRAIN)
          || block_order[1] != (n % 4) * 1000 + int'(REG_SRC_APB)) begin
        fail("data side did not go first");
      end
      if (block_regs[n % 4][2] != 32'hA000_0000 + n) fail("APB write did not land last");
    end
    data_manual = 1'b0;
  endtask

  // Accesses in reset, in the first cycle after it, and a reset in mid-transfer
  int ready_in_reset;
  always @(posedge clk) begin
    if (!rst_n && pready) ready_in_reset++;
  end

  task automatic test_reset();
    word_t rdata;
    bit    slverr;
    int    waits;
    // A transfer started while reset is held completes only after reset
    rst_n <= 1'b0;
    @(posedge clk);
    psel    <= 1'b1;
    pwrite  <= 1'b1;
    paddr   <= DtcmBase + 32'h100;
    pwdata  <= 32'h5A5A_0001;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (pready) fail("PREADY high in the first cycle after reset");
    while (!pready) @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    if (tcm_read(1, 32'h100) != 32'h5A5A_0001) fail("write held across reset did not land");
    // Setup phase in the first cycle after reset
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= DevBase + 32'h1004;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    if (pslverr || prdata != block_regs[1][1]) fail("read in the first cycle after reset");
    apb_block_rdata.delete();
    psel    <= 1'b0;
    penable <= 1'b0;
    // Reset in the middle of traffic on both sides
    data_traffic = 1'b1;
    fork
      begin
        for (int i = 0; i < 5; i++) check_access(1'b0, DevBase + 32'h2004, '0, 4'h0);
      end
      begin
        repeat (7) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    apb_block_rdata.delete();
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < 50; i++) begin
      check_access($urandom_range(1), random_addr(), $urandom(), 4'hF);
    end
    data_traffic = 1'b0;
    if (ready_in_reset != 0) fail("PREADY high during reset");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = 3'b010;
    data_req = '0;
    data_traffic = 1'b0;
    data_manual = 1'b0;
    foreach (block_regs[b, i]) block_regs[b][i] = $urandom();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (test)
      "random": test_random();
      "upset":  test_upset();
      "order":  test_order(1'b0);
      "order_upset": test_order(1'b1);
      "reset":  test_reset();
      default:  fail($sformatf("unknown test %s", test));
    endcase
    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED %s", test);
    else $display("TEST FAILED %s: %0d errors", test, errors);
    $finish;
  end

endmodule
