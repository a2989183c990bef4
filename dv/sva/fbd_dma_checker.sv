module fbd_dma_checker
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic host_dma_start,
    input logic host_dma_reset,
    input logic dma_host_busy,
    input logic dma_host_draining,
    input logic dma_host_finish,

    input logic                   dma_host_imem_write,
    input logic [    PC_BITS-1:0] dma_host_imem_address,
    input logic [BUNDLE_BITS-1:0] dma_host_imem_wdata,
    input logic                   host_dma_imem_ready,

    input logic        dma_host_gamma_write,
    input logic [ 8:0] dma_host_gamma_address,
    input logic [31:0] dma_host_gamma_wdata,
    input logic        host_dma_gamma_ready,

    input logic     dma_dmem_req_valid,
    input mem_req_t dma_dmem_req,
    input logic     dmem_dma_req_ready,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb,
    input logic m_axi_rready,
    input logic m_axi_bready,

    input logic buffer_push,
    input logic buffer_full
);

  // internal writes held until taken
  assert_imem_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_host_imem_write && !host_dma_imem_ready |=> dma_host_imem_write && $stable(
      {dma_host_imem_address, dma_host_imem_wdata}
  ));

  assert_gamma_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_host_gamma_write && !host_dma_gamma_ready |=> dma_host_gamma_write && $stable(
      {dma_host_gamma_address, dma_host_gamma_wdata}
  ));

  assert_dmem_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_dmem_req_valid && !dmem_dma_req_ready |=> dma_dmem_req_valid && $stable(
      dma_dmem_req
  ));

  assert_dmem_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dma_dmem_req_valid |->
      dma_dmem_req.size == MEM_BEAT && (dma_dmem_req.op == MEM_READ || dma_dmem_req.op == MEM_WRITE) &&
      dma_dmem_req.addr[3:0] == '0);

  assert_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {dma_host_imem_write, dma_host_gamma_write, dma_dmem_req_valid}
  ));

  // nothing new offered once a soft reset is seen
  logic out_of_reset_q;
  logic quiet_q;
  logic ar_waiting_q;
  logic aw_waiting_q;
  logic w_waiting_q;
  logic imem_waiting_q;
  logic gamma_waiting_q;
  logic dmem_waiting_q;
  logic ar_new;
  logic aw_new;
  logic w_new;
  logic imem_new;
  logic gamma_new;
  logic dmem_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q  <= 1'b0;
      quiet_q         <= 1'b0;
      ar_waiting_q    <= 1'b0;
      aw_waiting_q    <= 1'b0;
      w_waiting_q     <= 1'b0;
      imem_waiting_q  <= 1'b0;
      gamma_waiting_q <= 1'b0;
      dmem_waiting_q  <= 1'b0;
    end else begin
      out_of_reset_q  <= 1'b1;
      quiet_q         <= host_dma_reset || dma_host_draining;
      ar_waiting_q    <= m_axi_arvalid && !m_axi_arready;
      aw_waiting_q    <= m_axi_awvalid && !m_axi_awready;
      w_waiting_q     <= m_axi_wvalid && !m_axi_wready;
      imem_waiting_q  <= dma_host_imem_write && !host_dma_imem_ready;
      gamma_waiting_q <= dma_host_gamma_write && !host_dma_gamma_ready;
      dmem_waiting_q  <= dma_dmem_req_valid && !dmem_dma_req_ready;
    end
  end

  assign ar_new    = m_axi_arvalid && !ar_waiting_q;
  assign aw_new    = m_axi_awvalid && !aw_waiting_q;
  assign w_new     = m_axi_wvalid && !w_waiting_q;
  assign imem_new  = dma_host_imem_write && !imem_waiting_q;
  assign gamma_new = dma_host_gamma_write && !gamma_waiting_q;
  assign dmem_new  = dma_dmem_req_valid && !dmem_waiting_q;

  assert_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q |-> !ar_new);

  assert_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q |-> !aw_new);

  assert_no_new_internal :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q |-> !imem_new && !gamma_new && !dmem_new);

  assert_strobe_zero_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q && w_new |-> m_axi_wstrb == '0);

  assert_responses_taken :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> m_axi_rready && m_axi_bready);

  // status
  assert_finish_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dma_host_finish |-> dma_host_busy && !dma_host_draining);

  assert_finish_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dma_host_finish |=> !dma_host_finish && !dma_host_busy);

  assert_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_dma_start && !dma_host_busy && !dma_host_draining && !host_dma_reset |=> dma_host_busy);

  assert_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> !buffer_full);

endmodule

bind fbd_dma fbd_dma_checker u_fbd_dma_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .host_dma_start        (host_dma_start),
    .host_dma_reset        (host_dma_reset),
    .dma_host_busy         (dma_host_busy),
    .dma_host_draining     (dma_host_draining),
    .dma_host_finish       (dma_host_finish),
    .dma_host_imem_write   (dma_host_imem_write),
    .dma_host_imem_address (dma_host_imem_address),
    .dma_host_imem_wdata   (dma_host_imem_wdata),
    .host_dma_imem_ready   (host_dma_imem_ready),
    .dma_host_gamma_write  (dma_host_gamma_write),
    .dma_host_gamma_address(dma_host_gamma_address),
    .dma_host_gamma_wdata  (dma_host_gamma_wdata),
    .host_dma_gamma_ready  (host_dma_gamma_ready),
    .dma_dmem_req_valid    (dma_dmem_req_valid),
    .dma_dmem_req          (dma_dmem_req),
    .dmem_dma_req_ready    (dmem_dma_req_ready),
    .m_axi_awvalid         (m_axi_awvalid),
    .m_axi_awready         (m_axi_awready),
    .m_axi_arvalid         (m_axi_arvalid),
    .m_axi_arready         (m_axi_arready),
    .m_axi_wvalid          (m_axi_wvalid),
    .m_axi_wready          (m_axi_wready),
    .m_axi_wstrb           (m_axi_wstrb),
    .m_axi_rready          (m_axi_rready),
    .m_axi_bready          (m_axi_bready),
    .buffer_push           (buffer_push),
    .buffer_full           (buffer_full)
);
