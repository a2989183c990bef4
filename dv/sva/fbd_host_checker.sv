module fbd_host_checker
  import fbd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        host_pixel_gamma_write,
    input logic [ 9:0] host_pixel_gamma_address,
    input logic [31:0] host_pixel_gamma_wdata,
    input logic        pixel_host_gamma_ready,
    input logic        host_dma_start,
    input logic        host_dma_reset,
    input logic        dma_host_busy,
    input logic        dma_host_draining,
    input logic        dma_host_finish,
    input logic        dma_host_imem_write,
    input logic        host_dma_imem_ready,
    input logic        dma_host_gamma_write,
    input logic        host_dma_gamma_ready,
    input logic        host_fetch_imem_valid
);

  // shadow write stage
  assert_gamma_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_pixel_gamma_write && !pixel_host_gamma_ready |=>
      host_pixel_gamma_write && $stable(
      host_pixel_gamma_address
  ) && $stable(
      host_pixel_gamma_wdata
  ));

  // dma write ports
  assert_imem_ready_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) host_dma_imem_ready |-> dma_host_imem_write);

  assert_gamma_ready_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) host_dma_gamma_ready |-> dma_host_gamma_write);

  // A refused dma write gets the instruction memory port in the next cycle, because
  // the host had the last turn and the port itself never refuses.
  assert_imem_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_host_imem_write && !host_dma_imem_ready |=> host_dma_imem_ready);

  assert_imem_port_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_imem_ready |=> host_fetch_imem_valid);

  assert_gamma_stage_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_gamma_ready |=> host_pixel_gamma_write);

  // start pulse
  assert_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) host_dma_start |=> !host_dma_start);

  assert_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_start |-> !dma_host_busy && !dma_host_finish && !dma_host_draining && !host_dma_reset);

  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {host_pixel_gamma_write, host_dma_start, host_dma_imem_ready, host_dma_gamma_ready}
  ));

  assert_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !host_pixel_gamma_write && !host_dma_start);

endmodule

bind fbd_host fbd_host_checker u_fbd_host_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .host_pixel_gamma_write  (host_pixel_gamma_write),
    .host_pixel_gamma_address(host_pixel_gamma_address),
    .host_pixel_gamma_wdata  (host_pixel_gamma_wdata),
    .pixel_host_gamma_ready  (pixel_host_gamma_ready),
    .host_dma_start          (host_dma_start),
    .host_dma_reset          (host_dma_reset),
    .dma_host_busy           (dma_host_busy),
    .dma_host_draining       (dma_host_draining),
    .dma_host_finish         (dma_host_finish),
    .dma_host_imem_write     (dma_host_imem_write),
    .host_dma_imem_ready     (host_dma_imem_ready),
    .dma_host_gamma_write    (dma_host_gamma_write),
    .host_dma_gamma_ready    (host_dma_gamma_ready),
    .host_fetch_imem_valid   (host_fetch_imem_valid)
);
