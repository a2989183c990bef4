module fbd_dma_target
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    control_target_load,
    input dma_direction_e                          control_target_direction,
    input logic           [INTERNAL_ADDR_BITS-1:0] control_target_address,
    input logic           [   BEAT_COUNT_BITS-1:0] control_target_beats,
    input logic                                    control_target_enable,
    input logic                                    control_target_accept,

    input  logic                     buffer_target_valid,
    input  logic [AXI_DATA_BITS-1:0] buffer_target_data,
    input  logic [  CREDIT_BITS-1:0] buffer_target_credit,
    output logic                     target_buffer_pop,
    output logic                     target_buffer_reserve,
    output logic                     target_buffer_push,
    output logic [AXI_DATA_BITS-1:0] target_buffer_data,

    output logic target_control_issued,
    output logic target_control_empty,
    output logic target_control_idle,

    output logic                   dma_host_imem_write,
    output logic [    PC_BITS-1:0] dma_host_imem_address,
    output logic [BUNDLE_BITS-1:0] dma_host_imem_wdata,
    input  logic                   host_dma_imem_ready,

    output logic        dma_host_gamma_write,
    output logic [ 8:0] dma_host_gamma_address,
    output logic [31:0] dma_host_gamma_wdata,
    input  logic        host_dma_gamma_ready,

    output logic     dma_dmem_req_valid,
    output mem_req_t dma_dmem_req,
    input  logic     dmem_dma_req_ready,
    input  logic     dmem_dma_rsp_valid,
    input  mem_rsp_t dmem_dma_rsp
);

  dma_direction_e                          direction_q;
  logic           [INTERNAL_ADDR_BITS-1:0] next_address_q;
  logic           [   BEAT_COUNT_BITS-1:0] remaining_q;
  logic                                    valid_q;
  logic           [INTERNAL_ADDR_BITS-1:0] address_q;
  logic           [   GAMMA_PART_BITS-1:0] part_q;
  logic           [     AXI_DATA_BITS-1:0] data_q;
  logic                                    from_dmem;
  logic                                    port_ready;
  logic                                    handshake;
  logic                                    last_part;
  logic                                    access_done;
  logic                                    source_ready;
  logic                                    load;

  assign from_dmem = direction_q == DMA_FROM_DMEM;

  always_comb begin
    unique case (direction_q)
      DMA_TO_IMEM:  port_ready = host_dma_imem_ready;
      DMA_TO_GAMMA: port_ready = host_dma_gamma_ready;
      default:      port_ready = dmem_dma_req_ready;
    endcase
  end

  // one access is one beat, or four shadow writes for the gamma bank
  assign handshake = valid_q && port_ready;
  assign last_part = direction_q != DMA_TO_GAMMA || part_q == '1;
  assign access_done = handshake && last_part;
  assign source_ready = from_dmem ? buffer_target_credit != '0 : buffer_target_valid;
  assign load = control_target_enable && remaining_q != '0 && (!valid_q || access_done) &&
      source_ready;

  assign target_buffer_pop = load && !from_dmem;
  assign target_buffer_reserve = load && from_dmem;

  // transfer position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direction_q    <= DMA_TO_IMEM;
      next_address_q <= '0;
      remaining_q    <= '0;
    end else if (control_target_load) begin
      direction_q    <= control_target_direction;
      next_address_q <= control_target_address;
      remaining_q    <= control_target_beats;
    end else if (load) begin
      next_address_q <= next_address_q + 1'b1;
      remaining_q    <= remaining_q - 1'b1;
    end
  end

  // An access already offered stays offered until taken. Without enable, no
  // further shadow write of its beat follows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
    end else if (access_done || (handshake && !control_target_enable)) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= '0;
    end else if (load) begin
      part_q <= '0;
    end else if (handshake) begin
      part_q <= part_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      address_q <= next_address_q;
    end
  end

  always_ff @(posedge clk) begin
    if (target_buffer_pop) begin
      data_q <= buffer_target_data;
    end
  end

  // ports
  assign dma_host_imem_write = valid_q && direction_q == DMA_TO_IMEM;
  assign dma_host_imem_address = address_q[PC_BITS-1:0];
  assign dma_host_imem_wdata = data_q;

  assign dma_host_gamma_write = valid_q && direction_q == DMA_TO_GAMMA;
  assign dma_host_gamma_address = {address_q[GAMMA_BEAT_BITS-1:0], part_q};
  assign dma_host_gamma_wdata = data_q[32*part_q+:32];

  assign dma_dmem_req_valid = valid_q && (direction_q == DMA_TO_DMEM || from_dmem);
  assign dma_dmem_req.op = from_dmem ? MEM_READ : MEM_WRITE;
  assign dma_dmem_req.size = MEM_BEAT;
  assign dma_dmem_req.addr = {address_q, BEAT_OFFSET_BITS'(0)};
  assign dma_dmem_req.wdata = DMEM_VECTOR_BITS'(data_q);

  // A response dropped during the soft reset never arrives. The wait also ends when
  // ready rises, because the arbiter raises it only once it holds no DMA request.
  logic dmem_transfer;
  logic dmem_outstanding_q;
  logic dmem_read_q;

  assign dmem_transfer = dma_dmem_req_valid && dmem_dma_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmem_outstanding_q <= 1'b0;
      dmem_read_q        <= 1'b0;
    end else if (dmem_transfer) begin
      dmem_outstanding_q <= 1'b1;
      dmem_read_q        <= from_dmem;
    end else if (dmem_dma_rsp_valid || dmem_dma_req_ready) begin
      dmem_outstanding_q <= 1'b0;
      dmem_read_q        <= 1'b0;
    end
  end

  assign target_buffer_push = dmem_dma_rsp_valid && dmem_read_q && control_target_accept;
  assign target_buffer_data = dmem_dma_rsp.rdata[AXI_DATA_BITS-1:0];

  assign target_control_issued = remaining_q == '0;
  assign target_control_empty = !valid_q;
  assign target_control_idle = !valid_q && !dmem_outstanding_q;

  logic unused_rsp;
  assign unused_rsp = ^{dmem_dma_rsp.rdata[DMEM_VECTOR_BITS-1:AXI_DATA_BITS],
      address_q[INTERNAL_ADDR_BITS-1:PC_BITS]};

endmodule
