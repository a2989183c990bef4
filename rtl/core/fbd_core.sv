module fbd_core
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT,
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    localparam int unsigned VECTOR_WIDTH = LANES * LANE_BITS,
    localparam int unsigned WIN_COLS = LANES + WIN_ROWS - 1
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic system_rst_n,

    // host
    input  logic                                     host_scalar_run,
    input  logic                                     host_scalar_halt,
    input  logic   [                    PC_BITS-1:0] host_scalar_start_pc,
    input  logic   [                  SREG_BITS-1:0] host_scalar_mod_base,
    input  logic   [                  SREG_BITS-1:0] host_scalar_mod_size,
    input  logic   [                  SREG_BITS-1:0] host_scalar_csr_rdata,
    input  logic   [COEF_SETS*$bits(coef_set_t)-1:0] host_vector_coef,
    input  logic   [                           13:0] host_window_line_width,
    input  logic                                     host_fetch_imem_valid,
    input  logic                                     host_fetch_imem_write,
    input  logic   [                    PC_BITS-1:0] host_fetch_imem_address,
    input  logic   [                BUNDLE_BITS-1:0] host_fetch_imem_wdata,
    output logic                                     fetch_host_imem_rvalid,
    output logic   [                BUNDLE_BITS-1:0] fetch_host_imem_rdata,
    output logic   [                           11:0] scalar_host_csr_raddr,
    output logic                                     scalar_host_csr_write,
    output logic   [                           11:0] scalar_host_csr_waddr,
    output logic   [                  SREG_BITS-1:0] scalar_host_csr_wdata,
    output logic                                     scalar_host_running,
    output logic                                     scalar_host_halted,
    output logic                                     scalar_host_waiting,
    output logic   [                    PC_BITS-1:0] scalar_host_pc,
    output logic                                     scalar_host_error,
    output cause_e                                   scalar_host_cause,
    output logic   [                    PC_BITS-1:0] scalar_host_error_pc,
    output logic                                     scalar_host_halt_event,
    output logic                                     scalar_host_line_start,
    output logic                                     scalar_host_line_stop,

    // pixel slot tables and registers
    input  logic                                    host_pixel_gamma_write,
    input  logic         [GAMMA_HOST_ADDR_BITS-1:0] host_pixel_gamma_address,
    input  logic         [                    31:0] host_pixel_gamma_wdata,
    input  logic         [           LANE_BITS-1:0] host_pixel_gamma_zero_wdata,
    output logic                                    pixel_host_gamma_ready,
    input  logic                                    host_pixel_gamma_arm_write,
    input  logic                                    host_pixel_gamma_arm,
    output logic                                    pixel_host_gamma_armed,
    output logic                                    pixel_host_gamma_bank,
    output logic                                    pixel_host_gamma_swap,
    input  chroma_down_t                            host_pixel_chroma_down,
    input  chroma_up_t                              host_pixel_chroma_up,
    input  logic         [     LINE_WIDTH_BITS-1:0] host_pixel_line_width,

    // streams
    input  logic                    stream_in_scalar_pop_ready,
    input  logic [VECTOR_WIDTH-1:0] stream_in_scalar_pop_data,
    input  logic                    stream_in_scalar_pop_frame_start,
    input  logic                    stream_in_scalar_wfl_ready,
    input  logic                    stream_in_scalar_wff_ready,
    output logic                    scalar_stream_in_pop_e,
    output logic                    scalar_stream_in_wff_wait,
    input  logic                    stream_out_scalar_push_ready,
    output logic                    scalar_stream_out_push_e,
    output logic [             1:0] scalar_stream_out_flags_e,
    output logic [VECTOR_WIDTH-1:0] vector_lsu_rdata_e,

    // data-memory port
    output logic     scalar_dmem_req_valid,
    output mem_req_t scalar_dmem_req,
    input  logic     dmem_scalar_req_ready,
    input  logic     dmem_scalar_rsp_valid,
    input  mem_rsp_t dmem_scalar_rsp,

    // trace
    output logic                         trace_issue,
    output logic   [        PC_BITS-1:0] trace_pc,
    output stall_e                       trace_stall,
    output logic                         trace_srf_write_a,
    output logic   [SREG_INDEX_BITS-1:0] trace_srf_index_a,
    output logic   [      SREG_BITS-1:0] trace_srf_data_a,
    output logic                         trace_srf_write_b,
    output logic   [SREG_INDEX_BITS-1:0] trace_srf_index_b,
    output logic   [      SREG_BITS-1:0] trace_srf_data_b,
    output logic                         trace_vrf_write_l,
    output logic   [VREG_INDEX_BITS-1:0] trace_vrf_index_l,
    output logic   [   VECTOR_WIDTH-1:0] trace_vrf_data_l,
    output logic                         trace_vrf_write_v,
    output logic   [VREG_INDEX_BITS-1:0] trace_vrf_index_v,
    output logic   [   VECTOR_WIDTH-1:0] trace_vrf_data_v,
    output logic                         trace_vrf_write_p,
    output logic   [VREG_INDEX_BITS-1:0] trace_vrf_index_p,
    output logic   [   VECTOR_WIDTH-1:0] trace_vrf_data_p,
    output logic                         trace_error,
    output cause_e                       trace_cause
);

  // fetch and scalar
  logic scalar_fetch_start;
  logic [PC_BITS-1:0] scalar_fetch_start_pc;
  logic scalar_fetch_stop;
  logic scalar_fetch_stall;
  logic scalar_fetch_redirect_e;
  logic [PC_BITS-1:0] scalar_fetch_target_e;
  logic scalar_fetch_loop_push_e;
  logic [PC_BITS-1:0] scalar_fetch_loop_end_e;
  logic [LOOP_COUNT_BITS-1:0] scalar_fetch_loop_count_e;
  logic fetch_scalar_loop_fault_e;
  cause_e fetch_scalar_loop_cause_e;
  logic fetch_scalar_valid_e;
  bundle_t fetch_scalar_bundle_e;
  logic [PC_BITS-1:0] fetch_scalar_pc_e;
  logic fetch_scalar_range_fault_e;

  // scalar, vector and window
  logic scalar_core_stall;
  logic scalar_vector_issue_e;
  vector_instr_t scalar_vector_instr_e;
  logic [LANE_BITS-1:0] scalar_vector_bcast_e;
  logic [VREG_INDEX_BITS-1:0] scalar_vector_lsu_raddr_e;
  logic scalar_vector_lsu_write;
  logic [VREG_INDEX_BITS-1:0] scalar_vector_lsu_waddr;
  logic [VECTOR_WIDTH-1:0] scalar_vector_lsu_wdata;
  logic window_scalar_adv_ready;
  logic scalar_window_adv_e;
  adv_mode_e scalar_window_adv_mode_e;
  logic [WIN_ROWS*WIN_COLS*LANE_BITS-1:0] window_vector_cells;

  // pixel slot
  logic pixel_scalar_busy;
  logic scalar_pixel_issue_e;
  pixel_instr_t scalar_pixel_instr_e;
  logic scalar_pixel_pop_frame_start_e;
  logic pixel_vector_write;
  logic [VREG_INDEX_BITS-1:0] pixel_vector_waddr;
  logic [VECTOR_WIDTH-1:0] pixel_vector_wdata;
  logic [VREG_INDEX_BITS-1:0] pixel_vector_raddr_a;
  logic [VREG_INDEX_BITS-1:0] pixel_vector_raddr_b;
  logic [VECTOR_WIDTH-1:0] vector_pixel_rdata_a;
  logic [VECTOR_WIDTH-1:0] vector_pixel_rdata_b;

  fbd_fetch u_fetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .scalar_fetch_start        (scalar_fetch_start),
      .scalar_fetch_start_pc     (scalar_fetch_start_pc),
      .scalar_fetch_stop         (scalar_fetch_stop),
      .scalar_fetch_stall        (scalar_fetch_stall),
      .scalar_fetch_redirect_e   (scalar_fetch_redirect_e),
      .scalar_fetch_target_e     (scalar_fetch_target_e),
      .scalar_fetch_loop_push_e  (scalar_fetch_loop_push_e),
      .scalar_fetch_loop_end_e   (scalar_fetch_loop_end_e),
      .scalar_fetch_loop_count_e (scalar_fetch_loop_count_e),
      .fetch_scalar_loop_fault_e (fetch_scalar_loop_fault_e),
      .fetch_scalar_loop_cause_e (fetch_scalar_loop_cause_e),
      .fetch_scalar_valid_e      (fetch_scalar_valid_e),
      .fetch_scalar_bundle_e     (fetch_scalar_bundle_e),
      .fetch_scalar_pc_e         (fetch_scalar_pc_e),
      .fetch_scalar_range_fault_e(fetch_scalar_range_fault_e),
      .host_fetch_imem_valid     (host_fetch_imem_valid),
      .host_fetch_imem_write     (host_fetch_imem_write),
      .host_fetch_imem_address   (host_fetch_imem_address),
      .host_fetch_imem_wdata     (host_fetch_imem_wdata),
      .fetch_host_imem_rvalid    (fetch_host_imem_rvalid),
      .fetch_host_imem_rdata     (fetch_host_imem_rdata)
  );

  fbd_scalar #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS)
  ) u_scalar (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .test_mode                       (test_mode),
      .host_scalar_run                 (host_scalar_run),
      .host_scalar_halt                (host_scalar_halt),
      .host_scalar_start_pc            (host_scalar_start_pc),
      .host_scalar_mod_base            (host_scalar_mod_base),
      .host_scalar_mod_size            (host_scalar_mod_size),
      .scalar_host_csr_raddr           (scalar_host_csr_raddr),
      .host_scalar_csr_rdata           (host_scalar_csr_rdata),
      .scalar_host_csr_write           (scalar_host_csr_write),
      .scalar_host_csr_waddr           (scalar_host_csr_waddr),
      .scalar_host_csr_wdata           (scalar_host_csr_wdata),
      .scalar_host_running             (scalar_host_running),
      .scalar_host_halted              (scalar_host_halted),
      .scalar_host_waiting             (scalar_host_waiting),
      .scalar_host_pc                  (scalar_host_pc),
      .scalar_host_error               (scalar_host_error),
      .scalar_host_cause               (scalar_host_cause),
      .scalar_host_error_pc            (scalar_host_error_pc),
      .scalar_host_halt_event          (scalar_host_halt_event),
      .scalar_host_line_start          (scalar_host_line_start),
      .scalar_host_line_stop           (scalar_host_line_stop),
      .scalar_fetch_start              (scalar_fetch_start),
      .scalar_fetch_start_pc           (scalar_fetch_start_pc),
      .scalar_fetch_stop               (scalar_fetch_stop),
      .scalar_fetch_stall              (scalar_fetch_stall),
      .scalar_fetch_redirect_e         (scalar_fetch_redirect_e),
      .scalar_fetch_target_e           (scalar_fetch_target_e),
      .scalar_fetch_loop_push_e        (scalar_fetch_loop_push_e),
      .scalar_fetch_loop_end_e         (scalar_fetch_loop_end_e),
      .scalar_fetch_loop_count_e       (scalar_fetch_loop_count_e),
      .fetch_scalar_loop_fault_e       (fetch_scalar_loop_fault_e),
      .fetch_scalar_loop_cause_e       (fetch_scalar_loop_cause_e),
      .fetch_scalar_valid_e            (fetch_scalar_valid_e),
      .fetch_scalar_bundle_e           (fetch_scalar_bundle_e),
      .fetch_scalar_pc_e               (fetch_scalar_pc_e),
      .fetch_scalar_range_fault_e      (fetch_scalar_range_fault_e),
      .scalar_core_stall               (scalar_core_stall),
      .scalar_vector_issue_e           (scalar_vector_issue_e),
      .scalar_vector_instr_e           (scalar_vector_instr_e),
      .scalar_vector_bcast_e           (scalar_vector_bcast_e),
      .scalar_vector_lsu_raddr_e       (scalar_vector_lsu_raddr_e),
      .vector_lsu_rdata_e              (vector_lsu_rdata_e),
      .scalar_vector_lsu_write         (scalar_vector_lsu_write),
      .scalar_vector_lsu_waddr         (scalar_vector_lsu_waddr),
      .scalar_vector_lsu_wdata         (scalar_vector_lsu_wdata),
      .pixel_scalar_busy               (pixel_scalar_busy),
      .scalar_pixel_issue_e            (scalar_pixel_issue_e),
      .scalar_pixel_instr_e            (scalar_pixel_instr_e),
      .scalar_pixel_pop_frame_start_e  (scalar_pixel_pop_frame_start_e),
      .stream_in_scalar_pop_ready      (stream_in_scalar_pop_ready),
      .stream_in_scalar_pop_data       (stream_in_scalar_pop_data),
      .stream_in_scalar_pop_frame_start(stream_in_scalar_pop_frame_start),
      .scalar_stream_in_pop_e          (scalar_stream_in_pop_e),
      .stream_in_scalar_wfl_ready      (stream_in_scalar_wfl_ready),
      .stream_in_scalar_wff_ready      (stream_in_scalar_wff_ready),
      .scalar_stream_in_wff_wait       (scalar_stream_in_wff_wait),
      .stream_out_scalar_push_ready    (stream_out_scalar_push_ready),
      .scalar_stream_out_push_e        (scalar_stream_out_push_e),
      .scalar_stream_out_flags_e       (scalar_stream_out_flags_e),
      .window_scalar_adv_ready         (window_scalar_adv_ready),
      .scalar_window_adv_e             (scalar_window_adv_e),
      .scalar_window_adv_mode_e        (scalar_window_adv_mode_e),
      .scalar_dmem_req_valid           (scalar_dmem_req_valid),
      .scalar_dmem_req                 (scalar_dmem_req),
      .dmem_scalar_req_ready           (dmem_scalar_req_ready),
      .dmem_scalar_rsp_valid           (dmem_scalar_rsp_valid),
      .dmem_scalar_rsp                 (dmem_scalar_rsp),
      .scalar_trace_issue              (trace_issue),
      .scalar_trace_pc                 (trace_pc),
      .scalar_trace_stall              (trace_stall),
      .scalar_trace_srf_write_a        (trace_srf_write_a),
      .scalar_trace_srf_index_a        (trace_srf_index_a),
      .scalar_trace_srf_data_a         (trace_srf_data_a),
      .scalar_trace_srf_write_b        (trace_srf_write_b),
      .scalar_trace_srf_index_b        (trace_srf_index_b),
      .scalar_trace_srf_data_b         (trace_srf_data_b),
      .scalar_trace_vrf_write_l        (trace_vrf_write_l),
      .scalar_trace_vrf_index_l        (trace_vrf_index_l),
      .scalar_trace_vrf_data_l         (trace_vrf_data_l),
      .scalar_trace_error              (trace_error),
      .scalar_trace_cause              (trace_cause)
  );

  fbd_vector #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS)
  ) u_vector (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .test_mode                (test_mode),
      .scalar_core_stall        (scalar_core_stall),
      .scalar_vector_issue_e    (scalar_vector_issue_e),
      .scalar_vector_instr_e    (scalar_vector_instr_e),
      .scalar_vector_bcast_e    (scalar_vector_bcast_e),
      .scalar_vector_lsu_raddr_e(scalar_vector_lsu_raddr_e),
      .vector_lsu_rdata_e       (vector_lsu_rdata_e),
      .scalar_vector_lsu_write  (scalar_vector_lsu_write),
      .scalar_vector_lsu_waddr  (scalar_vector_lsu_waddr),
      .scalar_vector_lsu_wdata  (scalar_vector_lsu_wdata),
      .pixel_vector_write       (pixel_vector_write),
      .pixel_vector_waddr       (pixel_vector_waddr),
      .pixel_vector_wdata       (pixel_vector_wdata),
      .pixel_vector_raddr_a     (pixel_vector_raddr_a),
      .pixel_vector_raddr_b     (pixel_vector_raddr_b),
      .vector_pixel_rdata_a     (vector_pixel_rdata_a),
      .vector_pixel_rdata_b     (vector_pixel_rdata_b),
      .window_vector_cells      (window_vector_cells),
      .host_vector_coef         (host_vector_coef),
      .vector_trace_write       (trace_vrf_write_v),
      .vector_trace_waddr       (trace_vrf_index_v),
      .vector_trace_wdata       (trace_vrf_data_v)
  );

  fbd_pixel #(
      .LANES   (LANES),
      .MAX_LINE(MAX_LINE)
  ) u_pixel (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .test_mode                     (test_mode),
      .system_rst_n                  (system_rst_n),
      .scalar_core_stall             (scalar_core_stall),
      .scalar_pixel_issue_e          (scalar_pixel_issue_e),
      .scalar_pixel_instr_e          (scalar_pixel_instr_e),
      .scalar_pixel_pop_frame_start_e(scalar_pixel_pop_frame_start_e),
      .pixel_scalar_busy             (pixel_scalar_busy),
      .pixel_vector_raddr_a          (pixel_vector_raddr_a),
      .pixel_vector_raddr_b          (pixel_vector_raddr_b),
      .vector_pixel_rdata_a          (vector_pixel_rdata_a),
      .vector_pixel_rdata_b          (vector_pixel_rdata_b),
      .pixel_vector_write            (pixel_vector_write),
      .pixel_vector_waddr            (pixel_vector_waddr),
      .pixel_vector_wdata            (pixel_vector_wdata),
      .host_pixel_gamma_write        (host_pixel_gamma_write),
      .host_pixel_gamma_address      (host_pixel_gamma_address),
      .host_pixel_gamma_wdata        (host_pixel_gamma_wdata),
      .host_pixel_gamma_zero_wdata   (host_pixel_gamma_zero_wdata),
      .pixel_host_gamma_ready        (pixel_host_gamma_ready),
      .host_pixel_gamma_arm_write    (host_pixel_gamma_arm_write),
      .host_pixel_gamma_arm          (host_pixel_gamma_arm),
      .pixel_host_gamma_armed        (pixel_host_gamma_armed),
      .pixel_host_gamma_bank         (pixel_host_gamma_bank),
      .pixel_host_gamma_swap         (pixel_host_gamma_swap),
      .host_pixel_chroma_down        (host_pixel_chroma_down),
      .host_pixel_chroma_up          (host_pixel_chroma_up),
      .host_pixel_line_width         (host_pixel_line_width),
      .pixel_trace_write             (trace_vrf_write_p),
      .pixel_trace_waddr             (trace_vrf_index_p),
      .pixel_trace_wdata             (trace_vrf_data_p)
  );

  fbd_window #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS),
      .MAX_LINE(MAX_LINE)
  ) u_window (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .test_mode               (test_mode),
      .scalar_core_stall       (scalar_core_stall),
      .scalar_window_adv_e     (scalar_window_adv_e),
      .scalar_window_adv_mode_e(scalar_window_adv_mode_e),
      .vector_lsu_rdata_e      (vector_lsu_rdata_e),
      .host_window_line_width  (host_window_line_width),
      .window_scalar_adv_ready (window_scalar_adv_ready),
      .window_vector_cells     (window_vector_cells)
  );

endmodule
