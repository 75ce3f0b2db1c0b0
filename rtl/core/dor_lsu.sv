// Load and store unit: address generation and checks in EX, load formatting in WB
// We add base and offset in the residue-checked adder (the pipeline also takes its branch and
// jump targets from this sum), then check alignment, region and PMP so that a faulting access
// never reaches the data port. Returning load words are aligned, extended and given a fresh
// residue in WB.
`include "dor_assert.svh"

module dor_lsu #(
  parameter int unsigned ItcmBytes = 65536,
  parameter int unsigned DtcmBytes = 65536
) (
  // handshakes of the data port, for the assertions only
  input  logic                                                                  clk_i,
  input  logic                                                                  rst_ni,
  input  logic                                                                  req_valid_i,
  input  logic                                                                  req_ready_i,
  input  logic                                                                  rsp_valid_i,
  // address generation
  input  dor_pkg::rword_t                                                       base_i,
  input  dor_pkg::rword_t                                                       offset_i,
  output dor_pkg::rword_t                                                       sum_o,
  output logic                                                                  add_err_o,
  // data access in EX
  input  logic                                                                  load_i,
  input  logic                                                                  store_i,
  input  logic                                                                  counter_i,
  input  dor_pkg::word_t                                                        counter_addr_i,
  input  dor_pkg::size_e                                                        size_i,
  input  dor_pkg::word_t                                                        store_data_i,
  input  dor_pkg::priv_e                                                        priv_i,
  input  logic                         [dor_pkg::NumPmp-1:0][              7:0] pmpcfg_i,
  input  logic                         [dor_pkg::NumPmp-1:0][dor_pkg::XLEN-1:0] pmpaddr_i,
  input  logic                                                                  flip_i,
  input  logic                         [                5:0]                    flip_bit_i,
  output dor_pkg::word_t                                                        addr_o,
  output logic                         [                3:0]                    strb_o,
  output dor_pkg::word_t                                                        wdata_o,
  output logic                                                                  addr_err_o,
  output logic                                                                  device_o,
  output logic                                                                  fault_o,
  output dor_core_pipe_pkg::exc_code_e                                          fault_code_o,
  // load formatting in WB
  input  dor_pkg::word_t                                                        rdata_i,
  input  logic                         [                1:0]                    rdata_offset_i,
  input  dor_pkg::size_e                                                        rdata_size_i,
  input  logic                                                                  rdata_unsigned_i,
  output dor_pkg::rword_t                                                       load_result_o
);

  import dor_pkg::*;
  import dor_core_pipe_pkg::*;
  import dor_res_pkg::*;

  localparam int unsigned ByteW = 8;
  localparam int unsigned HalfW = 16;
  localparam int unsigned LanesPerWord = XLEN / ByteW;

  rword_t sum;
  rword_t flipped_sum;
  logic flipped_err;
  logic misaligned;
  logic pmp_allow;
  region_e region;
  word_t load_value;
  word_t shifted;
  res_t load_res;
  res_t [LanesPerWord-1:0] lane_res;
  res_t [LanesPerWord-1:0] lane_sel;
  logic [LanesPerWord-1:0] lane_used;

  // Address adder
  dor_res_add #(
    .W(XLEN)
  ) u_add (
    .a_i  (base_i),
    .b_i  (offset_i),
    .sub_i(1'b0),
    .sum_o(sum),
    .err_o(add_err_o)
  );

  assign sum_o = sum;

  // Injected address upset, caught by the check below
  assign flipped_sum = sum ^ ((flip_i && (32'(flip_bit_i) < RWordW)) ?
                               (RWordW'(1) << flip_bit_i) : '0);

  dor_res_check #(
    .W(XLEN)
  ) u_addr_check (
    .word_i(flipped_sum),
    .err_o (flipped_err)
  );

  assign addr_o     = counter_i ? counter_addr_i : flipped_sum.value;
  assign addr_err_o = !counter_i && (add_err_o || flipped_err);
  assign region     = addr_region(addr_o, ItcmBytes, DtcmBytes);
  assign device_o   = region_is_device(region);

  // Access checks
  always_comb begin
    unique case (size_i)
      SIZE_HALF: misaligned = addr_o[0];
      SIZE_WORD: misaligned = addr_o[1] || addr_o[0];
      default:   misaligned = 1'b0;
    endcase
  end

  dor_pmp u_pmp (
    .clk_i,
    .rst_ni,
    .addr_i   (addr_o),
    .access_i (store_i ? ACCESS_STORE : ACCESS_LOAD),
    .priv_i   (priv_i),
    .pmpcfg_i (pmpcfg_i),
    .pmpaddr_i(pmpaddr_i),
    .allow_o  (pmp_allow)
  );

  always_comb begin
    fault_o      = 1'b0;
    fault_code_o = EXC_NONE;
    if ((load_i || store_i) && !counter_i) begin
      if (misaligned) begin
        fault_o      = 1'b1;
        fault_code_o = store_i ? EXC_STORE_MISALIGN : EXC_LOAD_MISALIGN;
      end else if ((region == REGION_NONE) || !pmp_allow) begin
        fault_o      = 1'b1;
        fault_code_o = store_i ? EXC_STORE_FAULT : EXC_LOAD_FAULT;
      end
    end
  end

  // Store lanes
  always_comb begin
    unique case (size_i)
      SIZE_BYTE: begin
        strb_o  = 4'b0001 << addr_o[1:0];
        wdata_o = {4{store_data_i[ByteW-1:0]}};
      end
      SIZE_HALF: begin
        strb_o  = addr_o[1] ? 4'b1100 : 4'b0011;
        wdata_o = {2{store_data_i[HalfW-1:0]}};
      end
      default: begin
        strb_o  = 4'b1111;
        wdata_o = store_data_i;
      end
    endcase
  end

  // Load formatting
  assign shifted = rdata_i >> {rdata_offset_i, 3'b000};

  always_comb begin
    unique case (rdata_size_i)
      SIZE_BYTE: begin
        load_value = {{(XLEN - ByteW) {!rdata_unsigned_i && shifted[ByteW-1]}}, shifted[ByteW-1:0]};
      end
      SIZE_HALF: begin
        load_value = {{(XLEN - HalfW) {!rdata_unsigned_i && shifted[HalfW-1]}}, shifted[HalfW-1:0]};
      end
      default: load_value = rdata_i;
    endcase
  end

  // Sign fill adds 2^32 - 2^8 or 2^32 - 2^16, both 0 mod 3, so the residue of a loaded value is
  // the sum of the residues of its own bytes. We take it from the raw word to keep the shifter
  // and the sign fill off the residue path.
  for (genvar i = 0; i < LanesPerWord; i++) begin : gen_lane_res
    dor_res_gen #(
      .W(ByteW)
    ) u_lane_res (
      .value_i  (rdata_i[ByteW*i+:ByteW]),
      .residue_o(lane_res[i])
    );
  end

  always_comb begin
    unique case (rdata_size_i)
      SIZE_BYTE: lane_used = LanesPerWord'(1) << rdata_offset_i;
      SIZE_HALF: lane_used = rdata_offset_i[1] ? 4'b1100 : 4'b0011;
      default:   lane_used = '1;
    endcase
    for (int i = 0; i < LanesPerWord; i++) begin
      lane_sel[i] = lane_used[i] ? lane_res[i] : ResZero;
    end
  end

  assign load_res = res_add(res_add(lane_sel[0], lane_sel[1]), res_add(lane_sel[2], lane_sel[3]));

  assign load_result_o = '{value: load_value, residue: load_res};

`ifndef SYNTHESIS
  logic [LanesPerWord-1:0] strb_expected;
  logic                    rsp_aligned;
  logic                    result_res_err;

  always_comb begin
    unique case (size_i)
      SIZE_BYTE: strb_expected = 4'b0001 << addr_o[1:0];
      SIZE_HALF: strb_expected = addr_o[1] ? 4'b1100 : 4'b0011;
      default:   strb_expected = 4'b1111;
    endcase
  end

  always_comb begin
    unique case (rdata_size_i)
      SIZE_BYTE: rsp_aligned = 1'b1;
      SIZE_HALF: rsp_aligned = !rdata_offset_i[0];
      default:   rsp_aligned = (rdata_offset_i == '0);
    endcase
  end

  dor_res_check #(
    .W(XLEN)
  ) u_result_check (
    .word_i(load_result_o),
    .err_o (result_res_err)
  );
`endif

  // Request: one checked access, never a faulting one
  `DOR_ASSERT(RequestIsAccess, req_valid_i |-> load_i ^ store_i)
  `DOR_ASSERT(RequestNotFaulted, req_valid_i |-> !fault_o && !misaligned)
  `DOR_ASSERT(RequestKnown, req_valid_i |-> !$isunknown({req_ready_i, addr_o, strb_o, addr_err_o}))
  `DOR_ASSERT(StoreLanes, req_valid_i && store_i |-> strb_o == strb_expected)

  // Response: aligned as the request was, with a residue that matches its value
  `DOR_ASSERT(ResponseAligned, rsp_valid_i |-> rsp_aligned)
  `DOR_ASSERT(ResponseResidue, rsp_valid_i |-> !result_res_err)
  `DOR_ASSERT_KNOWN(RequestValidKnown, req_valid_i)

endmodule
