// SECDED tightly coupled memory on SG13G2 SRAM macros.
// We grant one access a cycle by fixed priority (load, fetch, drain, APB, scrubber), and a
// requester that has waited too long is served first. Reads return corrected data two cycles
// after the grant; sub-word writes and correction rewrites read the word, then write it back two
// cycles later, and younger accesses to that word see the new data through a forward path.
// After power-on reset we clear the array to the all-zero codeword, one row of every data macro
// per cycle, and keep every port and the scrubber idle until init_done_o rises.
`include "dor_assert.svh"

module dor_tcm
  import dor_pkg::*;
  import dor_mem_pkg::*;
#(
  parameter int unsigned Bytes        = 65536,
  parameter bit          HasFetch     = 1'b1,
  parameter word_t       BaseAddr     = ItcmBase,
  parameter int unsigned DrainMaxWait = 8,
  parameter int unsigned ApbMaxWait   = 16,
  parameter int unsigned ScrubMaxWait = 32,
  parameter int unsigned PeriodW      = 16,
  // Macro depths; only reduced-size proofs override them
  parameter int unsigned DataDepth    = DataMacroWords,
  parameter int unsigned CheckDepth   = CheckMacroWords
) (
  input logic clk_i,
  input logic rst_ni,

  // Instruction fetch, ITCM only; read ports ignore the write fields
  /* verilator lint_off UNUSEDSIGNAL */
  input  tcm_req_t fetch_req_i,
  input  logic     fetch_denied_i,
  output logic     fetch_ready_o,
  output tcm_rsp_t fetch_rsp_o,

  // Core loads
  input  tcm_req_t load_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic     load_ready_o,
  output tcm_rsp_t load_rsp_o,

  // Released stores
  input  tcm_req_t drain_req_i,
  output logic     drain_ready_o,

  // Host image loading and debug
  input  tcm_req_t apb_req_i,
  output logic     apb_ready_o,
  output tcm_rsp_t apb_rsp_o,

  input logic     [PeriodW-1:0] scrub_period_i,
  input bit_inj_t               inj_i,

  output err_event_t err_ue_fetch_o,
  output err_event_t err_ue_load_o,
  output err_event_t err_ce_o,
  output err_event_t err_scrub_ue_o,

  output logic init_done_o
);

  // Geometry
  localparam int unsigned Words = Bytes / (XLEN / 8);
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned NumBytes = XLEN / 8;
  localparam int unsigned ByteW = 8;
  localparam int unsigned DataAddrW = $clog2(DataDepth);
  localparam int unsigned CheckAddrW = $clog2(CheckDepth);
  localparam int unsigned NumDataMacros = Words / DataDepth;
  localparam int unsigned NumCheckMacros = Words / CheckDepth;
  localparam int unsigned DataBankW = (NumDataMacros > 1) ? $clog2(NumDataMacros) : 1;
  localparam int unsigned CheckBankW = (NumCheckMacros > 1) ? $clog2(NumCheckMacros) : 1;
  localparam int unsigned InjBitW = $bits(inj_i.bit_index);

  // Check macros behind one data macro
  localparam int unsigned ChecksPerData = DataDepth / CheckDepth;
  localparam int unsigned CheckGroupW = (ChecksPerData > 1) ? $clog2(ChecksPerData) : 1;

  // Clearing writes one row of every data macro per cycle
  localparam int unsigned InitCycles = DataDepth;

  // Hold-off counters count a little past their limit so the bound assertions can see it
  localparam int unsigned DrainBound = DrainMaxWait + 2;
  localparam int unsigned ApbBound = ApbMaxWait + 5;
  localparam int unsigned ScrubBound = ScrubMaxWait + 8;
  localparam int unsigned WaitW = $clog2(ScrubBound + ApbBound + DrainBound + 2);

  typedef logic [WordAddrW-1:0] tcm_word_t;
  typedef logic [WaitW-1:0] wait_t;

  typedef logic [DataAddrW-1:0] init_row_t;

  if (Words % DataDepth != 0 || DataDepth % CheckDepth != 0) begin : g_bad_size
    $error("dor_tcm: size must be a multiple of the data macro");
  end

  // Bits above the array and the byte offset are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tcm_word_t word_of(word_t addr);
    return addr[WordAddrW+1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_t merge_bytes(word_t old_data, word_t new_data,
                                        logic [NumBytes-1:0] strb);
    word_t merged;
    for (int unsigned b = 0; b < NumBytes; b++) begin
      merged[b*ByteW+:ByteW] = strb[b] ? new_data[b*ByteW+:ByteW] : old_data[b*ByteW+:ByteW];
    end
    return merged;
  endfunction

  // Widened first so that a single-macro array selects bank 0
  function automatic logic [DataBankW-1:0] data_bank(tcm_word_t word);
    logic [WordAddrW+DataBankW-1:0] wide;
    wide = {{DataBankW{1'b0}}, word};
    return DataBankW'(wide >> DataAddrW);
  endfunction

  function automatic logic [CheckBankW-1:0] check_bank(tcm_word_t word);
    logic [WordAddrW+CheckBankW-1:0] wide;
    wide = {{CheckBankW{1'b0}}, word};
    return CheckBankW'(wide >> CheckAddrW);
  endfunction

  function automatic word_t byte_addr(tcm_word_t word);
    return BaseAddr | word_t'({word, 2'b00});
  endfunction

  // Which check macro of its group holds a data macro row
  function automatic logic [CheckGroupW-1:0] check_group(init_row_t row);
    logic [DataAddrW+CheckGroupW-1:0] wide;
    wide = {{CheckGroupW{1'b0}}, row};
    return CheckGroupW'(wide >> CheckAddrW);
  endfunction

  function automatic check_t check_of(word_t data);
    check_t check;
    for (int unsigned row = 0; row < CheckW; row++) begin
      check[row] = ^(data & check_row_mask(row));
    end
    return check;
  endfunction

  localparam stored_word_t ClearWord = '{check: check_of('0), data: '0};

  // Stage 1: macro read in flight
  logic                     s1_valid_q;
  logic                     s1_denied_q;
  tcm_src_e                 s1_src_q;
  logic                     s1_rmw_q;
  tcm_word_t                s1_word_q;
  logic      [NumBytes-1:0] s1_strb_q;
  word_t                    s1_wdata_q;

  // Stage 2: corrected data, response and write-back
  logic                     s2_valid_q;
  tcm_src_e                 s2_src_q;
  logic                     s2_rmw_q;
  tcm_word_t                s2_word_q;
  word_t                    s2_rdata_q;
  logic      [NumBytes-1:0] s2_strb_q;
  word_t                    s2_wdata_q;
  logic                     s2_wb_q;
  logic                     s2_poison_q;
  logic                     s2_fix_q;
  logic                     s2_ue_q;
  logic                     s2_denied_q;

  logic                     wb_active;
  word_t                    wb_data;
  logic                     blocked;

  // Power-on clearing
  logic                     init_busy_q;
  init_row_t                init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= (init_row_q != init_row_t'(InitCycles - 1));
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  assign init_done_o = !init_busy_q;

  // The reset blocks every port by itself, so a clearing flag that powers up low cannot open
  // them before the first clock
  assign wb_active = s2_valid_q && s2_wb_q;
  assign blocked = !rst_ni || wb_active || init_busy_q;
  assign wb_data = s2_rmw_q ? merge_bytes(s2_rdata_q, s2_wdata_q, s2_strb_q) : s2_rdata_q;

  // Requests
  logic load_valid;
  logic fetch_valid;
  logic drain_valid;
  logic apb_valid;
  logic scrub_valid;
  logic drain_full;
  logic apb_full;
  logic drain_hold;
  logic apb_hold;
  logic drain_cand;
  logic apb_cand;
  tcm_word_t scrub_word;
  tcm_word_t drain_word;
  tcm_word_t apb_word;

  assign load_valid = load_req_i.valid;
  assign fetch_valid = HasFetch && fetch_req_i.valid;
  assign drain_valid = drain_req_i.valid;
  assign apb_valid = apb_req_i.valid;

  assign drain_word = word_of(drain_req_i.addr);
  assign apb_word = word_of(apb_req_i.addr);
  assign drain_full = (&drain_req_i.strb);
  assign apb_full = apb_req_i.write && (&apb_req_i.strb);

  // A whole-word write waits while a read-modify-write of its word is in stage 1, because
  // the merged write-back would land after it and undo it.
  assign drain_hold = drain_full && s1_valid_q && s1_rmw_q && (s1_word_q == drain_word);
  assign apb_hold = apb_full && s1_valid_q && s1_rmw_q && (s1_word_q == apb_word);

  assign drain_cand = drain_valid && !drain_hold;
  assign apb_cand = apb_valid && !apb_hold;

  // Hold-off limits
  wait_t drain_wait_q;
  wait_t apb_wait_q;
  wait_t scrub_wait_q;
  logic  drain_urgent;
  logic  apb_urgent;
  logic  scrub_urgent;
  logic  any_urgent;

  assign drain_urgent = drain_valid && (drain_wait_q >= wait_t'(DrainMaxWait));
  assign apb_urgent   = apb_valid && (apb_wait_q >= wait_t'(ApbMaxWait));
  assign scrub_urgent = scrub_valid && (scrub_wait_q >= wait_t'(ScrubMaxWait));
  assign any_urgent   = drain_urgent || apb_urgent || scrub_urgent;

  // Arbitration; ready means granted if valid
  logic scrub_ready;
  logic grant_load;
  logic grant_fetch;
  logic grant_drain;
  logic grant_apb;
  logic grant_scrub;
  logic grant_any;

  assign load_ready_o = !blocked && !any_urgent;
  assign fetch_ready_o = HasFetch && load_ready_o && !load_valid;
  assign drain_ready_o = !blocked && !drain_hold
                         && ((drain_wait_q >= wait_t'(DrainMaxWait))
                             || (!apb_urgent && !scrub_urgent && !load_valid && !fetch_valid));
  assign apb_ready_o   = !blocked && !apb_hold && !drain_urgent
                         && ((apb_wait_q >= wait_t'(ApbMaxWait))
                             || (!scrub_urgent && !load_valid && !fetch_valid && !drain_cand));
  assign scrub_ready   = !blocked && !drain_urgent && !apb_urgent
                         && ((scrub_wait_q >= wait_t'(ScrubMaxWait))
                             || (!load_valid && !fetch_valid && !drain_cand && !apb_cand));

  assign grant_load = load_valid && load_ready_o;
  assign grant_fetch = fetch_valid && fetch_ready_o;
  assign grant_drain = drain_valid && drain_ready_o;
  assign grant_apb = apb_valid && apb_ready_o;
  assign grant_scrub = scrub_valid && scrub_ready;
  assign grant_any = grant_load || grant_fetch || grant_drain || grant_apb || grant_scrub;

  // Granted access
  tcm_word_t                grant_word;
  word_t                    grant_wdata;
  logic      [NumBytes-1:0] grant_strb;
  tcm_src_e                 grant_src;
  logic                     grant_full_write;
  logic                     grant_rmw;

  always_comb begin
    grant_word  = scrub_word;
    grant_wdata = drain_req_i.wdata;
    grant_strb  = drain_req_i.strb;
    grant_src   = TCM_SRC_SCRUB;
    grant_rmw   = 1'b0;
    if (grant_load) begin
      grant_word = word_of(load_req_i.addr);
      grant_src  = TCM_SRC_LOAD;
    end else if (grant_fetch) begin
      grant_word = word_of(fetch_req_i.addr);
      grant_src  = TCM_SRC_FETCH;
    end else if (grant_drain) begin
      grant_word = drain_word;
      grant_src  = TCM_SRC_DRAIN;
      grant_rmw  = !drain_full;
    end else if (grant_apb) begin
      grant_word  = apb_word;
      grant_wdata = apb_req_i.wdata;
      grant_strb  = apb_req_i.strb;
      grant_src   = TCM_SRC_APB;
      grant_rmw   = apb_req_i.write && !apb_full;
    end
  end

  assign grant_full_write = (grant_drain && drain_full) || (grant_apb && apb_full);

  // Scrubber, stopped until the array is clear
  logic [PeriodW-1:0] scrub_period;

  assign scrub_period = init_busy_q ? '0 : scrub_period_i;

  dor_scrubber #(
    .Words  (Words),
    .PeriodW(PeriodW)
  ) u_scrubber (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .period_i(scrub_period),
    .grant_i (grant_scrub),
    .req_o   (scrub_valid),
    .word_o  (scrub_word)
  );

  // Hold-off counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
      apb_wait_q   <= '0;
      scrub_wait_q <= '0;
    end else if (!init_busy_q) begin
      drain_wait_q <= (drain_valid && !grant_drain && !(&drain_wait_q)) ? drain_wait_q + 1'b1
                    : (drain_valid && !grant_drain) ? drain_wait_q : '0;
      apb_wait_q   <= (apb_valid && !grant_apb && !(&apb_wait_q)) ? apb_wait_q + 1'b1
                    : (apb_valid && !grant_apb) ? apb_wait_q : '0;
      scrub_wait_q <= (scrub_valid && !grant_scrub && !(&scrub_wait_q)) ? scrub_wait_q + 1'b1
                    : (scrub_valid && !grant_scrub) ? scrub_wait_q : '0;
    end
  end

  // Fault injection: flip one stored bit of the next write
  logic                       inj_pending_q;
  logic         [InjBitW-1:0] inj_bit_q;
  logic         [StoredW-1:0] inj_mask;

  // Macro access of this cycle
  logic                       access_en;
  logic                       access_we;
  tcm_word_t                  access_word;
  word_t                      access_data;
  check_t                     access_check;
  stored_word_t               access_stored;

  assign access_en   = wb_active || grant_any;
  assign access_we   = wb_active || grant_full_write;
  assign access_word = wb_active ? s2_word_q : grant_word;
  assign access_data = wb_active ? wb_data : grant_wdata;

  dor_secded_enc u_enc (
    .data_i (access_data),
    .check_o(access_check)
  );

  assign inj_mask = (inj_pending_q && (inj_bit_q < InjBitW'(StoredW)))
                    ? (StoredW'(1) << inj_bit_q) : '0;
  assign access_stored = {access_check ^ ((wb_active && s2_poison_q) ? PoisonMask : '0),
                          access_data} ^ inj_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_pending_q <= 1'b0;
      inj_bit_q     <= '0;
    end else if (inj_i.valid) begin
      inj_pending_q <= 1'b1;
      inj_bit_q     <= inj_i.bit_index;
    end else if (access_en && access_we) begin
      inj_pending_q <= 1'b0;
    end
  end

  // Macro arrays; clearing writes one row of every data macro and of one check macro per group
  logic         [ NumDataMacros-1:0][ DataMacroW-1:0] data_rdata;
  logic         [NumCheckMacros-1:0][CheckMacroW-1:0] check_rdata;
  logic         [     DataAddrW-1:0]                  data_addr;
  logic         [    CheckAddrW-1:0]                  check_addr;
  logic                                               macro_we;
  stored_word_t                                       macro_wdata;

  assign data_addr   = init_busy_q ? init_row_q : access_word[DataAddrW-1:0];
  assign check_addr  = init_busy_q ? init_row_q[CheckAddrW-1:0] : access_word[CheckAddrW-1:0];
  assign macro_we    = init_busy_q || access_we;
  assign macro_wdata = init_busy_q ? ClearWord : access_stored;

  for (genvar d = 0; d < NumDataMacros; d++) begin : g_data
    logic enable;

    assign enable = init_busy_q || (access_en && (data_bank(access_word) == DataBankW'(d)));

    dor_sram_wrap #(
      .Depth(DataDepth),
      .Width(DataMacroW)
    ) u_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (enable),
      .we_i   (macro_we),
      .addr_i (data_addr),
      .wdata_i(macro_wdata.data),
      .rdata_o(data_rdata[d])
    );
  end

  for (genvar c = 0; c < NumCheckMacros; c++) begin : g_check
    logic enable;

    assign enable = init_busy_q ? (check_group(
        init_row_q
    ) == CheckGroupW'(c % ChecksPerData)) : (access_en && (check_bank(
        access_word
    ) == CheckBankW'(c)));

    dor_sram_wrap #(
      .Depth(CheckDepth),
      .Width(CheckMacroW)
    ) u_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (enable),
      .we_i   (macro_we),
      .addr_i (check_addr),
      .wdata_i({1'b0, macro_wdata.check}),
      .rdata_o(check_rdata[c])
    );
  end

  // Stage 1 registers. The PMP verdict of a fetch comes too late to hold back the grant, so a
  // refused fetch still reads the macro. It is only marked here, and the mark keeps its word
  // from raising an error event or a correction rewrite.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_denied_q <= 1'b0;
    end else begin
      s1_valid_q  <= grant_any && !grant_full_write;
      s1_denied_q <= grant_fetch && fetch_denied_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_any) begin
      s1_src_q   <= grant_src;
      s1_rmw_q   <= grant_rmw;
      s1_word_q  <= grant_word;
      s1_strb_q  <= grant_strb;
      s1_wdata_q <= grant_wdata;
    end
  end

  // Bank select and correction; the macro output arrives late in this cycle
  word_t  read_data_raw;
  check_t read_check_raw;
  word_t  read_corrected;
  logic   read_single;
  logic   read_double;

  assign read_data_raw  = data_rdata[data_bank(s1_word_q)];
  assign read_check_raw = check_rdata[check_bank(s1_word_q)][CheckW-1:0];

  dor_secded_dec u_dec (
    .data_i  (read_data_raw),
    .check_i (read_check_raw),
    .data_o  (read_corrected),
    .single_o(read_single),
    .double_o(read_double)
  );

  // A write-back of the same word in this cycle overrides what the macro returned
  logic  forward;
  logic  overwritten;
  logic  s1_ce;
  logic  s1_ue;
  word_t s1_rdata;

  assign forward     = wb_active && (s2_word_q == s1_word_q);
  assign overwritten = forward || (grant_full_write && (grant_word == s1_word_q));
  assign s1_rdata    = forward ? wb_data : read_corrected;
  assign s1_ce       = !forward && read_single;
  assign s1_ue       = forward ? s2_poison_q : read_double;

  // Stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_wb_q     <= 1'b0;
      s2_poison_q <= 1'b0;
      s2_fix_q    <= 1'b0;
      s2_ue_q     <= 1'b0;
      s2_denied_q <= 1'b0;
    end else begin
      s2_valid_q  <= s1_valid_q;
      s2_wb_q     <= s1_valid_q && (s1_rmw_q || (s1_ce && !overwritten && !s1_denied_q));
      s2_poison_q <= s1_valid_q && s1_rmw_q && s1_ue;
      s2_fix_q    <= s1_valid_q && s1_ce && (s1_rmw_q || !overwritten) && !s1_denied_q;
      s2_ue_q     <= s1_valid_q && s1_ue;
      s2_denied_q <= s1_valid_q && s1_denied_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_src_q   <= s1_src_q;
      s2_rmw_q   <= s1_rmw_q;
      s2_word_q  <= s1_word_q;
      s2_rdata_q <= s1_rdata;
      s2_strb_q  <= s1_strb_q;
      s2_wdata_q <= s1_wdata_q;
    end
  end

  // Responses
  logic s2_read;
  assign s2_read = s2_valid_q && !s2_rmw_q;

  assign load_rsp_o = '{
          valid: s2_read && (s2_src_q == TCM_SRC_LOAD),
          rdata: s2_rdata_q,
          ecc_err: s2_ue_q
      };
  assign fetch_rsp_o = '{
          valid: s2_read && (s2_src_q == TCM_SRC_FETCH),
          rdata: s2_rdata_q,
          ecc_err: s2_ue_q
      };
  assign apb_rsp_o = '{
          valid: s2_read && (s2_src_q == TCM_SRC_APB),
          rdata: s2_rdata_q,
          ecc_err: s2_ue_q
      };

  // Error events
  word_t s2_addr;
  assign s2_addr = byte_addr(s2_word_q);

  assign err_ce_o = '{valid: s2_valid_q && s2_fix_q, detail: s2_addr};
  assign err_ue_load_o = '{
          valid: s2_read && s2_ue_q && (s2_src_q == TCM_SRC_LOAD),
          detail: s2_addr
      };
  assign err_ue_fetch_o = '{
          valid: s2_read && s2_ue_q && (s2_src_q == TCM_SRC_FETCH) && !s2_denied_q,
          detail: s2_addr
      };
  assign err_scrub_ue_o = '{
          valid:
          s2_valid_q
          &&
          s2_ue_q
          && (
          s2_rmw_q || (s2_src_q == TCM_SRC_SCRUB) || (s2_src_q == TCM_SRC_APB)
          ),
          detail: s2_addr
      };

  // Requests and grants
  `DOR_ASSERT(a_grant_onehot, $onehot0(
                                  {grant_load, grant_fetch, grant_drain, grant_apb, grant_scrub}))
  `DOR_ASSERT(a_no_grant_during_write_back, wb_active |-> !grant_any)
  `DOR_ASSERT(a_load_not_ready_in_reset, !rst_ni |-> load_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_fetch_not_ready_in_reset, !rst_ni |-> fetch_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_drain_not_ready_in_reset, !rst_ni |-> drain_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_apb_not_ready_in_reset, !rst_ni |-> apb_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_load_is_read, load_req_i.valid |-> !load_req_i.write)
  `DOR_ASSERT(a_fetch_is_read, fetch_req_i.valid |-> !fetch_req_i.write)
  `DOR_ASSERT(a_denied_is_fetch, s1_denied_q |-> s1_valid_q && (s1_src_q == TCM_SRC_FETCH))
  `DOR_ASSERT(a_denied_no_event, s2_denied_q |-> !err_ue_fetch_o.valid && !err_ce_o.valid && !s2_wb_q)
  `DOR_ASSERT(a_drain_is_write, drain_req_i.valid |-> drain_req_i.write && (|drain_req_i.strb))
  `DOR_ASSERT(a_apb_write_has_strobe, apb_req_i.valid && apb_req_i.write |-> (|apb_req_i.strb))
  `DOR_ASSERT(a_drain_stable, drain_req_i.valid && !drain_ready_o |=> $stable(drain_req_i))
  `DOR_ASSERT(a_apb_stable, apb_req_i.valid && !apb_ready_o |=> $stable(apb_req_i))

  if (!HasFetch) begin : g_no_fetch
    `DOR_ASSERT(a_no_fetch_port, !fetch_ready_o && !fetch_rsp_o.valid)
  end

  // Fixed read latency
  `DOR_ASSERT(a_load_latency, grant_load |-> ##2 load_rsp_o.valid)
  `DOR_ASSERT(a_fetch_latency, grant_fetch |-> ##2 fetch_rsp_o.valid)
  `DOR_ASSERT(a_apb_read_latency, grant_apb && !apb_req_i.write |-> ##2 apb_rsp_o.valid)

  // Hold-off bounds
  `DOR_ASSERT(a_drain_bound, drain_wait_q <= wait_t'(DrainBound))
  `DOR_ASSERT(a_apb_bound, apb_wait_q <= wait_t'(ApbBound))
  `DOR_ASSERT(a_scrub_bound, scrub_wait_q <= wait_t'(ScrubBound))

  // Word held from read-modify-write read to write-back
  `DOR_ASSERT(a_rmw_hold, s1_valid_q && s1_rmw_q && grant_full_write |-> grant_word != s1_word_q)
  `DOR_ASSERT(a_rmw_writes_back, s1_valid_q && s1_rmw_q |=> wb_active)

  // Power-on clearing
  `DOR_ASSERT(
      a_idle_while_clearing,
      !init_done_o |-> !load_ready_o && !fetch_ready_o && !drain_ready_o && !apb_ready_o && !grant_scrub)
  `DOR_ASSERT(a_clear_cycles, $rose(rst_ni) |-> !init_done_o [* InitCycles] ##1 init_done_o)
  `DOR_ASSERT(a_clear_once, init_done_o |=> init_done_o)

`ifndef SYNTHESIS
  // DR-07 seen from the ports: a read granted two cycles after a whole-word write, with no
  // other write between, returns that write even if a correction rewrite was pending.
  logic      port_full_write;
  logic      port_any_write;
  tcm_word_t port_write_word;
  word_t     port_write_data;
  logic      port_read;
  tcm_word_t port_read_word;
  tcm_rsp_t  port_read_rsp;

  assign port_full_write = (drain_req_i.valid && drain_ready_o && (&drain_req_i.strb))
                           || (apb_req_i.valid && apb_ready_o && apb_req_i.write
                               && (&apb_req_i.strb));
  assign port_any_write  = (drain_req_i.valid && drain_ready_o)
                           || (apb_req_i.valid && apb_ready_o && apb_req_i.write);
  assign port_write_word = (drain_req_i.valid && drain_ready_o) ? word_of(
      drain_req_i.addr
  ) : word_of(
      apb_req_i.addr
  );
  assign port_write_data = (drain_req_i.valid && drain_ready_o) ? drain_req_i.wdata
                           : apb_req_i.wdata;
  assign port_read       = (load_req_i.valid && load_ready_o)
                           || (fetch_req_i.valid && fetch_ready_o)
                           || (apb_req_i.valid && apb_ready_o && !apb_req_i.write);
  assign port_read_word = (load_req_i.valid && load_ready_o) ? word_of(
      load_req_i.addr
  ) : (fetch_req_i.valid && fetch_ready_o) ? word_of(
      fetch_req_i.addr
  ) : word_of(
      apb_req_i.addr
  );
  assign port_read_rsp   = load_rsp_o.valid ? load_rsp_o
                           : fetch_rsp_o.valid ? fetch_rsp_o : apb_rsp_o;

  `DOR_ASSERT(
      a_dr07_write_survives_rewrite,
      port_full_write ##1 !port_any_write ##1 (port_read && (port_read_word == $past
      (port_write_word, 2)
      )) |-> ##2 (port_read_rsp.valid && !port_read_rsp.ecc_err && (port_read_rsp.rdata == $past
      (port_write_data, 4))))

  // The same rule at the macros: no write-back lands on a word in the cycle after a whole-word
  // write to it was granted
  `DOR_ASSERT(a_dr07_no_rewrite_after_write, port_full_write |=> !(wb_active && (s2_word_q == $past
                                             (port_write_word))))
`endif

  `DOR_ASSERT_KNOWN(a_load_ready_known, load_ready_o)
  `DOR_ASSERT_KNOWN(a_drain_ready_known, drain_ready_o)
  `DOR_ASSERT_KNOWN(a_rsp_valid_known, {load_rsp_o.valid, fetch_rsp_o.valid, apb_rsp_o.valid})
  `DOR_COVER(c_forward, s1_valid_q && forward)
  `DOR_COVER(c_rewrite_dropped, s1_valid_q && s1_ce && !s1_rmw_q && overwritten)
  `DOR_COVER(c_drain_urgent, grant_drain && drain_urgent)

endmodule
