// Lockstep comparator testbench: two scripted cores two cycles apart
`timescale 1ns / 1ps

module tb_lockstep;
  import dor_pkg::*;

  parameter bit Lockstep = 1'b1;

  localparam int unsigned Cycles = 60;
  localparam int unsigned Watchdog = 2000;
  localparam int unsigned GapCycles = 4;
  localparam int unsigned LongGapCycles = 80;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  core_in_t   m_in;
  core_in_t   c_in;
  logic       c_rst_n;
  core_out_t  m_out;
  core_out_t  c_out;
  bit_inj_t   inj;
  retire_t    vret;
  tag_event_t match;
  tag_event_t flag;
  word_t      flag_pc;
  logic       csr_ok;
  err_event_t mismatch;
  tag_t       restore_tag;
  word_t      restore_pc;

  dor_lockstep #(
      .Lockstep(Lockstep)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .m_in_i       (m_in),
      .c_in_o       (c_in),
      .c_rst_no     (c_rst_n),
      .m_out_i      (m_out),
      .c_out_i      (c_out),
      .inj_i        (inj),
      .restore_tag_i(restore_tag),
      .restore_pc_i (restore_pc),
      .m_sig_i      ('0),
      .c_sig_i      ('0),
      .vret_o       (vret),
      .match_o      (match),
      .flag_o       (flag),
      .flag_pc_o    (flag_pc),
      .csr_ok_o     (csr_ok),
      .mismatch_o   (mismatch)
  );

  // Optional stretch of gap_cycles without a retire, starting at gap_at
  int gap_at;
  int gap_cycles;

  function automatic logic in_gap(int cycle);
    return gap_at >= 0 && cycle >= gap_at && cycle < gap_at + gap_cycles;
  endfunction

  function automatic int cycle_of(int tag);
    return (gap_at >= 0 && tag >= gap_at) ? tag + gap_cycles : tag;
  endfunction

  // Scripted core: one retire per cycle with tag = cycle, a data request every
  // fourth cycle issued two cycles ahead of its retire, a fetch every cycle
  function automatic core_out_t instruction(int cycle);
    core_out_t out;
    out = '0;
    if (cycle < 0 || cycle >= int'(Cycles)) begin
      return out;
    end
    out.fetch_req.valid = 1'b1;
    out.fetch_req.addr = word_t'(4 * (cycle + 4));
    // the next issue tag is two ahead of the retire
    out.kill.tag = tag_t'(cycle + 3);
    out.retire.valid = 1'b1;
    out.retire.tag = tag_t'(cycle);
    out.retire.pc = word_t'(4 * cycle);
    out.retire.npc = word_t'(4 * cycle + 4);
    out.retire.cls = ((cycle % 8) == 7) ? CLS_CSR : CLS_ALU;
    out.retire.serial = (cycle % 8) == 7;
    out.retire.rd = reg_addr_t'(1 + cycle % 31);
    out.retire.rd_we = 1'b1;
    out.retire.wdata.value = word_t'(cycle * 7);
    out.retire.wdata.residue = residue32(word_t'(cycle * 7));
    // a request waits three cycles for its acceptance
    if ((cycle % 4) != 3) begin
      out.dreq.valid = 1'b1;
      out.dreq.addr = DevBase + word_t'(4 * (cycle - cycle % 4));
      out.dreq.size = SIZE_WORD;
      out.dreq.strb = 4'hF;
      out.dreq.tag = tag_t'(cycle - cycle % 4 + 2);
      out.dreq.addr_ok = 1'b1;
    end
    out.csr.priv = PRIV_M;
    out.csr.mstatus_mie = cycle >= 8;
    out.csr.minstret = 64'(cycle);
    return out;
  endfunction

  // The gap shifts the rest of the script by a multiple of four cycles, so every request is
  // still accepted once. A bundle in the gap is a serializing retire with a late tag in every
  // field but valid, so only the valid bit tells it from a retire.
  function automatic core_out_t script(int cycle);
    core_out_t out;
    if (gap_at < 0 || cycle < gap_at) begin
      return instruction(cycle);
    end
    if (!in_gap(cycle)) begin
      return instruction(cycle - gap_cycles);
    end
    out = instruction(gap_at - 1);
    out.dreq = '0;
    out.retire.valid = 1'b0;
    out.retire.serial = 1'b1;
    out.retire.cls = CLS_CSR;
    out.retire.tag = tag_t'(gap_at + 8);
    out.retire.pc = 32'h0000_F000 | word_t'(cycle);
    out.retire.wdata.value = ~word_t'(cycle);
    return out;
  endfunction

  // Planted differences, applied to the checker's copy of one cycle of the script
  typedef enum int {
    PLANT_NONE,
    PLANT_WDATA,
    PLANT_RETIRE_VALID,
    PLANT_FETCH_ADDR,
    PLANT_CHK_FLAG,
    PLANT_MAIN_FLAG,
    PLANT_REQ_FLAGGED,
    PLANT_REQ_UNFLAGGED,
    PLANT_REQ_EXPLAINED,
    PLANT_REQ_MAIN_EXPLAINED,
    PLANT_CSR,
    PLANT_INJECT,
    PLANT_VRET_NPC,
    PLANT_VRET_VALID,
    PLANT_VRET_HALTED,
    PLANT_CONTROL_COPY
  } plant_e;

  plant_e plant;
  int     plant_cycle;
  int     cycle;
  int     restart_cycle;

  // each request is accepted once, in the last of its three cycles
  always_comb begin
    m_in = '0;
    m_in.dreq_ready = (cycle % 4) == 2;
    m_in.restart = cycle == restart_cycle;
  end

  always_comb begin
    m_out = script(cycle);
    c_out = script(cycle - 2);
    if (!Lockstep) begin
      c_out = '0;
    end
    if (plant == PLANT_MAIN_FLAG && cycle == plant_cycle) begin
      m_out.retire.res_err = 1'b1;
    end
    if (plant == PLANT_MAIN_FLAG && cycle - 2 == plant_cycle && Lockstep) begin
      c_out.retire.res_err = 1'b0;
    end
    if (Lockstep && cycle - 2 == plant_cycle) begin
      unique case (plant)
        PLANT_WDATA: c_out.retire.wdata.value[3] = !c_out.retire.wdata.value[3];
        PLANT_RETIRE_VALID: c_out.retire.valid = 1'b0;
        PLANT_FETCH_ADDR: c_out.fetch_req.addr[5] = !c_out.fetch_req.addr[5];
        PLANT_CHK_FLAG: c_out.retire.res_err = 1'b1;
        PLANT_REQ_FLAGGED, PLANT_REQ_EXPLAINED: begin
          c_out.dreq.addr[4] = !c_out.dreq.addr[4];
          c_out.dreq.addr_ok = 1'b0;
        end
        PLANT_REQ_UNFLAGGED: c_out.dreq.addr[4] = !c_out.dreq.addr[4];
        default: ;
      endcase
    end
    // the main core's address check fails and its request goes out with the flipped address
    if (Lockstep && plant == PLANT_REQ_MAIN_EXPLAINED) begin
      unique case (cycle - plant_cycle)
        0: begin
          m_out.dreq.addr[4] = !m_out.dreq.addr[4];
          m_out.dreq.addr_ok = 1'b0;
        end
        default: ;
      endcase
    end
    // the responsible instruction of a planted request mismatch retires two cycles later
    if (Lockstep && plant == PLANT_REQ_FLAGGED && cycle - 2 == cycle_of(plant_cycle + 2)) begin
      c_out.retire.res_err = 1'b1;
    end
    if (Lockstep && plant inside {PLANT_CSR, PLANT_VRET_HALTED} && cycle - 2 >= plant_cycle) begin
      c_out.csr.mtvec = 32'h0000_0100;
    end
    // the checker's bundles in the gap differ from the main core's in every field but valid
    if (Lockstep && in_gap(cycle - 2)) begin
      c_out.retire.tag = c_out.retire.tag + tag_t'(1);
      c_out.retire.pc[4] = !c_out.retire.pc[4];
      c_out.retire.wdata.value[0] = !c_out.retire.wdata.value[0];
      c_out.retire.rd = c_out.retire.rd + reg_addr_t'(1);
    end
  end

  // Upsets after the compare: one bit of the verified retire, or every bit of one copy of the
  // triplicated control, for the second half of the cycle
  logic upset_now;
  logic [$bits(retire_t)-1:0] upset_word;
  int upset_tag;

  if (Lockstep) begin : gen_upset
    localparam int unsigned NpcBit = $bits(retire_t) - 1 - TagW - XLEN - 3;

    always @(negedge clk) begin
      if (upset_now && plant inside {PLANT_VRET_NPC, PLANT_VRET_HALTED}) begin
        upset_tag  = int'(dut.gen_lockstep.vret_q.tag);
        upset_word = dut.gen_lockstep.vret_q;
        upset_word[NpcBit] = !upset_word[NpcBit];
        force dut.gen_lockstep.vret_q = upset_word;
        #1 release dut.gen_lockstep.vret_q;
      end
      if (upset_now && plant == PLANT_VRET_VALID) begin
        upset_tag  = int'(dut.gen_lockstep.vret_q.tag);
        upset_word = dut.gen_lockstep.vret_q;
        upset_word[$bits(retire_t)-1] = !upset_word[$bits(retire_t)-1];
        force dut.gen_lockstep.vret_q = upset_word;
        #1 release dut.gen_lockstep.vret_q;
      end
      if (upset_now && plant == PLANT_CONTROL_COPY) begin
        upset_word = ~$bits(retire_t)'(dut.gen_lockstep.u_control.copy_a_q);
        force dut.gen_lockstep.u_control.copy_a_q = upset_word;
        #1 release dut.gen_lockstep.u_control.copy_a_q;
      end
    end
  end else begin : gen_upset_single
    localparam int unsigned NpcBit = $bits(retire_t) - 1 - TagW - XLEN - 3;

    always @(negedge clk) begin
      if (upset_now && plant == PLANT_VRET_NPC) begin
        upset_tag  = int'(dut.gen_single.control_q.vret_tag);
        upset_word = dut.gen_single.vret_q;
        upset_word[NpcBit] = !upset_word[NpcBit];
        force dut.gen_single.vret_q = upset_word;
        #1 release dut.gen_single.vret_q;
      end
      if (upset_now && plant == PLANT_CONTROL_COPY) begin
        upset_word = ~$bits(retire_t)'(dut.gen_single.u_control.copy_b_q);
        force dut.gen_single.u_control.copy_b_q = upset_word;
        #1 release dut.gen_single.u_control.copy_b_q;
      end
    end
  end

  // Output trace, compared between a run with an upset and one without
  typedef struct packed {
    retire_t    vret;
    tag_event_t match;
    tag_event_t flag;
    word_t      flag_pc;
    logic       csr_ok;
    err_event_t mismatch;
  } trace_t;

  trace_t trace[$];
  trace_t clean_trace[$];

  always @(posedge clk) begin
    if (rst_n) begin
      trace.push_back('{vret, match, flag, flag_pc, csr_ok, mismatch});
    end
  end

  // Scoreboard
  int   vret_count;
  int   mismatch_count;
  int   flag_count;
  int   match_count;
  int   first_flag_tag;
  int   first_flag_cycle;
  word_t first_flag_pc;
  int   first_mismatch_cycle;
  word_t first_mismatch_detail;
  int   last_vret_tag;
  logic csr_ok_with_diff;
  logic vret_after_plant;

  always @(posedge clk) begin
    if (rst_n) begin
      if (vret.valid) begin
        vret_count <= vret_count + 1;
        if (vret.npc != vret.pc + 4) begin
          $error("verified tag %0d carries npc %h after pc %h", vret.tag, vret.npc, vret.pc);
        end
        if (int'(vret.tag) != last_vret_tag + 1) begin
          $error("verified tag %0d follows %0d", vret.tag, last_vret_tag);
        end
        last_vret_tag <= int'(vret.tag);
        if (plant != PLANT_NONE && plant != PLANT_INJECT && int'(vret.tag) >= plant_cycle &&
            !(plant == PLANT_FETCH_ADDR) && !(plant == PLANT_CSR)) begin
          vret_after_plant <= 1'b1;
        end
      end
      if (mismatch.valid) begin
        mismatch_count <= mismatch_count + 1;
        if (first_mismatch_cycle < 0) begin
          first_mismatch_cycle  <= cycle;
          first_mismatch_detail <= mismatch.detail;
        end
      end
      if (flag.valid) begin
        flag_count <= flag_count + 1;
        if (first_flag_tag < 0) begin
          first_flag_tag   <= int'(flag.tag);
          first_flag_cycle <= cycle;
          first_flag_pc    <= flag_pc;
        end
      end
      if (match.valid) begin
        match_count <= match_count + 1;
      end
      if (plant == PLANT_CSR && csr_ok && cycle >= plant_cycle + 5) begin
        csr_ok_with_diff <= 1'b1;
      end
    end
  end

  // csr_ok_o model. It must be low before the checker leaves reset, while the delayed CSR
  // states differed in the cycle before, in the cycle a verified serializing retire appears
  // and the next, and from a flag or mismatch until the checker restarts. Otherwise it must be
  // high, except in the cycle the checker leaves reset or restarts, where either level is allowed.
  csr_state_t m_csr_q[2];
  logic       chk_up_q;
  logic       serial_q;
  logic       quiet_q;
  logic       csr_diff_q;

  always @(posedge clk) begin
    logic chk_restart;
    logic want_low;
    logic dont_care;
    if (!rst_n) begin
      m_csr_q    <= '{default: '0};
      chk_up_q   <= 1'b0;
      serial_q   <= 1'b0;
      quiet_q    <= 1'b0;
      csr_diff_q <= 1'b0;
    end else if (Lockstep) begin
      chk_restart = restart_cycle >= 0 && cycle == restart_cycle + 2;
      want_low = !c_rst_n || csr_diff_q || (vret.valid && vret.serial) || serial_q ||
                 quiet_q || flag.valid || mismatch.valid;
      dont_care = (c_rst_n && !chk_up_q) || chk_restart;
      if (csr_ok && want_low && !dont_care) begin
        $error("%s: csr_ok high in cycle %0d", plant.name(), cycle);
      end
      if (!csr_ok && !want_low && !dont_care) begin
        $error("%s: csr_ok low in cycle %0d", plant.name(), cycle);
      end

      m_csr_q    <= '{m_csr_q[1], m_out.csr};
      chk_up_q   <= c_rst_n;
      serial_q   <= vret.valid && vret.serial;
      csr_diff_q <= c_rst_n && (m_csr_q[0] != c_out.csr);
      if (flag.valid || mismatch.valid) begin
        quiet_q <= 1'b1;
      end else if (chk_restart) begin
        quiet_q <= 1'b0;
      end
    end
  end

  task automatic run(plant_e kind, int at, int extra = 8, int gap = -1, int restart = -1,
                    int gap_length = GapCycles);
    plant = kind;
    plant_cycle = at;
    gap_at = gap;
    gap_cycles = gap_length;
    restart_cycle = restart;
    cycle = -4;
    vret_count = 0;
    mismatch_count = 0;
    flag_count = 0;
    match_count = 0;
    first_flag_tag = -1;
    first_flag_cycle = -1;
    first_flag_pc = '0;
    first_mismatch_cycle = -1;
    first_mismatch_detail = '0;
    last_vret_tag = -1;
    csr_ok_with_diff = 1'b0;
    vret_after_plant = 1'b0;
    inj = '0;
    upset_now = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    trace.delete();
    #1 rst_n = 1'b1;
    cycle = 0;
    repeat (Cycles + extra) begin
      @(posedge clk);
      #1 cycle = cycle + 1;
      inj = '0;
      upset_now = ((kind inside {PLANT_VRET_NPC, PLANT_VRET_VALID, PLANT_CONTROL_COPY}) &&
                   cycle == at) || (kind == PLANT_VRET_HALTED && cycle == at + 10);
      if (kind == PLANT_INJECT && cycle == at) begin
        inj.valid = 1'b1;
        inj.bit_index = 6'd7;
      end
    end
  endtask

  task automatic expect_eq(string what, int seen, int want);
    if (seen != want) begin
      $error("%s: %s is %0d, expected %0d", plant.name(), what, seen, want);
    end
  endtask

  initial begin
    plant = PLANT_NONE;
    plant_cycle = 0;
    gap_at = -1;
    gap_cycles = GapCycles;
    restart_cycle = -1;
    restore_tag = '0;
    restore_pc = '0;

    // Identical cores: every retire verified, every device request matched once
    run(PLANT_NONE, 0);
    clean_trace = trace;
    expect_eq("verified", vret_count, Cycles);
    expect_eq("mismatches", mismatch_count, 0);
    expect_eq("flags", flag_count, 0);
    expect_eq("matches", match_count, Cycles / 4);

    // Four cycles without a retire in either core, whatever the other retire fields hold
    run(PLANT_NONE, 0, 8 + GapCycles, 29);
    expect_eq("verified", vret_count, Cycles);
    expect_eq("mismatches", mismatch_count, 0);
    expect_eq("flags", flag_count, 0);
    expect_eq("matches", match_count, Cycles / 4);

    if (Lockstep) begin
      // A difference in retire data, a missing retire, a fetch address
      run(PLANT_WDATA, 20);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("verified", vret_count, 20);
      expect_eq("flags", flag_count, 0);
      run(PLANT_RETIRE_VALID, 21);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("verified", vret_count, 21);
      // an unexplained fetch difference waits for a flag, then is a mismatch
      run(PLANT_FETCH_ADDR, 22, 80);
      expect_eq("mismatches", mismatch_count, 1);

      // A flag from either core is a retry, never a mismatch. The restart after the script
      // ends lets the CSR compare resume.
      run(PLANT_CHK_FLAG, 25, 12, -1, Cycles + 4);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 25);
      expect_eq("verified", vret_count, 25);
      run(PLANT_MAIN_FLAG, 26, 12, -1, Cycles + 4);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 26);
      expect_eq("flag cycle", first_flag_cycle, 27);
      expect_eq("verified", vret_count, 26);

      // Request mismatch of a flagged instruction ends in a retry
      run(PLANT_REQ_FLAGGED, 28);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 30);
      expect_eq("matches", match_count, 7);
      run(PLANT_REQ_UNFLAGGED, 28);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("flags", flag_count, 0);
      expect_eq("verified", vret_count, 30);

      // A request that one core's address check failed is a flag of its tag once the older
      // instructions are verified, even if the flagged retire never comes. Its PC is the
      // next PC of the last verified retire.
      run(PLANT_REQ_EXPLAINED, 28);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 30);
      expect_eq("flag cycle", first_flag_cycle, 33);
      expect_eq("flag pc", int'(first_flag_pc), 4 * 30);
      expect_eq("matches", match_count, 7);
      expect_eq("verified", vret_count, 30);
      run(PLANT_REQ_MAIN_EXPLAINED, 28);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 30);
      expect_eq("flag pc", int'(first_flag_pc), 4 * 30);
      expect_eq("matches", match_count, 7);

      // Behind 80 cycles in which the older instruction waits, with no flagged retire: still
      // a flag, and only once the older instruction is verified
      run(PLANT_REQ_EXPLAINED, 28, 8 + LongGapCycles, 29, -1, LongGapCycles);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 30);
      expect_eq("flag cycle", first_flag_cycle, 33 + int'(LongGapCycles));
      expect_eq("flag pc", int'(first_flag_pc), 4 * 30);

      // The flagged retire of the same tag in the same cycle wins: one flag, the same PC
      run(PLANT_REQ_FLAGGED, 28, 8 + LongGapCycles, 29, -1, LongGapCycles);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 30);
      expect_eq("flag pc", int'(first_flag_pc), 4 * 30);

      // An address difference with equal checks, behind the same wait: the hold counts from
      // the older instruction's verification, so the unflagged retire finds it, not the limit
      run(PLANT_REQ_UNFLAGGED, 28, 8 + LongGapCycles, 29, -1, LongGapCycles);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("flags", flag_count, 0);
      expect_eq("mismatch cycle", first_mismatch_cycle, 33 + int'(LongGapCycles));
      expect_eq("mismatch detail", int'(first_mismatch_detail), 4 * 30);

      // A fetch hold takes the next issue tag of its own cycle. A request of that tag, the
      // first a wrong fetch could make, is never matched; an older one still is.
      run(PLANT_FETCH_ADDR, 20, 80);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("matches", match_count, 5);
      run(PLANT_FETCH_ADDR, 21, 80);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("matches", match_count, 6);

      // The held request mismatch waits through cycles without a retire for its flag
      run(PLANT_REQ_FLAGGED, 28, 8 + GapCycles, 29);
      expect_eq("mismatches", mismatch_count, 0);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 30);

      // CSR difference: no commit window and a mismatch
      run(PLANT_CSR, 31);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("csr_ok with a difference", int'(csr_ok_with_diff), 0);
      expect_eq("mismatch cycle", first_mismatch_cycle, 34);
      expect_eq("mismatch detail", int'(first_mismatch_detail), 4 * 31);

      // An upset of the verified retire is withheld and ends in a mismatch, and every tag
      // before it is verified
      run(PLANT_VRET_NPC, 30);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("verified", vret_count, upset_tag);
      run(PLANT_VRET_VALID, 30);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("verified", vret_count, upset_tag);

      // While halted after a mismatch the register holds no retire, and an upset of it adds
      // no second mismatch
      run(PLANT_VRET_HALTED, 31);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("mismatch cycle", first_mismatch_cycle, 34);

      // An upset of one copy of the control changes no output
      for (int at = 4; at < 40; at += 5) begin
        run(PLANT_CONTROL_COPY, at);
        expect_eq("trace length", trace.size(), clean_trace.size());
        foreach (clean_trace[i]) begin
          if (i < trace.size() && trace[i] != clean_trace[i]) begin
            $error("control copy upset in cycle %0d: outputs differ in cycle %0d", at, i);
            break;
          end
        end
      end

      // Comparator injection flips the checker's retire data once
      run(PLANT_INJECT, 40);
      expect_eq("mismatches", mismatch_count, 1);
      expect_eq("verified", vret_count, 39);
    end else begin
      // An upset of the verified retire is withheld and flagged at its own tag
      run(PLANT_VRET_NPC, 30);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, upset_tag);
      expect_eq("verified", vret_count, upset_tag);

      // An upset of one copy of the control changes no output
      for (int at = 4; at < 40; at += 5) begin
        run(PLANT_CONTROL_COPY, at);
        expect_eq("trace length", trace.size(), clean_trace.size());
        foreach (clean_trace[i]) begin
          if (i < trace.size() && trace[i] != clean_trace[i]) begin
            $error("control copy upset in cycle %0d: outputs differ in cycle %0d", at, i);
            break;
          end
        end
      end

      run(PLANT_MAIN_FLAG, 26);
      expect_eq("flags", flag_count, 1);
      expect_eq("flagged tag", first_flag_tag, 26);
      expect_eq("verified", vret_count, 26);
      expect_eq("csr_ok", int'(csr_ok), 1);
    end
    expect_eq("verified after the plant", int'(vret_after_plant), 0);

    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog * 20) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
