// Compressed instruction expander
`include "dor_assert.svh"

module dor_rvc_expand (
  input  logic [dor_core_pipe_pkg::ParcelW-1:0] parcel_i,
  output logic [  dor_core_pipe_pkg::InsnW-1:0] insn_o,
  output logic                                  illegal_o
);

  import dor_core_pipe_pkg::*;

  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpBr = 7'b1100011;
  localparam logic [6:0] Funct7Alt = 7'b0100000;
  localparam logic [InsnW-1:0] InsnEbreak = 32'h0010_0073;
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  logic [15:0] c;
  logic [ 1:0] quadrant;
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [11:0] imm6;
  logic [11:0] addi4spn_imm;
  logic [11:0] word_offset;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [20:1] jump_offset;
  logic [12:1] branch_offset;
  logic [11:0] lwsp_offset;
  logic [11:0] swsp_offset;

  assign c             = parcel_i;
  assign quadrant      = c[1:0];
  assign funct3        = c[15:13];
  assign rd_full       = c[11:7];
  assign rs2_full      = c[6:2];
  assign rd_short      = {2'b01, c[4:2]};
  assign rs1_short     = {2'b01, c[9:7]};

  // Immediates
  assign imm6          = {{6{c[12]}}, c[12], c[6:2]};
  assign addi4spn_imm  = {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00};
  assign word_offset   = {5'b00000, c[5], c[12:10], c[6], 2'b00};
  assign addi16sp_imm  = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
  assign lui_imm       = {{14{c[12]}}, c[12], c[6:2]};
  assign jump_offset   = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3]};
  assign branch_offset = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3]};
  assign lwsp_offset   = {4'b0000, c[3:2], c[12], c[6:4], 2'b00};
  assign swsp_offset   = {4'b0000, c[8:7], c[12:9], 2'b00};

  always_comb begin
    insn_o    = '0;
    illegal_o = 1'b0;
    unique case (quadrant)
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            insn_o    = {addi4spn_imm, RegSp, 3'b000, rd_short, OpImm};
            illegal_o = (addi4spn_imm == '0);
          end
          3'b010:  insn_o = {word_offset, rs1_short, 3'b010, rd_short, OpLoad};
          3'b110: begin
            insn_o = {word_offset[11:5], rd_short, rs1_short, 3'b010, word_offset[4:0], OpStore};
          end
          default: illegal_o = 1'b1;
        endcase
      end

      2'b01: begin
        unique case (funct3)
          3'b000: insn_o = {imm6, rd_full, 3'b000, rd_full, OpImm};
          3'b001, 3'b101: begin
            insn_o = {
              jump_offset[20],
              jump_offset[10:1],
              jump_offset[11],
              jump_offset[19:12],
              (funct3 == 3'b001) ? RegRa : RegZero,
              OpJal
            };
          end
          3'b010: insn_o = {imm6, RegZero, 3'b000, rd_full, OpImm};
          3'b011: begin
            if (rd_full == RegSp) begin
              insn_o    = {addi16sp_imm, RegSp, 3'b000, RegSp, OpImm};
              illegal_o = (addi16sp_imm == '0);
            end else begin
              insn_o    = {lui_imm, rd_full, OpLui};
              illegal_o = (lui_imm == '0);
            end
          end
          3'b100: begin
            unique case (c[11:10])
              2'b00, 2'b01: begin
                insn_o = {
                  (c[10] ? Funct7Alt : 7'b0000000), rs2_full, rs1_short, 3'b101, rs1_short, OpImm
                };
                illegal_o = c[12];
              end
              2'b10: insn_o = {imm6, rs1_short, 3'b111, rs1_short, OpImm};
              default: begin
                illegal_o = c[12];
                unique case (c[6:5])
                  2'b00: insn_o = {Funct7Alt, rd_short, rs1_short, 3'b000, rs1_short, OpReg};
                  2'b01: insn_o = {7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OpReg};
                  2'b10: insn_o = {7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OpReg};
                  default: begin
                    insn_o = {7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OpReg};
                  end
                endcase
              end
            endcase
          end
          default: begin
            insn_o = {
              branch_offset[12],
              branch_offset[10:5],
              RegZero,
              rs1_short,
              2'b00,
              funct3[0],
              branch_offset[4:1],
              branch_offset[11],
              OpBr
            };
          end
        endcase
      end

      2'b10: begin
        unique case (funct3)
          3'b000: begin
            insn_o    = {7'b0000000, rs2_full, rd_full, 3'b001, rd_full, OpImm};
            illegal_o = c[12];
          end
          3'b010: begin
            insn_o    = {lwsp_offset, RegSp, 3'b010, rd_full, OpLoad};
            illegal_o = (rd_full == RegZero);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2_full == RegZero) begin
                insn_o    = {12'd0, rd_full, 3'b000, RegZero, OpJalr};
                illegal_o = (rd_full == RegZero);
              end else begin
                insn_o = {7'b0000000, rs2_full, RegZero, 3'b000, rd_full, OpReg};
              end
            end else if (rs2_full == RegZero) begin
              if (rd_full == RegZero) begin
                insn_o = InsnEbreak;
              end else begin
                insn_o = {12'd0, rd_full, 3'b000, RegRa, OpJalr};
              end
            end else begin
              insn_o = {7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OpReg};
            end
          end
          3'b110: begin
            insn_o = {swsp_offset[11:5], rs2_full, RegSp, 3'b010, swsp_offset[4:0], OpStore};
          end
          default: illegal_o = 1'b1;
        endcase
      end

      default: illegal_o = 1'b1;
    endcase
  end

  `DOR_ASSERT_INIT(ParcelWidth, ParcelW == 16)

endmodule
