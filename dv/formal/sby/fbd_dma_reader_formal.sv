module fbd_dma_reader_formal
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       control_reader_load,
    input logic [ BEAT_ADDR_BITS-1:0] control_reader_address,
    input logic [BEAT_COUNT_BITS-1:0] control_reader_beats,
    input logic                       control_reader_enable,
    input logic [    CREDIT_BITS-1:0] buffer_reader_credit,

    input logic       m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_rlast,
    input logic       m_axi_rvalid
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueBits = $clog2(QueueDepth);

  logic [   BURST_BITS-1:0] reader_buffer_reserve;
  logic                     reader_buffer_push;
  logic                     reader_control_error;
  logic [AXI_ADDR_BITS-1:0] reader_control_error_address;
  logic                     reader_control_idle;
  logic [  AXI_ID_BITS-1:0] m_axi_arid;
  logic [AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic [              7:0] m_axi_arlen;
  logic [              2:0] m_axi_arsize;
  logic [              1:0] m_axi_arburst;
  logic                     m_axi_arvalid;
  logic                     m_axi_rready;

  fbd_dma_reader u_reader (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .control_reader_load         (control_reader_load),
      .control_reader_address      (control_reader_address),
      .control_reader_beats        (control_reader_beats),
      .control_reader_enable       (control_reader_enable),
      .buffer_reader_credit        (buffer_reader_credit),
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

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // system memory slave, one queue entry per accepted AR
  logic [QueueBits:0] queue_write_q;
  logic [QueueBits:0] queue_read_q;
  logic [        3:0] queue_length_q [QueueDepth];
  logic [        3:0] beat_q;
  logic [        3:0] head_length;
  logic [QueueBits:0] accepted;
  logic               address_accept;
  logic               issue;
  logic               beat;
  logic               burst_last;

  assign address_accept = m_axi_arvalid && m_axi_arready;
  assign issue = u_reader.issue;
  assign beat = m_axi_rvalid && m_axi_rready;
  assign accepted = queue_write_q - queue_read_q;
  assign head_length = queue_length_q[queue_read_q[QueueBits-1:0]];
  assign burst_last = beat_q == head_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      beat_q        <= '0;
    end else begin
      if (address_accept) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (beat) begin
        beat_q <= burst_last ? '0 : beat_q + 1'b1;
        if (burst_last) begin
          queue_read_q <= queue_read_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (address_accept) begin
      queue_length_q[queue_write_q[QueueBits-1:0]] <= m_axi_arlen[3:0];
    end
  end

  // slave and command rules
  always_comb begin
    if (rst_n) begin
      assume (!m_axi_rvalid || accepted != '0);
      assume (!m_axi_rvalid || m_axi_rlast == burst_last);
      assume (!control_reader_load || (reader_control_idle && !control_reader_enable));
    end
  end

  // AR held until its handshake
  logic                     ar_waiting_q;
  logic [AXI_ADDR_BITS-1:0] ar_address_q;
  logic [              7:0] ar_length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  always_ff @(posedge clk) begin
    ar_address_q <= m_axi_araddr;
    ar_length_q  <= m_axi_arlen;
  end

  logic [4:0] outstanding;

  assign outstanding = 5'(accepted) + 5'(m_axi_arvalid);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // at most four reads outstanding
      assert (outstanding <= 5'(DMA_MAX_READS));

      // burst shape, and no burst across a 4 KB boundary
      if (m_axi_arvalid) begin
        assert (m_axi_arlen < 8'(DMA_MAX_BURST));
        assert (m_axi_araddr[3:0] == '0);
        assert ({1'b0, m_axi_araddr[11:4]} + 9'(m_axi_arlen) < 9'd256);
        assert (m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 && m_axi_arid == '0);
      end
      assert (!ar_waiting_q || (m_axi_arvalid && m_axi_araddr == ar_address_q &&
                                m_axi_arlen == ar_length_q));

      // idle only when no burst is offered or owes a beat, and reservations within the credit
      assert (reader_control_idle == (outstanding == '0));
      assert (CREDIT_BITS'(reader_buffer_reserve) <= buffer_reader_credit);
      assert (u_reader.outstanding_q == OUTSTANDING_BITS'(outstanding));

      // a burst reserves its beats as it is issued, and a push is an R beat
      assert (reader_buffer_reserve == (issue ? u_reader.burst : '0));
      assert (!reader_buffer_push || beat);
    end
  end

endmodule
