// Unit testbench of the epoch unit: a core model, target models and a reference model
`timescale 1ns / 1ps

module tb_epoch_unit;
  import dor_pkg::*;
  import dor_epoch_pkg::*;

  localparam int unsigned ItcmBytes = 65536;
  localparam int unsigned DtcmBytes = 65536;
  localparam int Never = 32'h7fff_ffff;
  localparam int PipeDepth = 3;
  localparam int MatchDelayMax = 6;
  localparam int TagSpace = 1 << TagW;
  // Tag-order event: ERR_LOCKSTEP detail 0x31 in the top byte, expected tag from bit 12,
  // received tag from bit 0
  localparam word_t OrderDetailBase = 32'h3100_0000;
  localparam int OrderTagFlip = 64;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  dreq_t      dreq;
  logic       dreq_ready;
  drsp_t      drsp;
  kill_t      kill;
  retire_t    retire;
  logic       sync_wait;
  tag_event_t match;
  retire_t    vret;
  logic       csr_ok;
  logic       vcopy_ok;
  rewind_t    rewind;
  sys_cfg_t   cfg;
  logic       all_verified;
  logic       drained;
  logic       stall;
  tag_event_t commit;
  logic       ckpt_valid;
  logic       loads_idle;
  logic       device_hold = 1'b0;
  logic       replay_active;
  logic [SbPtrW-1:0] released_pending;
  tcm_req_t   itcm_load_req, dtcm_load_req, itcm_drain_req, dtcm_drain_req;
  logic       itcm_load_ready, dtcm_load_ready, itcm_drain_ready, dtcm_drain_ready;
  tcm_rsp_t   itcm_load_rsp, dtcm_load_rsp;
  reg_req_t   reg_req;
  logic       reg_ready;
  reg_rsp_t   reg_rsp;
  ahb_req_t   ahb_req;
  logic       ahb_ready;
  ahb_rsp_t   ahb_rsp;
  err_event_t err_replay, err_log_parity, err_sb_uncommit, err_sb_commit, err_order;
  logic       dut_commit_ready;
  logic       dut_released;

  dor_epoch_unit #(
    .ItcmBytes (ItcmBytes),
    .DtcmBytes (DtcmBytes)
  ) dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .dreq_i             (dreq),
    .dreq_ready_o       (dreq_ready),
    .drsp_o             (drsp),
    .kill_i             (kill),
    .retire_i           (retire),
    .sync_wait_i        (sync_wait),
    .close_req_i        (1'b0),
    .match_i            (match),
    .vret_i             (vret),
    .csr_ok_i           (csr_ok),
    .vcopy_ok_i         (vcopy_ok),
    .rewind_i           (rewind),
    .core_reset_req_i   (1'b0),
    .ckpt_switch_hold_i   (1'b0),
    .device_hold_i        (device_hold),
    .cfg_i              (cfg),
    .all_verified_o     (all_verified),
    .drained_o          (drained),
    .stall_o            (stall),
    .commit_o           (commit),
    .commit_ready_o     (dut_commit_ready),
    .ckpt_valid_o       (ckpt_valid),
    .loads_idle_o       (loads_idle),
    .replay_active_o    (replay_active),
    .released_o         (dut_released),
    .released_pending_o (released_pending),
    .itcm_load_req_o    (itcm_load_req),
    .itcm_load_ready_i  (itcm_load_ready),
    .itcm_load_rsp_i    (itcm_load_rsp),
    .dtcm_load_req_o    (dtcm_load_req),
    .dtcm_load_ready_i  (dtcm_load_ready),
    .dtcm_load_rsp_i    (dtcm_load_rsp),
    .itcm_drain_req_o   (itcm_drain_req),
    .itcm_drain_ready_i (itcm_drain_ready),
    .dtcm_drain_req_o   (dtcm_drain_req),
    .dtcm_drain_ready_i (dtcm_drain_ready),
    .reg_req_o          (reg_req),
    .reg_ready_i        (reg_ready),
    .reg_rsp_i          (reg_rsp),
    .ahb_req_o          (ahb_req),
    .ahb_ready_i        (ahb_ready),
    .ahb_rsp_i          (ahb_rsp),
    .err_replay_o       (err_replay),
    .err_log_parity_o   (err_log_parity),
    .err_sb_uncommit_o  (err_sb_uncommit),
    .err_sb_commit_o    (err_sb_commit),
    .err_order_o        (err_order)
  );

  // Shadow unit on the same inputs, never upset. In the upset tests every output of the DUT
  // must match it in every cycle.
  logic       sh_dreq_ready;
  drsp_t      sh_drsp;
  logic       sh_all_verified;
  logic       sh_drained;
  logic       sh_stall;
  tag_event_t sh_commit;
  logic       sh_commit_ready;
  logic       sh_ckpt_valid;
  logic       sh_loads_idle;
  logic       sh_replay_active;
  logic       sh_released;
  logic [SbPtrW-1:0] sh_released_pending;
  tcm_req_t   sh_itcm_load_req, sh_dtcm_load_req, sh_itcm_drain_req, sh_dtcm_drain_req;
  reg_req_t   sh_reg_req;
  ahb_req_t   sh_ahb_req;
  err_event_t sh_err_replay, sh_err_log_parity, sh_err_sb_uncommit, sh_err_sb_commit;
  err_event_t sh_err_order;
  dor_epoch_unit #(
    .ItcmBytes (ItcmBytes),
    .DtcmBytes (DtcmBytes)
  ) shadow (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .dreq_i             (dreq),
    .dreq_ready_o       (sh_dreq_ready),
    .drsp_o             (sh_drsp),
    .kill_i             (kill),
    .retire_i           (retire),
    .sync_wait_i        (sync_wait),
    .close_req_i        (1'b0),
    .match_i            (match),
    .vret_i             (vret),
    .csr_ok_i           (csr_ok),
    .vcopy_ok_i         (vcopy_ok),
    .rewind_i           (rewind),
    .core_reset_req_i   (1'b0),
    .ckpt_switch_hold_i   (1'b0),
    .device_hold_i        (device_hold),
    .cfg_i              (cfg),
    .all_verified_o     (sh_all_verified),
    .drained_o          (sh_drained),
    .stall_o            (sh_stall),
    .commit_o           (sh_commit),
    .commit_ready_o     (sh_commit_ready),
    .ckpt_valid_o       (sh_ckpt_valid),
    .loads_idle_o       (sh_loads_idle),
    .replay_active_o    (sh_replay_active),
    .released_o         (sh_released),
    .released_pending_o (sh_released_pending),
    .itcm_load_req_o    (sh_itcm_load_req),
    .itcm_load_ready_i  (itcm_load_ready),
    .itcm_load_rsp_i    (itcm_load_rsp),
    .dtcm_load_req_o    (sh_dtcm_load_req),
    .dtcm_load_ready_i  (dtcm_load_ready),
    .dtcm_load_rsp_i    (dtcm_load_rsp),
    .itcm_drain_req_o   (sh_itcm_drain_req),
    .itcm_drain_ready_i (itcm_drain_ready),
    .dtcm_drain_req_o   (sh_dtcm_drain_req),
    .dtcm_drain_ready_i (dtcm_drain_ready),
    .reg_req_o          (sh_reg_req),
    .reg_ready_i        (reg_ready),
    .reg_rsp_i          (reg_rsp),
    .ahb_req_o          (sh_ahb_req),
    .ahb_ready_i        (ahb_ready),
    .ahb_rsp_i          (ahb_rsp),
    .err_replay_o       (sh_err_replay),
    .err_log_parity_o   (sh_err_log_parity),
    .err_sb_uncommit_o  (sh_err_sb_uncommit),
    .err_sb_commit_o    (sh_err_sb_commit),
    .err_order_o        (sh_err_order)
  );

  // ---------------------------------------------------------------------------
  // Test knobs
  string test_name;
  int    n_insn = 2000;
  int    max_cycles = 200000;
  // Program block of the rewind sweep
  localparam int VoidBlock = 12;
  int    pct_load = 25;
  int    pct_store = 25;
  int    pct_serial = 1;
  int    pct_fence = 1;
  int    pct_trap = 1;
  int    pct_flag = 1;
  int    pct_addr_bad = 1;
  int    pct_device = 20;
  int    lag_min = 1;
  int    lag_max = 6;
  int    pct_csr_low = 0;
  int    csr_low_max = 6;
  int    pct_rollback = 0;
  int    pct_mode_toggle = 0;
  int    pct_tcm_ready = 90;
  int    pct_drain_ready = 80;
  int    pct_reg_ready = 80;
  int    pct_ahb_ready = 70;
  int    ahb_wait_max = 4;
  int    pct_issue = 85;
  bit    ckpt_on = 1'b1;
  bit    check_commit = 1'b1;
  string pattern = "random";
  bit    diverge = 0;
  bit    meta_upsets = 0;
  int    sb_mark = 4;
  int    entry_rollback_pct = 0;

  // Interrupt entry verified and not yet released: no device read may leave meanwhile
  bit    irq_entry_open = 1'b0;
  bit    entry_rollback_due = 1'b0;   // every fourth held entry is undone, whatever the seed
  int    entry_rollbacks = 0;
  int    entries_verified = 0;
  int    entries_held = 0;

  // ---------------------------------------------------------------------------
  // Program and reference model
  typedef enum int {
    K_ALU,
    K_LOAD,
    K_STORE,
    K_SERIAL,
    K_FENCE,
    K_TRAP,
    K_IRQ
  } kind_e;

  typedef struct {
    kind_e      kind;
    word_t      addr;
    size_e      size;
    logic [3:0] strb;
    word_t      wdata;
    bit         device;
    bit         flag_once;
    bit         addr_bad_once;
    int         attempts;
    word_t      expect_word;
    int         dev_stores_before;
  } insn_t;

  insn_t prog[int];
  int    prog_len = 0;
  word_t ref_img[word_t];
  int    exp_store_p[$];
  int    dev_store_total = 0;

  function automatic word_t init_word(word_t waddr);
    return (waddr * 32'h9E37_79B9) ^ 32'h5A5A_1234;
  endfunction

  function automatic word_t ref_read(word_t waddr);
    return ref_img.exists(waddr) ? ref_img[waddr] : init_word(waddr);
  endfunction

  function automatic word_t merge_lanes(word_t old, word_t data, logic [3:0] strb);
    word_t result;
    result = old;
    for (int l = 0; l < 4; l++) begin
      if (strb[l]) result[8*l+:8] = data[8*l+:8];
    end
    return result;
  endfunction

  // Address pools: a few words per region so that stores and loads collide
  function automatic word_t pick_addr(bit device);
    int r;
    if (device) begin
      r = $urandom_range(0, 5);
      if (r < 4) return 32'h2000_4000 + 4 * r;
      if (r == 4) return CntCycleLoAddr;
      return 32'h8000_0010 + 4 * $urandom_range(0, 1);
    end
    r = $urandom_range(0, 15);
    if (r < 4) return 32'h0000_8000 + 4 * r;
    if (r < 12) return 32'h1000_0100 + 4 * (r - 4);
    return 32'h4000_0200 + 4 * (r - 12);
  endfunction

  function automatic void make_mem_op(ref insn_t rec, input kind_e kind, input word_t base);
    int s;
    rec.kind = kind;
    rec.device = region_is_device(addr_region(base, ItcmBytes, DtcmBytes));
    s = $urandom_range(0, 2);
    rec.size = (s == 0) ? SIZE_BYTE : ((s == 1) ? SIZE_HALF : SIZE_WORD);
    if (kind == K_LOAD && rec.device) rec.size = SIZE_WORD;
    rec.addr = base;
    if (rec.size == SIZE_BYTE) rec.addr = base + $urandom_range(0, 3);
    if (rec.size == SIZE_HALF) rec.addr = base + 2 * $urandom_range(0, 1);
    rec.strb = size_strb(rec.size, rec.addr[1:0]);
    rec.wdata = $urandom();
  endfunction

  function automatic insn_t default_insn();
    insn_t rec;
    rec.kind = K_ALU;
    rec.addr = '0;
    rec.size = SIZE_WORD;
    rec.strb = '0;
    rec.wdata = '0;
    rec.device = 1'b0;
    rec.flag_once = 1'b0;
    rec.addr_bad_once = 1'b0;
    rec.attempts = 0;
    rec.expect_word = '0;
    rec.dev_stores_before = 0;
    return rec;
  endfunction

  function automatic insn_t random_insn(int p);
    insn_t rec;
    int    r;
    rec = default_insn();
    r = $urandom_range(0, 99);
    if (r < pct_load) begin
      make_mem_op(rec, K_LOAD, pick_addr($urandom_range(0, 99) < pct_device));
    end else if (r < pct_load + pct_store) begin
      make_mem_op(rec, K_STORE, pick_addr($urandom_range(0, 99) < pct_device));
      if (rec.addr == CntCycleLoAddr) rec.addr = 32'h2000_4000;
    end else if (r < pct_load + pct_store + pct_serial) begin
      rec.kind = K_SERIAL;
    end else if (r < pct_load + pct_store + pct_serial + pct_fence) begin
      rec.kind = K_FENCE;
    end else if (r < pct_load + pct_store + pct_serial + pct_fence + pct_trap) begin
      rec.kind = K_TRAP;
    end
    if (rec.kind inside {K_ALU, K_LOAD, K_STORE}) begin
      rec.flag_once = ($urandom_range(0, 99) < pct_flag);
    end
    if (rec.kind inside {K_LOAD, K_STORE}) begin
      rec.addr_bad_once = ($urandom_range(0, 99) < pct_addr_bad);
    end
    return rec;
  endfunction

  // Directed programs
  function automatic insn_t pattern_insn(int p);
    insn_t rec;
    rec = default_insn();
    if (p == n_insn - 1) begin
      rec.kind = K_FENCE;
      return rec;
    end
    case (pattern)
      "dr01": begin
        // store then poll on one device register, then a little work
        case (p % 6)
          0: make_mem_op(rec, K_STORE, 32'h2000_4000 + 4 * ((p / 6) % 2));
          1: make_mem_op(rec, K_LOAD, 32'h2000_4000 + 4 * ((p / 6) % 2));
          2: make_mem_op(rec, K_STORE, 32'h8000_0010);
          3: make_mem_op(rec, K_LOAD, 32'h8000_0014);
          default: rec.kind = K_ALU;
        endcase
      end
      "sbfill": begin
        if (p % 40 < 30) make_mem_op(rec, K_STORE, 32'h1000_0100 + 4 * (p % 8));
        else if (p % 40 < 34) make_mem_op(rec, K_LOAD, 32'h1000_0100 + 4 * (p % 8));
        else rec.kind = K_ALU;
      end
      "case3": begin
        if (p == 4) rec.kind = K_SERIAL;
        else if (p == 8 || p == 14) make_mem_op(rec, K_LOAD, 32'h8000_0010 + 4 * (p % 2));
        else if (p == 10) make_mem_op(rec, K_STORE, 32'h1000_0104);
        else if (p == 12) make_mem_op(rec, K_LOAD, 32'h1000_0104);
        else rec.kind = K_ALU;
      end
      "sberr": begin
        if (p == 2) rec.kind = K_SERIAL;
        else if (p >= 4 && p < 10) make_mem_op(rec, K_STORE, 32'h1000_0100 + 4 * (p - 4));
        else if (p == 10) rec.kind = K_SERIAL;
        else rec.kind = K_ALU;
        if (rec.kind == K_STORE) begin
          rec.size = SIZE_WORD;
          rec.addr = 32'h1000_0100 + 4 * (p - 4);
          rec.strb = 4'hf;
        end
      end
      "sbmark": begin
        // one store every third instruction, so each store retires before the next is issued
        if (p % 3 == 0) make_mem_op(rec, K_STORE, 32'h1000_0100 + 4 * ((p / 3) % 8));
        else rec.kind = K_ALU;
      end
      "sbearly", "sbtagrel": begin
        if (p == 2) rec.kind = K_SERIAL;
        else if (p >= 4 && p < 8) make_mem_op(rec, K_STORE, 32'h1000_0100 + 4 * (p - 4));
        else rec.kind = K_ALU;
      end
      "sbwait": begin
        // six AHB memory stores, then a long stretch without stores
        if (p == 2) rec.kind = K_SERIAL;
        else if (p >= 4 && p < 10) make_mem_op(rec, K_STORE, 32'h4000_0200 + 4 * (p - 4));
        else rec.kind = K_ALU;
      end
      "irqhold": begin
        // an interrupt entry whose handler reads a device at once, then random work
        if (p % 7 == 0) rec.kind = K_IRQ;
        else if (p % 7 == 1) make_mem_op(rec, K_LOAD, pick_addr(1'b1));
        else rec = random_insn(p);
      end
      "sbuncommit", "sbfwd": begin
        if (p == 2) rec.kind = K_SERIAL;
        else if (p >= 4 && p < 8) make_mem_op(rec, K_STORE, 32'h1000_0100 + 4 * (p - 4));
        else if (p == 8) make_mem_op(rec, K_LOAD, 32'h1000_0100);
        else rec.kind = K_ALU;
      end
      "ahbvoid": begin
        case (p % VoidBlock)
          0: rec.kind = K_SERIAL;
          2: make_mem_op(rec, K_LOAD, 32'h4000_0200 + 4 * ((p / VoidBlock) % 4));
          4: make_mem_op(rec, K_LOAD, 32'h4000_0240 + 4 * ((p / VoidBlock) % 4));
          6: make_mem_op(rec, K_LOAD, 32'h8000_0010);
          7: make_mem_op(rec, K_LOAD, 32'h1000_0100 + 4 * ((p / VoidBlock) % 8));
          9: make_mem_op(rec, K_STORE, 32'h4000_0280 + 4 * ((p / VoidBlock) % 4));
          10: make_mem_op(rec, K_STORE, 32'h1000_0100 + 4 * ((p / VoidBlock) % 8));
          default: rec.kind = K_ALU;
        endcase
      end
      default: rec = random_insn(p);
    endcase
    return rec;
  endfunction

  function automatic void generate_to(int p);
    insn_t rec;
    while (prog_len <= p) begin
      rec = (pattern == "random") ? random_insn(prog_len) : pattern_insn(prog_len);
      if (pattern == "random" && prog_len == n_insn - 1) begin
        rec = default_insn();
        rec.kind = K_FENCE;
      end
      rec.dev_stores_before = dev_store_total;
      if (rec.kind == K_LOAD && !rec.device) begin
        rec.expect_word = ref_read({rec.addr[31:2], 2'b00});
      end
      if (rec.kind == K_STORE) begin
        if (!rec.device) begin
          ref_img[{rec.addr[31:2], 2'b00}] =
              merge_lanes(ref_read({rec.addr[31:2], 2'b00}), rec.wdata, rec.strb);
        end else begin
          dev_store_total++;
        end
        exp_store_p.push_back(prog_len);
      end
      prog[prog_len] = rec;
      prog_len++;
    end
  endfunction

  function automatic tag_t tag_of(int p);
    return tag_t'(p);
  endfunction

  // Program index of a tag at or before a reference index
  function automatic int p_of_tag(tag_t tag, int reference);
    return reference - int'(tag_t'(tag_of(reference) - tag));
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  int    errors = 0;
  int    cycle = 0;
  int    drain_idx = 0;
  int    dev_drained = 0;
  int    verified_p = -1;
  int    max_verified_p = -1;
  int    committed_p = -1;
  int    commits = 0;
  int    loads_checked = 0;
  int    fwd_hits = 0;
  int    replays_seen = 0;
  int    retries = 0;
  int    rollbacks = 0;
  int    kills = 0;
  int    stall_cycles = 0;
  int    n_err_replay = 0;
  int    n_err_commit = 0;
  int    n_err_uncommit = 0;
  int    first_uncommit_cycle = -1;
  int    n_err_parity = 0;
  int    n_err_order = 0;
  word_t err_order_detail;
  // Tag order test: the verified stream's tags moved from order_p on, as by a core tag upset
  int    order_p = -1;
  bit    order_moved = 0;
  int    order_commits = 0;
  word_t err_commit_detail;
  word_t dev_value[int];
  bit    dev_err_v[int];
  int    last_dev_read_p = -1;
  int    matched[int];
  int    dev_counter = 0;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Memory models behind the ports
  word_t itcm_mem[word_t];
  word_t dtcm_mem[word_t];
  word_t ahb_mem[word_t];

  function automatic word_t mem_read(word_t waddr);
    if (waddr[31:28] == 4'h0) return itcm_mem.exists(waddr) ? itcm_mem[waddr] : init_word(waddr);
    if (waddr[31:28] == 4'h1) return dtcm_mem.exists(waddr) ? dtcm_mem[waddr] : init_word(waddr);
    return ahb_mem.exists(waddr) ? ahb_mem[waddr] : init_word(waddr);
  endfunction

  function automatic void mem_write(word_t waddr, word_t data, logic [3:0] strb);
    word_t merged;
    merged = merge_lanes(mem_read(waddr), data, strb);
    if (waddr[31:28] == 4'h0) itcm_mem[waddr] = merged;
    else if (waddr[31:28] == 4'h1) dtcm_mem[waddr] = merged;
    else ahb_mem[waddr] = merged;
  endfunction

  // A drain must be the next store in program order, verified, and committed
  // when checkpointing stays on
  task automatic check_drain(word_t addr, bit addr_is_word, logic [3:0] strb, word_t data,
                             string port);
    int    p;
    insn_t rec;
    if (drain_idx >= exp_store_p.size()) begin
      fail($sformatf("%s drain to %h with no store left to drain", port, addr));
      return;
    end
    p = exp_store_p[drain_idx];
    rec = prog[p];
    drain_idx++;
    if ((addr_is_word ? {rec.addr[31:2], 2'b00} : rec.addr) != addr) begin
      fail($sformatf("%s drain %0d: address %h, expected %h (p %0d)", port, drain_idx - 1, addr,
                     rec.addr, p));
    end
    if (strb != rec.strb) begin
      fail($sformatf("%s drain %0d: strobes %b, expected %b", port, drain_idx - 1, strb,
                     rec.strb));
    end
    if (merge_lanes(0, data, rec.strb) != merge_lanes(0, rec.wdata, rec.strb)) begin
      fail($sformatf("%s drain %0d: data %h, expected %h", port, drain_idx - 1, data,
                     rec.wdata));
    end
    if (p > max_verified_p) begin
      fail($sformatf("store p %0d drained before it was verified (verified %0d)", p,
                     max_verified_p));
    end
    if (check_commit && p > committed_p) begin
      fail($sformatf("store p %0d drained before its epoch committed (committed %0d)", p,
                     committed_p));
    end
    if (rec.device) dev_drained++;
    else mem_write({rec.addr[31:2], 2'b00}, rec.wdata, rec.strb);
  endtask

  // Device reads happen once per device load, in program order, after every
  // older device store has left
  task automatic device_read(word_t addr, output word_t value, output bit err);
    int p;
    if (irq_entry_open) begin
      fail($sformatf("device read of 0x%08h while an interrupt entry is unreleased", addr));
    end
    p = last_dev_read_p + 1;
    while (p < prog_len && !(prog[p].kind == K_LOAD && prog[p].device)) p++;
    value = 32'hD000_0000 + (dev_counter << 8) + addr[7:0];
    err = (dev_counter % 13 == 7);
    dev_counter++;
    if (p >= prog_len) begin
      fail($sformatf("device read of %h with no device load left", addr));
      return;
    end
    if (prog[p].addr != addr) begin
      fail($sformatf("device read of %h, next device load p %0d reads %h", addr, p,
                     prog[p].addr));
    end
    if (dev_value.exists(p)) fail($sformatf("device load p %0d read twice", p));
    if (!matched.exists(p) || matched[p] != prog[p].attempts) begin
      fail($sformatf("device load p %0d read before its own request matched", p));
    end
    if (verified_p < p - 1) begin
      fail($sformatf("device load p %0d read with only %0d verified", p, verified_p));
    end
    if (dev_drained < prog[p].dev_stores_before) begin
      fail($sformatf("device load p %0d read before %0d older device stores drained", p,
                     prog[p].dev_stores_before - dev_drained));
    end
    dev_value[p] = value;
    dev_err_v[p] = err;
    last_dev_read_p = p;
  endtask

  // ---------------------------------------------------------------------------
  // Core model
  typedef struct {
    int  p;
    int  issue_cycle;
    bit  is_load;
    bit  got_rsp;
    bit  held;
    bit  flagged;
    bit  killed;
  } fly_t;

  typedef struct {
    int p;
    int ready;
  } vq_t;

  typedef struct {
    tag_t tag;
    int   p;
    int   attempt;
    int   ready;
  } mq_t;

  typedef enum int {
    REC_IDLE,
    REC_RETRY,
    REC_ROLLBACK
  } rec_e;

  fly_t  fly[$];
  vq_t   vq[$];
  mq_t   mq[$];
  int    p_issue = 0;
  int    hold_p = -1;
  int    stop_p = Never;
  int    discard_cnt = 0;
  bit    presenting = 0;
  fly_t  pres;
  dreq_t pres_req;
  rec_e  rec_state = REC_IDLE;
  int    rec_p;
  int    rec_wait;
  int    csr_low_left = 0;
  int    vcopy_low_left = 0;
  int    last_vq_ready = 0;
  int    last_mq_ready = 0;
  bit    drain_block = 0;
  bit    force_issue = 0;
  int    ahb_read_wait = -1;
  // A slow AHB target: the manager takes no transfer for this many cycles after a write
  int    ahb_write_hold = 0;
  int    ahb_busy_until = 0;
  localparam int SbWaitPassed = 512;
  int    sbwait_passed = 0;

  function automatic int loads_outstanding();
    int n;
    n = discard_cnt;
    foreach (fly[i]) if (fly[i].is_load && !fly[i].got_rsp) n++;
    if (presenting && pres.is_load) n++;
    return n;
  endfunction

  function automatic void flush_core();
    foreach (fly[i]) if (fly[i].is_load && !fly[i].got_rsp) discard_cnt++;
    fly.delete();
    presenting = 0;
  endfunction

  function automatic retire_t retire_bundle(int p, bit flagged);
    retire_t bundle;
    insn_t   rec;
    rec = prog[p];
    bundle = '0;
    bundle.valid = 1'b1;
    bundle.tag = tag_of(p);
    bundle.pc = word_t'(p * 4);
    bundle.npc = word_t'(p * 4 + 4);
    bundle.store = (rec.kind == K_STORE);
    bundle.dev_read = (rec.kind == K_LOAD) && rec.device;
    bundle.serial = (rec.kind inside {K_SERIAL, K_FENCE, K_TRAP, K_IRQ});
    bundle.res_err = flagged;
    unique case (rec.kind)
      K_LOAD: bundle.cls = CLS_LOAD;
      K_STORE: bundle.cls = CLS_STORE;
      K_SERIAL: bundle.cls = CLS_CSR;
      K_FENCE: bundle.cls = CLS_FENCE;
      K_TRAP: bundle.cls = CLS_TRAP;
      K_IRQ: bundle.cls = CLS_IRQ;
      default: bundle.cls = CLS_ALU;
    endcase
    return bundle;
  endfunction

  // Target model state
  typedef struct {
    int    due;
    word_t data;
    bit    ecc;
  } tcm_rsp_q_t;

  typedef struct {
    bit    write;
    bit    device;
    word_t data;
    bit    err;
    int    done;
    bit    dead;
  } ahb_xfer_t;

  tcm_rsp_q_t itcm_q[$];
  tcm_rsp_q_t dtcm_q[$];
  ahb_xfer_t  ahb_q[$];
  bit         reg_rsp_due = 0;
  reg_rsp_t   reg_rsp_next;
  int         ahb_last_done = 0;

  // Rewind sweep over a voided AHB memory read. Each block of the program has one AHB memory
  // read L, and a rollback lands on a chosen cycle of it: offered, taken, address phase, data
  // phase, answered or later. L's answer is data, an error or a time-out.
  localparam word_t PoisonBase = 32'hDEAD_0000;
  typedef enum int {
    VOID_DATA,
    VOID_ERROR,
    VOID_TIMEOUT
  } void_kind_e;
  typedef enum int {
    PH_OFFERED,
    PH_TAKEN,
    PH_ADDRESS,
    PH_DATA,
    PH_ANSWERED,
    PH_AFTER
  } void_phase_e;
  typedef struct {
    void_kind_e kind;
    int         hold;
    int         wait_cycles;
    int         offset;
    bit         twice;
  } void_case_t;

  void_case_t void_cases[$];
  int    void_done = 0;
  bit    void_active = 0;
  void_case_t void_now;
  int    void_offer_at = -1;
  int    void_take_at = -1;
  int    void_rewind_at = -1;
  int    void_second_at = -1;
  word_t void_addr;
  bit    void_taken = 1'b1;
  int    void_timeout_until = -1;
  bit    void_offer_dead = 0;
  int    void_owed = 0;
  int    void_owed_before = 0;
  int    void_dead_total = 0;
  int    void_dead_dropped = 0;
  int    void_dead_err = 0;
  bit    void_rsp_dead = 0;
  int    void_poison = 0;
  int    void_hits[3][6];
  string void_names[3] = '{"data", "error", "time-out"};

  function automatic void_phase_e void_phase(void_case_t c);
    if (c.offset < c.hold) return PH_OFFERED;
    if (c.offset == c.hold) return PH_TAKEN;
    if (c.offset == c.hold + 1) return PH_ADDRESS;
    if (c.offset <= c.hold + c.wait_cycles + 1) return PH_DATA;
    if (c.offset == c.hold + c.wait_cycles + 2) return PH_ANSWERED;
    return PH_AFTER;
  endfunction

  // Every AHB memory read on the bus is owed and its answer must be dropped
  function automatic void void_mark_dead();
    foreach (ahb_q[i]) begin
      if (!ahb_q[i].write && !ahb_q[i].device && !ahb_q[i].dead) begin
        ahb_q[i].dead = 1'b1;
        ahb_q[i].data = PoisonBase + word_t'(void_poison++);
        void_owed++;
        void_dead_total++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drive phase: inputs for this cycle
  task automatic drive();
    insn_t rec;
    bit    no_issue;
    bit    want_sync;

    retire = '0;
    vret = '0;
    kill = '0;
    rewind = '0;
    match = '0;
    sync_wait = 1'b0;
    no_issue = 1'b0;

    // Target responses
    itcm_load_rsp = '0;
    dtcm_load_rsp = '0;
    if (itcm_q.size() > 0 && itcm_q[0].due == cycle) begin
      itcm_load_rsp.valid = 1'b1;
      itcm_load_rsp.rdata = itcm_q[0].data;
      itcm_load_rsp.ecc_err = itcm_q[0].ecc;
      void'(itcm_q.pop_front());
    end
    if (dtcm_q.size() > 0 && dtcm_q[0].due == cycle) begin
      dtcm_load_rsp.valid = 1'b1;
      dtcm_load_rsp.rdata = dtcm_q[0].data;
      dtcm_load_rsp.ecc_err = dtcm_q[0].ecc;
      void'(dtcm_q.pop_front());
    end
    reg_rsp = reg_rsp_due ? reg_rsp_next : '0;
    reg_rsp_due = 1'b0;
    ahb_rsp = '0;
    void_rsp_dead = 1'b0;
    if (ahb_q.size() > 0 && ahb_q[0].done <= cycle) begin
      ahb_rsp.valid = 1'b1;
      ahb_rsp.rdata = ahb_q[0].data;
      ahb_rsp.err = ahb_q[0].err;
      if (ahb_q[0].dead) begin
        void_rsp_dead = 1'b1;
        void_owed--;
        void_dead_dropped++;
        if (ahb_q[0].err) void_dead_err++;
      end
      void'(ahb_q.pop_front());
    end
    void_owed_before = void_owed;
    itcm_load_ready = ($urandom_range(0, 99) < pct_tcm_ready);
    dtcm_load_ready = ($urandom_range(0, 99) < pct_tcm_ready);
    itcm_drain_ready = ($urandom_range(0, 99) < pct_drain_ready);
    dtcm_drain_ready = ($urandom_range(0, 99) < pct_drain_ready) && !drain_block;
    reg_ready = ($urandom_range(0, 99) < pct_reg_ready);
    ahb_ready = ($urandom_range(0, 99) < pct_ahb_ready) && (cycle >= ahb_busy_until);
    if (cycle >= void_offer_at && cycle < void_take_at) ahb_ready = 1'b0;

    // Configuration
    if (pct_mode_toggle > 0 && $urandom_range(0, 999) < pct_mode_toggle) begin
      ckpt_on = !ckpt_on;
    end
    cfg.ckpt_enable = ckpt_on;

    // Recovery
    if (rec_state == REC_RETRY && verified_p == rec_p - 1 && loads_idle) begin
      rewind.valid = 1'b1;
      rewind.rollback = 1'b0;
      rewind.tag = tag_of(rec_p);
      mq.delete();
      p_issue = rec_p;
      hold_p = -1;
      vq.delete();
      stop_p = Never;
      rec_state = REC_IDLE;
      no_issue = 1'b1;
    end else if (rec_state == REC_ROLLBACK) begin
      if (rec_wait > 0) rec_wait--;
      if (void_active && cycle == void_rewind_at && !loads_idle) begin
        fail("loads_idle is low with only an AHB memory read outstanding");
      end
      if (void_active ? (cycle == void_rewind_at) : (rec_wait == 0 && loads_idle)) begin
        if (void_active) begin
          void_mark_dead();
          void_hits[void_now.kind][void_phase(void_now)]++;
          if (void_now.twice) void_second_at = cycle + 3;
          void_active = 0;
          void_done++;
        end
        rewind.valid = 1'b1;
        rewind.rollback = 1'b1;
        rewind.tag = tag_of(committed_p + 1);
        order_moved = 1'b0;
        mq.delete();
        p_issue = committed_p + 1;
        hold_p = -1;
        verified_p = committed_p;
        vq.delete();
        stop_p = Never;
        rec_state = REC_IDLE;
        rollbacks++;
      end
      no_issue = 1'b1;
    end
    if (rec_state != REC_IDLE) no_issue = 1'b1;

    // A repeated rewind to the same tag, as from the rollback's restore back to its wait
    if (cycle == void_second_at) begin
      rewind.valid = 1'b1;
      rewind.rollback = 1'b1;
      rewind.tag = tag_of(committed_p + 1);
      mq.delete();
      p_issue = committed_p + 1;
      hold_p = -1;
      verified_p = committed_p;
      vq.delete();
      void_mark_dead();
    end
    if (void_second_at >= 0 && cycle <= void_second_at) no_issue = 1'b1;

    // Verified stream
    if (csr_low_left > 0) begin
      csr_low_left--;
    end else if (pct_csr_low > 0 && $urandom_range(0, 999) < pct_csr_low) begin
      csr_low_left = $urandom_range(1, csr_low_max);
    end
    csr_ok = (csr_low_left == 0);
    // A bad verified copy holds commits in the same tests, and never the release with
    // checkpointing off
    if (vcopy_low_left > 0) begin
      vcopy_low_left--;
    end else if (pct_csr_low > 0 && $urandom_range(0, 999) < pct_csr_low) begin
      vcopy_low_left = $urandom_range(1, csr_low_max);
    end
    vcopy_ok = (vcopy_low_left == 0);
    if (vq.size() > 0 && vq[0].ready <= cycle && vq[0].p < stop_p && !rewind.valid) begin
      vret = retire_bundle(vq[0].p, 1'b0);
      if (pattern == "tagorder" && order_p < 0 && ckpt_valid && committed_p >= 0 &&
          vq[0].p >= 150 && rec_state == REC_IDLE) begin
        order_p = vq[0].p;
        order_moved = 1'b1;
      end
      if (order_moved) vret.tag = vret.tag ^ tag_t'(OrderTagFlip);
      verified_p = vq[0].p;
      if (verified_p > max_verified_p) max_verified_p = verified_p;
      void'(vq.pop_front());
      // The CSR compare holds the entry's commit for two cycles, and a bad verified copy
      // may hold it longer
      if (entry_rollback_pct > 0 && vret.cls == CLS_IRQ) begin
        csr_ok = 1'b0;
        csr_low_left = 2;
        if ($urandom_range(0, 1) == 1) vcopy_low_left = $urandom_range(3, 20);
      end
    end
    // The CSR compare holds every commit after the epoch end at p 4 until the rollback. A
    // shorter hold would let the commit that follows it cover the device load at p 8.
    if (test_name == "replay_verified" && verified_p >= 5 && rollbacks == 0) begin
      csr_ok = 1'b0;
    end

    // Match stream
    if (mq.size() > 0 && mq[0].ready <= cycle) begin
      match.valid = 1'b1;
      match.tag = mq[0].tag;
      matched[mq[0].p] = mq[0].attempt;
      void'(mq.pop_front());
    end

    // Random rollback, as after a lockstep mismatch, and in the irq_hold test one in the cycles
    // between a verified interrupt entry and its release
    if (rec_state == REC_IDLE && !rewind.valid && ckpt_valid && ckpt_on &&
        ((pct_rollback > 0 && $urandom_range(0, 999) < pct_rollback) ||
         (entry_rollback_pct > 0 && irq_entry_open &&
          (entry_rollback_due || $urandom_range(0, 99) < entry_rollback_pct)))) begin
      start_rollback();
      entry_rollback_due = 1'b0;
      no_issue = 1'b1;
    end

    // The safety manager's answer to the tag-order event
    if (pattern == "tagorder" && n_err_order > 0 && rollbacks == 0 && rec_state == REC_IDLE &&
        !rewind.valid) begin
      start_rollback();
      no_issue = 1'b1;
    end

    // Retire at the head of the pipeline
    if (rec_state == REC_IDLE && !rewind.valid && fly.size() > 0 &&
        cycle - fly[0].issue_cycle >= 2 && !fly[0].held &&
        (!fly[0].is_load || fly[0].got_rsp)) begin
      rec = prog[fly[0].p];
      if (rec.kind == K_TRAP && !fly[0].killed) begin
        kill.valid = 1'b1;
        kill.tag = tag_of(fly[0].p);
        kills++;
        for (int i = 1; i < fly.size(); i++) begin
          if (fly[i].is_load && !fly[i].got_rsp) discard_cnt++;
        end
        while (fly.size() > 1) void'(fly.pop_back());
        presenting = 0;
        fly[0].killed = 1;
        p_issue = fly[0].p + 1;
        hold_p = fly[0].p;
        no_issue = 1'b1;
      end else if (rec.kind != K_TRAP || verified_p == fly[0].p - 1) begin
        retire = retire_bundle(fly[0].p, fly[0].flagged);
        if (fly[0].flagged) begin
          rec_state = REC_RETRY;
          rec_p = fly[0].p;
          stop_p = fly[0].p;
          retries++;
          void'(fly.pop_front());
          flush_core();
          no_issue = 1'b1;
        end else begin
          last_vq_ready = max(last_vq_ready, cycle + $urandom_range(lag_min, lag_max));
          vq.push_back('{p: fly[0].p, ready: last_vq_ready});
          void'(fly.pop_front());
        end
      end
    end

    // Issue into EX
    want_sync = 1'b0;
    if (!no_issue && !presenting && !kill.valid) begin
      if (!stall && fly.size() < PipeDepth && verified_p >= hold_p && p_issue < n_insn &&
          (force_issue || $urandom_range(0, 99) < pct_issue) && inject_allows_issue()) begin
        force_issue = 1'b0;
        generate_to(p_issue);
        rec = prog[p_issue];
        pres = '{p: p_issue, issue_cycle: cycle, is_load: (rec.kind == K_LOAD), got_rsp: 0,
                 held: 0, flagged: 0, killed: 0};
        pres.flagged = rec.flag_once && (rec.attempts == 0);
        pres_req = '0;
        unique case (rec.kind)
          K_LOAD, K_STORE: begin
            if (rec.kind == K_STORE || loads_outstanding() < 2) begin
              pres_req.valid = 1'b1;
              pres_req.write = (rec.kind == K_STORE);
              pres_req.addr = rec.addr;
              pres_req.size = rec.size;
              pres_req.strb = rec.strb;
              pres_req.wdata = rec.wdata;
              pres_req.tag = tag_of(p_issue);
              pres_req.addr_ok = !(rec.addr_bad_once && rec.attempts == 0);
              if (!pres_req.addr_ok) pres.flagged = 1'b1;
              presenting = 1'b1;
              prog[p_issue].attempts++;
              p_issue++;
            end
          end
          K_SERIAL, K_FENCE, K_IRQ: begin
            if (fly.size() == 0 && all_verified && (rec.kind != K_FENCE || drained)) begin
              fly.push_back(pres);
              prog[p_issue].attempts++;
              hold_p = p_issue;
              p_issue++;
            end else begin
              want_sync = (rec.kind == K_FENCE);
            end
          end
          default: begin
            fly.push_back(pres);
            prog[p_issue].attempts++;
            p_issue++;
          end
        endcase
      end else if (p_issue < n_insn && prog.exists(p_issue) && prog[p_issue].kind == K_FENCE) begin
        want_sync = 1'b1;
      end
    end
    sync_wait = want_sync;
    if (stall) stall_cycles++;
    dreq = presenting ? pres_req : '0;
  endtask

  function automatic int max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  task automatic start_rollback();
    rec_state = REC_ROLLBACK;
    rec_wait = 2;
    stop_p = verified_p + 1;
    flush_core();
  endtask

  // ---------------------------------------------------------------------------
  // Observe phase: handshakes that complete at the coming edge
  task automatic observe();
    word_t value;
    bit    err;
    int    ahb_done;

    // Core request accepted
    if (dreq.valid && dreq_ready) begin
      pres.issue_cycle = cycle;
      fly.push_back(pres);
      presenting = 0;
      matched.delete(pres.p);
      if (dreq.addr_ok) begin
        last_mq_ready = max(last_mq_ready, cycle + $urandom_range(2, MatchDelayMax));
        mq.push_back('{tag: dreq.tag, p: pres.p, attempt: prog[pres.p].attempts,
                       ready: last_mq_ready});
      end
      // The first execution of the block's read starts the next case
      if (pattern == "ahbvoid" && !dreq.write && pres.p % VoidBlock == 2 && pres.p >= VoidBlock &&
          prog[pres.p].attempts == 1 && void_done < void_cases.size() && ckpt_valid &&
          committed_p >= 0 && rec_state == REC_IDLE && void_second_at < cycle) begin
        void_now = void_cases[void_done];
        void_active = 1'b1;
        void_addr = dreq.addr;
        void_offer_at = cycle + 1;
        void_take_at = cycle + 1 + void_now.hold;
        void_rewind_at = cycle + 1 + void_now.offset;
        void_taken = 1'b0;
        start_rollback();
      end
    end

    // The voided read is offered in the cycle after its request
    if (void_active && cycle == void_offer_at &&
        !(ahb_req.valid && !ahb_req.write && ahb_req.addr == void_addr)) begin
      fail("the read to be voided is not offered in the cycle after its request");
    end

    // Dead answers reach no load, not even a flushed one
    if (pattern == "ahbvoid" && drsp.valid && drsp.rdata >= PoisonBase &&
        drsp.rdata < PoisonBase + word_t'(void_poison)) begin
      fail($sformatf("the core got the answer %h of a dead read", drsp.rdata));
    end
    if (drsp.valid && void_rsp_dead && pattern == "ahbvoid" && drsp.err) begin
      fail("an error answer in the cycle of a dead read's answer");
    end

    // A voided read offered and not taken in the rewind cycle stays on the port
    if (pattern == "ahbvoid" && rewind.valid && ahb_req.valid && !ahb_req.write && !ahb_ready &&
        !ahb_req.addr[31]) begin
      void_offer_dead = 1'b1;
    end

    // Response to the core
    if (drsp.valid) begin
      if (discard_cnt > 0) begin
        discard_cnt--;
      end else begin
        int idx;
        idx = -1;
        foreach (fly[i]) begin
          if (idx < 0 && fly[i].is_load && !fly[i].got_rsp) idx = i;
        end
        if (idx < 0) begin
          fail("load response with no load outstanding");
        end else begin
          fly[idx].got_rsp = 1;
          check_load(fly[idx]);
          if (drsp.ecc_err) fly[idx].held = 1;
        end
      end
    end

    // TCM ports
    if (itcm_load_req.valid && itcm_load_ready) begin
      itcm_q.push_back('{due: cycle + TcmLatency,
                         data: mem_read({itcm_load_req.addr[31:2], 2'b00}), ecc: 0});
    end
    if (dtcm_load_req.valid && dtcm_load_ready) begin
      dtcm_q.push_back('{due: cycle + TcmLatency,
                         data: mem_read(DtcmBase | {dtcm_load_req.addr[31:2], 2'b00}), ecc: 0});
    end
    if (itcm_drain_req.valid && itcm_drain_ready) begin
      check_drain({itcm_drain_req.addr[31:2], 2'b00}, 1, itcm_drain_req.strb,
                  itcm_drain_req.wdata, "ITCM");
    end
    if (dtcm_drain_req.valid && dtcm_drain_ready) begin
      check_drain(DtcmBase | {dtcm_drain_req.addr[31:2], 2'b00}, 1, dtcm_drain_req.strb,
                  dtcm_drain_req.wdata, "DTCM");
    end

    // Register fabric
    if (reg_req.valid && reg_ready) begin
      reg_rsp_due = 1'b1;
      reg_rsp_next = '0;
      reg_rsp_next.valid = 1'b1;
      if (reg_req.write) begin
        if (reg_req.src != REG_SRC_DRAIN) fail("register write not marked as a drain");
        check_drain(DevBase | {16'h0, reg_req.addr[15:2], 2'b00}, 1, reg_req.strb,
                    reg_req.wdata, "REG");
      end else begin
        if (reg_req.src != REG_SRC_CORE) fail("register read not marked as a core load");
        device_read(DevBase | {16'h0, reg_req.addr}, value, err);
        reg_rsp_next.rdata = value;
        reg_rsp_next.err = err;
      end
    end

    // AHB manager
    if (ahb_req.valid && ahb_ready) begin
      ahb_xfer_t x;
      bit dead_offer;
      x.write = ahb_req.write;
      x.device = (ahb_req.addr[31] == 1'b1);
      x.data = '0;
      x.err = 1'b0;
      x.dead = 1'b0;
      dead_offer = 1'b0;
      if (pattern == "ahbvoid" && !ahb_req.write) begin
        dead_offer = void_offer_dead;
        if (!dead_offer && (rewind.valid ? void_owed_before : void_owed) > 0) begin
          fail($sformatf("AHB read of %h issued while %0d dead reads are owed", ahb_req.addr,
                         void_owed));
        end
        if (dead_offer && ahb_req.addr != void_addr) fail("the held dead offer changed");
        void_offer_dead = 1'b0;
      end
      ahb_done = cycle + 1 + $urandom_range(0, ahb_wait_max);
      if (!ahb_req.write && x.device && ahb_read_wait >= 0) ahb_done = cycle + 1 + ahb_read_wait;
      ahb_done = max(ahb_done, ahb_last_done);
      ahb_last_done = ahb_done;
      x.done = ahb_done;
      if (ahb_req.write && ahb_write_hold > 0) ahb_busy_until = cycle + ahb_write_hold;
      if (ahb_req.write) begin
        check_drain(ahb_req.addr, 0, size_strb(ahb_req.size, ahb_req.addr[1:0]), ahb_req.wdata,
                    "AHB");
      end else if (x.device) begin
        device_read(ahb_req.addr, value, err);
        x.data = value;
        x.err = err;
        directed_on_device_read();
      end else begin
        x.data = mem_read({ahb_req.addr[31:2], 2'b00});
      end
      // Address phase in the next cycle, then the data phase and the registered answer
      if (pattern == "ahbvoid" && !void_taken && !ahb_req.write) begin
        if (cycle != void_take_at || ahb_req.addr != void_addr) begin
          fail($sformatf("read of %h taken at cycle %0d, the voided read was due at %0d",
                         ahb_req.addr, cycle, void_take_at));
        end
        void_taken = 1'b1;
        x.done = cycle + 2 + void_now.wait_cycles;
        x.err = (void_now.kind != VOID_DATA);
        ahb_last_done = max(ahb_last_done, x.done);
        if (void_now.kind == VOID_TIMEOUT) void_timeout_until = x.done;
      end else if (cycle < void_timeout_until) begin
        // Transfers taken behind a timed-out one are answered with err
        x.err = 1'b1;
      end
      if (pattern == "ahbvoid" && !ahb_req.write && !x.device &&
          (dead_offer || rewind.valid)) begin
        x.dead = 1'b1;
        x.data = PoisonBase + word_t'(void_poison++);
        void_owed++;
        void_dead_total++;
      end
      ahb_q.push_back(x);
    end

    // Commits
    if (commit.valid) begin
      int p;
      p = p_of_tag(commit.tag, verified_p);
      if (p <= committed_p) fail($sformatf("commit p %0d not after %0d", p, committed_p));
      if (p > max_verified_p) fail($sformatf("commit p %0d ahead of verification", p));
      if (!csr_ok) fail("commit while the CSR states disagree");
      if (!vcopy_ok) fail("commit while the verified copy is bad");
      if (committed_p >= 0 && p - committed_p > EpochLen && ckpt_valid) begin
        fail($sformatf("epoch of %0d instructions", p - committed_p));
      end
      // With verification far behind, the first epoch ends at the store that leaves
      // sb_mark entries free
      if (pattern == "sbmark" && commits == 0 && p != exp_store_p[SbDepth-sb_mark-1]) begin
        fail($sformatf("first commit at p %0d, expected the store at p %0d", p,
                       exp_store_p[SbDepth-sb_mark-1]));
      end
      committed_p = p;
      commits++;
    end

    // How far the releases have moved past the last AHB store of the wait test while it waits
    if (pattern == "sbwait" && dut.release_event.valid && drain_idx < exp_store_p.size()) begin
      int distance;
      distance = p_of_tag(dut.release_event.tag, verified_p) - exp_store_p[$];
      if (distance > sbwait_passed) sbwait_passed = distance;
    end

    // Error events
    if (err_replay.valid) n_err_replay++;
    if (err_log_parity.valid) n_err_parity++;
    if (err_order.valid) begin
      $display("tag-order event at cycle %0d, detail %h", cycle, err_order.detail);
      n_err_order++;
      err_order_detail = err_order.detail;
    end
    if (commit.valid && pattern == "tagorder" && order_p >= 0 && rollbacks == 0) order_commits++;
    if (err_sb_uncommit.valid && n_err_uncommit == 0) first_uncommit_cycle = cycle;
    if (err_sb_uncommit.valid) n_err_uncommit++;
    if (err_sb_commit.valid && pattern == "sbwait") begin
      fail($sformatf("store-buffer commit error naming %h, while commits were %0d tags past the last store",
                     err_sb_commit.detail, sbwait_passed));
    end
    if (err_sb_commit.valid) begin
      n_err_commit++;
      err_commit_detail = err_sb_commit.detail;
    end
    if (replay_active) replays_seen++;

    // Entry flag as the next cycle sees it. A release covers an entry of its own cycle, and
    // without a valid checkpoint no rollback can undo an entry.
    if (vret.valid && vret.cls == CLS_IRQ) entries_verified++;
    if (vret.valid && vret.cls == CLS_IRQ && ckpt_valid) begin
      irq_entry_open = 1'b1;
      entries_held++;
      entry_rollback_due = (entries_held % 4 == 0);
    end
    if (irq_entry_open && rewind.valid && rewind.rollback) entry_rollbacks++;
    if (dut_released || (rewind.valid && rewind.rollback) || !ckpt_valid) irq_entry_open = 1'b0;
  endtask

  // A load returns the program-order word, or its device value
  task automatic check_load(fly_t f);
    insn_t rec;
    rec = prog[f.p];
    if (f.flagged) return;
    if (drsp.ecc_err) begin
      if (!(pattern == "sbuncommit" || diverge)) begin
        fail($sformatf("load p %0d answered as uncorrectable", f.p));
      end
      return;
    end
    loads_checked++;
    if (rec.device) begin
      if (!dev_value.exists(f.p)) begin
        if (!drsp.ecc_err) fail($sformatf("device load p %0d answered without a device read", f.p));
        return;
      end
      if (drsp.rdata != dev_value[f.p] || drsp.err != dev_err_v[f.p]) begin
        fail($sformatf("device load p %0d got %h/%0d, device gave %h/%0d", f.p, drsp.rdata,
                       drsp.err, dev_value[f.p], dev_err_v[f.p]));
      end
    end else if (!drsp.ecc_err) begin
      if (drsp.rdata != rec.expect_word || drsp.err) begin
        fail($sformatf("load p %0d from %h got %h, expected %h", f.p, rec.addr, drsp.rdata,
                       rec.expect_word));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed hooks
  bit injected = 0;
  int inject_cycle = -1;
  int case3_p = -1;
  int early_drain_idx = -1;
  word_t [SbDepth-1:0] forced_data;
  sb_stage_t stage_word;
  int drain_corrected = 0;
  int forward_corrected = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_store_buffer.ostage_valid_q && dut.u_store_buffer.drain_single) begin
      drain_corrected++;
    end
    if (rst_n && dut.u_store_buffer.fwd_valid_q &&
        ((dut.u_store_buffer.fwd_mask_q & dut.u_store_buffer.fwd_single) != '0)) begin
      forward_corrected++;
    end
  end
  logic [SbDepth-1:0] forced_released;

  function automatic bit inject_allows_issue();
    if (pattern == "sbuncommit" && p_issue == 8 && !injected) return 0;
    return 1;
  endfunction

  task automatic directed_on_device_read();
    if (pattern == "case3" && case3_p < 0 && test_name != "replay_verified") begin
      case3_p = last_dev_read_p;
      if (test_name == "case3_retry") begin
        rec_state = REC_RETRY;
        rec_p = case3_p;
        stop_p = case3_p;
        retries++;
      end else begin
        rec_state = REC_ROLLBACK;
        rec_wait = 2;
        stop_p = verified_p + 1;
      end
      flush_core();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Upsets of one copy of a triplicated register. The upset tests go through every register
  // of one module in turn, three times, each time in another copy and bit.
  typedef enum int {
    UPSET_NONE,
    UPSET_CTRL,
    UPSET_SB,
    UPSET_ISSUE,
    UPSET_ROUTER,
    UPSET_LOG
  } upset_module_e;

  localparam int UpsetPasses = 3;
  // Dead flag of an AHB queue entry, above the slot index
  localparam int AhbDeadBit = $clog2(NumLoadSlots);
  localparam int UpsetSpacing = 40;

  upset_module_e upset_module = UPSET_NONE;
  int upset_done = 0;
  int upset_landed = 0;
  int upset_next_cycle = 0;
  string upset_last = "";
  int upset_last_cycle = -1;
  logic [255:0] upset_word;
  // Log entries: address, data, error flag and tag
  localparam int unsigned LogEntryW = 2 * XLEN + 1 + TagW;
  logic [LogDepth*LogEntryW-1:0] log_word;
  bit [LogDepth-1:0] log_flipped = '0;
  bit shadow_mismatch = 0;

  function automatic int upset_registers(upset_module_e module_sel);
    case (module_sel)
      UPSET_CTRL: return 13;
      UPSET_SB: return 17 + SbDepth;
      UPSET_ISSUE: return 18;
      UPSET_ROUTER: return 25;
      UPSET_LOG: return 3;
      default: return 0;
    endcase
  endfunction

`define TB_UPSET_COPY(INST, COPY) \
      begin \
        upset_word = 256'(INST.COPY) ^ (256'(1) << (bit_index % $bits(INST.COPY))); \
        force INST.COPY = upset_word; \
        #0.1; \
        release INST.COPY; \
      end

`define TB_UPSET(INST, NAME) \
      begin \
        name = NAME; \
        case (copy) \
          0: `TB_UPSET_COPY(INST, copy_a_q) \
          1: `TB_UPSET_COPY(INST, copy_b_q) \
          default: `TB_UPSET_COPY(INST, copy_c_q) \
        endcase \
        landed = (INST.copy_a_q !== INST.copy_b_q) || (INST.copy_b_q !== INST.copy_c_q); \
      end

`define TB_META_UPSET(ENTRY) \
          ENTRY: `TB_UPSET(dut.u_store_buffer.g_entry[ENTRY].u_meta, $sformatf("meta_q[%0d]", ENTRY))

  // One copy of one entry's meta
  task automatic upset_meta(int entry, int copy, int bit_index, output string name,
                            output bit landed);
    name = "";
    landed = 1'b0;
    case (entry)
      `TB_META_UPSET(0)
      `TB_META_UPSET(1)
      `TB_META_UPSET(2)
      `TB_META_UPSET(3)
      `TB_META_UPSET(4)
      `TB_META_UPSET(5)
      `TB_META_UPSET(6)
      `TB_META_UPSET(7)
      `TB_META_UPSET(8)
      `TB_META_UPSET(9)
      `TB_META_UPSET(10)
      `TB_META_UPSET(11)
      `TB_META_UPSET(12)
      `TB_META_UPSET(13)
      `TB_META_UPSET(14)
      default: `TB_UPSET(dut.u_store_buffer.g_entry[15].u_meta, "meta_q[15]")
    endcase
  endtask

`undef TB_META_UPSET

  task automatic upset_register(upset_module_e module_sel, int index, int copy, int bit_index,
                                output string name, output bit landed);
    name = "";
    landed = 1'b0;
    case (module_sel)
      UPSET_CTRL: begin
        case (index)
          0: `TB_UPSET(dut.u_epoch_ctrl.u_mode, "mode_q")
          1: `TB_UPSET(dut.u_epoch_ctrl.u_ckpt_valid, "ckpt_valid_q")
          2: `TB_UPSET(dut.u_epoch_ctrl.u_count, "count_q")
          3: `TB_UPSET(dut.u_epoch_ctrl.u_open_first, "open_first_q")
          4: `TB_UPSET(dut.u_epoch_ctrl.u_last_retired, "last_retired_q")
          5: `TB_UPSET(dut.u_epoch_ctrl.u_verify_next, "verify_next_q")
          6: `TB_UPSET(dut.u_epoch_ctrl.u_verified_any, "verified_any_q")
          7: `TB_UPSET(dut.u_epoch_ctrl.u_outstanding, "outstanding_q")
          8: `TB_UPSET(dut.u_epoch_ctrl.u_closed, "closed_q")
          9: `TB_UPSET(dut.u_epoch_ctrl.u_closed_count, "closed_count_q")
          10: `TB_UPSET(dut.u_epoch_ctrl.u_defer, "defer_q")
          11: `TB_UPSET(dut.u_epoch_ctrl.u_order_stop, "order_stop_q")
          default: `TB_UPSET(dut.u_epoch_ctrl.u_order_valid, "err_order_o.valid")
        endcase
      end
      UPSET_SB: begin
        case (index)
          0: `TB_UPSET(dut.u_store_buffer.u_valid, "valid_q")
          1: `TB_UPSET(dut.u_store_buffer.u_retired, "retired_q")
          2: `TB_UPSET(dut.u_store_buffer.u_released, "released_q")
          3: `TB_UPSET(dut.u_store_buffer.u_bad, "bad_q")
          4: `TB_UPSET(dut.u_store_buffer.u_head, "head_q")
          5: `TB_UPSET(dut.u_store_buffer.u_tail, "tail_q")
          6: `TB_UPSET(dut.u_store_buffer.u_commit_tag, "commit_tag_q")
          7: `TB_UPSET(dut.u_store_buffer.u_ostage_valid, "ostage_valid_q")
          8: `TB_UPSET(dut.u_store_buffer.u_lk_valid, "lk_valid_q")
          9: `TB_UPSET(dut.u_store_buffer.u_lk_hit, "lk_hit_q")
          10: `TB_UPSET(dut.u_store_buffer.u_lk_idx, "lk_idx_q")
          11: `TB_UPSET(dut.u_store_buffer.u_err_commit_valid, "err_commit_o.valid")
          12: `TB_UPSET(dut.u_store_buffer.u_committed, "committed_q")
          13: `TB_UPSET(dut.u_store_buffer.u_err_uncommit_valid, "err_uncommit_o.valid")
          14: `TB_UPSET(dut.u_store_buffer.u_fwd_valid, "fwd_valid_q")
          15: `TB_UPSET(dut.u_store_buffer.u_fwd_mask, "fwd_mask_q")
          16: `TB_UPSET(dut.u_store_buffer.u_fwd_code, "fwd_code_q")
          default: upset_meta(index - 17, copy, bit_index, name, landed);
        endcase
      end
      UPSET_ISSUE: begin
        case (index)
          0: `TB_UPSET(dut.u_data_router.u_issue.u_ahb_rd, "ahb_rd_q")
          1: `TB_UPSET(dut.u_data_router.u_issue.u_ahb_wr, "ahb_wr_q")
          2: `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[0].u_entry, "ahb_fifo_q[0]")
          3: `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[1].u_entry, "ahb_fifo_q[1]")
          4: `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[2].u_entry, "ahb_fifo_q[2]")
          5: `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[3].u_entry, "ahb_fifo_q[3]")
          6: `TB_UPSET(dut.u_data_router.u_issue.u_reg_hold_drain, "reg_hold_drain_q")
          7: `TB_UPSET(dut.u_data_router.u_issue.u_ahb_hold_drain, "ahb_hold_drain_q")
          8: `TB_UPSET(dut.u_data_router.u_issue.u_issue_hold, "issue_hold_q")
          9: `TB_UPSET(dut.u_data_router.u_issue.u_issue_hold_slot, "issue_hold_slot_q")
          10: `TB_UPSET(dut.u_data_router.u_issue.u_reg_pend, "reg_pend_q")
          11: `TB_UPSET(dut.u_data_router.u_issue.u_reg_pend_slot, "reg_pend_slot_q")
          // The dead flag of each AHB queue entry, then the held dead offer
          12: begin
            bit_index = AhbDeadBit;
            `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[0].u_entry, "ahb_fifo_q[0].dead")
          end
          13: begin
            bit_index = AhbDeadBit;
            `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[1].u_entry, "ahb_fifo_q[1].dead")
          end
          14: begin
            bit_index = AhbDeadBit;
            `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[2].u_entry, "ahb_fifo_q[2].dead")
          end
          15: begin
            bit_index = AhbDeadBit;
            `TB_UPSET(dut.u_data_router.u_issue.g_ahb_fifo[3].u_entry, "ahb_fifo_q[3].dead")
          end
          16: `TB_UPSET(dut.u_data_router.u_issue.u_dead_hold, "dead_hold_q")
          default: `TB_UPSET(dut.u_data_router.u_issue.u_dead_offer, "dead_addr_q, dead_size_q")
        endcase
      end
      UPSET_ROUTER: begin
        case (index)
          0: `TB_UPSET(dut.u_data_router.u_slot_valid, "slot_valid_q")
          1: `TB_UPSET(dut.u_data_router.g_slot[0].u_slot, "slot_q[0]")
          2: `TB_UPSET(dut.u_data_router.g_slot[1].u_slot, "slot_q[1]")
          3: `TB_UPSET(dut.u_data_router.u_alloc, "alloc_q")
          4: `TB_UPSET(dut.u_data_router.u_head, "head_q")
          5: `TB_UPSET(dut.u_data_router.u_lk_valid, "lk_valid_q")
          6: `TB_UPSET(dut.u_data_router.u_lk_slot, "lk_slot_q")
          7: `TB_UPSET(dut.u_data_router.u_match.u_match_rd, "match_rd_q")
          8: `TB_UPSET(dut.u_data_router.u_match.u_match_wr, "match_wr_q")
          9: `TB_UPSET(dut.u_data_router.u_match.u_match_stale, "match_stale_q")
          10: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[0].u_entry, "match_fifo_q[0]")
          11: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[1].u_entry, "match_fifo_q[1]")
          12: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[2].u_entry, "match_fifo_q[2]")
          13: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[3].u_entry, "match_fifo_q[3]")
          14: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[4].u_entry, "match_fifo_q[4]")
          15: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[5].u_entry, "match_fifo_q[5]")
          16: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[6].u_entry, "match_fifo_q[6]")
          17: `TB_UPSET(dut.u_data_router.u_match.g_match_fifo[7].u_entry, "match_fifo_q[7]")
          18: `TB_UPSET(dut.u_io_log.u_head, "log head_q")
          19: `TB_UPSET(dut.u_io_log.u_verify, "log verify_q")
          20: `TB_UPSET(dut.u_io_log.u_replay, "log replay_q")
          21: `TB_UPSET(dut.u_data_router.u_fwd_slot, "fwd_slot_q")
          22: `TB_UPSET(dut.u_io_log.u_tail, "log tail_q")
          23: `TB_UPSET(dut.u_io_log.u_err_replay_valid, "log err_replay_o.valid")
          default: `TB_UPSET(dut.u_io_log.u_err_parity_valid, "log err_parity_o.valid")
        endcase
      end
      // One bit of the entry about to be replayed: address, data, or error flag and tag. Each
      // entry takes one upset until it is written again, so none holds two.
      UPSET_LOG: begin
        int unsigned entry = dut.u_io_log.replay_idx;
        int unsigned field_lsb[3] = '{XLEN + 1 + TagW, 1 + TagW, 0};
        int unsigned field_width[3] = '{XLEN, XLEN, 1 + TagW};
        int unsigned flip = entry * LogEntryW + field_lsb[index] +
            bit_index % field_width[index];
        name = $sformatf("entry_q[%0d] bit %0d", entry, flip);
        log_word = dut.u_io_log.entry_q;
        log_word[flip] = !log_word[flip];
        force dut.u_io_log.entry_q = log_word;
        #0.1;
        release dut.u_io_log.entry_q;
        log_flipped[entry] = 1'b1;
        landed = (dut.u_io_log.entry_q === log_word);
      end
      default: ;
    endcase
  endtask

`undef TB_UPSET
`undef TB_UPSET_COPY

  // The unit is busy while instructions wait for verification or stores and loads are in
  // flight. The issue stage's registers wait for a transfer in its AHB queue.
  function automatic bit upset_busy();
    if (upset_module == UPSET_ISSUE) return dut.u_data_router.u_issue.ahb_count_q != '0;
    if (upset_module == UPSET_LOG) begin
      return dut.u_io_log.replay_active_o && !log_flipped[dut.u_io_log.replay_idx];
    end
    return !all_verified || !drained || !loads_idle;
  endfunction

  // An append writes a fresh entry
  always @(posedge clk) begin
    if (dut.u_io_log.append) log_flipped[dut.u_io_log.tail_idx] <= 1'b0;
  end

  task automatic upset_step();
    int total = upset_registers(upset_module) * UpsetPasses;
    string name;
    bit landed;
    if (upset_module == UPSET_NONE || upset_done >= total) return;
    if (cycle < upset_next_cycle || !rst_n || !upset_busy()) return;
    upset_register(upset_module, upset_done % upset_registers(upset_module),
                   upset_done / upset_registers(upset_module), $urandom_range(0, 127), name, landed);
    if (landed) upset_landed++;
    else fail($sformatf("upset of %s did not land", name));
    upset_last = name;
    upset_last_cycle = cycle;
    upset_done++;
    upset_next_cycle = cycle + UpsetSpacing;
  endtask

  // Outputs before each edge, after the inputs have settled
  always @(posedge clk) begin
    if (upset_module != UPSET_NONE && rst_n && !shadow_mismatch) begin
      if ({dreq_ready, drsp, all_verified, drained, stall, commit, dut_commit_ready, ckpt_valid,
           loads_idle, replay_active, dut_released, released_pending, itcm_load_req,
           dtcm_load_req, itcm_drain_req, dtcm_drain_req, reg_req, ahb_req, err_replay,
           err_log_parity, err_sb_uncommit, err_sb_commit, err_order} !==
          {sh_dreq_ready, sh_drsp, sh_all_verified, sh_drained, sh_stall, sh_commit,
           sh_commit_ready, sh_ckpt_valid, sh_loads_idle, sh_replay_active, sh_released,
           sh_released_pending, sh_itcm_load_req, sh_dtcm_load_req, sh_itcm_drain_req,
           sh_dtcm_drain_req, sh_reg_req, sh_ahb_req, sh_err_replay, sh_err_log_parity,
           sh_err_sb_uncommit, sh_err_sb_commit, sh_err_order}) begin
        shadow_mismatch = 1'b1;
        fail($sformatf("outputs differ from the shadow unit, last upset %s at cycle %0d",
                       upset_last, upset_last_cycle));
      end
    end
  end

  typedef enum int {
    META_TAG,
    META_WADDR,
    META_STRB
  } meta_field_e;

  int meta_upset_count = 0;
  int meta_upset_released = 0;

  // One copy of one bit of an entry's meta, the copy picked at random
  task automatic flip_meta_field(int entry, meta_field_e field, int field_bit);
    sb_meta_t mask;
    string name;
    bit landed;
    int flip;
    mask = '0;
    case (field)
      META_TAG: mask.tag[field_bit%TagW] = 1'b1;
      META_WADDR: mask.waddr[field_bit%WordAddrW] = 1'b1;
      default: mask.strb[field_bit%NumLanes] = 1'b1;
    endcase
    flip = 0;
    for (int k = 0; k < $bits(sb_meta_t); k++) begin
      if (mask[k]) flip = k;
    end
    upset_meta(entry, $urandom_range(0, 2), flip, name, landed);
    if (!landed) fail($sformatf("upset of %s did not land", name));
    meta_upset_count++;
  endtask

  task automatic flip_meta_waiting(bit want_released);
    int entry;
    entry = -1;
    for (int i = 0; i < SbDepth; i++) begin
      if (dut.u_store_buffer.valid_q[i] && dut.u_store_buffer.released_q[i] == want_released) begin
        entry = i;
      end
    end
    if (entry < 0) return;
    if (want_released) meta_upset_released++;
    flip_meta_field(entry, meta_field_e'($urandom_range(0, 2)), $urandom_range(0, 31));
  endtask

  task automatic directed_step();
    int idx;
    upset_step();
    // Rollback over a verified device load whose epoch has not committed
    if (test_name == "replay_verified" && rollbacks == 0 && rec_state == REC_IDLE &&
        verified_p >= 10 && committed_p == 4) begin
      case3_p = 8;
      start_rollback();
    end
    // The re-executed device load reads another address
    if (pattern == "case3" && diverge && case3_p >= 0 && rewind.valid && !injected) begin
      prog[case3_p].addr = prog[case3_p].addr ^ 32'h4;
      injected = 1;
    end
    // The outcome of a data bit of the head store that flips late in the cycle the output stage
    // loads it: the entry and all three copies of the stage hold the flipped bit
    if (pattern == "sberr" && test_name == "sb_ostage_data" && !injected && released_pending >= 6 &&
        dut.u_store_buffer.ostage_valid_q) begin
      idx = dut.u_store_buffer.head_q % SbDepth;
      forced_data = dut.u_store_buffer.data_q;
      forced_data[idx][5] = !forced_data[idx][5];
      force dut.u_store_buffer.data_q = forced_data;
      stage_word = dut.u_store_buffer.u_ostage.copy_a_q;
      stage_word.wdata[5] = !stage_word.wdata[5];
      force dut.u_store_buffer.u_ostage.copy_a_q = stage_word;
      force dut.u_store_buffer.u_ostage.copy_b_q = stage_word;
      force dut.u_store_buffer.u_ostage.copy_c_q = stage_word;
      #0.1;
      release dut.u_store_buffer.data_q;
      release dut.u_store_buffer.u_ostage.copy_a_q;
      release dut.u_store_buffer.u_ostage.copy_b_q;
      release dut.u_store_buffer.u_ostage.copy_c_q;
      injected = 1;
      inject_cycle = cycle;
      drain_block = 0;
    end
    // Double-bit error in the fourth released store
    if (pattern == "sberr" && test_name != "sb_ostage_data" && !injected && released_pending >= 6) begin
      idx = (dut.u_store_buffer.head_q + 3) % SbDepth;
      if (test_name == "sb_meta_released") begin
        flip_meta_field(idx, META_STRB, 1);
      end else begin
        forced_data = dut.u_store_buffer.data_q;
        forced_data[idx] = forced_data[idx] ^ 32'h0000_0011;
        force dut.u_store_buffer.data_q = forced_data;
        #0.1;
        release dut.u_store_buffer.data_q;
      end
      injected = 1;
      inject_cycle = cycle;
      drain_block = 0;
    end
    // Released flag of the oldest store set long before its epoch commits
    if (pattern == "sbearly" && !injected && dut.u_store_buffer.count >= 2 &&
        released_pending == 0) begin
      idx = dut.u_store_buffer.head_q % SbDepth;
      forced_released = dut.u_store_buffer.released_q;
      forced_released[idx] = 1'b1;
      // The bound checker's flag model cannot follow a planted flag, and the planted flag
      // marks an unretired entry released, so both checks are switched off
      $assertoff(0, dut.u_store_buffer.u_fv_sb_check.SbFlags_P);
      $assertoff(0, dut.u_store_buffer.ReleasedRetired_A);
      // The flags are triplicated, so all three copies take the planted flag
      force dut.u_store_buffer.u_released.copy_a_q = forced_released;
      force dut.u_store_buffer.u_released.copy_b_q = forced_released;
      force dut.u_store_buffer.u_released.copy_c_q = forced_released;
      #0.1;
      release dut.u_store_buffer.u_released.copy_a_q;
      release dut.u_store_buffer.u_released.copy_b_q;
      release dut.u_store_buffer.u_released.copy_c_q;
      injected = 1;
      inject_cycle = cycle;
      early_drain_idx = drain_idx;
    end
    // One copy of the top tag bit of the youngest store flipped in the cycle of the release that
    // covers it. The vote keeps the tag, so the store goes with its own epoch.
    if (pattern == "sbtagrel" && !injected && dut.u_store_buffer.count >= 2 &&
        dut.u_store_buffer.release_i.valid) begin
      idx = (dut.u_store_buffer.tail_q + SbDepth - 1) % SbDepth;
      if (!dut.u_store_buffer.released_q[idx] &&
          tag_ge(dut.u_store_buffer.release_i.tag, dut.u_store_buffer.meta_q[idx].tag)) begin
        flip_meta_field(idx, META_TAG, TagW - 1);
        injected = 1;
        inject_cycle = cycle;
      end
    end
    // Double-bit error in the oldest unreleased store, which the held load reads
    if (pattern == "sbuncommit" && !injected && p_issue == 8 &&
        dut.u_store_buffer.count == 4 && released_pending == 0) begin
      idx = dut.u_store_buffer.head_q % SbDepth;
      forced_data = dut.u_store_buffer.data_q;
      forced_data[idx] = forced_data[idx] ^ 32'h0000_0110;
      force dut.u_store_buffer.data_q = forced_data;
      #0.1;
      release dut.u_store_buffer.data_q;
      injected = 1;
      inject_cycle = cycle;
    end
    // The outcome of a data bit that flips late in the cycle a load's bytes are taken from the
    // buffer: the entry and all three copies of the forward stage hold the flipped bit
    if (pattern == "sbfwd" && !injected && dut.u_store_buffer.fwd_wait_o) begin
      for (int l = NumLanes - 1; l >= 0; l--) begin
        if (dut.u_store_buffer.lk_hit_q[l]) idx = dut.u_store_buffer.lk_idx_q[l];
      end
      forced_data = dut.u_store_buffer.data_q;
      forced_data[idx][3] = !forced_data[idx][3];
      force dut.u_store_buffer.data_q = forced_data;
      #0.1;
      release dut.u_store_buffer.data_q;
      injected = 1;
      inject_cycle = cycle;
    end
    // One copy of a tag, address or strobe bit of a waiting store, every few cycles, taking
    // released and unreleased entries in turn
    if (meta_upsets && cycle % 17 == 0 && !dut.u_store_buffer.empty_o) begin
      flip_meta_waiting(meta_upset_count % 2 == 0);
    end
    if (pattern == "sbuncommit" && injected && n_err_uncommit > 0 && rec_state == REC_IDLE &&
        rollbacks == 0) begin
      start_rollback();
    end

  endtask

  // ---------------------------------------------------------------------------
  // Reset of the unit in mid-traffic: the targets keep answering what they
  // accepted before, the unit must ignore it, and the next program starts from
  // the memory contents left behind
  int reset_cycle = -1;
  int resets_done = 0;

  task automatic reset_mid_run();
    // The core shares this reset, so its requests drop with it
    rst_n = 1'b0;
    dreq = '0;
    retire = '0;
    vret = '0;
    kill = '0;
    rewind = '0;
    match = '0;
    sync_wait = 1'b0;
    repeat (4) begin
      #1;
      if (itcm_load_req.valid || dtcm_load_req.valid || itcm_drain_req.valid ||
          dtcm_drain_req.valid || reg_req.valid || ahb_req.valid || drsp.valid ||
          commit.valid || err_sb_commit.valid || err_sb_uncommit.valid || err_replay.valid) begin
        fail("request or event from the unit while it is in reset");
      end
      @(negedge clk);
      cycle++;
      dreq = '0;
      retire = '0;
      vret = '0;
      kill = '0;
      rewind = '0;
      match = '0;
      sync_wait = 1'b0;
      itcm_load_rsp = '0;
      dtcm_load_rsp = '0;
      if (itcm_q.size() > 0 && itcm_q[0].due <= cycle + 2) begin
        itcm_load_rsp.valid = 1'b1;
        void'(itcm_q.pop_front());
      end
      if (dtcm_q.size() > 0 && dtcm_q[0].due <= cycle + 2) begin
        dtcm_load_rsp.valid = 1'b1;
        void'(dtcm_q.pop_front());
      end
      ahb_rsp = '0;
      if (ahb_q.size() > 0) begin
        ahb_rsp.valid = 1'b1;
        void'(ahb_q.pop_front());
      end
    end
    // Stale answers also arrive in the first cycles after the reset
    rst_n = 1'b1;
    prog.delete();
    prog_len = 0;
    ref_img.delete();
    foreach (itcm_mem[a]) ref_img[a] = itcm_mem[a];
    foreach (dtcm_mem[a]) ref_img[a] = dtcm_mem[a];
    foreach (ahb_mem[a]) ref_img[a] = ahb_mem[a];
    exp_store_p.delete();
    dev_store_total = 0;
    drain_idx = 0;
    dev_drained = 0;
    verified_p = -1;
    max_verified_p = -1;
    committed_p = -1;
    dev_value.delete();
    dev_err_v.delete();
    matched.delete();
    last_dev_read_p = -1;
    fly.delete();
    vq.delete();
    mq.delete();
    p_issue = 0;
    hold_p = -1;
    stop_p = Never;
    discard_cnt = 0;
    presenting = 0;
    rec_state = REC_IDLE;
    reg_rsp_due = 1'b0;
    force_issue = 1'b1;
    resets_done++;
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  function automatic bit finished();
    if ((pattern == "sberr" && test_name == "sb_commit_err") || pattern == "sbearly") begin
      return (inject_cycle >= 0 && cycle > inject_cycle + 300);
    end
    if (pattern == "case3" && diverge) return (injected && n_err_replay > 0 && cycle > 400);
    if (pattern == "ahbvoid" && (ahb_q.size() != 0 || void_offer_dead)) return 0;
    return (p_issue >= n_insn && fly.size() == 0 && !presenting && rec_state == REC_IDLE &&
            verified_p == n_insn - 1 && drained && loads_idle && discard_cnt == 0 &&
            all_verified);
  endfunction

  // A store-buffer error names the word of the store, whatever its size
  function automatic word_t word_address(word_t addr);
    return {addr[31:2], 2'b00};
  endfunction

  task automatic final_checks();
    if (pattern != "tagorder" && n_err_order != 0) begin
      fail($sformatf("%0d tag-order events on a stream in tag order", n_err_order));
    end
    if (upset_module != UPSET_NONE) begin
      $display("upsets: %0d of %0d registers' copies flipped, %0d landed", upset_done,
               upset_registers(upset_module) * UpsetPasses, upset_landed);
      if (upset_done != upset_registers(upset_module) * UpsetPasses) fail("not every upset was planted");
    end
    if (pattern == "sbfwd" && (!injected || forward_corrected == 0)) begin
      fail("no forwarded word was corrected");
    end
    if (test_name == "sb_ostage_data" && drain_corrected == 0) begin
      fail("the drain never corrected the planted bit");
    end
    if (pattern == "sberr" && test_name == "sb_commit_err") begin
      if (n_err_commit != 1) fail($sformatf("%0d store-buffer commit errors, expected 1",
                                            n_err_commit));
      if (err_commit_detail != word_address(prog[exp_store_p[3]].addr)) begin
        fail($sformatf("commit error names %h, expected %h", err_commit_detail,
                       word_address(prog[exp_store_p[3]].addr)));
      end
      if (drain_idx != 3) fail($sformatf("%0d stores drained past a bad entry, expected 3",
                                         drain_idx));
      if (drained) fail("store buffer empty although a bad entry blocks it");
      return;
    end
    if (pattern inside {"sberr", "sbtagrel"} && !injected) fail("no upset planted");
    if (meta_upsets) begin
      $display("meta upsets: %0d, %0d of them in released entries", meta_upset_count,
               meta_upset_released);
      if (meta_upset_count < 50 || meta_upset_released < 10) fail("too few meta upsets");
    end
    if (pattern == "sbearly") begin
      if (!injected) fail("no release came while stores waited");
      if (n_err_commit != 1) fail($sformatf("%0d store-buffer commit errors, expected 1",
                                            n_err_commit));
      if (n_err_uncommit != 0) fail("the early store was reported as unreleased");
      if (err_commit_detail != word_address(prog[exp_store_p[early_drain_idx]].addr)) begin
        fail($sformatf("commit error names %h, expected %h", err_commit_detail,
                       word_address(prog[exp_store_p[early_drain_idx]].addr)));
      end
      if (drain_idx != early_drain_idx) begin
        fail($sformatf("%0d stores drained, the early one is store %0d", drain_idx,
                       early_drain_idx));
      end
      if (drained) fail("store buffer empty although the early store blocks it");
      return;
    end
    if (pattern == "case3" && diverge) begin
      if (n_err_replay != 1) fail($sformatf("%0d replay divergences, expected 1", n_err_replay));
      if (dev_counter != 1) fail($sformatf("%0d device reads, expected 1", dev_counter));
      return;
    end
    if (reset_cycle > 0 && resets_done != 1) fail("the reset did not happen");
    if (pattern == "ahbvoid") begin
      $display("rewind sweep: %0d of %0d cases, %0d dead reads, %0d answers dropped, %0d of them errors",
               void_done, void_cases.size(), void_dead_total, void_dead_dropped, void_dead_err);
      for (int k = 0; k < 3; k++) begin
        $display("  %s: offered %0d, taken %0d, address %0d, data %0d, answered %0d, after %0d",
                 void_names[k], void_hits[k][PH_OFFERED], void_hits[k][PH_TAKEN],
                 void_hits[k][PH_ADDRESS], void_hits[k][PH_DATA], void_hits[k][PH_ANSWERED],
                 void_hits[k][PH_AFTER]);
        for (int ph = 0; ph < 6; ph++) begin
          if (void_hits[k][ph] == 0) fail($sformatf("no rewind in phase %0d of the %s case", ph, void_names[k]));
        end
      end
      if (void_done != void_cases.size()) fail("not every case of the sweep ran");
      if (void_dead_dropped != void_dead_total || void_owed != 0) fail("a dead read was never answered");
      if (void_dead_err == 0) fail("no dead read was answered with an error");
    end
    if (pattern == "sbwait") begin
      $display("releases passed the last AHB store by up to %0d tags while it waited", sbwait_passed);
    end
    if (pattern == "sbwait" && sbwait_passed < SbWaitPassed) begin
      fail($sformatf("the last AHB store waited while commits moved %0d tags past it, expected %0d",
                     sbwait_passed, SbWaitPassed));
    end
    if (pattern == "sbmark" && commits == 0) fail("no commit");
    if (pattern == "sbuncommit") begin
      if (n_err_uncommit < 1) fail("no unreleased store-buffer error reported");
      if (rollbacks != 1) fail("no rollback after the unreleased error");
    end
    if (pattern == "case3") begin
      if (case3_p < 0) fail("no device read was outstanding at the recovery");
      if (replays_seen == 0) fail("replay never active");
      if (dev_counter != 2) fail($sformatf("%0d device reads, expected 2", dev_counter));
    end
    if (n_err_replay + n_err_parity + n_err_commit != 0) fail("unexpected error events");
    if (pattern == "tagorder") begin
      if (order_p < 0) fail("no verified tag was moved");
      if (n_err_order != 1) fail($sformatf("%0d tag-order events, expected 1", n_err_order));
      if (n_err_order > 0 && err_order_detail != (OrderDetailBase |
          (word_t'(tag_of(order_p)) << 12) | word_t'(tag_of(order_p) ^ tag_t'(OrderTagFlip)))) begin
        fail($sformatf("tag-order detail %h for the moved tag of p %0d", err_order_detail, order_p));
      end
      if (order_commits != 0) fail($sformatf("%0d commits between the moved tag and the rollback",
                                             order_commits));
      if (rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", rollbacks));
    end
    if (pattern != "sbuncommit" && n_err_uncommit != 0) fail("unexpected store-buffer error");
    if (drain_idx != exp_store_p.size()) begin
      fail($sformatf("%0d stores drained, %0d expected", drain_idx, exp_store_p.size()));
    end
    foreach (ref_img[a]) begin
      if (mem_read(a) != ref_img[a]) begin
        fail($sformatf("memory word %h is %h, expected %h", a, mem_read(a), ref_img[a]));
      end
    end
    if (released_pending != 0 || !all_verified) fail("unit not idle at the end");
  endtask

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    case (test_name)
      "random": begin
        pct_rollback = 0;
      end
      "mix": begin
        n_insn = 3000;
        pct_rollback = 3;
        pct_mode_toggle = 4;
        pct_csr_low = 20;
        pct_trap = 2;
        pct_flag = 2;
        pct_addr_bad = 2;
        check_commit = 0;
      end
      "stress": begin
        n_insn = 3000;
        pct_device = 40;
        lag_max = 40;
        pct_drain_ready = 30;
        pct_reg_ready = 50;
        ahb_wait_max = 10;
        pct_rollback = 5;
        pct_mode_toggle = 2;
        pct_csr_low = 30;
        pct_trap = 2;
        pct_flag = 2;
        pct_addr_bad = 3;
        check_commit = 0;
      end
      // Long CSR holds over short epochs: late commits over one and two closed epochs
      "late_commit": begin
        n_insn = 3000;
        pct_store = 40;
        pct_device = 30;
        lag_max = 12;
        pct_drain_ready = 20;
        pct_rollback = 3;
        pct_csr_low = 15;
        csr_low_max = 60;
        sb_mark = 8;
        check_commit = 0;
      end
      "off": begin
        ckpt_on = 0;
        check_commit = 0;
        lag_max = 12;
      end
      "reset": begin
        n_insn = 2500;
        pct_device = 30;
        ahb_wait_max = 8;
        pct_drain_ready = 50;
        reset_cycle = 1500 + $urandom_range(0, 500);
      end
      "log_fill": begin
        n_insn = 2000;
        pct_load = 60;
        pct_store = 2;
        pct_device = 90;
        pct_serial = 0;
        pct_fence = 0;
        pct_trap = 0;
        pct_rollback = 3;
        check_commit = 1;
      end
      "long_epochs": begin
        n_insn = 1500;
        pct_serial = 0;
        pct_fence = 0;
        pct_trap = 0;
        pct_store = 5;
        pct_device = 0;
        pct_issue = 100;
        lag_min = 100;
        lag_max = 200;
      end
      "dr01_on": begin
        pattern = "dr01";
        n_insn = 600;
      end
      "dr01_off": begin
        pattern = "dr01";
        n_insn = 600;
        ckpt_on = 0;
        check_commit = 0;
      end
      "sbfull_lag": begin
        pattern = "sbfill";
        n_insn = 1200;
        lag_min = 30;
        lag_max = 60;
        pct_drain_ready = 40;
      end
      "case3_rollback", "case3_retry": begin
        pattern = "case3";
        n_insn = 40;
        ahb_read_wait = 20;
      end
      "replay_div": begin
        pattern = "case3";
        n_insn = 40;
        ahb_read_wait = 20;
        diverge = 1;
      end
      "irq_hold": begin
        pattern = "irqhold";
        n_insn = 2500;
        pct_csr_low = 20;
        entry_rollback_pct = 10;
        pct_rollback = 2;
        pct_mode_toggle = 1;
        check_commit = 0;
        pct_flag = 2;
        lag_max = 10;
      end
      "replay_verified": begin
        pattern = "case3";
        n_insn = 40;
      end
      "sb_commit_err", "sb_meta_released", "sb_ostage_data": begin
        pattern = "sberr";
        n_insn = 60;
        drain_block = 1;
      end
      "sb_tag_release": begin
        pattern = "sbtagrel";
        n_insn = 40;
        lag_min = 40;
        lag_max = 40;
      end
      "sb_early_release": begin
        pattern = "sbearly";
        n_insn = 40;
        lag_min = 40;
        lag_max = 40;
      end
      "sb_watermark": begin
        pattern = "sbmark";
        n_insn = 150;
        sb_mark = 6;
        pct_issue = 100;
        lag_min = 150;
        lag_max = 150;
      end
      "upset_ctrl", "upset_sb", "upset_issue", "upset_router": begin
        n_insn = 3000;
        pct_device = 40;
        lag_max = 40;
        pct_drain_ready = 30;
        pct_reg_ready = 50;
        ahb_wait_max = 10;
        pct_rollback = 3;
        pct_csr_low = 20;
        check_commit = 0;
        if (test_name == "upset_ctrl") upset_module = UPSET_CTRL;
        if (test_name == "upset_sb") upset_module = UPSET_SB;
        if (test_name == "upset_issue") upset_module = UPSET_ISSUE;
        if (test_name == "upset_router") upset_module = UPSET_ROUTER;
      end
      // Device loads and rollbacks as for log_fill, so that entries are replayed often
      "upset_log": begin
        n_insn = 2000;
        pct_load = 60;
        pct_store = 2;
        pct_device = 90;
        pct_serial = 0;
        pct_fence = 0;
        pct_trap = 0;
        pct_rollback = 3;
        check_commit = 0;
        upset_module = UPSET_LOG;
      end
      // Each AHB store holds the manager for 250 cycles, so the last two wait behind the output
      // stage for more than 750 cycles after their release, while commits move more than half
      // the tag space past them
      "sb_wait_on", "sb_wait_off": begin
        pattern = "sbwait";
        n_insn = 1600;
        max_cycles = 20000;
        pct_issue = 100;
        pct_ahb_ready = 100;
        ahb_write_hold = 250;
        if (test_name == "sb_wait_off") begin
          ckpt_on = 0;
          check_commit = 0;
        end
      end
      "sb_meta_copy": begin
        n_insn = 1500;
        pct_store = 40;
        lag_max = 30;
        pct_drain_ready = 40;
        meta_upsets = 1;
      end
      "sb_forward_data": begin
        pattern = "sbfwd";
        n_insn = 40;
        lag_min = 40;
        lag_max = 40;
      end
      // Moved tags on the verified stream from the first one after p 150 with a valid
      // checkpoint, until the rollback that the order event asks for
      "tag_order": begin
        pattern = "tagorder";
        n_insn = 600;
        pct_flag = 0;
      end
      // Every case: three answers, the offer held for 0 or 2 cycles, once or twice rewound
      "ahb_void": begin
        pattern = "ahbvoid";
        pct_issue = 100;
        pct_ahb_ready = 100;
        ahb_wait_max = 2;
        pct_device = 0;
        for (int k = 0; k < 3; k++) begin
          for (int h = 0; h <= 2; h += 2) begin
            for (int t = 0; t < 2; t++) begin
              int w;
              w = (k == VOID_TIMEOUT) ? 16 : 3;
              for (int d = 0; d <= h + w + 4; d++) begin
                void_cases.push_back('{kind: void_kind_e'(k), hold: h, wait_cycles: w, offset: d,
                                       twice: t});
              end
            end
          end
        end
        n_insn = VoidBlock * (void_cases.size() + 8) + 2;
      end
      "sb_uncommit_err": begin
        pattern = "sbuncommit";
        n_insn = 40;
        lag_min = 40;
        lag_max = 40;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  endtask

  initial begin
    configure();
    // The shadow unit only follows the DUT's inputs faithfully while their outputs match
    if (upset_module == UPSET_NONE) $assertoff(0, shadow);
    cfg = '0;
    cfg.ckpt_enable = ckpt_on;
    cfg.sb_watermark = 5'(sb_mark);
    dreq = '0;
    retire = '0;
    vret = '0;
    kill = '0;
    rewind = '0;
    match = '0;
    sync_wait = 1'b0;
    csr_ok = 1'b1;
    vcopy_ok = 1'b1;
    itcm_load_ready = 1'b0;
    dtcm_load_ready = 1'b0;
    itcm_drain_ready = 1'b0;
    dtcm_drain_ready = 1'b0;
    reg_ready = 1'b0;
    ahb_ready = 1'b0;
    itcm_load_rsp = '0;
    dtcm_load_rsp = '0;
    reg_rsp = '0;
    ahb_rsp = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;
      if (cycle == reset_cycle) begin
        reset_mid_run();
        #1;
        if (!drained || !loads_idle || !all_verified || replay_active || stall) begin
          fail("unit not idle right after its reset");
        end
        @(negedge clk);
        cycle++;
      end
      drive();
      #1;
      directed_step();
      #1;
      observe();
      if (errors > 20) begin
        $fatal(1, "too many errors");
      end
      if (finished()) break;
      if (cycle >= max_cycles) begin
        $error("watchdog: no finish after %0d cycles (p_issue %0d, verified %0d, fly %0d)",
               cycle, p_issue, verified_p, fly.size());
        $finish;
      end
    end

    final_checks();
    if (test_name == "irq_hold") begin
      $display("  %0d interrupt entries verified, %0d undone by a rollback before their release",
               entries_verified, entry_rollbacks);
      if (entries_verified < 100 || entry_rollbacks < 10) begin
        fail("too few interrupt entries, or too few undone by a rollback");
      end
    end
    $display("test %s: %0d cycles, %0d instructions, %0d loads checked, %0d stores drained,",
             test_name, cycle, n_insn, loads_checked, drain_idx);
    $display("  %0d commits, %0d retries, %0d rollbacks, %0d kills, %0d device reads, %0d stall cycles",
             commits, retries, rollbacks, kills, dev_counter, stall_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
