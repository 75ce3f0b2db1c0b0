// Core testbench: behavioural TCMs and devices, every retire checked against the reference model
module tb_core;

  import dor_pkg::*;
  import dor_iss_pkg::*;

  localparam int unsigned ItcmWords = 16384;
  localparam int unsigned DtcmWords = 16384;
  localparam int unsigned TcmLoadDelay = 2;
  localparam word_t MailboxAddr = 32'h8000_0000;
  localparam int unsigned WarmUp = 8;

  typedef struct {
    tag_t       tag;
    word_t      addr;
    word_t      data;
    logic [3:0] strb;
  } store_t;

  typedef struct {
    longint unsigned due;
    word_t           data;
    logic            err;
    logic            ecc;
  } response_t;

  // Knobs
  string       hex_path;
  bit          small_build;
  int unsigned dev_latency;
  int unsigned fetch_stall;
  int unsigned dreq_stall;
  int unsigned issue_stall;
  int unsigned verify_delay;
  int unsigned max_cycles;
  int unsigned flush_every;
  int unsigned flush_on_div;
  int unsigned irq_every;
  int unsigned irq_id;
  word_t       load_err_addr;
  int unsigned min_irqs;
  int unsigned min_flushes;
  int unsigned inj_every;
  int unsigned inj_units;
  int unsigned min_flags;
  word_t       fetch_ecc_addr;
  word_t       load_ecc_addr;
  int unsigned reset_at;
  bit          verify_lag;
  bit          verified_before;

  // DUT ports
  logic        clk;
  logic        rst_n;
  fetch_req_t  fetch_req;
  logic        fetch_ready;
  fetch_rsp_t  fetch_rsp;
  dreq_t       dreq;
  logic        dreq_ready;
  drsp_t       drsp;
  kill_t       kill;
  retire_t     retire;
  csr_state_t  csr;
  logic        sync_wait;
  logic        stall;
  logic        flush;
  restore_t    restore;
  logic        restart;
  irq_req_t    irq;
  logic        all_verified;
  logic        drained;
  core_inj_t   inj;

  dor_core #(
      .Build(dor_build_pkg::DefaultBuild)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fetch_req_o   (fetch_req),
      .fetch_ready_i (fetch_ready),
      .fetch_rsp_i   (fetch_rsp),
      .dreq_o        (dreq),
      .dreq_ready_i  (dreq_ready),
      .drsp_i        (drsp),
      .kill_o        (kill),
      .retire_o      (retire),
      .csr_o         (csr),
      .sync_wait_o   (sync_wait),
      .stall_i       (stall),
      .flush_i       (flush),
      .restore_i     (restore),
      .restart_i     (restart),
      .irq_i         (irq),
      .all_verified_i(all_verified),
      .drained_i     (drained),
      .inj_i         (inj)
  );

  // Memories and devices
  word_t itcm[ItcmWords];
  word_t dtcm[DtcmWords];
  word_t ahb_mem[word_t];
  word_t dev_regs[word_t];

  longint unsigned cycle;
  longint unsigned last_retire;
  store_t stores[$];
  response_t responses[$];
  word_t dev_words[tag_t];
  bit fault_tags[tag_t];
  word_t issued_loads[tag_t];
  tag_t expect_tag;
  int unsigned retired;
  int unsigned irqs_taken;
  int unsigned flushes;
  int unsigned div_aborts;
  int unsigned flags;
  int unsigned resets;
  int unsigned reset_hold;
  int unsigned ecc_given;
  longint unsigned ecc_cycle;
  bit retry_wanted;
  bit capture_csr;
  csr_state_t verified_csr;
  bit ecc_flush_due;
  bit bad_store_tags[tag_t];
  inj_unit_e inj_next;
  int unsigned errors;
  logic fetch_pipe_valid;
  word_t fetch_pipe_addr;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic res_t ref_residue(word_t value);
    return res_t'(value % 3);
  endfunction

  function automatic bit in_itcm(word_t addr);
    return addr < ItcmWords * 4 && !(small_build && addr >= ItcmWords * 2);
  endfunction

  function automatic bit in_dtcm(word_t addr);
    return addr >= DtcmBase && addr - DtcmBase < (small_build ? DtcmWords * 2 : DtcmWords * 4);
  endfunction

  function automatic bit is_device(word_t addr);
    return (addr >= DevBase && addr < DevBase + DevSize) || addr >= AhbDevBase;
  endfunction

  function automatic word_t mem_read(word_t addr);
    word_t word_addr;
    word_addr = {addr[31:2], 2'b00};
    if (in_itcm(addr)) return itcm[addr[15:2]];
    if (in_dtcm(addr)) return dtcm[addr[15:2]];
    if (word_addr == CntCycleLoAddr) return word_t'(cycle);
    if (word_addr == CntCycleHiAddr) return word_t'(cycle >> 32);
    if (word_addr == CntTimeLoAddr) return word_t'(cycle >> 6);
    if (word_addr == CntTimeHiAddr) return 32'd0;
    if (is_device(addr)) begin
      return dev_regs.exists(word_addr) ? dev_regs[word_addr] : (32'hD00D_0000 ^ word_addr);
    end
    return ahb_mem.exists(word_addr) ? ahb_mem[word_addr] : 32'd0;
  endfunction

  function automatic void mem_write(word_t addr, word_t data, logic [3:0] strb);
    word_t word_addr;
    word_t old;
    word_addr = {addr[31:2], 2'b00};
    old = mem_read(addr);
    for (int i = 0; i < 4; i++) begin
      if (strb[i]) old[8*i+:8] = data[8*i+:8];
    end
    if (in_itcm(addr)) itcm[addr[15:2]] = old;
    else if (in_dtcm(addr)) dtcm[addr[15:2]] = old;
    else if (is_device(addr)) dev_regs[word_addr] = old;
    else ahb_mem[word_addr] = old;
  endfunction

  // A load sees every store still waiting for its retire, oldest first
  function automatic word_t load_word(word_t addr);
    word_t value;
    value = mem_read(addr);
    foreach (stores[i]) begin
      if (stores[i].addr[31:2] == addr[31:2]) begin
        for (int b = 0; b < 4; b++) begin
          if (stores[i].strb[b]) value[8*b+:8] = stores[i].data[8*b+:8];
        end
      end
    end
    return value;
  endfunction

  // The value a device load leaves in rd, from the instruction at pc
  function automatic word_t device_result(word_t pc, word_t raw, word_t addr);
    word_t insn;
    logic [2:0] funct3;
    word_t shifted;
    insn = mem_read(pc);
    if (pc[1]) insn = {mem_read(pc + 4) [15:0], insn[31:16]};
    if (insn[1:0] != 2'b11 || insn[6:0] != 7'b0000011) return raw;
    funct3  = insn[14:12];
    shifted = raw >> (8 * addr[1:0]);
    case (funct3)
      3'd0: return {{24{shifted[7]}}, shifted[7:0]};
      3'd1: return {{16{shifted[15]}}, shifted[15:0]};
      3'd4: return {24'd0, shifted[7:0]};
      3'd5: return {16'd0, shifted[15:0]};
      default: return raw;
    endcase
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Compare one retire bundle with the model's step
  task automatic check_retire(retire_t bundle);
    rec_t  rec;
    word_t expected;
    if (bundle.tag != expect_tag) begin
      fail($sformatf("tag %0d retired, expected %0d", bundle.tag, expect_tag));
    end
    if (stores.size() != 0 && stores[0].tag == bundle.tag && bad_store_tags.exists(
            bundle.tag
        ) && !bundle.res_err) begin
      fail($sformatf("store with a failed address check retired unflagged at pc %08x", bundle.pc));
    end

    // A flagged retire is not verified: it is flushed and run again with the same tag
    if (bundle.res_err) begin
      if (inj_every == 0) fail($sformatf("residue flag on a fault-free run at pc %08x", bundle.pc));
      flags++;
      retry_wanted = 1'b1;
      return;
    end
    expect_tag = bundle.tag + 1'b1;
    if (bundle.rd_we && bundle.wdata.residue != ref_residue(bundle.wdata.value)) begin
      fail($sformatf("wrong residue of %08x at pc %08x", bundle.wdata.value, bundle.pc));
    end

    if (bundle.cls == CLS_IRQ) dor_iss_dpi_set_irq(32'(bundle.irq_id));
    if (bundle.dev_read) begin
      if (!dev_words.exists(bundle.tag)) fail("device read without a response");
      else
        dor_iss_dpi_push_dev(device_result(
                             bundle.pc, dev_words[bundle.tag], issued_loads[bundle.tag]));
    end
    if (bundle.cls == CLS_TRAP && bundle.cause == 32'd5 && fault_tags.exists(bundle.tag)) begin
      dor_iss_dpi_set_load_fault();
    end
    dor_iss_dpi_step(32'(bundle.tag), rec);

    if (rec[RecPc] != bundle.pc) fail($sformatf("pc %08x, model %08x", bundle.pc, rec[RecPc]));
    if (rec[RecNpc] != bundle.npc) begin
      fail($sformatf("pc %08x npc %08x, model %08x", bundle.pc, bundle.npc, rec[RecNpc]));
    end
    if (rec_cls(rec) != 32'(bundle.cls)) begin
      fail($sformatf("pc %08x class %0d, model %0d", bundle.pc, bundle.cls, rec_cls(rec)));
    end
    if (rec_flag(
            rec, FlagRdWe
        ) != bundle.rd_we || (bundle.rd_we && (rec_rd(
            rec
        ) != 32'(bundle.rd) || rec[RecRdValue] != bundle.wdata.value))) begin
      fail($sformatf(
           "pc %08x writes x%0d=%08x (%0d), model x%0d=%08x (%0d)",
           bundle.pc,
           bundle.rd,
           bundle.wdata.value,
           bundle.rd_we,
           rec_rd(
               rec
           ),
           rec[RecRdValue],
           rec_flag(
               rec, FlagRdWe
           )
           ));
    end
    if (rec_flag(rec, FlagSerial) != bundle.serial)
      fail($sformatf("pc %08x serial flag", bundle.pc));
    if (rec_flag(rec, FlagDevRead) != bundle.dev_read) begin
      fail($sformatf("pc %08x device read flag", bundle.pc));
    end
    if (rec_flag(rec, FlagDevMissing)) fail("model missed a device value");
    if (rec_flag(rec, FlagIrqMasked)) fail("interrupt taken while masked");
    if (rec_flag(rec, FlagTrap) || rec_flag(rec, FlagIrq)) begin
      if (rec[RecCause] != bundle.cause || rec[RecTval] != bundle.tval) begin
        fail($sformatf(
             "pc %08x cause %08x tval %08x, model %08x %08x",
             bundle.pc,
             bundle.cause,
             bundle.tval,
             rec[RecCause],
             rec[RecTval]
             ));
      end
    end
    if (rec_flag(rec, FlagStore) != bundle.store) fail($sformatf("pc %08x store flag", bundle.pc));

    // Stores leave the buffer at their retire
    if (bundle.store) begin
      store_t head;
      if (stores.size() == 0 || stores[0].tag != bundle.tag) begin
        fail($sformatf("store of tag %0d retired but not issued in order", bundle.tag));
      end else begin
        head = stores.pop_front();
        if (head.addr != rec[RecStoreAddr] || head.strb != 4'(rec[RecStoreStrb]) ||
            head.data != rec[RecStoreData]) begin
          fail($sformatf(
               "store %08x/%08x/%h, model %08x/%08x/%h",
               head.addr,
               head.data,
               head.strb,
               rec[RecStoreAddr],
               rec[RecStoreData],
               rec[RecStoreStrb]
               ));
        end
        mem_write(head.addr, head.data, head.strb);
        if (head.addr[31:2] == MailboxAddr[31:2]) finish_run(head.data);
      end
    end
    retired++;
    dev_words.delete(bundle.tag);
    fault_tags.delete(bundle.tag);
  endtask

  task automatic finish_run(word_t code);
    if (code != 32'd1) fail($sformatf("program reported %08x", code));
    if (irqs_taken < min_irqs)
      fail($sformatf("%0d interrupts taken, %0d wanted", irqs_taken, min_irqs));
    if (flushes < min_flushes) fail($sformatf("%0d flushes, %0d wanted", flushes, min_flushes));
    if (flush_on_div != 0 && div_aborts == 0) fail("no divide was aborted");
    if (flags < min_flags) fail($sformatf("%0d residue flags, %0d wanted", flags, min_flags));
    if (reset_at != 0 && resets == 0) fail("the core was never reset in mid-run");
    $display(
        "retired %0d in %0d cycles, %0d interrupts, %0d flushes, %0d divides aborted, %0d flags",
        retired, cycle, irqs_taken, flushes, div_aborts, flags);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  endtask

  // Recovery sequence: flush, wait until everything retired is verified, restore, restart
  typedef enum int {
    RUN,
    FLUSHED,
    RESTORING,
    RESTARTING
  } recovery_e;
  recovery_e   recovery;
  int unsigned recovery_wait;
  int unsigned restore_hold;
  int unsigned div_busy_seen;

  function automatic restore_t model_restore();
    restore_t value;
    value       = '0;
    value.valid = 1'b1;
    for (int i = 1; i < NumRegs; i++) begin
      word_t reg_value;
      reg_value = dor_iss_dpi_reg(i);
      value.regs[i] = {reg_value, ref_residue(reg_value)};
    end
    value.csr = verified_csr;
    value.pc  = dor_iss_dpi_pc();
    value.tag = expect_tag;
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "no +hex given");
    small_build = (dor_build_pkg::DefaultBuild == dor_build_pkg::BUILD_SMALL);
    if (!$value$plusargs("dev_latency=%d", dev_latency)) dev_latency = 6;
    if (!$value$plusargs("fetch_stall=%d", fetch_stall)) fetch_stall = 0;
    if (!$value$plusargs("dreq_stall=%d", dreq_stall)) dreq_stall = 0;
    if (!$value$plusargs("issue_stall=%d", issue_stall)) issue_stall = 0;
    if (!$value$plusargs("verify_delay=%d", verify_delay)) verify_delay = 3;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("flush_every=%d", flush_every)) flush_every = 0;
    if (!$value$plusargs("flush_on_div=%d", flush_on_div)) flush_on_div = 0;
    if (!$value$plusargs("irq_every=%d", irq_every)) irq_every = 0;
    if (!$value$plusargs("irq_id=%d", irq_id)) irq_id = 16;
    if (!$value$plusargs("load_err_addr=%h", load_err_addr)) load_err_addr = 32'h7FFF_FFF0;
    if (!$value$plusargs("min_irqs=%d", min_irqs)) min_irqs = 0;
    if (!$value$plusargs("min_flushes=%d", min_flushes)) min_flushes = 0;
    if (!$value$plusargs("inj_every=%d", inj_every)) inj_every = 0;
    if (!$value$plusargs("inj_units=%h", inj_units)) inj_units = 'h7E;
    if (!$value$plusargs("min_flags=%d", min_flags)) min_flags = 0;
    if (!$value$plusargs("fetch_ecc_addr=%h", fetch_ecc_addr)) fetch_ecc_addr = 32'hFFFF_FFFF;
    if (!$value$plusargs("load_ecc_addr=%h", load_ecc_addr)) load_ecc_addr = 32'hFFFF_FFFF;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    verify_lag = $test$plusargs("verify_lag");

    $display("%s build, program %s", small_build ? "small" : "large", hex_path);
    foreach (itcm[i]) itcm[i] = '0;
    foreach (dtcm[i]) dtcm[i] = '0;
    $readmemh(hex_path, itcm);
    if (dor_iss_dpi_init(32'(small_build)) == 0) $fatal(1, "model did not start");
    if (dor_iss_dpi_load_hex(hex_path, ItcmBase) != 0)
      $fatal(1, "model could not load %s", hex_path);
  end

  // Stimulus and checking, all on the rising edge
  initial begin
    rst_n             = 1'b0;
    fetch_ready       = 1'b1;
    fetch_rsp         = '0;
    dreq_ready        = 1'b1;
    drsp              = '0;
    stall             = 1'b0;
    flush             = 1'b0;
    restore           = '0;
    restart           = 1'b0;
    irq               = '0;
    all_verified      = 1'b0;
    drained           = 1'b1;
    inj               = '0;
    cycle             = 0;
    last_retire       = 0;
    expect_tag        = '0;
    recovery          = RUN;
    retry_wanted      = 1'b0;
    capture_csr       = 1'b0;
    verified_csr      = '0;
    verified_csr.priv = PRIV_M;
    inj_next          = INJ_NONE;
    fetch_pipe_valid  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > max_cycles) begin
        fail($sformatf(
             "watchdog: the program did not finish (%0d retired, %0d flags, %0d flushes)",
             retired,
             flags,
             flushes
             ));
        $finish;
      end

      // Core reset in mid-run: the program starts again from the reset vector
      if (reset_at != 0 && cycle == reset_at) begin
        rst_n <= 1'b0;
        resets++;
        reset_hold = 0;
        stores.delete();
        responses.delete();
        dev_words.delete();
        fault_tags.delete();
        bad_store_tags.delete();
        fetch_pipe_valid <= 1'b0;
        fetch_rsp        <= '0;
        drsp             <= '0;
        irq              <= '0;
        flush            <= 1'b0;
        restore          <= '0;
        restart          <= 1'b0;
        all_verified     <= 1'b0;
        recovery          = RUN;
        retry_wanted      = 1'b0;
        capture_csr       = 1'b0;
        verified_csr      = '0;
        verified_csr.priv = PRIV_M;
        expect_tag        = '0;
        dor_iss_dpi_reset();
      end else begin

        // Fetch port, fixed latency
        if (fetch_req.valid && fetch_ready) begin
          if (!in_itcm(fetch_req.addr))
            fail($sformatf("fetch outside the ITCM at %08x", fetch_req.addr));
        end
        fetch_rsp <= fetch_pipe_valid ?
        '{valid: 1'b1, data: mem_read(fetch_pipe_addr), err: 1'b0, ecc_err: 1'b0}
        : '0;
        // One uncorrectable fetch, with garbage that must never execute
        if (fetch_pipe_valid && fetch_pipe_addr[31:2] == fetch_ecc_addr[31:2] && ecc_given == 0) begin
          fetch_rsp <= '{valid: 1'b1, data: 32'hFFFF_FFFF, err: 1'b0, ecc_err: 1'b1};
          ecc_given++;
          ecc_cycle = cycle;
          ecc_flush_due = 1'b1;
        end
        fetch_pipe_valid <= fetch_req.valid && fetch_ready;
        fetch_pipe_addr <= fetch_req.addr;
        fetch_ready <= ($urandom_range(99) >= fetch_stall);

        // CSRs change only at retires, so the state after the last good retire is the verified one
        if (capture_csr) verified_csr = csr;
        capture_csr = retire.valid && !retire.res_err;

        // Retire, then kills; stores issued this cycle are younger than both
        if (retire.valid) begin
          last_retire = cycle;
          if (retire.cls == CLS_IRQ) begin
            irqs_taken++;
            irq <= '0;
          end
          check_retire(retire);
        end
        if (kill.valid && !(retire.valid && (retire.cls == CLS_TRAP || retire.cls == CLS_IRQ) &&
                          kill.tag == retire.tag + 1'b1)) begin
          fail("kill without a trap or interrupt entry, or with the wrong tag");
        end
        if (kill.valid || flush) begin
          stores.delete();
        end

        // Data port
        if (dreq.valid && dreq_ready) begin
          if (dreq.write) begin
            store_t entry;
            entry = '{tag: dreq.tag, addr: dreq.addr, data: dreq.wdata, strb: dreq.strb};
            if (!dreq.addr_ok && inj_every == 0) fail("store issued with a failed address check");
            if (!dreq.addr_ok) bad_store_tags[dreq.tag] = 1'b1;
            else bad_store_tags.delete(dreq.tag);
            stores.push_back(entry);
          end else begin
            response_t rsp;
            longint unsigned due;
            due = cycle + (is_device(dreq.addr) ? dev_latency : TcmLoadDelay);
            if (responses.size() != 0 && responses[$].due >= due) due = responses[$].due + 1;
            rsp = '{due: due, data: load_word(dreq.addr), err: 1'b0, ecc: 1'b0};
            if (dreq.addr[31:2] == load_err_addr[31:2]) begin
              rsp.err = 1'b1;
              fault_tags[dreq.tag] = 1'b1;
            end
            if (dreq.addr[31:2] == load_ecc_addr[31:2] && ecc_given == 0) begin
              rsp.data = 32'hDEAD_BEEF;
              ecc_given++;
              ecc_cycle = cycle;
              ecc_flush_due = 1'b1;
              rsp.ecc = 1'b1;
            end
            dev_words[dreq.tag]    = rsp.data;
            issued_loads[dreq.tag] = dreq.addr;
            responses.push_back(rsp);
          end
        end
        if (responses.size() != 0 && responses[0].due == cycle + 1) begin
          response_t head;
          head = responses.pop_front();
          drsp <= '{valid: 1'b1, rdata: head.data, err: head.err, ecc_err: head.ecc};
        end else begin
          drsp <= '0;
        end
        dreq_ready <= ($urandom_range(99) >= dreq_stall);
        stall <= ($urandom_range(99) < issue_stall);
        // With verify_lag the flag trails a retire by one more cycle, as the core allows
        all_verified <= verify_lag ? verified_before :
            ((cycle > WarmUp) && (cycle - last_retire >= verify_delay));
        verified_before = (cycle > WarmUp) && (cycle - last_retire >= verify_delay);
        drained <= (stores.size() == 0);

        // Interrupts are held until their entry retires
        if (irq_every != 0 && cycle % irq_every == 0 && !irq.valid) begin
          irq <= '{valid: 1'b1, id: IrqIdW'(irq_id)};
        end

        // Single-bit upsets, one unit after the other
        inj <= '0;
        if (inj_every != 0 && cycle % inj_every == 0) begin
          do begin
            inj_next = (inj_next == INJ_REGFILE) ? INJ_ALU : inj_unit_e'(inj_next + 1);
          end while (!inj_units[inj_next]);
          inj <= '{
              valid: 1'b1,
              unit: inj_next,
              bit_index: 6'($urandom_range(RWordW - 1)),
              reg_index: reg_addr_t'($urandom_range(1, NumRegs - 1))
          };
        end

        // Flushes at fixed intervals, in the middle of a divide, for a retry and after an ECC error
        if (dut.u_ex.div_busy) div_busy_seen++;
        else div_busy_seen = 0;
        flush   <= 1'b0;
        restart <= 1'b0;
        unique case (recovery)
          RUN: begin
            if (retry_wanted || (ecc_flush_due && cycle >= ecc_cycle + 20) ||
              (flush_every != 0 && cycle % flush_every == 0) ||
              (flush_on_div != 0 && div_busy_seen == flush_on_div && div_aborts < 3)) begin
              if (dut.u_ex.div_busy) div_aborts++;
              flush <= 1'b1;
              flushes++;
              retry_wanted = 1'b0;
              if (ecc_flush_due && cycle >= ecc_cycle + 20) ecc_flush_due = 1'b0;
              recovery      = FLUSHED;
              recovery_wait = 0;
            end
          end
          FLUSHED: begin
            recovery_wait++;
            if (recovery_wait > verify_delay + 2) begin
              restore <= model_restore();
              recovery     = RESTORING;
              restore_hold = 0;
            end
          end
          RESTORING: begin
            restore.valid <= 1'b0;
            restore_hold++;
            if (restore_hold == 2) begin
              restart <= 1'b1;
              recovery = RESTARTING;
            end
          end
          default: begin
            restore <= '0;
            recovery = RUN;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && resets != 0) begin
      reset_hold++;
      if (reset_hold == 4) rst_n <= 1'b1;
    end
  end

  final begin
    if (errors != 0) $display("%0d errors", errors);
  end

endmodule
