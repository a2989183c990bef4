module fbd_scalar
  import fbd_pkg::*;
  import fbd_scalar_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input  logic                   host_scalar_run,
    input  logic                   host_scalar_halt,
    input  logic   [  PC_BITS-1:0] host_scalar_start_pc,
    input  logic   [SREG_BITS-1:0] host_scalar_mod_base,
    input  logic   [SREG_BITS-1:0] host_scalar_mod_size,
    output logic   [         11:0] scalar_host_csr_raddr,
    input  logic   [SREG_BITS-1:0] host_scalar_csr_rdata,
    output logic                   scalar_host_csr_write,
    output logic   [         11:0] scalar_host_csr_waddr,
    output logic   [SREG_BITS-1:0] scalar_host_csr_wdata,
    output logic                   scalar_host_running,
    output logic                   scalar_host_halted,
    output logic                   scalar_host_waiting,
    output logic   [  PC_BITS-1:0] scalar_host_pc,
    output logic                   scalar_host_error,
    output cause_e                 scalar_host_cause,
    output logic   [  PC_BITS-1:0] scalar_host_error_pc,
    output logic                   scalar_host_halt_event,
    output logic                   scalar_host_line_start,
    output logic                   scalar_host_line_stop,

    output logic                          scalar_fetch_start,
    output logic    [        PC_BITS-1:0] scalar_fetch_start_pc,
    output logic                          scalar_fetch_stop,
    output logic                          scalar_fetch_stall,
    output logic                          scalar_fetch_redirect_e,
    output logic    [        PC_BITS-1:0] scalar_fetch_target_e,
    output logic                          scalar_fetch_loop_push_e,
    output logic    [        PC_BITS-1:0] scalar_fetch_loop_end_e,
    output logic    [LOOP_COUNT_BITS-1:0] scalar_fetch_loop_count_e,
    input  logic                          fetch_scalar_loop_fault_e,
    input  cause_e                        fetch_scalar_loop_cause_e,
    input  logic                          fetch_scalar_valid_e,
    input  bundle_t                       fetch_scalar_bundle_e,
    input  logic    [        PC_BITS-1:0] fetch_scalar_pc_e,
    input  logic                          fetch_scalar_range_fault_e,

    output logic scalar_core_stall,

    output logic                                scalar_vector_issue_e,
    output vector_instr_t                       scalar_vector_instr_e,
    output logic          [      LANE_BITS-1:0] scalar_vector_bcast_e,
    output logic          [VREG_INDEX_BITS-1:0] scalar_vector_lsu_raddr_e,
    input  logic          [LANES*LANE_BITS-1:0] vector_lsu_rdata_e,
    output logic                                scalar_vector_lsu_write,
    output logic          [VREG_INDEX_BITS-1:0] scalar_vector_lsu_waddr,
    output logic          [LANES*LANE_BITS-1:0] scalar_vector_lsu_wdata,

    input  logic         pixel_scalar_busy,
    output logic         scalar_pixel_issue_e,
    output pixel_instr_t scalar_pixel_instr_e,
    output logic         scalar_pixel_pop_frame_start_e,

    input  logic                       stream_in_scalar_pop_ready,
    input  logic [LANES*LANE_BITS-1:0] stream_in_scalar_pop_data,
    input  logic                       stream_in_scalar_pop_frame_start,
    output logic                       scalar_stream_in_pop_e,
    input  logic                       stream_in_scalar_wfl_ready,
    input  logic                       stream_in_scalar_wff_ready,
    output logic                       scalar_stream_in_wff_wait,
    input  logic                       stream_out_scalar_push_ready,
    output logic                       scalar_stream_out_push_e,
    output logic [                1:0] scalar_stream_out_flags_e,

    input  logic      window_scalar_adv_ready,
    output logic      scalar_window_adv_e,
    output adv_mode_e scalar_window_adv_mode_e,

    output logic     scalar_dmem_req_valid,
    output mem_req_t scalar_dmem_req,
    input  logic     dmem_scalar_req_ready,
    input  logic     dmem_scalar_rsp_valid,
    input  mem_rsp_t dmem_scalar_rsp,

    output logic                         scalar_trace_issue,
    output logic   [        PC_BITS-1:0] scalar_trace_pc,
    output stall_e                       scalar_trace_stall,
    output logic                         scalar_trace_srf_write_a,
    output logic   [SREG_INDEX_BITS-1:0] scalar_trace_srf_index_a,
    output logic   [      SREG_BITS-1:0] scalar_trace_srf_data_a,
    output logic                         scalar_trace_srf_write_b,
    output logic   [SREG_INDEX_BITS-1:0] scalar_trace_srf_index_b,
    output logic   [      SREG_BITS-1:0] scalar_trace_srf_data_b,
    output logic                         scalar_trace_vrf_write_l,
    output logic   [VREG_INDEX_BITS-1:0] scalar_trace_vrf_index_l,
    output logic   [LANES*LANE_BITS-1:0] scalar_trace_vrf_data_l,
    output logic                         scalar_trace_error,
    output cause_e                       scalar_trace_cause
);

  // decode, an out-of-range bundle is not decoded
  //
  // The range fault clears the decoded bundle rather than the fetched one, and register reads and
  // immediates take the fetched bundle, to keep the fault off the write-back path. A cleared bundle
  // has no effect, so nothing read from the fetched one is kept.
  bundle_t        bundle_e;
  scalar_decode_t fetched_scalar_decode_e;
  vector_decode_t fetched_vector_decode_e;
  pixel_decode_t  fetched_pixel_decode_e;
  scalar_decode_t scalar_decode_e;
  vector_decode_t vector_decode_e;
  pixel_decode_t  pixel_decode_e;

  fbd_decode #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS)
  ) u_decode (
      .bundle_e       (fetch_scalar_bundle_e),
      .scalar_decode_e(fetched_scalar_decode_e),
      .vector_decode_e(fetched_vector_decode_e),
      .pixel_decode_e (fetched_pixel_decode_e)
  );

  assign bundle_e = fetch_scalar_range_fault_e ? '0 : fetch_scalar_bundle_e;
  assign scalar_decode_e = fetch_scalar_range_fault_e ? '0 : fetched_scalar_decode_e;
  assign vector_decode_e = fetch_scalar_range_fault_e ? '0 : fetched_vector_decode_e;
  assign pixel_decode_e = fetch_scalar_range_fault_e ? '0 : fetched_pixel_decode_e;

  // scalar registers
  logic                       srf_write_a;
  logic [SREG_INDEX_BITS-1:0] srf_index_a;
  logic [      SREG_BITS-1:0] srf_data_a;
  logic                       srf_write_b;
  logic [SREG_INDEX_BITS-1:0] srf_index_b;
  logic [      SREG_BITS-1:0] srf_data_b;
  logic [      SREG_BITS-1:0] ra_value_e;
  logic [      SREG_BITS-1:0] rb_value_e;
  logic [      LANE_BITS-1:0] bcast_value_e;

  fbd_scalar_regfile u_regfile (
      .clk          (clk),
      .test_mode    (test_mode),
      .write_a      (srf_write_a),
      .write_index_a(srf_index_a),
      .write_data_a (srf_data_a),
      .write_b      (srf_write_b),
      .write_index_b(srf_index_b),
      .write_data_b (srf_data_b),
      .read_index_a (fetch_scalar_bundle_e.scalar.ra),
      .read_index_b (fetch_scalar_bundle_e.scalar.rb),
      .read_index_c (fetch_scalar_bundle_e.vector.fields[SREG_INDEX_BITS-1:0]),
      .read_data_a  (ra_value_e),
      .read_data_b  (rb_value_e),
      .read_low_c   (bcast_value_e)
  );

  // alu and branch
  //
  // The alu takes its controls from the fetched decode, like the register reads, to keep the range
  // fault off the write-back path. Its result and the branch compare are only used by effects that
  // the cleared decode turns off.
  logic [SREG_BITS-1:0] alu_result_e;
  logic                 branch_taken_e;

  fbd_scalar_alu u_alu (
      .operation_e     (fetched_scalar_decode_e.alu_function),
      .operand_select_e(fetched_scalar_decode_e.alu_operand),
      .condition_e     (fetched_scalar_decode_e.branch_condition),
      .ra_value_e      (ra_value_e),
      .rb_value_e      (rb_value_e),
      .imm_e           (fetch_scalar_bundle_e.scalar.imm),
      .alu_result_e    (alu_result_e),
      .branch_taken_e  (branch_taken_e)
  );

  // stall and issue
  logic running;
  logic eligible_e;
  logic port_busy;
  logic port_stall_e;
  logic stream_stall_e;
  logic port_advance;
  logic port_bound;
  logic issue_e;

  assign eligible_e = fetch_scalar_valid_e && running && !host_scalar_halt;
  assign port_stall_e = eligible_e && scalar_decode_e.mem && port_busy;
  assign stream_stall_e = eligible_e
      && ((scalar_decode_e.pop && !stream_in_scalar_pop_ready)
      || (scalar_decode_e.push && !stream_out_scalar_push_ready)
      || (scalar_decode_e.wfl && !stream_in_scalar_wfl_ready)
      || (scalar_decode_e.wff && !stream_in_scalar_wff_ready));
  assign port_advance = !stream_stall_e;

  // the bundle in e does not issue in the cycle a bound violation is raised
  assign issue_e = eligible_e && !port_stall_e && !stream_stall_e && !port_bound;

  assign scalar_core_stall = port_stall_e || stream_stall_e;
  assign scalar_fetch_stall = scalar_core_stall;

  // load-store port
  logic                       access_issue_e;
  logic                       misaligned_e;
  logic                       range_fault_e;
  logic                       region_fault_e;
  logic [      SREG_BITS-1:0] update_value_e;
  logic [PORT_COUNT_BITS-1:0] port_count;
  logic [        PC_BITS-1:0] port_pc;
  logic                       load_pending;
  logic                       load_vector;
  logic [VREG_INDEX_BITS-1:0] load_index;
  logic                       load_write_l;
  logic [VREG_INDEX_BITS-1:0] load_index_l;
  logic [LANES*LANE_BITS-1:0] load_data_l;

  fbd_lsu #(
      .LANES(LANES)
  ) u_lsu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scalar_decode_e      (scalar_decode_e),
      .ra_value_e           (ra_value_e),
      .rb_value_e           (rb_value_e),
      .imm_e                (fetch_scalar_bundle_e.scalar.imm),
      .rd_e                 (bundle_e.scalar.rd),
      .vector_data_e        (vector_lsu_rdata_e),
      .pc_e                 (fetch_scalar_pc_e),
      .mod_base             (host_scalar_mod_base),
      .mod_size             (host_scalar_mod_size),
      .access_issue_e       (access_issue_e),
      .port_advance         (port_advance),
      .misaligned_e         (misaligned_e),
      .range_fault_e        (range_fault_e),
      .region_fault_e       (region_fault_e),
      .update_value_e       (update_value_e),
      .port_busy            (port_busy),
      .port_count           (port_count),
      .port_bound           (port_bound),
      .port_pc              (port_pc),
      .load_pending         (load_pending),
      .load_vector          (load_vector),
      .load_index           (load_index),
      .srf_write_b          (srf_write_b),
      .srf_index_b          (srf_index_b),
      .srf_data_b           (srf_data_b),
      .vrf_write_l          (load_write_l),
      .vrf_index_l          (load_index_l),
      .vrf_data_l           (load_data_l),
      .scalar_dmem_req_valid(scalar_dmem_req_valid),
      .scalar_dmem_req      (scalar_dmem_req),
      .dmem_scalar_req_ready(dmem_scalar_req_ready),
      .dmem_scalar_rsp_valid(dmem_scalar_rsp_valid),
      .dmem_scalar_rsp      (dmem_scalar_rsp)
  );

  // write-port scoreboard
  logic scalar_writes_a_e;
  logic [SREG_INDEX_BITS-1:0] scalar_index_a_e;
  logic scalar_conflict_e;
  logic vector_conflict_e;
  logic vector_go_e;
  logic pixel_conflict_e;
  logic pixel_go_e;

  assign scalar_writes_a_e = scalar_decode_e.alu || scalar_decode_e.csrr
      || (scalar_decode_e.mem && scalar_decode_e.mem_update);
  assign scalar_index_a_e = scalar_decode_e.mem ? bundle_e.scalar.ra : bundle_e.scalar.rd[SREG_INDEX_BITS-1:0];

  fbd_write_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .core_advance       (!scalar_core_stall),
      .vector_write_e     (vector_decode_e.write),
      .vector_write_late_e(vector_decode_e.write_late),
      .vector_index_e     (bundle_e.vector.vd),
      .vector_insert_e    (vector_go_e && vector_decode_e.write),
      .pixel_write_e      (pixel_decode_e.active),
      .pixel_gamma_e      (pixel_decode_e.gamma),
      .pixel_chroma_e     (pixel_decode_e.chroma),
      .pixel_index_e      (bundle_e.pixel.vd),
      .pixel_insert_e     (pixel_go_e),
      .pop_write_e        (scalar_decode_e.pop),
      .pop_index_e        (bundle_e.scalar.rd),
      .srf_write_a_e      (scalar_writes_a_e),
      .srf_index_a_e      (scalar_index_a_e),
      .load_pending       (load_pending),
      .load_vector        (load_vector),
      .load_index         (load_index),
      .port_count         (port_count),
      .scalar_conflict_e  (scalar_conflict_e),
      .vector_conflict_e  (vector_conflict_e),
      .pixel_conflict_e   (pixel_conflict_e)
  );

  // errors of the issuing bundle, in cause order
  logic   pixel_illegal_e;
  logic   illegal_e;
  logic   loop_push_e;
  logic   loop_fault_e;
  logic   access_checked_e;
  logic   access_misaligned_e;
  logic   access_range_e;
  logic   access_region_e;
  logic   adv_fault_e;
  logic   scalar_fault_e;
  logic   vector_fault_e;
  logic   pixel_fault_e;
  logic   conflict_e;
  logic   bundle_error_e;
  cause_e bundle_cause_e;

  // a gamma keeps the slot for the next bundle that issues
  assign pixel_illegal_e = pixel_decode_e.illegal || (pixel_decode_e.active && pixel_scalar_busy);
  assign illegal_e = scalar_decode_e.illegal || vector_decode_e.illegal || pixel_illegal_e;
  assign loop_fault_e = loop_push_e && fetch_scalar_loop_fault_e;
  assign access_checked_e = scalar_decode_e.mem && !scalar_decode_e.illegal;
  assign access_misaligned_e = access_checked_e && misaligned_e;
  assign access_range_e = access_checked_e && range_fault_e;
  assign access_region_e = access_checked_e && region_fault_e;
  assign adv_fault_e = scalar_decode_e.adv && !scalar_decode_e.illegal && !window_scalar_adv_ready;

  // a faulting loop push is dropped by fetch itself, so the loop fault is left out here
  assign scalar_fault_e = scalar_decode_e.illegal || access_misaligned_e || access_range_e
      || access_region_e || adv_fault_e || scalar_conflict_e;
  assign vector_fault_e = vector_decode_e.illegal || vector_conflict_e;
  assign pixel_fault_e = pixel_illegal_e || pixel_conflict_e;
  assign conflict_e = scalar_conflict_e || vector_conflict_e || pixel_conflict_e;

  always_comb begin
    bundle_error_e = 1'b1;
    if (illegal_e) bundle_cause_e = CAUSE_ILLEGAL;
    else if (loop_fault_e) bundle_cause_e = fetch_scalar_loop_cause_e;
    else if (access_misaligned_e) bundle_cause_e = CAUSE_MISALIGNED;
    else if (access_range_e) bundle_cause_e = CAUSE_ADDR_RANGE;
    else if (access_region_e) bundle_cause_e = CAUSE_ADDR_REGION;
    else if (adv_fault_e) bundle_cause_e = CAUSE_ADV_INTERVAL;
    else if (conflict_e) bundle_cause_e = CAUSE_WRITE_CONFLICT;
    else if (fetch_scalar_range_fault_e) bundle_cause_e = CAUSE_FETCH_RANGE;
    else begin
      bundle_cause_e = CAUSE_NONE;
      bundle_error_e = 1'b0;
    end
  end

  logic                 error_raise;
  cause_e               error_cause;
  logic   [PC_BITS-1:0] error_pc;
  logic                 error_first;

  assign error_raise = (issue_e && bundle_error_e) || port_bound;
  assign error_cause = port_bound ? CAUSE_BOUND : bundle_cause_e;
  assign error_pc = port_bound ? port_pc : fetch_scalar_pc_e;

  // slot effects
  logic scalar_go_e;
  logic loop_count_zero_e;

  assign scalar_go_e = issue_e && !scalar_fault_e;
  assign vector_go_e = issue_e && vector_decode_e.active && !vector_fault_e;
  assign pixel_go_e = issue_e && pixel_decode_e.active && !pixel_fault_e;
  assign access_issue_e = scalar_go_e && scalar_decode_e.mem;

  // port a
  assign srf_write_a = scalar_go_e && scalar_writes_a_e;
  assign srf_index_a = scalar_index_a_e;
  always_comb begin
    if (scalar_decode_e.mem) srf_data_a = update_value_e;
    else if (scalar_decode_e.csrr) srf_data_a = host_scalar_csr_rdata;
    else srf_data_a = alu_result_e;
  end

  // port l
  //
  // pop_go_e spells out scalar_go_e for a pop, which keeps the other stream stalls, the port
  // stall and the address checks off the port L write. It is the same condition, because the
  // decode sets only one of pop, push, wfl, wff, adv and mem, and a pop is never illegal.
  logic pop_go_e;

  assign pop_go_e = eligible_e && scalar_decode_e.pop && stream_in_scalar_pop_ready && !port_bound
      && !scalar_decode_e.illegal && !scalar_conflict_e;
  assign scalar_vector_lsu_write = pop_go_e || load_write_l;
  assign scalar_vector_lsu_waddr = pop_go_e ? bundle_e.scalar.rd : load_index_l;
  assign scalar_vector_lsu_wdata = pop_go_e ? stream_in_scalar_pop_data : load_data_l;

  // vector slot
  assign scalar_vector_issue_e = vector_go_e;
  assign scalar_vector_instr_e = bundle_e.vector;
  assign scalar_vector_bcast_e = bcast_value_e;
  assign scalar_vector_lsu_raddr_e = bundle_e.scalar.rd;

  // pixel slot
  assign scalar_pixel_issue_e = pixel_go_e;
  assign scalar_pixel_instr_e = bundle_e.pixel;
  assign scalar_pixel_pop_frame_start_e = pop_go_e && stream_in_scalar_pop_frame_start;

  // streams and window
  assign scalar_stream_in_pop_e = pop_go_e;
  assign scalar_stream_out_push_e = scalar_go_e && scalar_decode_e.push;
  assign scalar_stream_out_flags_e = bundle_e.scalar.imm[1:0];
  assign scalar_window_adv_e = scalar_go_e && scalar_decode_e.adv;
  assign scalar_window_adv_mode_e = adv_mode_e'(bundle_e.scalar.imm[1:0]);
  assign scalar_stream_in_wff_wait = eligible_e && scalar_decode_e.wff
      && !stream_in_scalar_wff_ready;
  assign scalar_host_waiting = eligible_e
      && ((scalar_decode_e.wfl && !stream_in_scalar_wfl_ready)
      || (scalar_decode_e.wff && !stream_in_scalar_wff_ready));

  // control registers
  //
  // The csrw write is qualified by eligible_e and the bound alone, and the redirect below by
  // issue_e, to keep the address checks and the stalls off these paths. This is exact, because
  // csrw, branches and loops never raise a scalar fault, and a csrw never stalls, since the
  // decode sets no memory or stream operation beside it.
  assign scalar_host_csr_raddr = {bundle_e.scalar.imm[9:0], 2'b00};
  assign scalar_host_csr_write = eligible_e && !port_bound && scalar_decode_e.csrw;
  assign scalar_host_csr_waddr = {bundle_e.scalar.imm[9:0], 2'b00};

  // The write data is zero unless a csrw is in E. The host's register multiplexers are a large
  // load, and gating them off the read keeps that load off every other use of ra.
  assign scalar_host_csr_wdata = fetched_scalar_decode_e.csrw ? ra_value_e : '0;

  // branches and loops
  logic [LOOP_COUNT_BITS-1:0] loop_count_e;

  assign loop_count_e = scalar_decode_e.loop_register ? ra_value_e[LOOP_COUNT_BITS-1:0] :
      bundle_e.scalar.imm;
  assign loop_count_zero_e = loop_count_e == '0;
  assign loop_push_e = issue_e && scalar_decode_e.loop && !loop_count_zero_e;

  assign scalar_fetch_loop_push_e = loop_push_e;
  assign scalar_fetch_loop_end_e = bundle_e.scalar.target;
  assign scalar_fetch_loop_count_e = loop_count_e;
  assign scalar_fetch_redirect_e = issue_e
      && ((scalar_decode_e.branch && branch_taken_e) || (scalar_decode_e.loop && loop_count_zero_e));
  assign scalar_fetch_target_e = scalar_decode_e.loop ? bundle_e.scalar.target + PC_BITS'(1) :
      bundle_e.scalar.target;

  // run and halt
  logic halt_issue_e;

  assign halt_issue_e = scalar_decode_e.halt || bundle_error_e;

  fbd_sequencer u_sequencer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_scalar_run       (host_scalar_run),
      .host_scalar_halt      (host_scalar_halt),
      .host_scalar_start_pc  (host_scalar_start_pc),
      .issue_e               (issue_e),
      .pc_e                  (fetch_scalar_pc_e),
      .halt_issue_e          (halt_issue_e),
      .error_raise           (error_raise),
      .error_cause           (error_cause),
      .error_pc              (error_pc),
      .port_idle             (!port_busy),
      .running               (running),
      .error_first           (error_first),
      .scalar_fetch_start    (scalar_fetch_start),
      .scalar_fetch_start_pc (scalar_fetch_start_pc),
      .scalar_fetch_stop     (scalar_fetch_stop),
      .scalar_host_running   (scalar_host_running),
      .scalar_host_halted    (scalar_host_halted),
      .scalar_host_halt_event(scalar_host_halt_event),
      .scalar_host_pc        (scalar_host_pc),
      .scalar_host_error     (scalar_host_error),
      .scalar_host_cause     (scalar_host_cause),
      .scalar_host_error_pc  (scalar_host_error_pc)
  );

  // line timing, the stop marks the first cycle a wfl sits in e
  logic wfl_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfl_waiting_q <= 1'b0;
    end else begin
      wfl_waiting_q <= eligible_e && scalar_decode_e.wfl && !issue_e;
    end
  end

  assign scalar_host_line_start = scalar_go_e && scalar_decode_e.wfl;
  assign scalar_host_line_stop = eligible_e && scalar_decode_e.wfl && !wfl_waiting_q;

  // trace
  assign scalar_trace_issue = issue_e;
  assign scalar_trace_pc = fetch_scalar_pc_e;
  always_comb begin
    if (issue_e) scalar_trace_stall = STALL_NONE;
    else if (port_stall_e) scalar_trace_stall = STALL_PORT;
    else if (stream_stall_e) scalar_trace_stall = STALL_STREAM;
    else scalar_trace_stall = STALL_IDLE;
  end
  assign scalar_trace_srf_write_a = srf_write_a;
  assign scalar_trace_srf_index_a = srf_index_a;
  assign scalar_trace_srf_data_a = srf_data_a;
  assign scalar_trace_srf_write_b = srf_write_b;
  assign scalar_trace_srf_index_b = srf_index_b;
  assign scalar_trace_srf_data_b = srf_data_b;
  assign scalar_trace_vrf_write_l = scalar_vector_lsu_write;
  assign scalar_trace_vrf_index_l = scalar_vector_lsu_waddr;
  assign scalar_trace_vrf_data_l = scalar_vector_lsu_wdata;
  assign scalar_trace_error = error_first;
  assign scalar_trace_cause = error_cause;

endmodule
