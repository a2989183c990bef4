module fbd_scalar_cover
  import fbd_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    issue,
    input bundle_t bundle,
    input logic    error,
    input cause_e  cause,
    input logic    loop_zero
);

  // opcodes of every issued bundle
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup opcode_cg @(posedge clk iff (rst_n && issue));
    scalar_cp: coverpoint bundle.scalar.op {
      bins sop_add = {SOP_ADD};
      bins sop_sub = {SOP_SUB};
      bins sop_and = {SOP_AND};
      bins sop_or = {SOP_OR};
      bins sop_xor = {SOP_XOR};
      bins sop_sll = {SOP_SLL};
      bins sop_srl = {SOP_SRL};
      bins sop_sra = {SOP_SRA};
      bins sop_slt = {SOP_SLT};
      bins sop_sltu = {SOP_SLTU};
      bins sop_min = {SOP_MIN};
      bins sop_max = {SOP_MAX};
      bins sop_addi = {SOP_ADDI};
      bins sop_andi = {SOP_ANDI};
      bins sop_ori = {SOP_ORI};
      bins sop_xori = {SOP_XORI};
      bins sop_slli = {SOP_SLLI};
      bins sop_srli = {SOP_SRLI};
      bins sop_srai = {SOP_SRAI};
      bins sop_slti = {SOP_SLTI};
      bins sop_li = {SOP_LI};
      bins sop_lui = {SOP_LUI};
      bins sop_csrr = {SOP_CSRR};
      bins sop_csrw = {SOP_CSRW};
      bins sop_beq = {SOP_BEQ};
      bins sop_bne = {SOP_BNE};
      bins sop_blt = {SOP_BLT};
      bins sop_bge = {SOP_BGE};
      bins sop_bltu = {SOP_BLTU};
      bins sop_bgeu = {SOP_BGEU};
      bins sop_j = {SOP_J};
      bins sop_loop = {SOP_LOOP};
      bins sop_loopr = {SOP_LOOPR};
      bins sop_halt = {SOP_HALT};
      bins sop_wfl = {SOP_WFL};
      bins sop_wff = {SOP_WFF};
      bins sop_pop = {SOP_POP};
      bins sop_push = {SOP_PUSH};
      bins sop_adv = {SOP_ADV};
      bins sop_lw = {SOP_LW};
      bins sop_sw = {SOP_SW};
      bins sop_vld = {SOP_VLD};
      bins sop_vst = {SOP_VST};
      bins sop_lws = {SOP_LWS};
      bins sop_sws = {SOP_SWS};
      bins sop_tas = {SOP_TAS};
      bins sop_faa = {SOP_FAA};
    }
    vector_cp: coverpoint bundle.vector.op {
      bins vop_doth = {VOP_DOTH};
      bins vop_dotv = {VOP_DOTV};
      bins vop_dotr = {VOP_DOTR};
      bins vop_vadd = {VOP_VADD};
      bins vop_vsub = {VOP_VSUB};
      bins vop_vmin = {VOP_VMIN};
      bins vop_vmax = {VOP_VMAX};
      bins vop_vand = {VOP_VAND};
      bins vop_vor = {VOP_VOR};
      bins vop_vxor = {VOP_VXOR};
      bins vop_vshl = {VOP_VSHL};
      bins vop_vsra = {VOP_VSRA};
      bins vop_vsrl = {VOP_VSRL};
      bins vop_vsel = {VOP_VSEL};
      bins vop_vmov = {VOP_VMOV};
      bins vop_vbcast = {VOP_VBCAST};
      bins vop_vbcasti = {VOP_VBCASTI};
      bins vop_vslide = {VOP_VSLIDE};
      bins vop_vadds = {VOP_VADDS};
      bins vop_vsubs = {VOP_VSUBS};
    }
    pixel_cp: coverpoint bundle.pixel.op {
      bins pop_gamma = {POP_GAMMA};
      bins pop_down = {POP_DOWN};
      bins pop_up = {POP_UP};
      bins pop_packlo = {POP_PACKLO};
      bins pop_packhi = {POP_PACKHI};
      bins pop_unpacky = {POP_UNPACKY};
      bins pop_unpackc = {POP_UNPACKC};
    }
  endgroup

  covergroup error_cg @(posedge clk iff (rst_n && error));
    cause_cp: coverpoint cause {
      bins cause_illegal = {CAUSE_ILLEGAL};
      bins cause_loop_overflow = {CAUSE_LOOP_OVERFLOW};
      bins cause_loop_nest = {CAUSE_LOOP_NEST};
      bins cause_misaligned = {CAUSE_MISALIGNED};
      bins cause_addr_range = {CAUSE_ADDR_RANGE};
      bins cause_addr_region = {CAUSE_ADDR_REGION};
      bins cause_adv_interval = {CAUSE_ADV_INTERVAL};
      bins cause_write_conflict = {CAUSE_WRITE_CONFLICT};
      bins cause_fetch_range = {CAUSE_FETCH_RANGE};
      bins cause_bound = {CAUSE_BOUND};
    }
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */

  opcode_cg opcode = new();
  error_cg  error_cause = new();

  cover_loop_count_zero :
  cover property (@(posedge clk) disable iff (!rst_n) loop_zero);

endmodule

bind fbd_scalar fbd_scalar_cover u_scalar_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .issue (scalar_trace_issue),
    .bundle(bundle_e),
    .error (scalar_trace_error),
    .cause (scalar_trace_cause),
    .loop_zero(issue_e && scalar_decode_e.loop && loop_count_zero_e)
);
