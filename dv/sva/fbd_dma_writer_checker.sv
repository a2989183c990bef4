module fbd_dma_writer_checker
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       control_writer_load,
    input logic                       control_writer_enable,
    input logic                       control_writer_discard,
    input logic                       buffer_writer_push,
    input logic                       buffer_writer_valid,
    input logic                       writer_buffer_pop,
    input logic                       writer_control_idle,
    input logic                       issue,
    input logic [     BURST_BITS-1:0] burst,
    input logic [    AXI_ID_BITS-1:0] m_axi_awid,
    input logic [  AXI_ADDR_BITS-1:0] m_axi_awaddr,
    input logic [                7:0] m_axi_awlen,
    input logic [                2:0] m_axi_awsize,
    input logic [                1:0] m_axi_awburst,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned TallyBits = 32;

  // accepted AWs waiting for W beats, then bursts waiting for B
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
      if (data_accept && accepted != '0) begin
        beat_q <= burst_last ? '0 : beat_q + 1'b1;
        if (burst_last) begin
          queue_read_q <= queue_read_q + 1'b1;
        end
      end
      awaiting_response_q <= awaiting_response_q + (QueueBits + 1)'(data_accept && burst_last) -
          (QueueBits + 1)'(response && awaiting_response_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (address_accept) begin
      queue_length_q[queue_write_q[QueueBits-1:0]] <= m_axi_awlen[3:0];
    end
  end

  // beats issued, sent and pushed since the command
  logic [TallyBits-1:0] issued_q;
  logic [TallyBits-1:0] sent_q;
  logic [TallyBits-1:0] pushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      sent_q   <= '0;
      pushed_q <= '0;
    end else if (control_writer_load) begin
      issued_q <= '0;
      sent_q   <= '0;
      pushed_q <= '0;
    end else begin
      issued_q <= issued_q + (issue ? TallyBits'(burst) : '0);
      sent_q   <= sent_q + TallyBits'(data_accept);
      pushed_q <= pushed_q + TallyBits'(buffer_writer_push);
    end
  end

  // W beats owed to accepted AWs
  logic [TallyBits-1:0] owed;

  always_comb begin
    owed = (m_axi_awvalid ? TallyBits'(m_axi_awlen) + TallyBits'(1) : '0) - TallyBits'(beat_q);
    for (int place = 0; place < QueueDepth; place++) begin
      if ((QueueBits + 1)'(place) < accepted) begin
        owed = owed + TallyBits'(queue_length_q[queue_read_q[QueueBits-1:0] + QueueBits'(place)]) +
            TallyBits'(1);
      end
    end
  end

  logic [4:0] outstanding;

  assign outstanding = 5'(accepted) + 5'(awaiting_response_q) + 5'(m_axi_awvalid);

  // slave order of B responses
  assert_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> awaiting_response_q != '0);

  // a command only reaches an idle writer
  assert_load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      control_writer_load |-> writer_control_idle && !control_writer_enable);

  // at most four writes outstanding
  assert_writes_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 5'(DMA_MAX_WRITES));

  // burst shape, and no burst across a 4 KB boundary
  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awlen < 8'(DMA_MAX_BURST) && m_axi_awaddr[3:0] == '0 &&
      {1'b0, m_axi_awaddr[11:4]} + 9'(m_axi_awlen) < 9'd256 &&
      m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && m_axi_awid == '0);

  assert_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  assert_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // W beats only for accepted AWs, wlast on the last, strobes whole
  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> accepted != '0);

  assert_wlast_placed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == burst_last);

  assert_strobe_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wstrb == '1 || m_axi_wstrb == '0);

  assert_pop_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_buffer_pop |-> buffer_writer_valid && !control_writer_discard);

  // an AW covers beats already buffered, and every W beat of an issued burst is sent or owed
  assert_aw_covered :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q <= pushed_q);

  assert_beats_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q == sent_q + owed);

  assert_nothing_owed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_control_idle |-> outstanding == '0 && owed == '0 && !m_axi_wvalid);

endmodule

bind fbd_dma_writer fbd_dma_writer_checker u_fbd_dma_writer_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .control_writer_load   (control_writer_load),
    .control_writer_enable (control_writer_enable),
    .control_writer_discard(control_writer_discard),
    .buffer_writer_push    (buffer_writer_push),
    .buffer_writer_valid   (buffer_writer_valid),
    .writer_buffer_pop     (writer_buffer_pop),
    .writer_control_idle   (writer_control_idle),
    .issue                 (issue),
    .burst                 (burst),
    .m_axi_awid            (m_axi_awid),
    .m_axi_awaddr          (m_axi_awaddr),
    .m_axi_awlen           (m_axi_awlen),
    .m_axi_awsize          (m_axi_awsize),
    .m_axi_awburst         (m_axi_awburst),
    .m_axi_awvalid         (m_axi_awvalid),
    .m_axi_awready         (m_axi_awready),
    .m_axi_wstrb           (m_axi_wstrb),
    .m_axi_wlast           (m_axi_wlast),
    .m_axi_wvalid          (m_axi_wvalid),
    .m_axi_wready          (m_axi_wready),
    .m_axi_bvalid          (m_axi_bvalid),
    .m_axi_bready          (m_axi_bready)
);
