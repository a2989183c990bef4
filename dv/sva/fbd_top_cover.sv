module fbd_top_cover (
    input logic clk,
    input logic system_rst_n,
    input logic core_rst_n,
    input logic dma_reset,
    input logic system_traffic,
    input logic system_access,
    input logic core_traffic,
    input logic core_access,
    input logic dma_busy,
    input logic dma_start
);

  logic core_traffic_q;
  logic core_reset_in_traffic_q;
  logic dma_busy_q;
  logic dma_reset_in_traffic_q;

  // traffic as the core or DMA reset begins, kept until the first cycle after it
  always_ff @(posedge clk or negedge system_rst_n) begin
    if (!system_rst_n) begin
      core_traffic_q <= 1'b0;
      core_reset_in_traffic_q <= 1'b0;
      dma_busy_q <= 1'b0;
      dma_reset_in_traffic_q <= 1'b0;
    end else begin
      if (core_rst_n) begin
        core_traffic_q <= core_traffic;
      end
      core_reset_in_traffic_q <= !core_rst_n && (core_reset_in_traffic_q || core_traffic_q);

      if (!dma_reset) begin
        dma_busy_q <= dma_busy;
      end
      dma_reset_in_traffic_q <= dma_reset && (dma_reset_in_traffic_q || dma_busy_q);
    end
  end

  // each reset in mid-traffic, then an access in the first cycle after it
  cover_system_reset_in_traffic_first_access :
  cover property (@(posedge clk)
      system_rst_n && system_traffic ##1 !system_rst_n [* 1: $] ##1 system_rst_n && system_access);

  cover_core_reset_in_traffic_first_access :
  cover property (@(posedge clk) disable iff (!system_rst_n)
      core_reset_in_traffic_q && core_rst_n && core_access);

  // The START write is taken in the first cycle and reaches the engine one cycle later.
  cover_dma_reset_in_traffic_first_start :
  cover property (@(posedge clk) disable iff (!system_rst_n)
      dma_reset_in_traffic_q && !dma_reset ##1 dma_start);

endmodule

bind fbd_top fbd_top_cover u_top_cover (
    .clk(clk),
    .system_rst_n(system_rst_n),
    .core_rst_n(core_rst_n),
    .dma_reset(host_dma_reset || dma_host_draining),
    .system_traffic(s_axis_tvalid || m_axis_tvalid || s_axil_awvalid || s_axil_arvalid ||
                    s_axil_bvalid || s_axil_rvalid || m_axi_arvalid || m_axi_awvalid ||
                    m_axi_rvalid || scalar_host_running),
    .system_access(s_axil_awvalid || s_axil_arvalid || s_axis_tvalid),
    .core_traffic(scalar_host_running || s_axis_tvalid || m_axis_tvalid || scalar_dmem_req_valid),
    .core_access(s_axis_tvalid || host_scalar_run || host_fetch_imem_valid),
    .dma_busy(dma_host_busy),
    .dma_start(host_dma_start)
);
