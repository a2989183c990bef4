module fbd_dmem
  import fbd_pkg::*;
  import fbd_dmem_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input  logic     scalar_dmem_req_valid,
    input  mem_req_t scalar_dmem_req,
    output logic     dmem_scalar_req_ready,
    output logic     dmem_scalar_rsp_valid,
    output mem_rsp_t dmem_scalar_rsp,

    input  logic     dma_dmem_req_valid,
    input  mem_req_t dma_dmem_req,
    output logic     dmem_dma_req_ready,
    output logic     dmem_dma_rsp_valid,
    output mem_rsp_t dmem_dma_rsp,

    input  logic     host_dmem_req_valid,
    input  mem_req_t host_dmem_req,
    output logic     dmem_host_req_ready,
    output logic     dmem_host_rsp_valid,
    output mem_rsp_t dmem_host_rsp,

    input  logic host_dmem_core_reset,
    input  logic host_dmem_dma_reset,
    output logic dmem_host_core_idle
);

  localparam int unsigned VECTOR_WIDTH = LANES * LANE_BITS;
  localparam int unsigned HOLD_BITS = DMEM_MACROS * MACRO_BITS;

  if ((VECTOR_WIDTH & (VECTOR_WIDTH - 1)) != 0 || VECTOR_WIDTH < DMEM_BANK_BITS ||
      VECTOR_WIDTH > DMEM_VECTOR_BITS) begin : g_lanes_check
    $error("fbd_dmem: a vector of %0d bits does not fit the banks", VECTOR_WIDTH);
  end

  dmem_port_status_t [ REQUESTERS-1:0]                  port_arbiter_status;
  logic              [ REQUESTERS-1:0]                  port_arbiter_transfer;
  dmem_footprint_t   [ REQUESTERS-1:0]                  port_arbiter_request_r;
  logic              [ REQUESTERS-1:0]                  arbiter_port_grant_g;
  logic              [ REQUESTERS-1:0]                  arbiter_port_store_grant_g;
  logic              [ REQUESTERS-1:0][DMEM_MACROS-1:0] port_bank_macros_g;
  logic              [ REQUESTERS-1:0][   ROW_BITS-1:0] port_bank_row_g;
  logic              [ REQUESTERS-1:0]                  port_bank_write_g;
  logic              [ REQUESTERS-1:0][  HOLD_BITS-1:0] port_bank_wdata_g;
  logic              [  HOLD_BITS-1:0]                  bank_port_hold_p;

  dmem_port_status_t                                    scalar_status;
  dmem_port_status_t                                    dma_status;
  dmem_port_status_t                                    host_status;
  logic                                                 scalar_transfer;
  logic                                                 dma_transfer;
  logic                                                 host_transfer;
  dmem_footprint_t                                      scalar_request_r;
  dmem_footprint_t                                      dma_request_r;
  dmem_footprint_t                                      host_request_r;
  logic              [DMEM_MACROS-1:0]                  scalar_macros_g;
  logic              [DMEM_MACROS-1:0]                  dma_macros_g;
  logic              [DMEM_MACROS-1:0]                  host_macros_g;
  logic              [   ROW_BITS-1:0]                  scalar_row_g;
  logic              [   ROW_BITS-1:0]                  dma_row_g;
  logic              [   ROW_BITS-1:0]                  host_row_g;
  logic                                                 scalar_write_g;
  logic                                                 dma_write_g;
  logic                                                 host_write_g;
  logic              [  HOLD_BITS-1:0]                  scalar_wdata_g;
  logic              [  HOLD_BITS-1:0]                  dma_wdata_g;
  logic              [  HOLD_BITS-1:0]                  host_wdata_g;
  logic                                                 scalar_idle;
  logic                                                 dma_idle;
  logic                                                 host_idle;

  // requester ports
  fbd_dmem_port #(
      .VECTOR_WIDTH(VECTOR_WIDTH),
      .DATA_BITS   (VECTOR_WIDTH),
      .ATOMICS     (1'b1)
  ) u_scalar_port (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .test_mode                 (test_mode),
      .requester_reset           (host_dmem_core_reset),
      .req_valid                 (scalar_dmem_req_valid),
      .req                       (scalar_dmem_req),
      .req_ready                 (dmem_scalar_req_ready),
      .rsp_valid                 (dmem_scalar_rsp_valid),
      .rsp                       (dmem_scalar_rsp),
      .bank_port_hold_p          (bank_port_hold_p),
      .arbiter_port_grant_g      (arbiter_port_grant_g[REQ_SCALAR]),
      .arbiter_port_store_grant_g(arbiter_port_store_grant_g[REQ_SCALAR]),
      .port_arbiter_status       (scalar_status),
      .port_arbiter_transfer     (scalar_transfer),
      .port_arbiter_request_r    (scalar_request_r),
      .port_bank_macros_g        (scalar_macros_g),
      .port_bank_row_g           (scalar_row_g),
      .port_bank_write_g         (scalar_write_g),
      .port_bank_wdata_g         (scalar_wdata_g),
      .port_idle                 (scalar_idle)
  );

  fbd_dmem_port #(
      .VECTOR_WIDTH(VECTOR_WIDTH),
      .DATA_BITS   (DMEM_BEAT_BITS),
      .ATOMICS     (1'b0)
  ) u_dma_port (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .test_mode                 (test_mode),
      .requester_reset           (host_dmem_dma_reset),
      .req_valid                 (dma_dmem_req_valid),
      .req                       (dma_dmem_req),
      .req_ready                 (dmem_dma_req_ready),
      .rsp_valid                 (dmem_dma_rsp_valid),
      .rsp                       (dmem_dma_rsp),
      .bank_port_hold_p          (bank_port_hold_p),
      .arbiter_port_grant_g      (arbiter_port_grant_g[REQ_DMA]),
      .arbiter_port_store_grant_g(arbiter_port_store_grant_g[REQ_DMA]),
      .port_arbiter_status       (dma_status),
      .port_arbiter_transfer     (dma_transfer),
      .port_arbiter_request_r    (dma_request_r),
      .port_bank_macros_g        (dma_macros_g),
      .port_bank_row_g           (dma_row_g),
      .port_bank_write_g         (dma_write_g),
      .port_bank_wdata_g         (dma_wdata_g),
      .port_idle                 (dma_idle)
  );

  fbd_dmem_port #(
      .VECTOR_WIDTH(VECTOR_WIDTH),
      .DATA_BITS   (MACRO_BITS),
      .ATOMICS     (1'b1)
  ) u_host_port (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .test_mode                 (test_mode),
      .requester_reset           (1'b0),
      .req_valid                 (host_dmem_req_valid),
      .req                       (host_dmem_req),
      .req_ready                 (dmem_host_req_ready),
      .rsp_valid                 (dmem_host_rsp_valid),
      .rsp                       (dmem_host_rsp),
      .bank_port_hold_p          (bank_port_hold_p),
      .arbiter_port_grant_g      (arbiter_port_grant_g[REQ_HOST]),
      .arbiter_port_store_grant_g(arbiter_port_store_grant_g[REQ_HOST]),
      .port_arbiter_status       (host_status),
      .port_arbiter_transfer     (host_transfer),
      .port_arbiter_request_r    (host_request_r),
      .port_bank_macros_g        (host_macros_g),
      .port_bank_row_g           (host_row_g),
      .port_bank_write_g         (host_write_g),
      .port_bank_wdata_g         (host_wdata_g),
      .port_idle                 (host_idle)
  );

  assign port_arbiter_status    = {host_status, dma_status, scalar_status};
  assign port_arbiter_transfer  = {host_transfer, dma_transfer, scalar_transfer};
  assign port_arbiter_request_r = {host_request_r, dma_request_r, scalar_request_r};
  assign port_bank_macros_g     = {host_macros_g, dma_macros_g, scalar_macros_g};
  assign port_bank_row_g        = {host_row_g, dma_row_g, scalar_row_g};
  assign port_bank_write_g      = {host_write_g, dma_write_g, scalar_write_g};
  assign port_bank_wdata_g      = {host_wdata_g, dma_wdata_g, scalar_wdata_g};

  assign dmem_host_core_idle    = scalar_idle;

  logic unused_idle;

  assign unused_idle = dma_idle ^ host_idle;

  // arbitration
  fbd_dmem_arbiter u_arbiter (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .port_arbiter_status       (port_arbiter_status),
      .port_arbiter_transfer     (port_arbiter_transfer),
      .port_arbiter_request_r    (port_arbiter_request_r),
      .arbiter_port_grant_g      (arbiter_port_grant_g),
      .arbiter_port_store_grant_g(arbiter_port_store_grant_g)
  );

  // bank drive from the granted port
  logic [REQUESTERS-1:0]                     port_access_g;
  logic [DMEM_BANKS-1:0][    REQUESTERS-1:0] bank_select_g;
  logic [DMEM_BANKS-1:0][               1:0] bank_macro_enable_g;
  logic [DMEM_BANKS-1:0]                     bank_write_g;
  logic [DMEM_BANKS-1:0][      ROW_BITS-1:0] bank_row_g;
  logic [DMEM_BANKS-1:0][DMEM_BANK_BITS-1:0] bank_wdata_g;

  assign port_access_g = arbiter_port_grant_g | arbiter_port_store_grant_g;

  always_comb begin
    for (int bank = 0; bank < DMEM_BANKS; bank++) begin
      bank_macro_enable_g[bank] = '0;
      bank_write_g[bank] = 1'b0;
      bank_row_g[bank] = '0;
      bank_wdata_g[bank] = '0;
      for (int port = 0; port < REQUESTERS; port++) begin
        bank_select_g[bank][port] = port_access_g[port] && port_arbiter_status[port].banks[bank];
        if (bank_select_g[bank][port]) begin
          bank_macro_enable_g[bank] = bank_macro_enable_g[bank] |
              port_bank_macros_g[port][2*bank+:2];
          bank_write_g[bank] = bank_write_g[bank] | port_bank_write_g[port];
          bank_row_g[bank] = bank_row_g[bank] | port_bank_row_g[port];
          bank_wdata_g[bank] = bank_wdata_g[bank] |
              port_bank_wdata_g[port][bank*DMEM_BANK_BITS+:DMEM_BANK_BITS];
        end
      end
    end
  end

  // banks
  for (genvar bank = 0; bank < DMEM_BANKS; bank++) begin : g_bank
    fbd_dmem_bank u_bank (
        .clk                (clk),
        .rst_n              (rst_n),
        .bank_macro_enable_g(bank_macro_enable_g[bank]),
        .bank_write_g       (bank_write_g[bank]),
        .bank_row_g         (bank_row_g[bank]),
        .bank_wdata_g       (bank_wdata_g[bank]),
        .bank_hold_p        (bank_port_hold_p[bank*DMEM_BANK_BITS+:DMEM_BANK_BITS])
    );
  end

endmodule
