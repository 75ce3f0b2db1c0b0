// APB4 subordinate for the host: TCM image loading and device registers.
// We decode each transfer with the core's memory map, pass it to the ITCM, the DTCM or the
// register fabric and end the access phase once the target has answered. Unmapped and AHB
// addresses end at once with PSLVERR. PREADY comes from the voted state register and is also
// gated by the reset, so it stays low in reset and in the first cycle after it.
`include "dor_assert.svh"

module dor_apb_sub
  import dor_pkg::*;
#(
  parameter int unsigned ItcmBytes = 65536,
  parameter int unsigned DtcmBytes = 65536
) (
  input logic clk_i,
  input logic rst_ni,

  // APB4
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [31:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // No access is refused by its protection attributes
  input  logic [ 2:0] pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o,

  // TCM image ports
  output tcm_req_t itcm_req_o,
  input  logic     itcm_ready_i,
  input  tcm_rsp_t itcm_rsp_i,
  output tcm_req_t dtcm_req_o,
  input  logic     dtcm_ready_i,
  input  tcm_rsp_t dtcm_rsp_i,

  // Register fabric
  output reg_req_t reg_req_o,
  input  logic     reg_ready_i,
  input  reg_rsp_t reg_rsp_i,
  output logic     tmr_mismatch_o
);

  localparam int unsigned NumBytes = XLEN / 8;

  typedef enum logic [1:0] {
    TARGET_ITCM,
    TARGET_DTCM,
    TARGET_REG,
    TARGET_NONE
  } target_e;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_WAIT,
    ST_DONE
  } state_e;

  function automatic target_e target_of(word_t addr);
    unique case (addr_region(
        addr, ItcmBytes, DtcmBytes
    ))
      REGION_ITCM: return TARGET_ITCM;
      REGION_DTCM: return TARGET_DTCM;
      REGION_DEV:  return TARGET_REG;
      default:     return TARGET_NONE;
    endcase
  endfunction

  // Transfer state, triplicated: an upset here would end a transfer early, send it to another
  // target or report a wrong PSLVERR
  typedef struct packed {
    state_e  state;
    target_e target;
    logic    slverr;
  } ctrl_t;

  // Captured transfer, triplicated: an upset between the capture and the grant would write a
  // wrong word or address
  typedef struct packed {
    logic                write;
    word_t               addr;
    word_t               wdata;
    logic [NumBytes-1:0] strb;
  } capture_t;

  ctrl_t                   ctrl_q;
  ctrl_t                   ctrl_d;
  capture_t                capture_q;
  capture_t                capture_d;
  logic                    capture;
  state_e                  state_q;
  target_e                 target_q;
  logic                    write_q;
  word_t                   addr_q;
  word_t                   wdata_q;
  logic     [NumBytes-1:0] strb_q;
  logic                    slverr_q;
  word_t                   rdata_q;
  word_t                   rdata_d;
  logic                    rdata_load;

  assign state_q  = ctrl_q.state;
  assign target_q = ctrl_q.target;
  assign slverr_q = ctrl_q.slverr;
  assign write_q  = capture_q.write;
  assign addr_q   = capture_q.addr;
  assign wdata_q  = capture_q.wdata;
  assign strb_q   = capture_q.strb;

  // Copy mismatches of the triplicated registers
  logic ctrl_mismatch;
  logic capture_mismatch;
  logic rdata_mismatch;

  assign tmr_mismatch_o = ctrl_mismatch || capture_mismatch || rdata_mismatch;

  // Transfer capture and sequencing
  target_e target;
  logic    target_ready;
  logic    rsp_valid;
  word_t   rsp_rdata;
  logic    rsp_err;

  assign target = target_of(paddr_i);

  always_comb begin
    unique case (target_q)
      TARGET_ITCM: begin
        target_ready = itcm_ready_i;
        rsp_valid    = itcm_rsp_i.valid;
        rsp_rdata    = itcm_rsp_i.rdata;
        rsp_err      = itcm_rsp_i.ecc_err;
      end
      TARGET_DTCM: begin
        target_ready = dtcm_ready_i;
        rsp_valid    = dtcm_rsp_i.valid;
        rsp_rdata    = dtcm_rsp_i.rdata;
        rsp_err      = dtcm_rsp_i.ecc_err;
      end
      TARGET_REG: begin
        target_ready = reg_ready_i;
        rsp_valid    = reg_rsp_i.valid;
        rsp_rdata    = reg_rsp_i.rdata;
        rsp_err      = reg_rsp_i.err;
      end
      default: begin
        target_ready = 1'b1;
        rsp_valid    = 1'b1;
        rsp_rdata    = '0;
        rsp_err      = 1'b1;
      end
    endcase
  end

  always_comb begin
    ctrl_d = ctrl_q;
    unique case (state_q)
      ST_IDLE: begin
        if (psel_i) begin
          ctrl_d.target = target;
          ctrl_d.slverr = (target == TARGET_NONE);
          // Unmapped, or a write that enables no byte: nothing to pass on
          ctrl_d.state  = (target == TARGET_NONE || (pwrite_i && pstrb_i == '0)) ? ST_DONE
                        : ST_REQUEST;
        end
      end
      ST_REQUEST: begin
        if (target_ready) begin
          // A TCM write is complete once granted; register writes wait for err
          ctrl_d.state = (write_q && target_q != TARGET_REG) ? ST_DONE : ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (rsp_valid) begin
          ctrl_d.slverr = rsp_err;
          ctrl_d.state  = ST_DONE;
        end
      end
      ST_DONE: begin
        ctrl_d.state = ST_IDLE;
      end
      default: begin
        ctrl_d.state = ST_IDLE;
      end
    endcase
  end

  dor_tmr_reg #(
    .Width     ($bits(ctrl_t)),
    .ResetValue({ST_IDLE, TARGET_NONE, 1'b0})
  ) u_ctrl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ctrl_d),
    .q_o       (ctrl_q),
    .mismatch_o(ctrl_mismatch)
  );

  // PWDATA need not be valid in a read, so the copies may hold unknown data that nothing reads
  assign capture = (state_q == ST_IDLE) && psel_i;
  assign capture_d = '{
          write: pwrite_i,
          addr: paddr_i,
          wdata: pwdata_i,
          strb: pwrite_i ? pstrb_i : '0
      };

  dor_tmr_reg #(
    .Width     ($bits(capture_t)),
    .ResetValue('0),
    .CheckKnown(1'b0)
  ) u_capture (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (capture),
    .d_i       (capture_d),
    .q_o       (capture_q),
    .mismatch_o(capture_mismatch)
  );

  // Read data, the last stage before PRDATA, triplicated: an upset in the cycle of PREADY
  // would hand the host a wrong word. It is cleared while idle and by the reset.
  assign rdata_load = (state_q == ST_IDLE) || (state_q == ST_WAIT && rsp_valid && !write_q);
  assign rdata_d    = (state_q == ST_IDLE) ? '0 : rsp_rdata;

  dor_tmr_reg #(
    .Width     ($bits(word_t)),
    .ResetValue('0),
    .CheckKnown(1'b0)
  ) u_rdata (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (rdata_load),
    .d_i       (rdata_d),
    .q_o       (rdata_q),
    .mismatch_o(rdata_mismatch)
  );

  // Target requests
  logic request;
  assign request = (state_q == ST_REQUEST);

  always_comb begin
    itcm_req_o = '{
        valid: request && (target_q == TARGET_ITCM),
        write: write_q,
        addr: addr_q & word_t'(ItcmBytes - 1),
        strb: strb_q,
        wdata: wdata_q
    };
    dtcm_req_o = '{
        valid: request && (target_q == TARGET_DTCM),
        write: write_q,
        addr: addr_q & word_t'(DtcmBytes - 1),
        strb: strb_q,
        wdata: wdata_q
    };
    reg_req_o = '{
        valid: request && (target_q == TARGET_REG),
        write: write_q,
        addr: addr_q[RegAddrBits-1:0],
        wdata: wdata_q,
        strb: strb_q,
        src: REG_SRC_APB
    };
  end

  assign pready_o  = rst_ni && (state_q == ST_DONE);
  assign pslverr_o = pready_o && slverr_q;
  assign prdata_o  = rdata_q;

  // APB4 rules as seen by a subordinate
  `DOR_ASSERT(a_enable_needs_select, penable_i |-> psel_i)
  `DOR_ASSERT(a_access_held, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                             (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i))
  `DOR_ASSERT(a_ready_in_access_only, pready_o |-> psel_i && penable_i)
  `DOR_ASSERT(a_not_ready_in_reset, !rst_ni |-> pready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_not_ready_after_reset, !$past(rst_ni) |-> pready_o !== 1'b1, clk_i, 1'b1)
  `DOR_ASSERT(a_one_target, $onehot0({itcm_req_o.valid, dtcm_req_o.valid, reg_req_o.valid}))
  `DOR_ASSERT_KNOWN(a_pready_known, pready_o)

endmodule
