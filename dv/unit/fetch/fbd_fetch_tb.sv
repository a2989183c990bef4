module fbd_fetch_tb
  import fbd_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       scalar_fetch_start,
    input  logic [        PC_BITS-1:0] scalar_fetch_start_pc,
    input  logic                       scalar_fetch_stop,
    input  logic                       scalar_fetch_stall,
    input  logic                       scalar_fetch_redirect_e,
    input  logic [        PC_BITS-1:0] scalar_fetch_target_e,
    input  logic                       scalar_fetch_loop_push_e,
    input  logic [        PC_BITS-1:0] scalar_fetch_loop_end_e,
    input  logic [LOOP_COUNT_BITS-1:0] scalar_fetch_loop_count_e,
    output logic                       fetch_scalar_loop_fault_e,
    output logic [                3:0] fetch_scalar_loop_cause_e,
    output logic                       fetch_scalar_valid_e,
    output logic [    BUNDLE_BITS-1:0] fetch_scalar_bundle_e,
    output logic [        PC_BITS-1:0] fetch_scalar_pc_e,
    output logic                       fetch_scalar_range_fault_e,
    input  logic                       host_fetch_imem_valid,
    input  logic                       host_fetch_imem_write,
    input  logic [        PC_BITS-1:0] host_fetch_imem_address,
    input  logic [    BUNDLE_BITS-1:0] host_fetch_imem_wdata,
    output logic                       fetch_host_imem_rvalid,
    output logic [    BUNDLE_BITS-1:0] fetch_host_imem_rdata,
    output logic                       probe_imem_ce,
    output logic                       probe_imem_we,
    output logic [        PC_BITS-1:0] probe_imem_address
);

  cause_e  loop_cause;
  bundle_t bundle;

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
      .fetch_scalar_loop_cause_e (loop_cause),
      .fetch_scalar_valid_e      (fetch_scalar_valid_e),
      .fetch_scalar_bundle_e     (bundle),
      .fetch_scalar_pc_e         (fetch_scalar_pc_e),
      .fetch_scalar_range_fault_e(fetch_scalar_range_fault_e),
      .host_fetch_imem_valid     (host_fetch_imem_valid),
      .host_fetch_imem_write     (host_fetch_imem_write),
      .host_fetch_imem_address   (host_fetch_imem_address),
      .host_fetch_imem_wdata     (host_fetch_imem_wdata),
      .fetch_host_imem_rvalid    (fetch_host_imem_rvalid),
      .fetch_host_imem_rdata     (fetch_host_imem_rdata)
  );

  assign fetch_scalar_loop_cause_e = loop_cause;
  assign fetch_scalar_bundle_e = bundle;

  // instruction memory port, to count the reads behind each issued bundle
  assign probe_imem_ce = u_fetch.u_imem.ce;
  assign probe_imem_we = u_fetch.u_imem.we;
  assign probe_imem_address = u_fetch.u_imem.addr;

endmodule
