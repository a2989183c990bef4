module fbd_dma_writer_formal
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
    input logic                       buffer_writer_push,
    input logic                       buffer_writer_valid,
    input logic [  AXI_DATA_BITS-1:0] buffer_writer_data,

    input logic       m_axi_awready,
    input logic       m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic       m_axi_bvalid
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned TallyBits = 8;

  logic                       writer_buffer_pop;
  logic                       writer_control_error;
  logic [  AXI_ADDR_BITS-1:0] writer_control_error_address;
  logic                       writer_control_issued;
  logic                       writer_control_idle;
  logic [    AXI_ID_BITS-1:0] m_axi_awid;
  logic [  AXI_ADDR_BITS-1:0] m_axi_awaddr;
  logic [                7:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic                       m_axi_awvalid;
  logic [  AXI_DATA_BITS-1:0] m_axi_wdata;
  logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_wvalid;
  logic                       m_axi_bready;

  fbd_dma_writer u_writer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .control_writer_load         (control_writer_load),
      .control_writer_address      (control_writer_address),
      .control_writer_beats        (control_writer_beats),
      .control_writer_enable       (control_writer_enable),
      .control_writer_discard      (control_writer_discard),
      .buffer_writer_push          (buffer_writer_push),
      .buffer_writer_valid         (buffer_writer_valid),
      .buffer_writer_data          (buffer_writer_data),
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

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // system memory slave: accepted AWs waiting for W beats, then bursts waiting for B
  logic [QueueBits:0] queue_write_q;
  logic [QueueBits:0] queue_read_q;
  logic [        3:0] queue_length_q      [QueueDepth];
  logic [        3:0] beat_q;
  logic [        3:0] head_length;
  logic [QueueBits:0] accepted;
  logic [QueueBits:0] awaiting_response_q;
  logic               address_accept;
  logic               data_accept;
  logic               response;
  logic               burst_last;

  assign address_accept = m_axi_awvalid && m_axi_awready;
  assign data_accept = m_axi_wvalid && m_axi_wready;
  assign response = m_axi_bvalid && m_axi_bready;
  assign accepted = queue_write_q - queue_read_q;
  assign head_length = queue_length_q[queue_read_q[QueueBits-1:0]];
  assign burst_last = beat_q == head_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q       <= '0;
      queue_read_q        <= '0;
      beat_q              <= '0;
      awaiting_response_q <= '0;
    end else begin
      if (address_accept) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (data_accept) begin
        beat_q <= burst_last ? '0 : beat_q + 1'b1;
        if (burst_last) begin
          queue_read_q <= queue_read_q + 1'b1;
        end
      end
      awaiting_response_q <= awaiting_response_q + (QueueBits + 1)'(data_accept && burst_last) -
          (QueueBits + 1)'(response);
    end
  end

  always_ff @(posedge clk) begin
    if (address_accept) begin
      queue_length_q[queue_write_q[QueueBits-1:0]] <= m_axi_awlen[3:0];
    end
  end

  // beats pushed into and popped from the staging buffer since the command
  logic [TallyBits-1:0] issued_q;
  logic [TallyBits-1:0] pushed_q;
  logic [TallyBits-1:0] popped_q;
  logic [TallyBits-1:0] loaded_q;
  logic                 issue;

  assign issue = u_writer.issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      pushed_q <= '0;
      popped_q <= '0;
      loaded_q <= '0;
    end else if (control_writer_load) begin
      issued_q <= '0;
      pushed_q <= '0;
      popped_q <= '0;
      loaded_q <= TallyBits'(control_writer_beats);
    end else begin
      issued_q <= issued_q + (issue ? TallyBits'(u_writer.burst) : '0);
      pushed_q <= pushed_q + TallyBits'(buffer_writer_push);
      popped_q <= popped_q + TallyBits'(writer_buffer_pop);
    end
  end

  // slave, buffer and command rules
  always_comb begin
    if (rst_n) begin
`ifdef FORMAL_DATA
      assume (!m_axi_bvalid || awaiting_response_q != '0);
      assume (!buffer_writer_valid || pushed_q != popped_q);
`endif
      assume (!control_writer_load || (writer_control_idle && !control_writer_enable));
      assume (control_writer_beats < BEAT_COUNT_BITS'(1 << (TallyBits - 2)));
      assume (!buffer_writer_push || pushed_q < loaded_q);
    end
  end

  // AW and W held until their handshakes
  logic                       aw_waiting_q;
  logic [  AXI_ADDR_BITS-1:0] aw_address_q;
  logic [                7:0] aw_length_q;
  logic                       w_waiting_q;
  logic [AXI_DATA_BITS/8-1:0] w_strobe_q;
  logic                       w_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting_q <= 1'b0;
      w_waiting_q  <= 1'b0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      w_waiting_q  <= m_axi_wvalid && !m_axi_wready;
    end
  end

  always_ff @(posedge clk) begin
    aw_address_q <= m_axi_awaddr;
    aw_length_q  <= m_axi_awlen;
    w_strobe_q   <= m_axi_wstrb;
    w_last_q     <= m_axi_wlast;
  end

  logic [4:0] outstanding;
  logic       wlast_offered;
  localparam int unsigned FIFO_COUNT_BITS = $clog2(DMA_MAX_WRITES) + 1;

  assign wlast_offered = m_axi_wvalid && m_axi_wlast;

  assign outstanding   = 5'(accepted) + 5'(awaiting_response_q) + 5'(m_axi_awvalid);

  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef FORMAL_ADDRESS
      // at most four writes outstanding, counted by the writer from AW offer to B
      assert (u_writer.outstanding_q <= OUTSTANDING_BITS'(DMA_MAX_WRITES));

      // burst shape, and no burst across a 4 KB boundary
      if (m_axi_awvalid) begin
        assert (m_axi_awlen < 8'(DMA_MAX_BURST));
        assert (m_axi_awaddr[3:0] == '0);
        assert ({1'b0, m_axi_awaddr[11:4]} + 9'(m_axi_awlen) < 9'd256);
        assert (m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && m_axi_awid == '0);
      end
      assert (!aw_waiting_q || (m_axi_awvalid && m_axi_awaddr == aw_address_q &&
                                m_axi_awlen == aw_length_q));
`endif
`ifdef FORMAL_BUFFERED
      // an AW covers beats already buffered
      assert (issued_q <= pushed_q);

      // inductive strengthening
      assert (loaded_q < TallyBits'(1 << (TallyBits - 2)));
      assert (u_writer.request_remaining_q <= BEAT_COUNT_BITS'(loaded_q));
      assert (issued_q + TallyBits'(u_writer.request_remaining_q) == loaded_q);
      assert (pushed_q <= loaded_q);
      assert (u_writer.available_q == CREDIT_BITS'(pushed_q - issued_q));
`endif
`ifdef FORMAL_DATA
      // at most four writes outstanding, counted at the bus
      assert (outstanding <= 5'(DMA_MAX_WRITES));
      assert (u_writer.outstanding_q == OUTSTANDING_BITS'(outstanding));

      // W beats only for accepted AWs, held, wlast on the last, strobes whole
      assert (!m_axi_wvalid || accepted != '0);
      assert (!m_axi_wvalid || m_axi_wlast == burst_last);
      assert (!w_waiting_q || (m_axi_wvalid && m_axi_wstrb == w_strobe_q &&
                               m_axi_wlast == w_last_q));
      assert (!m_axi_wvalid || m_axi_wstrb == '1 || m_axi_wstrb == '0);
      assert (!writer_buffer_pop || (buffer_writer_valid && !control_writer_discard));

      // idle only when every accepted AW has sent its last W beat and had its B
      assert (!writer_control_idle || (outstanding == '0 && !m_axi_wvalid));

      // inductive strengthening
      assert (!m_axi_awvalid || m_axi_awlen < 8'(DMA_MAX_BURST));
      assert (accepted <= (QueueBits + 1)'(DMA_MAX_WRITES));
      assert (accepted == '0 ? beat_q == '0 : beat_q <= head_length);
      assert (accepted == (QueueBits + 1)'(u_writer.length_count) + (QueueBits + 1)'(wlast_offered));
      assert (u_writer.address_count == FIFO_COUNT_BITS'(accepted + awaiting_response_q));
      assert (u_writer.beat_q == (m_axi_wvalid ? (m_axi_wlast ? 4'd0 : beat_q + 4'd1) : beat_q));
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (entry < int'(u_writer.length_count)) begin
          assert (u_writer.u_lengths.storage_q[u_writer.u_lengths.read_pointer_q[1:0] + 2'(entry)] ==
                  queue_length_q[queue_read_q[QueueBits-1:0] + QueueBits'(entry) +
                                 QueueBits'(wlast_offered)]);
        end
      end
`endif
    end
  end

endmodule
