// Instruction fetch and realignment buffer
// We fetch aligned words from the ITCM along the predicted-not-taken path and keep the returned
// parcels in an eight-entry buffer, from which decode takes one parcel for a compressed
// instruction or two for a 32-bit one, wherever it starts. Each request is tracked in a shift
// register as long as the fixed fetch latency, so after a redirect the responses still in
// flight are recognised and dropped. Fetches outside the ITCM are not issued, and they and
// fetches refused by the PMP come back as faulting parcels.
`include "dor_assert.svh"

module dor_fetch #(
  parameter int unsigned ItcmBytes      = 65536,
  parameter bit          CheckResponses = 1'b1,
  parameter int unsigned StateSigW      = 32,
  parameter int unsigned StateGateW     = 4
) (
  input  logic                                                                  clk_i,
  input  logic                                                                  rst_ni,
  output dor_pkg::fetch_req_t                                                   fetch_req_o,
  input  logic                                                                  fetch_ready_i,
  input  dor_pkg::fetch_rsp_t                                                   fetch_rsp_i,
  input  logic                                                                  enable_i,
  input  logic                                                                  redirect_i,
  input  dor_pkg::word_t                                                        redirect_pc_i,
  input  logic                                                                  clear_i,
  input  dor_pkg::priv_e                                                        priv_i,
  input  logic                [         dor_pkg::NumPmp-1:0][              7:0] pmpcfg_i,
  input  logic                [         dor_pkg::NumPmp-1:0][dor_pkg::XLEN-1:0] pmpaddr_i,
  output logic                                                                  id_valid_o,
  output dor_pkg::word_t                                                        id_pc_o,
  output logic                [dor_core_pipe_pkg::InsnW-1:0]                    id_insn_o,
  output logic                                                                  id_compressed_o,
  output logic                                                                  id_fault_o,
  output dor_pkg::word_t                                                        id_fault_addr_o,
  output logic                                                                  id_ecc_o,
  input  logic                                                                  consume_i,
  output logic                [               StateSigW-1:0]                    state_sig_o
);

  import dor_pkg::*;
  import dor_core_pipe_pkg::*;

  localparam int unsigned BufDepth = 8;
  localparam int unsigned PtrW = $clog2(BufDepth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned Latency = TcmLatency;
  localparam int unsigned ParcelsPerWord = 2;
  localparam word_t WordBytes = 32'd4;
  localparam word_t ParcelBytes = 32'd2;

  typedef struct packed {
    logic [ParcelW-1:0] data;
    logic               err;
    logic               ecc;
  } parcel_t;

  // awaited: a response will arrive; live: it is still wanted
  typedef struct packed {
    logic awaited;
    logic live;
    logic fault;
    logic skip_low;
  } pending_t;

  parcel_t [BufDepth-1:0] buf_q;
  parcel_t [BufDepth-1:0] buf_d;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] head_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  word_t pc_q;
  word_t pc_d;
  word_t fetch_addr_q;
  word_t fetch_addr_d;
  logic skip_q;
  logic skip_d;
  pending_t [Latency-1:0] pend_q;
  pending_t [Latency-1:0] pend_d;

  logic [CountW:0] inflight;
  logic room;
  logic want;
  logic running_q;
  logic region_fault;
  logic pmp_allow;
  logic issue;
  pending_t arriving;
  parcel_t [ParcelsPerWord-1:0] incoming;
  logic [1:0] push_count;
  logic [1:0] pop_count;
  logic [PtrW-1:0] tail;
  parcel_t first;
  parcel_t second;
  logic first_is_short;

  // Request side
  always_comb begin
    inflight = '0;
    for (int i = 0; i < Latency; i++) begin
      inflight = inflight + (CountW + 1)'(pend_q[i].live);
    end
  end

  assign room = ((CountW + 2)'(count_q) + (CountW + 2)'({inflight, 1'b0}) +
                 (CountW + 2)'(ParcelsPerWord)) <= (CountW + 2)'(BufDepth);
  // A request in the cycle of a redirect still goes out and is dropped on return, which keeps the
  // branch decision off the request port
  assign want = enable_i && !clear_i && room && running_q;

  // No request while in reset: the ITCM would answer it after the release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  dor_pmp u_pmp (
    .clk_i,
    .rst_ni,
    .addr_i   (fetch_addr_q),
    .access_i (ACCESS_FETCH),
    .priv_i   (priv_i),
    .pmpcfg_i (pmpcfg_i),
    .pmpaddr_i(pmpaddr_i),
    .allow_o  (pmp_allow)
  );

  assign region_fault = addr_region(fetch_addr_q, ItcmBytes, 0) != REGION_ITCM;

  // A fetch that the PMP refuses is still sent and its word is dropped on return. The PMP
  // compare is too slow to gate the request valid.
  assign fetch_req_o.valid = want && !region_fault;
  assign fetch_req_o.addr = fetch_addr_q;
  assign issue = want && (region_fault || fetch_ready_i);

  // Response side
  assign arriving = pend_q[Latency-1];

  always_comb begin
    for (int i = 0; i < ParcelsPerWord; i++) begin
      incoming[i].data = arriving.fault ? '0 : fetch_rsp_i.data[ParcelW*i+:ParcelW];
      incoming[i].err  = arriving.fault || fetch_rsp_i.err;
      incoming[i].ecc  = !arriving.fault && fetch_rsp_i.ecc_err;
    end
  end

  always_comb begin
    push_count = '0;
    if (arriving.live) begin
      push_count = arriving.skip_low ? 2'd1 : 2'd2;
    end
  end

  // Decode side
  assign first           = buf_q[head_q];
  assign second          = buf_q[head_q+1'b1];
  assign first_is_short  = (first.data[1:0] != 2'b11) || first.err || first.ecc;

  assign id_valid_o      = (count_q != '0) && (first_is_short || (count_q >= CountW'(2)));
  assign id_pc_o         = pc_q;
  assign id_compressed_o = first_is_short;
  assign id_insn_o       = first_is_short ? {16'd0, first.data} : {second.data, first.data};
  assign id_fault_o      = first.err || (!first_is_short && second.err);
  assign id_fault_addr_o = first.err ? pc_q : pc_q + ParcelBytes;
  assign id_ecc_o        = first.ecc || (!first_is_short && second.ecc);

  assign pop_count       = !(consume_i && id_valid_o) ? 2'd0 : (first_is_short ? 2'd1 : 2'd2);
  assign tail            = head_q + PtrW'(count_q);

  // Next state
  always_comb begin
    buf_d        = buf_q;
    head_d       = head_q + PtrW'(pop_count);
    count_d      = count_q - CountW'(pop_count) + CountW'(push_count);
    pc_d         = pc_q + (first_is_short ? ParcelBytes : WordBytes);
    fetch_addr_d = fetch_addr_q;
    skip_d       = skip_q;
    pend_d       = {pend_q[Latency-2:0], pending_t'('0)};

    if (pop_count == '0) begin
      pc_d = pc_q;
    end

    if (arriving.live && arriving.skip_low) begin
      buf_d[tail] = incoming[1];
    end else if (arriving.live) begin
      buf_d[tail]      = incoming[0];
      buf_d[tail+1'b1] = incoming[1];
    end

    if (issue) begin
      pend_d[0] = '{
          awaited: !region_fault,
          live: 1'b1,
          fault: region_fault || !pmp_allow,
          skip_low: skip_q
      };
      fetch_addr_d = fetch_addr_q + WordBytes;
      skip_d = 1'b0;
    end

    if (redirect_i || clear_i) begin
      head_d  = '0;
      count_d = '0;
      for (int i = 0; i < Latency; i++) begin
        pend_d[i].live = 1'b0;
      end
    end
    if (redirect_i) begin
      pc_d         = redirect_pc_i;
      fetch_addr_d = {redirect_pc_i[XLEN-1:2], 2'b00};
      skip_d       = redirect_pc_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q        <= '0;
      head_q       <= '0;
      count_q      <= '0;
      pc_q         <= ResetVector;
      fetch_addr_q <= ResetVector;
      skip_q       <= 1'b0;
      pend_q       <= '0;
    end else begin
      buf_q        <= buf_d;
      head_q       <= head_d;
      count_q      <= count_d;
      pc_q         <= pc_d;
      fetch_addr_q <= fetch_addr_d;
      skip_q       <= skip_d;
      pend_q       <= pend_d;
    end
  end

  // State signature for the lockstep. Buffer entries outside head to head + count are dead and
  // left out, so an upset there stays harmless; the fetches in flight show in the buffer a
  // cycle later. The pointers fold into the top bits, which no buffer entry uses, so an upset
  // of a pointer cannot be cancelled by the entries it moves in or out of the live set.
  localparam int unsigned DataSigW = StateSigW - StateGateW;

  typedef struct packed {
    word_t pc;
    word_t fetch_addr;
    logic  skip;
  } fetch_state_t;

  fetch_state_t state;
  logic [PtrW+CountW-1:0] gate;
  parcel_t [BufDepth-1:0] live_buf;
  logic [$bits(live_buf)-1:0] live_bits;

  assign state = '{pc: pc_q, fetch_addr: fetch_addr_q, skip: skip_q};
  assign gate  = {head_q, count_q};

  always_comb begin
    for (int i = 0; i < BufDepth; i++) begin
      logic [PtrW-1:0] age;
      age = PtrW'(i) - head_q;
      live_buf[i] = (CountW'(age) < count_q) ? buf_q[i] : '0;
    end
  end

  assign live_bits = live_buf;

  always_comb begin
    state_sig_o = '0;
    for (int i = 0; i < $bits(state); i++) begin
      state_sig_o[i%DataSigW] ^= state[i];
    end
    for (int i = 0; i < $bits(live_bits); i++) begin
      state_sig_o[i%DataSigW] ^= live_bits[i];
    end
    for (int i = 0; i < $bits(gate); i++) begin
      state_sig_o[DataSigW+i%StateGateW] ^= gate[i];
    end
  end

  if (CheckResponses) begin : gen_response_checks
    `DOR_ASSERT(ResponseOnTime, fetch_rsp_i.valid == arriving.awaited)
  end else begin : gen_no_response_checks
    logic unused_response;
    assign unused_response = ^{fetch_rsp_i.valid, arriving.awaited};
  end
  `DOR_ASSERT(BufferBound, count_q <= CountW'(BufDepth))
  `DOR_ASSERT(PopOnlyValid, !(consume_i && !id_valid_o))
  `DOR_ASSERT_KNOWN(RequestKnown, fetch_req_o.valid)
  `DOR_COVER(MisalignedWide, id_valid_o && consume_i && !first_is_short && pc_q[1])

endmodule
