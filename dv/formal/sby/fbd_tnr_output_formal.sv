module fbd_tnr_output_formal
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = 128
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    input logic                   m_axi_awready,
    input logic                   m_axi_wready,
    input logic [AXI_ID_BITS-1:0] m_axi_bid,
    input logic [            1:0] m_axi_bresp,
    input logic                   m_axi_bvalid,

    input logic                                output_write_frame_start,
    input logic        [FRAME_NUMBER_BITS-1:0] output_write_frame_number,
    input logic                                output_write_job_valid,
    input logic        [    AXI_ADDR_BITS-1:0] output_write_job_address,
    input logic        [        BEAT_BITS-1:0] output_write_job_last_beat,
    input logic        [         ROW_BITS-1:0] output_write_job_row,
    input logic        [FRAME_NUMBER_BITS-1:0] output_write_job_frame,
    input logic                                output_write_data_valid,
    input logic        [  BEAT_PIXEL_BITS-1:0] output_write_data,
    input logic                                motion_output_vector_valid,
    input vector_out_t                         motion_output_vector
);

  localparam int unsigned QueueDepth = 32;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned DataDepth = 8;

  logic [    AXI_ID_BITS-1:0]               m_axi_awid;
  logic [  AXI_ADDR_BITS-1:0]               m_axi_awaddr;
  logic [                7:0]               m_axi_awlen;
  logic [                2:0]               m_axi_awsize;
  logic [                1:0]               m_axi_awburst;
  logic                                     m_axi_awvalid;
  logic [  AXI_DATA_BITS-1:0]               m_axi_wdata;
  logic [AXI_DATA_BITS/8-1:0]               m_axi_wstrb;
  logic                                     m_axi_wlast;
  logic                                     m_axi_wvalid;
  logic                                     m_axi_bready;
  logic                                     write_output_job_ready;
  logic [$clog2(DataDepth):0]               write_output_data_free;
  logic [                1:0]               write_output_vector_busy;
  logic                                     output_host_write_error;
  logic [  AXI_ADDR_BITS-1:0]               output_host_write_error_address;
  logic                                     output_host_drain_busy;
  logic                                     write_output_busy;
  logic [     COUNT_BITS-1:0]               output_fetch_line_count;
  logic [                1:0]               output_fetch_line_error_valid;
  logic [                1:0][ROW_BITS-1:0] output_fetch_line_error_row;
  logic [     COUNT_BITS-1:0]               output_fetch_vector_count;
  logic [                1:0]               output_fetch_vector_error_valid;
  logic [                1:0][ROW_BITS-1:0] output_fetch_vector_error_row;

  fbd_tnr_output_write #(
      .MAX_LINE  (MAX_LINE),
      .DATA_DEPTH(DataDepth)
  ) u_write (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .test_mode                      (1'b0),
      .units_clear                    (units_clear),
      .m_axi_awid                     (m_axi_awid),
      .m_axi_awaddr                   (m_axi_awaddr),
      .m_axi_awlen                    (m_axi_awlen),
      .m_axi_awsize                   (m_axi_awsize),
      .m_axi_awburst                  (m_axi_awburst),
      .m_axi_awvalid                  (m_axi_awvalid),
      .m_axi_awready                  (m_axi_awready),
      .m_axi_wdata                    (m_axi_wdata),
      .m_axi_wstrb                    (m_axi_wstrb),
      .m_axi_wlast                    (m_axi_wlast),
      .m_axi_wvalid                   (m_axi_wvalid),
      .m_axi_wready                   (m_axi_wready),
      .m_axi_bid                      (m_axi_bid),
      .m_axi_bresp                    (m_axi_bresp),
      .m_axi_bvalid                   (m_axi_bvalid),
      .m_axi_bready                   (m_axi_bready),
      .output_write_frame_start       (output_write_frame_start),
      .output_write_frame_number      (output_write_frame_number),
      .output_write_job_valid         (output_write_job_valid),
      .output_write_job_address       (output_write_job_address),
      .output_write_job_last_beat     (output_write_job_last_beat),
      .output_write_job_row           (output_write_job_row),
      .output_write_job_frame         (output_write_job_frame),
      .write_output_job_ready         (write_output_job_ready),
      .output_write_data_valid        (output_write_data_valid),
      .output_write_data              (output_write_data),
      .write_output_data_free         (write_output_data_free),
      .motion_output_vector_valid     (motion_output_vector_valid),
      .motion_output_vector           (motion_output_vector),
      .write_output_vector_busy       (write_output_vector_busy),
      .output_host_write_error        (output_host_write_error),
      .output_host_write_error_address(output_host_write_error_address),
      .output_host_drain_busy         (output_host_drain_busy),
      .write_output_busy              (write_output_busy),
      .output_fetch_line_count        (output_fetch_line_count),
      .output_fetch_line_error_valid  (output_fetch_line_error_valid),
      .output_fetch_line_error_row    (output_fetch_line_error_row),
      .output_fetch_vector_count      (output_fetch_vector_count),
      .output_fetch_vector_error_valid(output_fetch_vector_error_valid),
      .output_fetch_vector_error_row  (output_fetch_vector_error_row)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // The host holds units_clear until the drain is over.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= units_clear;
    end
  end

  always_comb begin
    if (rst_n && clear_q && output_host_drain_busy) begin
      assume (units_clear);
    end
  end

  // line jobs of at most one line
  always_comb begin
    assume (output_write_job_last_beat < BEAT_BITS'(MAX_LINE / PIXELS_PER_BEAT));
  end

  // W beats against accepted AWs
  logic               aw_accept;
  logic               w_accept;
  logic               b_accept;
  logic [QueueBits:0] aw_pushed_q;
  logic [QueueBits:0] aw_finished_q;
  logic [        7:0] aw_length_q      [QueueDepth];
  logic [        7:0] w_beat_q;
  logic [QueueBits:0] b_owed_q;
  logic [        7:0] w_length;
  logic               aw_waiting_q;
  logic [        7:0] aw_length_held_q;
  logic               w_waiting_q;
  logic               w_last_held_q;

  assign aw_accept = m_axi_awvalid && m_axi_awready;
  assign w_accept  = m_axi_wvalid && m_axi_wready;
  assign b_accept  = m_axi_bvalid && m_axi_bready;
  assign w_length  = aw_length_q[aw_finished_q[QueueBits-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pushed_q   <= '0;
      aw_finished_q <= '0;
      w_beat_q      <= '0;
      b_owed_q      <= '0;
      aw_waiting_q  <= 1'b0;
      w_waiting_q   <= 1'b0;
    end else begin
      if (aw_accept) begin
        aw_pushed_q <= aw_pushed_q + 1'b1;
      end
      if (w_accept) begin
        if (m_axi_wlast) begin
          aw_finished_q <= aw_finished_q + 1'b1;
          w_beat_q      <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      b_owed_q <= b_owed_q + (QueueBits + 1)'(w_accept && m_axi_wlast) - (QueueBits + 1)'(b_accept);
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      w_waiting_q <= m_axi_wvalid && !m_axi_wready;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      aw_length_q[aw_pushed_q[QueueBits-1:0]] <= m_axi_awlen;
    end
    aw_length_held_q <= m_axi_awlen;
    w_last_held_q    <= m_axi_wlast;
  end

  // responses only for bursts whose last W beat was taken
  always_comb begin
    if (rst_n) begin
      assume (!m_axi_bvalid || b_owed_q != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      // every W beat belongs to an accepted AW, with wlast on its last beat
      if (w_accept) begin
        assert (aw_pushed_q != aw_finished_q);
        assert (m_axi_wlast == (w_beat_q == w_length));
      end
      assert ((QueueBits + 1)'(aw_pushed_q - aw_finished_q) < (QueueBits + 1)'(QueueDepth));
      assert (!m_axi_awvalid || m_axi_awlen < 8'(BURST_BEATS_MAX));

      // channels held until taken
      assert (!aw_waiting_q || (m_axi_awvalid && m_axi_awlen == aw_length_held_q));
      assert (!w_waiting_q || (m_axi_wvalid && m_axi_wlast == w_last_held_q));

      // the drain ends only when every accepted AW has all its beats
      if (!output_host_drain_busy) begin
        assert (aw_pushed_q == aw_finished_q && w_beat_q == '0 && !m_axi_awvalid);
      end
    end
  end

  logic unused_outputs;

  assign unused_outputs = ^{
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_bid,
    write_output_job_ready,
    write_output_data_free,
    write_output_vector_busy,
    output_host_write_error,
    output_host_write_error_address,
    write_output_busy,
    output_fetch_line_count,
    output_fetch_line_error_valid,
    output_fetch_line_error_row,
    output_fetch_vector_count,
    output_fetch_vector_error_valid,
    output_fetch_vector_error_row
  };

endmodule
