// Per-axis vote over up to three gyros.
//
// With three good samples we take the median, with two the mean rounded toward
// minus infinity (arithmetic shift of the 17-bit sum), with one that value marked
// degraded, and with none the axis is invalid. The result is registered one
// cycle after the start pulse, in a triplicated register because software reads
// it as the body rate.
`include "dor_assert.svh"

module dor_gyro_vote
  import dor_pkg::*;
  import dor_periph_pkg::*;
#(
  parameter int unsigned NumGyro = 3
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  logic                                               start_i,
  input  word_t                                              stamp_i,
  input  logic         [NumGyro-1:0][NumAxes-1:0][AxisW-1:0] axis_i,
  input  logic         [NumGyro-1:0][NumAxes-1:0]            good_i,
  output vote_result_t                                       result_o,
  output logic                                               valid_o,
  output logic                                               tmr_mismatch_o
);

  localparam int unsigned VoteInputs = 3;

  vote_result_t result_d;
  vote_result_t result_q;
  logic valid_q;

  // Copy mismatches of the triplicated registers
  logic result_mismatch;
  logic valid_mismatch;

  assign tmr_mismatch_o = result_mismatch || valid_mismatch;

  for (genvar a = 0; a < NumAxes; a++) begin : gen_axis
    axis_t value[VoteInputs];
    logic [VoteInputs-1:0] good;
    axis_t low01;
    axis_t high01;
    axis_t median;
    axis_t pick_a;
    axis_t pick_b;
    logic signed [AxisW:0] pair_sum;
    axis_t mean;

    // Absent gyros vote as never good
    for (genvar g = 0; g < VoteInputs; g++) begin : gen_input
      if (g < NumGyro) begin : gen_present
        assign value[g] = axis_i[g][a];
        assign good[g]  = good_i[g][a];
      end else begin : gen_absent
        assign value[g] = '0;
        assign good[g]  = 1'b0;
      end
    end

    // Median of three
    assign low01  = (value[0] < value[1]) ? value[0] : value[1];
    assign high01 = (value[0] < value[1]) ? value[1] : value[0];
    always_comb begin
      median = (high01 < value[2]) ? high01 : value[2];
      if (low01 > median) begin
        median = low01;
      end
    end

    // Pair or single
    always_comb begin
      pick_a = value[0];
      pick_b = value[1];
      unique case (good)
        3'b101:  pick_b = value[2];
        3'b110: begin
          pick_a = value[1];
          pick_b = value[2];
        end
        3'b010:  pick_a = value[1];
        3'b100:  pick_a = value[2];
        default: ;
      endcase
    end

    assign pair_sum = {pick_a[AxisW-1], pick_a} + {pick_b[AxisW-1], pick_b};
    assign mean = axis_t'(pair_sum >>> 1);

    always_comb begin
      unique case (good)
        3'b111: begin
          result_d.kind[a] = VOTE_MEDIAN;
          result_d.axis[a] = median;
        end
        3'b011, 3'b101, 3'b110: begin
          result_d.kind[a] = VOTE_MEAN;
          result_d.axis[a] = mean;
        end
        3'b001, 3'b010, 3'b100: begin
          result_d.kind[a] = VOTE_SINGLE;
          result_d.axis[a] = pick_a;
        end
        default: begin
          result_d.kind[a] = VOTE_NONE;
          result_d.axis[a] = '0;
        end
      endcase
    end
  end

  assign result_d.stamp = stamp_i;

  dor_tmr_reg #(
    .Width     ($bits(vote_result_t)),
    .ResetValue('0)
  ) u_result (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (start_i),
    .d_i       (result_d),
    .q_o       (result_q),
    .mismatch_o(result_mismatch)
  );

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (start_i),
    .q_o       (valid_q),
    .mismatch_o(valid_mismatch)
  );

  assign result_o = result_q;
  assign valid_o  = valid_q;

  `DOR_ASSERT(ValidFollowsStart_A, start_i |=> valid_q)
  `DOR_ASSERT(InvalidAxisIsZero_A,
              valid_q |-> (result_q.kind[0] != VOTE_NONE || result_q.axis[0] == '0))

endmodule
