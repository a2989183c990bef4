module fbd_decode
  import fbd_pkg::*;
  import fbd_scalar_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT
) (
    input  bundle_t        bundle_e,
    output scalar_decode_t scalar_decode_e,
    output vector_decode_t vector_decode_e,
    output pixel_decode_t  pixel_decode_e
);

  localparam int unsigned HALO = (WIN_ROWS - 1) / 2;

  scalar_instr_t scalar_e;
  vector_instr_t vector_e;
  dot_fields_t   dot_e;

  assign scalar_e = bundle_e.scalar;
  assign vector_e = bundle_e.vector;
  assign dot_e    = dot_fields_t'(vector_e.fields);

  logic unused_fields_e;

  assign unused_fields_e = ^{scalar_e.ra, scalar_e.rb, scalar_e.target, scalar_e.imm[15:2],
      vector_e.vd, vector_e.va, vector_e.vb, vector_e.vc, dot_e.set, dot_e.acc, dot_e.acc_write,
      dot_e.reserved};

  // scalar slot
  logic scalar_rd_used;
  logic amode_checked;

  always_comb begin
    scalar_decode_e = '0;
    scalar_decode_e.alu_function = ALU_ADD;
    scalar_decode_e.alu_operand = OPERAND_RB;
    scalar_decode_e.branch_condition = BRANCH_ALWAYS;
    scalar_decode_e.mem_op = MEM_READ;
    scalar_rd_used = 1'b0;
    amode_checked = 1'b0;

    unique case (scalar_e.op)
      SOP_NOP:  ;
      SOP_ADD, SOP_SUB, SOP_AND, SOP_OR, SOP_XOR, SOP_SLL, SOP_SRL, SOP_SRA, SOP_SLT, SOP_SLTU,
      SOP_MIN, SOP_MAX: begin
        scalar_decode_e.alu = 1'b1;
        scalar_rd_used = 1'b1;
        unique case (scalar_e.op)
          SOP_SUB:  scalar_decode_e.alu_function = ALU_SUB;
          SOP_AND:  scalar_decode_e.alu_function = ALU_AND;
          SOP_OR:   scalar_decode_e.alu_function = ALU_OR;
          SOP_XOR:  scalar_decode_e.alu_function = ALU_XOR;
          SOP_SLL:  scalar_decode_e.alu_function = ALU_SLL;
          SOP_SRL:  scalar_decode_e.alu_function = ALU_SRL;
          SOP_SRA:  scalar_decode_e.alu_function = ALU_SRA;
          SOP_SLT:  scalar_decode_e.alu_function = ALU_SLT;
          SOP_SLTU: scalar_decode_e.alu_function = ALU_SLTU;
          SOP_MIN:  scalar_decode_e.alu_function = ALU_MIN;
          SOP_MAX:  scalar_decode_e.alu_function = ALU_MAX;
          default:  scalar_decode_e.alu_function = ALU_ADD;
        endcase
      end
      SOP_ADDI, SOP_ANDI, SOP_ORI, SOP_XORI, SOP_SLLI, SOP_SRLI, SOP_SRAI, SOP_SLTI, SOP_LI,
      SOP_LUI: begin
        scalar_decode_e.alu = 1'b1;
        scalar_rd_used = 1'b1;
        scalar_decode_e.alu_operand = OPERAND_ZEXT;
        unique case (scalar_e.op)
          SOP_ADDI: begin
            scalar_decode_e.alu_function = ALU_ADD;
            scalar_decode_e.alu_operand  = OPERAND_SEXT;
          end
          SOP_ANDI: scalar_decode_e.alu_function = ALU_AND;
          SOP_ORI:  scalar_decode_e.alu_function = ALU_OR;
          SOP_XORI: scalar_decode_e.alu_function = ALU_XOR;
          SOP_SLLI: scalar_decode_e.alu_function = ALU_SLL;
          SOP_SRLI: scalar_decode_e.alu_function = ALU_SRL;
          SOP_SRAI: scalar_decode_e.alu_function = ALU_SRA;
          SOP_SLTI: begin
            scalar_decode_e.alu_function = ALU_SLT;
            scalar_decode_e.alu_operand  = OPERAND_SEXT;
          end
          SOP_LI: begin
            scalar_decode_e.alu_function = ALU_PASS;
            scalar_decode_e.alu_operand  = OPERAND_SEXT;
          end
          default: begin
            scalar_decode_e.alu_function = ALU_PASS;
            scalar_decode_e.alu_operand  = OPERAND_UPPER;
          end
        endcase
      end
      SOP_CSRR: begin
        scalar_decode_e.csrr = 1'b1;
        scalar_rd_used = 1'b1;
      end
      SOP_CSRW: scalar_decode_e.csrw = 1'b1;
      SOP_BEQ, SOP_BNE, SOP_BLT, SOP_BGE, SOP_BLTU, SOP_BGEU, SOP_J: begin
        scalar_decode_e.branch = 1'b1;
        unique case (scalar_e.op)
          SOP_BEQ:  scalar_decode_e.branch_condition = BRANCH_EQ;
          SOP_BNE:  scalar_decode_e.branch_condition = BRANCH_NE;
          SOP_BLT:  scalar_decode_e.branch_condition = BRANCH_LT;
          SOP_BGE:  scalar_decode_e.branch_condition = BRANCH_GE;
          SOP_BLTU: scalar_decode_e.branch_condition = BRANCH_LTU;
          SOP_BGEU: scalar_decode_e.branch_condition = BRANCH_GEU;
          default:  scalar_decode_e.branch_condition = BRANCH_ALWAYS;
        endcase
      end
      SOP_LOOP: scalar_decode_e.loop = 1'b1;
      SOP_LOOPR: begin
        scalar_decode_e.loop = 1'b1;
        scalar_decode_e.loop_register = 1'b1;
      end
      SOP_HALT: scalar_decode_e.halt = 1'b1;
      SOP_WFL:  scalar_decode_e.wfl = 1'b1;
      SOP_WFF:  scalar_decode_e.wff = 1'b1;
      SOP_POP:  scalar_decode_e.pop = 1'b1;
      SOP_PUSH: scalar_decode_e.push = 1'b1;
      SOP_ADV: begin
        scalar_decode_e.adv = 1'b1;
        scalar_decode_e.illegal = adv_mode_e'(scalar_e.imm[1:0]) == ADV_RSVD;
      end
      SOP_LW, SOP_SW, SOP_VLD, SOP_VST, SOP_LWS, SOP_SWS: begin
        scalar_decode_e.mem = 1'b1;
        amode_checked = 1'b1;
        scalar_decode_e.mem_offset = scalar_e.amode == AMODE_OFFSET;
        scalar_decode_e.mem_update = scalar_e.amode == AMODE_POSTINC || scalar_e.amode == AMODE_MODULO;
        scalar_decode_e.mem_modulo = scalar_e.amode == AMODE_MODULO;
        unique case (scalar_e.op)
          SOP_LW: begin
            scalar_decode_e.mem_load = 1'b1;
            scalar_decode_e.mem_latency = PORT_COUNT_BITS'(L_LD);
            scalar_rd_used = 1'b1;
          end
          SOP_SW: begin
            scalar_decode_e.mem_op = MEM_WRITE;
            scalar_decode_e.mem_latency = PORT_COUNT_BITS'(L_ST);
          end
          SOP_VLD: begin
            scalar_decode_e.mem_load = 1'b1;
            scalar_decode_e.mem_vector = 1'b1;
            scalar_decode_e.mem_latency = PORT_COUNT_BITS'(L_LD);
          end
          SOP_VST: begin
            scalar_decode_e.mem_op = MEM_WRITE;
            scalar_decode_e.mem_vector = 1'b1;
            scalar_decode_e.mem_latency = PORT_COUNT_BITS'(L_ST);
          end
          SOP_LWS: begin
            scalar_decode_e.mem_load = 1'b1;
            scalar_decode_e.mem_sync = 1'b1;
            scalar_decode_e.mem_latency = PORT_COUNT_BITS'(L_LDS);
            scalar_rd_used = 1'b1;
          end
          default: begin
            scalar_decode_e.mem_op = MEM_WRITE;
            scalar_decode_e.mem_sync = 1'b1;
            scalar_decode_e.mem_latency = PORT_COUNT_BITS'(L_STS);
          end
        endcase
      end
      // atomics always use offset addressing
      SOP_TAS, SOP_FAA: begin
        scalar_decode_e.mem = 1'b1;
        scalar_decode_e.mem_op = scalar_e.op == SOP_TAS ? MEM_TAS : MEM_FAA;
        scalar_decode_e.mem_sync = 1'b1;
        scalar_decode_e.mem_load = 1'b1;
        scalar_decode_e.mem_offset = 1'b1;
        scalar_decode_e.mem_latency = PORT_COUNT_BITS'(L_AT);
        scalar_rd_used = 1'b1;
      end
      default:  scalar_decode_e.illegal = 1'b1;
    endcase

    if (scalar_rd_used && scalar_e.rd[4]) scalar_decode_e.illegal = 1'b1;
    if (amode_checked && scalar_e.amode == AMODE_RSVD) scalar_decode_e.illegal = 1'b1;
  end

  // vector slot window reach
  logic       dot_window_e;
  logic       dot_three_e;
  logic [4:0] column_reach_e;
  logic [4:0] row_reach_e;
  logic [2:0] term_reach_e;

  assign dot_window_e = vector_e.op == VOP_DOTH || vector_e.op == VOP_DOTV;
  assign dot_three_e = !dot_e.terms5;
  assign term_reach_e = dot_three_e ? 3'd1 : 3'd2;
  assign column_reach_e = dot_e.column[3] ? 5'(-$signed(dot_e.column)) : 5'(dot_e.column);
  assign row_reach_e = dot_e.row[3] ? 5'(-$signed(dot_e.row)) : 5'(dot_e.row);

  logic dot_out_of_window_e;

  always_comb begin
    dot_out_of_window_e = 1'b0;
    if (vector_e.op == VOP_DOTH) begin
      dot_out_of_window_e = 32'(dot_e.row) >= WIN_ROWS || 32'(column_reach_e) + 32'(term_reach_e) > HALO;
    end else if (vector_e.op == VOP_DOTV) begin
      dot_out_of_window_e = 32'(column_reach_e) > HALO || 32'(row_reach_e) + 32'(term_reach_e) > HALO;
    end
  end

  // vector slot
  always_comb begin
    vector_decode_e = '0;
    unique case (vector_e.op)
      VOP_NOP: ;
      VOP_DOTH, VOP_DOTV, VOP_DOTR: begin
        vector_decode_e.active = 1'b1;
        vector_decode_e.write = dot_e.write_back;
        vector_decode_e.write_late = 1'b1;
        vector_decode_e.illegal = dot_e.base == DOT_BASE_RSVD
            || (vector_e.op == VOP_DOTR && dot_e.terms5) || (dot_window_e && dot_out_of_window_e);
      end
      VOP_VADD, VOP_VSUB, VOP_VMIN, VOP_VMAX, VOP_VAND, VOP_VOR, VOP_VXOR, VOP_VSHL, VOP_VSRA,
      VOP_VSRL, VOP_VSEL, VOP_VMOV, VOP_VBCAST, VOP_VBCASTI, VOP_VADDS, VOP_VSUBS: begin
        vector_decode_e.active = 1'b1;
        vector_decode_e.write  = 1'b1;
      end
      VOP_VSLIDE: begin
        vector_decode_e.active  = 1'b1;
        vector_decode_e.write   = 1'b1;
        vector_decode_e.illegal = 32'(vector_e.fields[5:0]) > LANES;
      end
      default: vector_decode_e.illegal = 1'b1;
    endcase
  end

  // pixel slot, reserved fields are ignored
  always_comb begin
    pixel_decode_e = '0;
    unique case (bundle_e.pixel.op)
      POP_NOP: ;
      POP_GAMMA: begin
        pixel_decode_e.active = 1'b1;
        pixel_decode_e.gamma  = 1'b1;
      end
      POP_DOWN, POP_UP: begin
        pixel_decode_e.active = 1'b1;
        pixel_decode_e.chroma = 1'b1;
      end
      POP_PACKLO, POP_PACKHI, POP_UNPACKY, POP_UNPACKC: pixel_decode_e.active = 1'b1;
      default: pixel_decode_e.illegal = 1'b1;
    endcase
  end

endmodule
