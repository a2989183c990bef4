module fbd_dma_writer
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       control_writer_load,
    input logic [ BEAT_ADDR_BITS-1:0] control_writer_address,
    input logic [BEAT_COUNT_BITS-1:0] control_writer_beats,
    input logic                       control_writer_enable,
    input logic                       control_writer_discard,

    input  logic                     buffer_writer_push,
    input  logic                     buffer_writer_valid,
    input  logic [AXI_DATA_BITS-1:0] buffer_writer_data,
    output logic                     writer_buffer_pop,

    output logic                     writer_control_error,
    output logic [AXI_ADDR_BITS-1:0] writer_control_error_address,
    output logic                     writer_control_issued,
    output logic                     writer_control_idle,

    output logic [AXI_ID_BITS-1:0] m_axi_awid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready
);

  logic [  BEAT_ADDR_BITS-1:0] request_address_q;
  logic [ BEAT_COUNT_BITS-1:0] request_remaining_q;
  logic [     CREDIT_BITS-1:0] available_q;
  logic [OUTSTANDING_BITS-1:0] outstanding_q;
  logic [      BURST_BITS-1:0] burst;
  logic                        issue;
  logic                        address_accepted;
  logic                        response;
  logic                        response_error;
  logic                        response_counted;
  logic                        ready_q;

  assign burst = burst_beats(request_address_q[PAGE_BITS-1:0], request_remaining_q);

  assign address_accepted = m_axi_awvalid && m_axi_awready;
  assign response = m_axi_bvalid && m_axi_bready;
  assign response_error = response && m_axi_bresp[1];
  assign response_counted = response && outstanding_q != '0;

  // An AW is offered only once every beat of its burst sits in the buffer, so its
  // W beats never wait on the data memory.
  assign issue = control_writer_enable && !response_error && request_remaining_q != '0 &&
      outstanding_q < OUTSTANDING_BITS'(DMA_MAX_WRITES) &&
      available_q >= CREDIT_BITS'(burst) && (!m_axi_awvalid || m_axi_awready);

  // transfer position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_address_q   <= '0;
      request_remaining_q <= '0;
    end else if (control_writer_load) begin
      request_address_q   <= control_writer_address;
      request_remaining_q <= control_writer_beats;
    end else if (issue) begin
      request_address_q   <= request_address_q + BEAT_ADDR_BITS'(burst);
      request_remaining_q <= request_remaining_q - BEAT_COUNT_BITS'(burst);
    end
  end

  // buffered beats not yet covered by an AW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q <= '0;
    end else if (control_writer_load) begin
      available_q <= '0;
    end else begin
      available_q <= available_q + CREDIT_BITS'(buffer_writer_push) -
          (issue ? CREDIT_BITS'(burst) : '0);
    end
  end

  // address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
    end else if (issue) begin
      m_axi_awvalid <= 1'b1;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_awaddr <= {request_address_q, BEAT_OFFSET_BITS'(0)};
      m_axi_awlen  <= 8'(burst - 1'b1);
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'(BEAT_OFFSET_BITS);
  assign m_axi_awburst = 2'b01;

  // bursts from AW offer to B response, cleared by rst_n only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (issue != response_counted) begin
      outstanding_q <= issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // accepted bursts, lengths for the W beats and addresses for the B responses
  localparam int unsigned FIFO_COUNT_BITS = $clog2(DMA_MAX_WRITES) + 1;

  logic                        length_valid;
  logic [BURST_INDEX_BITS-1:0] length_head;
  logic                        length_pop;
  logic                        length_push_ready;
  logic                        address_valid;
  logic [  BEAT_ADDR_BITS-1:0] address_head;
  logic                        address_push_ready;
  logic [ FIFO_COUNT_BITS-1:0] length_count;
  logic [ FIFO_COUNT_BITS-1:0] length_free;
  logic [ FIFO_COUNT_BITS-1:0] address_count;
  logic [ FIFO_COUNT_BITS-1:0] address_free;

  fbd_fifo #(
      .WIDTH(BURST_INDEX_BITS),
      .DEPTH(DMA_MAX_WRITES)
  ) u_lengths (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(address_accepted),
      .push_ready(length_push_ready),
      .push_data (m_axi_awlen[BURST_INDEX_BITS-1:0]),
      .pop_valid (length_valid),
      .pop_ready (length_pop),
      .pop_data  (length_head),
      .count     (length_count),
      .free_count(length_free)
  );

  fbd_fifo #(
      .WIDTH(BEAT_ADDR_BITS),
      .DEPTH(DMA_MAX_WRITES)
  ) u_addresses (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(address_accepted),
      .push_ready(address_push_ready),
      .push_data (m_axi_awaddr[AXI_ADDR_BITS-1:BEAT_OFFSET_BITS]),
      .pop_valid (address_valid),
      .pop_ready (response),
      .pop_data  (address_head),
      .count     (address_count),
      .free_count(address_free)
  );

  // data channel
  logic [BURST_INDEX_BITS-1:0] beat_q;
  logic                        beat_last;
  logic                        beat_load;

  assign beat_last = beat_q == length_head;
  assign beat_load = (!m_axi_wvalid || m_axi_wready) && length_valid &&
      (control_writer_discard || buffer_writer_valid);
  assign length_pop = beat_load && beat_last;
  assign writer_buffer_pop = beat_load && !control_writer_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_load) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
    end else if (beat_load) begin
      m_axi_wvalid <= 1'b1;
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  // Beats owed after a DMA soft reset keep their place and wlast but write nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wstrb <= '0;
      m_axi_wlast <= 1'b0;
    end else if (beat_load) begin
      m_axi_wstrb <= control_writer_discard ? '0 : '1;
      m_axi_wlast <= beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (writer_buffer_pop) begin
      m_axi_wdata <= buffer_writer_data;
    end
  end

  // response channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign m_axi_bready = ready_q;

  assign writer_control_error = response_error && control_writer_enable;
  assign writer_control_error_address = {address_head, BEAT_OFFSET_BITS'(0)};
  assign writer_control_issued = request_remaining_q == '0;
  assign writer_control_idle = outstanding_q == '0 && !length_valid && !m_axi_wvalid;

  logic unused_fifo;
  assign unused_fifo = ^{length_push_ready, address_push_ready, address_valid, length_count, length_free,
      address_count, address_free, m_axi_bresp[0]};

endmodule
