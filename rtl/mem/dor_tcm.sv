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
  input logic                   scrub_hold_i,
  input bit_inj_t               inj_i,

  output err_event_t err_ue_fetch_o,
  output err_event_t err_ue_load_o,
  output err_event_t err_ce_o,
  output err_event_t err_scrub_ue_o,

  output logic init_done_o,
  output logic tmr_mismatch_o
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

  // Copy mismatches of the triplicated registers
  logic init_busy_mismatch;
  logic init_row_mismatch;
  logic arb_mismatch;
  logic scrubber_mismatch;
  logic inj_pending_mismatch;
  logic s1_mismatch;
  logic s2_mismatch;

  assign tmr_mismatch_o = |{init_busy_mismatch, init_row_mismatch, arb_mismatch, scrubber_mismatch,
                            inj_pending_mismatch, s1_mismatch, s2_mismatch};

  // Check macros behind one data macro
  localparam int unsigned ChecksPerData = DataDepth / CheckDepth;
  localparam int unsigned CheckGroupW = (ChecksPerData > 1) ? $clog2(ChecksPerData) : 1;

  // Clearing writes one row of every data macro per cycle
  localparam int unsigned InitCycles = DataDepth;

  typedef logic [WordAddrW-1:0] tcm_word_t;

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
  typedef struct packed {
    logic                valid;
    logic                denied;
    tcm_src_e            src;
    logic                rmw;
    tcm_word_t           word;
    logic [NumBytes-1:0] strb;
    word_t               wdata;
  } stage1_t;

  // Stage 2: corrected data, response and write-back
  typedef struct packed {
    logic                valid;
    tcm_src_e            src;
    logic                rmw;
    tcm_word_t           word;
    word_t               rdata;
    logic [NumBytes-1:0] strb;
    word_t               wdata;
    logic                wb;
    logic                poison;
    logic                fix;
    logic                ue;
    logic                denied;
  } stage2_t;

  stage1_t                  s1_q;
  stage1_t                  s1_d;
  stage2_t                  s2_q;
  stage2_t                  s2_d;

  logic                     s1_valid_q;
  logic                     s1_denied_q;
  tcm_src_e                 s1_src_q;
  logic                     s1_rmw_q;
  tcm_word_t                s1_word_q;
  logic      [NumBytes-1:0] s1_strb_q;
  word_t                    s1_wdata_q;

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

  assign s1_valid_q  = s1_q.valid;
  assign s1_denied_q = s1_q.denied;
  assign s1_src_q    = s1_q.src;
  assign s1_rmw_q    = s1_q.rmw;
  assign s1_word_q   = s1_q.word;
  assign s1_strb_q   = s1_q.strb;
  assign s1_wdata_q  = s1_q.wdata;

  assign s2_valid_q  = s2_q.valid;
  assign s2_src_q    = s2_q.src;
  assign s2_rmw_q    = s2_q.rmw;
  assign s2_word_q   = s2_q.word;
  assign s2_rdata_q  = s2_q.rdata;
  assign s2_strb_q   = s2_q.strb;
  assign s2_wdata_q  = s2_q.wdata;
  assign s2_wb_q     = s2_q.wb;
  assign s2_poison_q = s2_q.poison;
  assign s2_fix_q    = s2_q.fix;
  assign s2_ue_q     = s2_q.ue;
  assign s2_denied_q = s2_q.denied;

  logic      wb_active;
  word_t     wb_data;
  logic      blocked;

  // Power-on clearing. A flipped busy flag would clear the whole array again under a running
  // program, and a flipped row would leave rows uncleared, so both are triplicated.
  logic      init_busy_q;
  init_row_t init_row_q;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_init_busy (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (init_busy_q),
    .d_i       (init_row_q != init_row_t'(InitCycles - 1)),
    .q_o       (init_busy_q),
    .mismatch_o(init_busy_mismatch)
  );

  dor_tmr_reg #(
    .Width     (DataAddrW),
    .ResetValue('0)
  ) u_init_row (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (init_busy_q),
    .d_i       (init_row_q + 1'b1),
    .q_o       (init_row_q),
    .mismatch_o(init_row_mismatch)
  );

  assign init_done_o = !init_busy_q;

  // The reset blocks every port by itself, so a clearing flag that powers up low cannot open
  // them before the first clock
  assign wb_active = s2_valid_q && s2_wb_q;
  assign blocked = !rst_ni || wb_active || init_busy_q;
  assign wb_data = s2_rmw_q ? merge_bytes(s2_rdata_q, s2_wdata_q, s2_strb_q) : s2_rdata_q;


  // Arbitration
  logic                     scrub_valid;
  tcm_word_t                scrub_word;
  logic                     grant_scrub;
  logic                     grant_fetch;
  logic                     grant_any;
  tcm_word_t                grant_word;
  word_t                    grant_wdata;
  logic      [NumBytes-1:0] grant_strb;
  tcm_src_e                 grant_src;
  logic                     grant_full_write;
  logic                     grant_rmw;
  logic                     rmw_pending;
  logic                     scrub_offer;

  assign rmw_pending = s1_valid_q && s1_rmw_q;

  // A held scrub request stays up and is not granted
  assign scrub_offer = scrub_valid && !scrub_hold_i;

  dor_tcm_arb #(
    .Words       (Words),
    .HasFetch    (HasFetch),
    .DrainMaxWait(DrainMaxWait),
    .ApbMaxWait  (ApbMaxWait),
    .ScrubMaxWait(ScrubMaxWait)
  ) u_arb (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .load_req_i        (load_req_i),
    .fetch_req_i       (fetch_req_i),
    .load_ready_o      (load_ready_o),
    .fetch_ready_o     (fetch_ready_o),
    .drain_req_i       (drain_req_i),
    .drain_ready_o     (drain_ready_o),
    .apb_req_i         (apb_req_i),
    .apb_ready_o       (apb_ready_o),
    .scrub_valid_i     (scrub_offer),
    .scrub_word_i      (scrub_word),
    .scrub_grant_o     (grant_scrub),
    .blocked_i         (blocked),
    .clearing_i        (init_busy_q),
    .rmw_pending_i     (rmw_pending),
    .rmw_word_i        (s1_word_q),
    .grant_any_o       (grant_any),
    .grant_fetch_o     (grant_fetch),
    .grant_word_o      (grant_word),
    .grant_wdata_o     (grant_wdata),
    .grant_strb_o      (grant_strb),
    .grant_src_o       (grant_src),
    .grant_rmw_o       (grant_rmw),
    .grant_full_write_o(grant_full_write),
    .tmr_mismatch_o    (arb_mismatch)
  );

  // Scrubber, stopped until the array is clear
  logic [PeriodW-1:0] scrub_period;

  assign scrub_period = init_busy_q ? '0 : scrub_period_i;

  dor_scrubber #(
    .Words  (Words),
    .PeriodW(PeriodW)
  ) u_scrubber (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .period_i      (scrub_period),
    .grant_i       (grant_scrub),
    .req_o         (scrub_valid),
    .word_o        (scrub_word),
    .tmr_mismatch_o(scrubber_mismatch)
  );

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

  // The pending flag is triplicated, because a flipped flag would plant an error in the next
  // word written. The bit index is read only while a planted flip is pending.
  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_inj_pending (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (inj_i.valid || (access_en && access_we)),
    .d_i       (inj_i.valid),
    .q_o       (inj_pending_q),
    .mismatch_o(inj_pending_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_bit_q <= '0;
    end else if (inj_i.valid) begin
      inj_bit_q <= inj_i.bit_index;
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
  always_comb begin
    s1_d        = s1_q;
    s1_d.valid  = grant_any && !grant_full_write;
    s1_d.denied = grant_fetch && fetch_denied_i;
    if (grant_any) begin
      s1_d.src   = grant_src;
      s1_d.rmw   = grant_rmw;
      s1_d.word  = grant_word;
      s1_d.strb  = grant_strb;
      s1_d.wdata = grant_wdata;
    end
  end

  // A partial store waits in both stages for its merge and write. The stages are triplicated,
  // because the write-back carries fresh check bits and would make a flipped byte look good.
  dor_tmr_reg #(
    .Width     ($bits(stage1_t)),
    .ResetValue('0)
  ) u_s1 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (s1_d),
    .q_o       (s1_q),
    .mismatch_o(s1_mismatch)
  );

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

  // Stage 2 registers. A rewrite is dropped when a whole-word write to its word was granted
  // behind the read (DR-07), but the error is still reported, because that write has already
  // replaced the word with a good codeword.
  always_comb begin
    s2_d        = s2_q;
    s2_d.valid  = s1_valid_q;
    s2_d.wb     = s1_valid_q && (s1_rmw_q || (s1_ce && !overwritten && !s1_denied_q));
    s2_d.poison = s1_valid_q && s1_rmw_q && s1_ue;
    s2_d.fix    = s1_valid_q && s1_ce && !s1_denied_q;
    s2_d.ue     = s1_valid_q && s1_ue;
    s2_d.denied = s1_valid_q && s1_denied_q;
    if (s1_valid_q) begin
      s2_d.src   = s1_src_q;
      s2_d.rmw   = s1_rmw_q;
      s2_d.word  = s1_word_q;
      s2_d.rdata = s1_rdata;
      s2_d.strb  = s1_strb_q;
      s2_d.wdata = s1_wdata_q;
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(stage2_t)),
    .ResetValue('0)
  ) u_s2 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (s2_d),
    .q_o       (s2_q),
    .mismatch_o(s2_mismatch)
  );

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
  logic  s2_addr_parity;
  assign s2_addr = byte_addr(s2_word_q);

  // The stage register is triplicated, so the detail's parity is taken from its voted value
  assign s2_addr_parity = err_parity(s2_addr);

  assign err_ce_o = '{valid: s2_valid_q && s2_fix_q, detail: s2_addr, parity: s2_addr_parity};
  assign err_ue_load_o = '{
          valid: s2_read && s2_ue_q && (s2_src_q == TCM_SRC_LOAD),
          detail: s2_addr,
          parity: s2_addr_parity
      };
  assign err_ue_fetch_o = '{
          valid: s2_read && s2_ue_q && (s2_src_q == TCM_SRC_FETCH) && !s2_denied_q,
          detail: s2_addr,
          parity: s2_addr_parity
      };
  assign err_scrub_ue_o = '{
          valid:
          s2_valid_q
          &&
          s2_ue_q
          && (
          s2_rmw_q || (s2_src_q == TCM_SRC_SCRUB) || (s2_src_q == TCM_SRC_APB)
          ),
          detail: s2_addr,
          parity: s2_addr_parity
      };

  // Requests and grants
  `DOR_ASSERT(a_no_grant_during_write_back, wb_active |-> !grant_any)
  `DOR_ASSERT(a_load_not_ready_in_reset, !rst_ni |-> load_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_fetch_not_ready_in_reset, !rst_ni |-> fetch_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_drain_not_ready_in_reset, !rst_ni |-> drain_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_apb_not_ready_in_reset, !rst_ni |-> apb_ready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_load_is_read, load_req_i.valid |-> !load_req_i.write)
  `DOR_ASSERT(a_fetch_is_read, fetch_req_i.valid |-> !fetch_req_i.write)
  `DOR_ASSERT(a_denied_is_fetch, s1_denied_q |-> s1_valid_q && (s1_src_q == TCM_SRC_FETCH))
  `DOR_ASSERT(a_denied_no_event,
              s2_denied_q |-> !err_ue_fetch_o.valid && !err_ce_o.valid && !s2_wb_q)
  `DOR_ASSERT(a_drain_is_write, drain_req_i.valid |-> drain_req_i.write && (|drain_req_i.strb))
  `DOR_ASSERT(a_apb_write_has_strobe, apb_req_i.valid && apb_req_i.write |-> (|apb_req_i.strb))

  if (!HasFetch) begin : g_no_fetch
    `DOR_ASSERT(a_no_fetch_port, !fetch_ready_o && !fetch_rsp_o.valid)
  end

  // Fixed read latency
  `DOR_ASSERT(a_load_latency, load_req_i.valid && load_ready_o |-> ##2 load_rsp_o.valid)
  `DOR_ASSERT(a_fetch_latency, grant_fetch |-> ##2 fetch_rsp_o.valid)
  `DOR_ASSERT(a_apb_read_latency,
              apb_req_i.valid && apb_ready_o && !apb_req_i.write |-> ##2 apb_rsp_o.valid)

  // Word held from read-modify-write read to write-back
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

  // Every single error met by an allowed read is reported, rewritten or not
  `DOR_ASSERT(a_ce_reported, s1_valid_q && s1_ce && !s1_denied_q |=> err_ce_o.valid)

  `DOR_ASSERT_KNOWN(a_rsp_valid_known, {load_rsp_o.valid, fetch_rsp_o.valid, apb_rsp_o.valid})
  `DOR_COVER(c_forward, s1_valid_q && forward)
  `DOR_COVER(c_rewrite_dropped, s1_valid_q && s1_ce && !s1_rmw_q && overwritten)

endmodule
