module fbd_dma
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         host_dma_start,
    input dma_command_t host_dma_command,
    input logic         host_dma_reset,
    input logic         host_dma_core_halted,

    output logic        dma_host_busy,
    output logic        dma_host_draining,
    output logic        dma_host_finish,
    output dma_result_t dma_host_result,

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
    input  mem_rsp_t dmem_dma_rsp,

    output logic [    AXI_ID_BITS-1:0] m_axi_awid,
    output logic [  AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [  AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic [    AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic [    AXI_ID_BITS-1:0] m_axi_arid,
    output logic [  AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [                7:0] m_axi_arlen,
    output logic [                2:0] m_axi_arsize,
    output logic [                1:0] m_axi_arburst,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic [    AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [  AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [                1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready
);

  dma_state_e                           state_q;
  logic                                 busy_q;
  dma_direction_e                       direction_q;
  logic           [ BEAT_ADDR_BITS-1:0] internal_start_q;
  logic           [BEAT_COUNT_BITS-1:0] beats_q;
  logic                                 start;
  logic                                 to_internal;
  logic                                 running;

  // start
  dma_direction_e                       command_direction;
  logic           [ BEAT_ADDR_BITS-1:0] command_source;
  logic           [ BEAT_ADDR_BITS-1:0] command_destination;
  logic           [BEAT_COUNT_BITS-1:0] command_beats;
  logic           [ BEAT_ADDR_BITS-1:0] command_internal;

  assign command_direction = host_dma_command.direction;
  assign command_source = host_dma_command.source[AXI_ADDR_BITS-1:BEAT_OFFSET_BITS];
  assign command_destination = host_dma_command.destination[AXI_ADDR_BITS-1:BEAT_OFFSET_BITS];
  assign command_beats = host_dma_command.length[DMA_LENGTH_BITS-1:BEAT_OFFSET_BITS];
  assign command_internal = command_direction == DMA_FROM_DMEM ? command_source : command_destination;

  assign start = host_dma_start && state_q == DMA_IDLE && !busy_q && !host_dma_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direction_q      <= DMA_TO_IMEM;
      internal_start_q <= '0;
      beats_q          <= '0;
    end else if (start) begin
      direction_q      <= command_direction;
      internal_start_q <= command_internal;
      beats_q          <= command_beats;
    end
  end

  // start checks
  logic [BEAT_ADDR_BITS:0] internal_end;
  logic [BEAT_ADDR_BITS:0] internal_limit;
  logic                    halt_fail;
  logic                    range_fail;

  assign internal_end = {1'b0, internal_start_q} + (BEAT_ADDR_BITS + 1)'(beats_q);

  always_comb begin
    unique case (direction_q)
      DMA_TO_IMEM:  internal_limit = (BEAT_ADDR_BITS + 1)'(IMEM_BEATS);
      DMA_TO_GAMMA: internal_limit = (BEAT_ADDR_BITS + 1)'(GAMMA_BEATS);
      default:      internal_limit = (BEAT_ADDR_BITS + 1)'(DMEM_BEATS);
    endcase
  end

  assign halt_fail  = direction_q == DMA_TO_IMEM && !host_dma_core_halted;
  assign range_fail = internal_end > internal_limit;

  // submodule enables
  logic error_q;

  assign to_internal = direction_q != DMA_FROM_DMEM;
  assign running = state_q == DMA_RUN && !host_dma_reset;

  logic control_reader_enable;
  logic control_writer_enable;
  logic control_writer_discard;
  logic control_target_enable;
  logic control_target_accept;
  logic buffer_clear;

  assign control_reader_enable = running && to_internal && !error_q;
  assign control_writer_enable = running && !to_internal && !error_q;
  assign control_writer_discard = host_dma_reset || state_q == DMA_DRAIN;
  assign control_target_accept = running && !to_internal;
  assign buffer_clear = start || host_dma_reset || state_q == DMA_DRAIN;

  // staging buffer
  logic                     buffer_push;
  logic [AXI_DATA_BITS-1:0] buffer_push_data;
  logic [   BURST_BITS-1:0] buffer_reserve;
  logic [  CREDIT_BITS-1:0] buffer_credit;
  logic                     buffer_valid;
  logic                     buffer_pop;
  logic [AXI_DATA_BITS-1:0] buffer_data;
  logic                     buffer_empty;
  logic                     buffer_full;

  logic [   BURST_BITS-1:0] reader_buffer_reserve;
  logic                     reader_buffer_push;
  logic                     reader_control_error;
  logic [AXI_ADDR_BITS-1:0] reader_control_error_address;
  logic                     reader_control_idle;

  logic                     writer_buffer_pop;
  logic                     writer_control_error;
  logic [AXI_ADDR_BITS-1:0] writer_control_error_address;
  logic                     writer_control_issued;
  logic                     writer_control_idle;

  logic                     target_buffer_pop;
  logic                     target_buffer_reserve;
  logic                     target_buffer_push;
  logic [AXI_DATA_BITS-1:0] target_buffer_data;
  logic                     target_control_issued;
  logic                     target_control_empty;
  logic                     target_control_idle;

  // no data-memory read follows a write error, even in its own cycle
  assign control_target_enable = running && (to_internal || (!error_q && !writer_control_error));

  assign buffer_push = reader_buffer_push || target_buffer_push;
  assign buffer_push_data = to_internal ? m_axi_rdata : target_buffer_data;
  assign buffer_reserve = reader_buffer_reserve | BURST_BITS'(target_buffer_reserve);
  assign buffer_pop = to_internal ? target_buffer_pop : writer_buffer_pop;

  fbd_dma_buffer u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (buffer_clear),
      .push     (buffer_push),
      .push_data(buffer_push_data),
      .reserve  (buffer_reserve),
      .credit   (buffer_credit),
      .pop_valid(buffer_valid),
      .pop_ready(buffer_pop),
      .pop_data (buffer_data),
      .empty    (buffer_empty),
      .full     (buffer_full)
  );

  fbd_dma_reader u_reader (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .control_reader_load         (start),
      .control_reader_address      (command_source),
      .control_reader_beats        (command_beats),
      .control_reader_enable       (control_reader_enable),
      .buffer_reader_credit        (buffer_credit),
      .reader_buffer_reserve       (reader_buffer_reserve),
      .reader_buffer_push          (reader_buffer_push),
      .reader_control_error        (reader_control_error),
      .reader_control_error_address(reader_control_error_address),
      .reader_control_idle         (reader_control_idle),
      .m_axi_arid                  (m_axi_arid),
      .m_axi_araddr                (m_axi_araddr),
      .m_axi_arlen                 (m_axi_arlen),
      .m_axi_arsize                (m_axi_arsize),
      .m_axi_arburst               (m_axi_arburst),
      .m_axi_arvalid               (m_axi_arvalid),
      .m_axi_arready               (m_axi_arready),
      .m_axi_rresp                 (m_axi_rresp),
      .m_axi_rlast                 (m_axi_rlast),
      .m_axi_rvalid                (m_axi_rvalid),
      .m_axi_rready                (m_axi_rready)
  );

  fbd_dma_writer u_writer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .control_writer_load         (start),
      .control_writer_address      (command_destination),
      .control_writer_beats        (command_beats),
      .control_writer_enable       (control_writer_enable),
      .control_writer_discard      (control_writer_discard),
      .buffer_writer_push          (target_buffer_push),
      .buffer_writer_valid         (buffer_valid),
      .buffer_writer_data          (buffer_data),
      .writer_buffer_pop           (writer_buffer_pop),
      .writer_control_error        (writer_control_error),
      .writer_control_error_address(writer_control_error_address),
      .writer_control_issued       (writer_control_issued),
      .writer_control_idle         (writer_control_idle),
      .m_axi_awid                  (m_axi_awid),
      .m_axi_awaddr                (m_axi_awaddr),
      .m_axi_awlen                 (m_axi_awlen),
      .m_axi_awsize                (m_axi_awsize),
      .m_axi_awburst               (m_axi_awburst),
      .m_axi_awvalid               (m_axi_awvalid),
      .m_axi_awready               (m_axi_awready),
      .m_axi_wdata                 (m_axi_wdata),
      .m_axi_wstrb                 (m_axi_wstrb),
      .m_axi_wlast                 (m_axi_wlast),
      .m_axi_wvalid                (m_axi_wvalid),
      .m_axi_wready                (m_axi_wready),
      .m_axi_bresp                 (m_axi_bresp),
      .m_axi_bvalid                (m_axi_bvalid),
      .m_axi_bready                (m_axi_bready)
  );

  fbd_dma_target u_target (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .control_target_load     (start),
      .control_target_direction(command_direction),
      .control_target_address  (command_internal[INTERNAL_ADDR_BITS-1:0]),
      .control_target_beats    (command_beats),
      .control_target_enable   (control_target_enable),
      .control_target_accept   (control_target_accept),
      .buffer_target_valid     (buffer_valid),
      .buffer_target_data      (buffer_data),
      .buffer_target_credit    (buffer_credit),
      .target_buffer_pop       (target_buffer_pop),
      .target_buffer_reserve   (target_buffer_reserve),
      .target_buffer_push      (target_buffer_push),
      .target_buffer_data      (target_buffer_data),
      .target_control_issued   (target_control_issued),
      .target_control_empty    (target_control_empty),
      .target_control_idle     (target_control_idle),
      .dma_host_imem_write     (dma_host_imem_write),
      .dma_host_imem_address   (dma_host_imem_address),
      .dma_host_imem_wdata     (dma_host_imem_wdata),
      .host_dma_imem_ready     (host_dma_imem_ready),
      .dma_host_gamma_write    (dma_host_gamma_write),
      .dma_host_gamma_address  (dma_host_gamma_address),
      .dma_host_gamma_wdata    (dma_host_gamma_wdata),
      .host_dma_gamma_ready    (host_dma_gamma_ready),
      .dma_dmem_req_valid      (dma_dmem_req_valid),
      .dma_dmem_req            (dma_dmem_req),
      .dmem_dma_req_ready      (dmem_dma_req_ready),
      .dmem_dma_rsp_valid      (dmem_dma_rsp_valid),
      .dmem_dma_rsp            (dmem_dma_rsp)
  );

  // first response error
  logic                     error_write_q;
  logic [AXI_ADDR_BITS-1:0] error_address_q;
  logic                     error_seen;

  assign error_seen = reader_control_error || writer_control_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q         <= 1'b0;
      error_write_q   <= 1'b0;
      error_address_q <= '0;
    end else if (start) begin
      error_q         <= 1'b0;
      error_write_q   <= 1'b0;
      error_address_q <= '0;
    end else if (error_seen && !error_q) begin
      error_q <= 1'b1;
      error_write_q <= writer_control_error;
      error_address_q <= writer_control_error ? writer_control_error_address :
          reader_control_error_address;
    end
  end

  // end of a transfer
  logic drained;
  logic transfer_done;
  logic transfer_failed;

  assign drained = reader_control_idle && writer_control_idle && target_control_idle;
  assign transfer_done = !error_q && (to_internal ?
      target_control_issued && target_control_empty :
      writer_control_issued && writer_control_idle);
  assign transfer_failed = error_q && (to_internal ?
      reader_control_idle && buffer_empty && target_control_empty :
      writer_control_idle && target_control_idle);

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= DMA_IDLE;
      busy_q          <= 1'b0;
      dma_host_finish <= 1'b0;
      dma_host_result <= '0;
    end else begin
      dma_host_finish <= 1'b0;
      if (dma_host_finish) begin
        busy_q <= 1'b0;
      end

      unique case (state_q)
        DMA_IDLE: begin
          if (host_dma_reset) begin
            state_q <= DMA_DRAIN;
          end else if (start) begin
            state_q <= DMA_CHECK;
            busy_q  <= 1'b1;
          end
        end

        DMA_CHECK: begin
          if (host_dma_reset) begin
            state_q <= DMA_DRAIN;
          end else if (halt_fail) begin
            state_q         <= DMA_IDLE;
            dma_host_finish <= 1'b1;
            dma_host_result <= '{error_write: 1'b0, kind: DMA_ERROR_HALT, error_address: '0};
          end else if (range_fail) begin
            state_q <= DMA_IDLE;
            dma_host_finish <= 1'b1;
            dma_host_result <= '{
                error_write: 1'b0,
                kind: DMA_ERROR_RANGE,
                error_address: {internal_start_q, BEAT_OFFSET_BITS'(0)}
            };
          end else if (beats_q == '0) begin
            state_q         <= DMA_IDLE;
            dma_host_finish <= 1'b1;
            dma_host_result <= '0;
          end else begin
            state_q <= DMA_RUN;
          end
        end

        DMA_RUN: begin
          if (host_dma_reset) begin
            state_q <= DMA_DRAIN;
          end else if (transfer_done || transfer_failed) begin
            state_q <= DMA_IDLE;
            dma_host_finish <= 1'b1;
            dma_host_result <= '{
                error_write: error_write_q,
                kind: error_q ? DMA_ERROR_RESPONSE : DMA_ERROR_NONE,
                error_address: error_address_q
            };
          end
        end

        default: begin
          if (!host_dma_reset && drained) begin
            state_q <= DMA_IDLE;
            busy_q  <= 1'b0;
          end
        end
      endcase
    end
  end

  assign dma_host_busy = busy_q;
  assign dma_host_draining = state_q == DMA_DRAIN;

  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid, m_axi_rid, buffer_full};

endmodule
