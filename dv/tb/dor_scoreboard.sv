// Checks the verified retire stream and the AHB writes against the reference model
module dor_scoreboard
  import dor_pkg::*;
  import dor_iss_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       core_reset_i,
  input logic       core_reset_req_i,
  input ahb_req_t   ahb_req_i,
  input logic       ahb_ready_i,
  input retire_t    vret_i,
  input tag_event_t commit_i,
  input rewind_t    rewind_i
);

  typedef struct {
    tag_t        tag;
    logic [31:0] pc;
    string       text;
  } mismatch_t;

  typedef struct {
    tag_t        tag;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } store_t;

  // Entries are final at commit, or at once with checkpointing off
  bit ckpt_off = 1'b0;
  bit enable = 1'b0;
  int unsigned max_reports = 10;

  mismatch_t pending[$];
  store_t pending_stores[$];
  store_t released_stores[$];
  // Every released AHB store, in release order
  store_t released_log[$];

  // Committed stores to the actuator block, in program order, for the expected wheel stream
  store_t pending_act[$];
  store_t committed_act[$];

  // Set by a test whose stores may stay on a hung bus
  bit allow_unsent = 1'b0;
  int unsigned dropped_stores;

  // Released AHB stores and those the AHB manager has taken, and the stores dropped at each
  // core reset request
  int unsigned ahb_released;
  int unsigned ahb_taken;
  int unsigned reset_drops[$];
  bit reset_req_q;
  int unsigned errors;
  int unsigned retired;
  int unsigned commits;
  int unsigned rollbacks;
  int unsigned retries;
  int unsigned discarded;
  int unsigned traps;
  int unsigned interrupts;
  int unsigned device_reads;
  int unsigned core_resets;
  int unsigned cause_count[16];

  // Set by a small-build test over the span in which an undetected core upset may run a wrong
  // path; differences there are counted apart
  bit wrong_path_allowed = 1'b0;
  int unsigned wrong_path_differences;

  function automatic void report(string text);
    if (wrong_path_allowed) begin
      if (wrong_path_differences++ == 0) $display("scoreboard: wrong path allowed, first difference %s", text);
      return;
    end
    errors++;
    if (errors <= max_reports) $error("scoreboard: %s", text);
  endfunction

  // Tags wrap, so an entry is covered by a commit when it lies less than half the tag space behind
  function automatic bit covered(tag_t entry, tag_t last);
    tag_t distance = last - entry;
    return !distance[TagW-1];
  endfunction

  function automatic void finalize_upto(tag_t tag);
    while (pending.size() > 0 && covered(pending[0].tag, tag)) begin
      mismatch_t entry = pending.pop_front();
      report($sformatf("tag %0d pc %08h: %s", entry.tag, entry.pc, entry.text));
    end
    while (pending_stores.size() > 0 && covered(pending_stores[0].tag, tag)) begin
      released_log.push_back(pending_stores[0]);
      released_stores.push_back(pending_stores.pop_front());
      ahb_released++;
    end
    while (pending_act.size() > 0 && covered(pending_act[0].tag, tag)) begin
      committed_act.push_back(pending_act.pop_front());
    end
  endfunction

  function automatic bit is_ahb(logic [31:0] addr);
    return addr >= AhbMemBase;
  endfunction

  function automatic bit is_actuator(logic [31:0] addr);
    return addr[31:12] == 20'h20005;
  endfunction

  // ecall and ebreak may be reported as a system instruction or as a trap entry
  function automatic bit same_class(int unsigned expected, insn_class_e seen);
    if (expected == int'(seen)) return 1'b1;
    return expected == CLS_TRAP && seen == CLS_SYSTEM;
  endfunction

  function automatic void check_retire(retire_t ret);
    rec_t rec;
    string diff = "";
    if (ret.cls == CLS_IRQ) begin
      dor_iss_dpi_set_irq(32'(ret.irq_id));
      interrupts++;
    end
    if (ret.cls == CLS_TRAP && ret.cause == 32'd5) dor_iss_dpi_set_load_fault();
    if (ret.dev_read && ret.rd_we) dor_iss_dpi_push_dev(ret.wdata.value);
    if (ret.dev_read && !ret.rd_we) dor_iss_dpi_push_dev('0);
    dor_iss_dpi_step(32'(ret.tag), rec);
    retired++;

    if (ret.pc != rec[RecPc]) diff = {diff, $sformatf(" pc %08h/%08h", rec[RecPc], ret.pc)};
    if (ret.npc != rec[RecNpc]) diff = {diff, $sformatf(" npc %08h/%08h", rec[RecNpc], ret.npc)};
    if (!same_class(rec_cls(rec), ret.cls)) begin
      diff = {diff, $sformatf(" class %0d/%0d", rec_cls(rec), ret.cls)};
    end
    if (ret.rd_we != rec_flag(rec, FlagRdWe)) diff = {diff, " rd write"};
    if (ret.rd_we && rec_flag(rec, FlagRdWe)) begin
      if (ret.rd != rec_rd(rec)) diff = {diff, $sformatf(" rd x%0d/x%0d", rec_rd(rec), ret.rd)};
      if (ret.wdata.value != rec[RecRdValue]) begin
        diff = {diff, $sformatf(" value %08h/%08h", rec[RecRdValue], ret.wdata.value)};
      end
      if (ret.wdata.residue != residue32(ret.wdata.value)) diff = {diff, " residue"};
    end
    if (ret.store != rec_flag(rec, FlagStore)) diff = {diff, " store"};
    if (ret.dev_read != rec_flag(rec, FlagDevRead)) diff = {diff, " device read"};
    if (ret.serial != rec_flag(rec, FlagSerial)) diff = {diff, " serializing"};
    if (rec_flag(rec, FlagTrap) || rec_flag(rec, FlagIrq)) begin
      if (ret.cause != rec[RecCause]) begin
        diff = {diff, $sformatf(" cause %08h/%08h", rec[RecCause], ret.cause)};
      end
    end
    if (rec_flag(rec, FlagTrap) && ret.tval != rec[RecTval]) begin
      diff = {diff, $sformatf(" tval %08h/%08h", rec[RecTval], ret.tval)};
    end
    if (rec_flag(rec, FlagIrqMasked)) diff = {diff, " interrupt taken while masked"};
    if (rec_flag(rec, FlagTrap)) begin
      traps++;
      cause_count[rec[RecCause] & 32'hF]++;
    end
    if (ret.dev_read) device_reads++;

    if (diff != "") begin
      pending.push_back('{tag: ret.tag, pc: ret.pc, text: {"expected/seen:", diff}});
    end
    if (rec_flag(rec, FlagStore) && is_ahb(rec[RecStoreAddr])) begin
      pending_stores.push_back('{tag: ret.tag, addr: rec[RecStoreAddr],
                                 data: rec[RecStoreData], strb: 4'(rec[RecStoreStrb])});
    end
    if (rec_flag(rec, FlagStore) && is_actuator(rec[RecStoreAddr])) begin
      pending_act.push_back('{tag: ret.tag, addr: rec[RecStoreAddr],
                              data: rec[RecStoreData], strb: 4'(rec[RecStoreStrb])});
    end
    if (ckpt_off) begin
      void'(dor_iss_dpi_commit(32'(ret.tag)));
      finalize_upto(ret.tag);
    end
  endfunction

  // A write seen on the AHB pins must be the oldest released store
  function automatic void check_ahb_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    store_t expected;
    if (released_stores.size() == 0) begin
      report($sformatf("AHB write %08h=%08h left before its epoch committed", addr, data));
      return;
    end
    expected = released_stores.pop_front();
    if (expected.addr[31:2] != addr[31:2] || expected.strb != strb) begin
      report($sformatf("AHB write to %08h (%b), expected %08h (%b)", addr, strb, expected.addr,
                       expected.strb));
      return;
    end
    for (int b = 0; b < 4; b++) begin
      if (strb[b] && expected.data[8*b+:8] != data[8*b+:8]) begin
        report($sformatf("AHB write %08h data %08h, expected %08h", addr, data, expected.data));
        return;
      end
    end
  endfunction

  // The AHB manager is flushed, not reset. The stores it has taken are still written after the
  // reset, and the released stores it has not taken are dropped. Those are the newest, so they
  // come off the back of the queue.
  function automatic void drop_untaken();
    int unsigned untaken = (ahb_released > ahb_taken) ? ahb_released - ahb_taken : 0;
    if (untaken > released_stores.size()) untaken = released_stores.size();
    repeat (untaken) void'(released_stores.pop_back());
    if (untaken > 0) $display("scoreboard: core reset requested, %0d released AHB stores dropped", untaken);
    dropped_stores += untaken;
    reset_drops.push_back(untaken);
    ahb_released = ahb_taken;
  endfunction

  // Retires first, then the commit and rewind events of the same cycle. Nothing is released
  // while a core reset is requested, so a commit then is left to the reset.
  always @(posedge clk_i) begin
    if (rst_ni && enable) begin
      if (ahb_req_i.valid && ahb_req_i.write && ahb_ready_i) ahb_taken++;
      if (core_reset_req_i && !reset_req_q) drop_untaken();
      reset_req_q <= core_reset_req_i;
      if (!core_reset_i) begin
        if (vret_i.valid) check_retire(vret_i);
        if (commit_i.valid && !core_reset_req_i) begin
          commits++;
          if (dor_iss_dpi_commit(32'(commit_i.tag)) < 0 && !ckpt_off) begin
            report($sformatf("commit of tag %0d that was never retired", commit_i.tag));
          end
          finalize_upto(commit_i.tag);
        end
        if (rewind_i.valid && rewind_i.rollback) begin
          rollbacks++;
          void'(dor_iss_dpi_rollback());
          discarded += pending.size();
          pending.delete();
          pending_stores.delete();
          pending_act.delete();
        end else if (rewind_i.valid) begin
          retries++;
        end
      end
    end
  end

  // The core complex restarts from the reset vector with the memories as they are. Its
  // uncommitted epochs are lost, but a verified retire that differs from the model is still an
  // error.
  always @(posedge core_reset_i) begin
    if (enable) begin
      core_resets++;
      if (rst_ni) begin
        foreach (pending[i]) begin
          report($sformatf("tag %0d pc %08h: %s, held at the core reset", pending[i].tag,
                           pending[i].pc, pending[i].text));
        end
      end
      pending.delete();
      pending_stores.delete();
      pending_act.delete();
      void'(dor_iss_dpi_rollback());
      dor_iss_dpi_reset();
    end
  end

  // Power-on reset in mid-run: undrained stores are lost and the model restarts
  function automatic void power_on_reset();
    void'(dor_iss_dpi_rollback());
    dor_iss_dpi_reset();
    discarded += pending.size();
    pending.delete();
    pending_stores.delete();
    pending_act.delete();
    dropped_stores += released_stores.size();
    released_stores.delete();
    ahb_released = 0;
    ahb_taken = 0;
    reset_req_q = 1'b0;
  endfunction

  function automatic void final_check();
    if (pending.size() > 0) begin
      $display("scoreboard: %0d entries never committed", pending.size());
    end
    if (released_stores.size() > 0 && !allow_unsent) begin
      report($sformatf("%0d committed AHB stores never reached the bus", released_stores.size()));
    end
    $display("scoreboard: %0d retired, %0d commits, %0d rollbacks, %0d retries, %0d traps, %0d interrupts, %0d device reads, %0d core resets, %0d released AHB stores dropped, %0d errors",
             retired, commits, rollbacks, retries, traps, interrupts, device_reads, core_resets,
             dropped_stores, errors);
  endfunction

endmodule
