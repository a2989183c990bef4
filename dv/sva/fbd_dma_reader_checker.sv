module fbd_dma_reader_checker
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     control_reader_load,
    input logic                     control_reader_enable,
    input logic [  CREDIT_BITS-1:0] buffer_reader_credit,
    input logic [   BURST_BITS-1:0] reader_buffer_reserve,
    input logic                     reader_buffer_push,
    input logic                     reader_control_idle,
    input logic                     issue,
    input logic [   BURST_BITS-1:0] burst,
    input logic [  AXI_ID_BITS-1:0] m_axi_arid,
    input logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic [              2:0] m_axi_arsize,
    input logic [              1:0] m_axi_arburst,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic                     m_axi_rlast,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned TallyBits = 32;

  // accepted bursts in order, and the beat reached in the oldest
  logic [QueueBits:0] queue_write_q;
  logic [QueueBits:0] queue_read_q;
  logic [        3:0] queue_length_q [QueueDepth];
  logic [        3:0] beat_q;
  logic [        3:0] head_length;
  logic [QueueBits:0] accepted;
  logic               address_accept;
  logic               beat;
  logic               burst_last;

  assign address_accept = m_axi_arvalid && m_axi_arready;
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
      if (beat && accepted != '0) begin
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

  // beats issued, received, reserved and pushed since the command
  logic [TallyBits-1:0] issued_q;
  logic [TallyBits-1:0] received_q;
  logic [TallyBits-1:0] reserved_q;
  logic [TallyBits-1:0] pushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q   <= '0;
      received_q <= '0;
      reserved_q <= '0;
      pushed_q   <= '0;
    end else if (control_reader_load) begin
      issued_q   <= '0;
      received_q <= '0;
      reserved_q <= '0;
      pushed_q   <= '0;
    end else begin
      issued_q   <= issued_q + (issue ? TallyBits'(burst) : '0);
      received_q <= received_q + TallyBits'(beat);
      reserved_q <= reserved_q + TallyBits'(reader_buffer_reserve);
      pushed_q   <= pushed_q + TallyBits'(reader_buffer_push);
    end
  end

  // beats still owed by the slave
  logic [TallyBits-1:0] owed;

  always_comb begin
    owed = (m_axi_arvalid ? TallyBits'(m_axi_arlen) + TallyBits'(1) : '0) - TallyBits'(beat_q);
    for (int place = 0; place < QueueDepth; place++) begin
      if ((QueueBits + 1)'(place) < accepted) begin
        owed = owed + TallyBits'(queue_length_q[queue_read_q[QueueBits-1:0] + QueueBits'(place)]) +
            TallyBits'(1);
      end
    end
  end

  logic [4:0] outstanding;

  assign outstanding = 5'(accepted) + 5'(m_axi_arvalid);

  // slave order of R beats
  assert_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> accepted != '0);

  assert_rlast_placed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rlast == burst_last);

  // a command only reaches an idle reader
  assert_load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      control_reader_load |-> reader_control_idle && !control_reader_enable);

  // at most four reads outstanding
  assert_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 5'(DMA_MAX_READS));

  // burst shape, and no burst across a 4 KB boundary
  assert_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arlen < 8'(DMA_MAX_BURST) && m_axi_araddr[3:0] == '0 &&
      {1'b0, m_axi_araddr[11:4]} + 9'(m_axi_arlen) < 9'd256 &&
      m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 && m_axi_arid == '0);

  assert_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  // idle only when nothing is offered or owed, and reservations within the credit
  assert_idle_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) reader_control_idle == (outstanding == '0));

  assert_reserve_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      CREDIT_BITS'(reader_buffer_reserve) <= buffer_reader_credit);

  // every issued beat is received or owed, and a push fills a reserved slot
  assert_beats_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q == received_q + owed);

  assert_reserved_is_issued :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q == issued_q);

  assert_push_received :
  assert property (@(posedge clk) disable iff (!rst_n) pushed_q <= received_q);

  assert_nothing_owed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reader_control_idle |-> owed == '0);

endmodule

bind fbd_dma_reader fbd_dma_reader_checker u_fbd_dma_reader_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .control_reader_load  (control_reader_load),
    .control_reader_enable(control_reader_enable),
    .buffer_reader_credit (buffer_reader_credit),
    .reader_buffer_reserve(reader_buffer_reserve),
    .reader_buffer_push   (reader_buffer_push),
    .reader_control_idle  (reader_control_idle),
    .issue                (issue),
    .burst                (burst),
    .m_axi_arid           (m_axi_arid),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_arlen          (m_axi_arlen),
    .m_axi_arsize         (m_axi_arsize),
    .m_axi_arburst        (m_axi_arburst),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_rlast          (m_axi_rlast),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready)
);
