module fbd_dma_reader
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       control_reader_load,
    input logic [ BEAT_ADDR_BITS-1:0] control_reader_address,
    input logic [BEAT_COUNT_BITS-1:0] control_reader_beats,
    input logic                       control_reader_enable,

    input  logic [CREDIT_BITS-1:0] buffer_reader_credit,
    output logic [ BURST_BITS-1:0] reader_buffer_reserve,
    output logic                   reader_buffer_push,

    output logic                     reader_control_error,
    output logic [AXI_ADDR_BITS-1:0] reader_control_error_address,
    output logic                     reader_control_idle,

    output logic [AXI_ID_BITS-1:0] m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);

  logic [  BEAT_ADDR_BITS-1:0] request_address_q;
  logic [ BEAT_COUNT_BITS-1:0] request_remaining_q;
  logic [  BEAT_ADDR_BITS-1:0] response_address_q;
  logic [OUTSTANDING_BITS-1:0] outstanding_q;
  logic [      BURST_BITS-1:0] burst;
  logic                        issue;
  logic                        response;
  logic                        response_error;
  logic                        burst_end;
  logic                        ready_q;

  assign burst = burst_beats(request_address_q[PAGE_BITS-1:0], request_remaining_q);

  assign response = m_axi_rvalid && m_axi_rready;
  assign response_error = response && m_axi_rresp[1];
  assign burst_end = response && m_axi_rlast && outstanding_q != '0;

  // No AR is offered in the cycle of an error response, so none follows it.
  assign issue = control_reader_enable && !response_error && request_remaining_q != '0 &&
      outstanding_q < OUTSTANDING_BITS'(DMA_MAX_READS) &&
      buffer_reader_credit >= CREDIT_BITS'(burst) && (!m_axi_arvalid || m_axi_arready);

  assign reader_buffer_reserve = issue ? burst : '0;

  // transfer position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_address_q   <= '0;
      request_remaining_q <= '0;
    end else if (control_reader_load) begin
      request_address_q   <= control_reader_address;
      request_remaining_q <= control_reader_beats;
    end else if (issue) begin
      request_address_q   <= request_address_q + BEAT_ADDR_BITS'(burst);
      request_remaining_q <= request_remaining_q - BEAT_COUNT_BITS'(burst);
    end
  end

  // address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (issue) begin
      m_axi_arvalid <= 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_axi_araddr <= {request_address_q, BEAT_OFFSET_BITS'(0)};
      m_axi_arlen  <= 8'(burst - 1'b1);
    end
  end

  assign m_axi_arid    = '0;
  assign m_axi_arsize  = 3'(BEAT_OFFSET_BITS);
  assign m_axi_arburst = 2'b01;

  // bursts from AR offer to last R beat, cleared by rst_n only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (issue != burst_end) begin
      outstanding_q <= issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // data channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign m_axi_rready = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_address_q <= '0;
    end else if (control_reader_load) begin
      response_address_q <= control_reader_address;
    end else if (response) begin
      response_address_q <= response_address_q + 1'b1;
    end
  end

  assign reader_buffer_push = response && control_reader_enable && !m_axi_rresp[1];
  assign reader_control_error = response_error && control_reader_enable;
  assign reader_control_error_address = {response_address_q, BEAT_OFFSET_BITS'(0)};
  assign reader_control_idle = outstanding_q == '0;

  logic unused_response;
  assign unused_response = m_axi_rresp[0];

endmodule
