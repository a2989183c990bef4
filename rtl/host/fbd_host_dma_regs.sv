module fbd_host_dma_regs
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      regs_channel_write,
    input logic [              11:0] regs_channel_word,
    input logic [AXIL_DATA_BITS-1:0] regs_channel_wdata,
    input logic [AXIL_DATA_BITS-1:0] regs_channel_mask,
    input logic                      ctrl_channel_dma_reset,

    output logic           [  AXI_ADDR_BITS-1:0] channel_regs_source,
    output logic           [  AXI_ADDR_BITS-1:0] channel_regs_destination,
    output logic           [DMA_LENGTH_BITS-1:0] channel_regs_length,
    output dma_direction_e                       channel_regs_direction,
    output logic                                 channel_regs_busy,
    output logic                                 channel_regs_done,
    output logic                                 channel_regs_error,
    output logic                                 channel_regs_error_write,
    output dma_error_e                           channel_regs_error_kind,
    output logic           [  AXI_ADDR_BITS-1:0] channel_regs_error_address,
    output logic                                 channel_ctrl_imem_busy,

    output logic         host_dma_start,
    output dma_command_t host_dma_command,
    input  logic         dma_host_busy,
    input  logic         dma_host_draining,
    input  logic         dma_host_finish,
    input  dma_result_t  dma_host_result
);

  logic           [  AXI_ADDR_BITS-1:0] dma_source_q;
  logic           [  AXI_ADDR_BITS-1:0] dma_destination_q;
  logic           [DMA_LENGTH_BITS-1:0] dma_length_q;
  dma_direction_e                       dma_direction_q;
  logic                                 dma_start_q;
  logic                                 dma_to_imem_q;
  logic                                 dma_done_q;
  logic                                 dma_error_q;
  logic                                 dma_error_write_q;
  dma_error_e                           dma_kind_q;
  logic           [  AXI_ADDR_BITS-1:0] dma_error_address_q;

  logic                                 host_write;
  logic           [               11:0] host_word;
  logic           [ AXIL_DATA_BITS-1:0] host_ones;
  logic           [                1:0] dma_direction_next;
  logic                                 dma_busy;
  logic                                 dma_start_request;
  logic                                 dma_start_fire;
  logic                                 dma_ctrl_write;
  logic                                 dma_failed;

  assign host_write = regs_channel_write;
  assign host_word = regs_channel_word;
  assign host_ones = regs_channel_wdata & regs_channel_mask;

  // BUSY also covers the start pulse and the finish cycle, so that it reads 1
  // until DONE or ERROR is set, whenever the engine drops its own flag.
  assign dma_busy = dma_start_q || dma_host_busy || dma_host_finish;
  assign channel_ctrl_imem_busy = dma_to_imem_q && (dma_start_q || dma_host_busy);
  assign dma_failed = dma_host_result.kind != DMA_ERROR_NONE;
  assign dma_direction_next = 2'(merge_bytes(
      32'(dma_direction_q) << DMA_CTRL_DIRECTION_LSB, regs_channel_wdata, regs_channel_mask
  ) >> DMA_CTRL_DIRECTION_LSB);
  assign dma_start_request = host_write && host_word == CSR_DMA_CTRL && host_ones[DMA_CTRL_START];
  assign dma_start_fire = dma_start_request && !dma_busy && !ctrl_channel_dma_reset &&
      !dma_host_draining;
  assign dma_ctrl_write = host_write && host_word == CSR_DMA_CTRL &&
      (!dma_start_request || dma_start_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_source_q <= '0;
      dma_destination_q <= '0;
      dma_length_q <= '0;
      dma_direction_q <= DMA_TO_IMEM;
    end else begin
      if (host_write && host_word == CSR_DMA_SRC) begin
        dma_source_q <= merge_bytes(dma_source_q, regs_channel_wdata, regs_channel_mask);
      end
      if (host_write && host_word == CSR_DMA_DST) begin
        dma_destination_q <= merge_bytes(dma_destination_q, regs_channel_wdata, regs_channel_mask);
      end
      if (host_write && host_word == CSR_DMA_LENGTH) begin
        dma_length_q <=
            DMA_LENGTH_BITS'(merge_bytes(32'(dma_length_q), regs_channel_wdata, regs_channel_mask));
      end
      if (dma_ctrl_write) begin
        dma_direction_q <= dma_direction_e'(dma_direction_next);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_start_q   <= 1'b0;
      dma_to_imem_q <= 1'b0;
    end else begin
      dma_start_q <= dma_start_fire;
      if (dma_start_fire) begin
        dma_to_imem_q <= dma_direction_next == DMA_TO_IMEM;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_done_q <= 1'b0;
      dma_error_q <= 1'b0;
      dma_error_write_q <= 1'b0;
      dma_kind_q <= DMA_ERROR_NONE;
      dma_error_address_q <= '0;
    end else if (dma_start_fire) begin
      dma_done_q <= 1'b0;
      dma_error_q <= 1'b0;
      dma_error_write_q <= 1'b0;
      dma_kind_q <= DMA_ERROR_NONE;
      dma_error_address_q <= '0;
    end else if (dma_host_finish) begin
      dma_done_q  <= !dma_failed;
      dma_error_q <= dma_failed;
      if (dma_failed) begin
        dma_error_write_q <= dma_host_result.error_write;
        dma_kind_q <= dma_host_result.kind;
        dma_error_address_q <= dma_host_result.error_address;
      end
    end
  end

  // the start pulse carries the registers as they stand after the START write
  assign host_dma_start = dma_start_q;
  assign host_dma_command.source = dma_source_q;
  assign host_dma_command.destination = dma_destination_q;
  assign host_dma_command.length = dma_length_q;
  assign host_dma_command.direction = dma_direction_q;

  assign channel_regs_source = dma_source_q;
  assign channel_regs_destination = dma_destination_q;
  assign channel_regs_length = dma_length_q;
  assign channel_regs_direction = dma_direction_q;
  assign channel_regs_busy = dma_busy;
  assign channel_regs_done = dma_done_q;
  assign channel_regs_error = dma_error_q;
  assign channel_regs_error_write = dma_error_write_q;
  assign channel_regs_error_kind = dma_kind_q;
  assign channel_regs_error_address = dma_error_address_q;

endmodule
