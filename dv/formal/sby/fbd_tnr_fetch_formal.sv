module fbd_tnr_fetch_formal
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = 128,
    parameter int unsigned RANGE_Y = 4,
    parameter int unsigned WIDTH_FLOOR = WIDTH_MIN,
    parameter int unsigned HEIGHT_LIMIT = 32
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    input logic                     m_axi_arready,
    input logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input logic [              1:0] m_axi_rresp,
    input logic                     m_axi_rlast,
    input logic                     m_axi_rvalid,

    input frame_set_t                         host_frame_set,
    input logic       [FRAME_NUMBER_BITS-1:0] host_frame_number,
    input logic                               host_frame_set_ready,

    input logic [COUNT_BITS-1:0] release_step,
    input logic [COUNT_BITS-1:0] vector_release_step,

    input logic [COUNT_BITS-1:0]               output_fetch_line_count,
    input logic [           1:0]               output_fetch_line_error_valid,
    input logic [           1:0][ROW_BITS-1:0] output_fetch_line_error_row,
    input logic [COUNT_BITS-1:0]               output_fetch_vector_count,
    input logic [           1:0]               output_fetch_vector_error_valid,
    input logic [           1:0][ROW_BITS-1:0] output_fetch_vector_error_row
);

  localparam int unsigned Slots = cache_slots(RANGE_Y);
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam int unsigned OwedBits = 10;

  logic         [     AXI_ID_BITS-1:0] m_axi_arid;
  logic         [   AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic         [                 7:0] m_axi_arlen;
  logic         [                 2:0] m_axi_arsize;
  logic         [                 1:0] m_axi_arburst;
  logic                                m_axi_arvalid;
  logic                                m_axi_rready;

  logic                                fetch_host_read_error;
  logic         [   AXI_ADDR_BITS-1:0] fetch_host_read_error_address;
  logic                                fetch_host_drain_busy;
  logic                                fetch_host_busy;
  logic                                fetch_cache_write_valid;
  cache_write_t                        fetch_cache_write;
  logic         [      COUNT_BITS-1:0] fetch_motion_fill_count;
  logic         [       SLOTS_MAX-1:0] fetch_motion_slot_error;
  logic                                fetch_motion_vector_write_valid;
  logic         [                 1:0] fetch_motion_vector_write_slot;
  logic         [VECTOR_BEAT_BITS-1:0] fetch_motion_vector_write_beat;
  logic         [       AXIS_BITS-1:0] fetch_motion_vector_write_data;
  logic         [      COUNT_BITS-1:0] fetch_motion_vector_fill_count;
  logic         [VECTOR_ROW_SLOTS-1:0] fetch_motion_vector_slot_error;
  logic         [      COUNT_BITS-1:0] release_count_q;
  logic         [      COUNT_BITS-1:0] vector_release_count_q;

  fbd_tnr_fetch #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_fetch (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .test_mode                        (1'b0),
      .units_clear                      (units_clear),
      .m_axi_arid                       (m_axi_arid),
      .m_axi_araddr                     (m_axi_araddr),
      .m_axi_arlen                      (m_axi_arlen),
      .m_axi_arsize                     (m_axi_arsize),
      .m_axi_arburst                    (m_axi_arburst),
      .m_axi_arvalid                    (m_axi_arvalid),
      .m_axi_arready                    (m_axi_arready),
      .m_axi_rid                        (m_axi_rid),
      .m_axi_rdata                      (m_axi_rdata),
      .m_axi_rresp                      (m_axi_rresp),
      .m_axi_rlast                      (m_axi_rlast),
      .m_axi_rvalid                     (m_axi_rvalid),
      .m_axi_rready                     (m_axi_rready),
      .host_frame_set                   (host_frame_set),
      .host_frame_number                (host_frame_number),
      .host_frame_set_ready             (host_frame_set_ready),
      .fetch_host_read_error            (fetch_host_read_error),
      .fetch_host_read_error_address    (fetch_host_read_error_address),
      .fetch_host_drain_busy            (fetch_host_drain_busy),
      .fetch_host_busy                  (fetch_host_busy),
      .fetch_cache_write_valid          (fetch_cache_write_valid),
      .fetch_cache_write                (fetch_cache_write),
      .fetch_motion_fill_count          (fetch_motion_fill_count),
      .fetch_motion_slot_error          (fetch_motion_slot_error),
      .motion_fetch_release_count       (release_count_q),
      .fetch_motion_vector_write_valid  (fetch_motion_vector_write_valid),
      .fetch_motion_vector_write_slot   (fetch_motion_vector_write_slot),
      .fetch_motion_vector_write_beat   (fetch_motion_vector_write_beat),
      .fetch_motion_vector_write_data   (fetch_motion_vector_write_data),
      .fetch_motion_vector_fill_count   (fetch_motion_vector_fill_count),
      .fetch_motion_vector_slot_error   (fetch_motion_vector_slot_error),
      .motion_fetch_vector_release_count(vector_release_count_q),
      .output_fetch_line_count          (output_fetch_line_count),
      .output_fetch_line_error_valid    (output_fetch_line_error_valid),
      .output_fetch_line_error_row      (output_fetch_line_error_row),
      .output_fetch_vector_count        (output_fetch_vector_count),
      .output_fetch_vector_error_valid  (output_fetch_vector_error_valid),
      .output_fetch_vector_error_row    (output_fetch_vector_error_row)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // frame sets as the host checks them
  always_comb begin
    assume (host_frame_set.width[2:0] == '0);
    assume (host_frame_set.width >= SIZE_BITS'(WIDTH_FLOOR));
    assume (host_frame_set.width <= SIZE_BITS'(MAX_LINE));
    assume (host_frame_set.height[1:0] == '0);
    assume (host_frame_set.height >= SIZE_BITS'(HEIGHT_MIN));
    assume (host_frame_set.height <= SIZE_BITS'(HEIGHT_LIMIT));
    assume (host_frame_set.ref_read_base[BUFFER_ALIGN_BITS-1:0] == '0);
    assume (host_frame_set.ref_pitch[BUFFER_ALIGN_BITS-1:0] == '0);
    assume (host_frame_set.mv_read_base[BUFFER_ALIGN_BITS-1:0] == '0);
    assume (host_frame_set.mv_pitch[BUFFER_ALIGN_BITS-1:0] == '0);
  end

  // The host holds units_clear until the drain count is zero.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= units_clear;
    end
  end

  always_comb begin
    if (rst_n && clear_q && fetch_host_drain_busy) begin
      assume (units_clear);
    end
  end

  // A soft reset drops the tags while their beats are still owed. Bridging that takes an invariant
  // summed over the whole queue, so the unbounded count proof runs without soft resets and a
  // bounded task covers them.
`ifdef FORMAL_COUNT
`ifndef FORMAL_SOFT_RESET
  always_comb begin
    assume (!units_clear);
  end
`endif
`endif

  // release counts, monotonic and never past the fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q        <= '0;
      vector_release_count_q <= '0;
    end else if (units_clear) begin
      release_count_q        <= '0;
      vector_release_count_q <= '0;
    end else begin
      release_count_q        <= release_count_q + release_step;
      vector_release_count_q <= vector_release_count_q + vector_release_step;
    end
  end

  // The bus and address proofs leave the release counts free, which covers any motion unit.
`ifndef FORMAL_BUS
`ifndef FORMAL_ADDRESS
  always_comb begin
    assume (release_step <= fetch_motion_fill_count - release_count_q);
    assume (vector_release_step <= fetch_motion_vector_fill_count - vector_release_count_q);
  end
`endif
`endif

  // memory slave, queueing the running total of requested beats at the end of each accepted AR
  logic                 ar_handshake;
  logic                 r_handshake;
  logic [  QueueBits:0] queue_write_q;
  logic [  QueueBits:0] queue_read_q;
  logic [ OwedBits-1:0] queue_end_q   [QueueDepth];
  logic [ OwedBits-1:0] requested_q;
  logic [ OwedBits-1:0] received_q;
  logic [          3:0] beat_q;
  logic [  QueueBits:0] accepted;
  logic [ OwedBits-1:0] owed_q;
  logic [ OwedBits-1:0] owed;
  logic [ OwedBits-1:0] ar_beats;
  logic [QueueBits-1:0] queue_head;
  logic                 burst_last;

  assign ar_handshake = m_axi_arvalid && m_axi_arready;
  assign r_handshake = m_axi_rvalid && m_axi_rready;
  assign accepted = queue_write_q - queue_read_q;
  assign queue_head = queue_read_q[QueueBits-1:0];
  assign owed_q = requested_q - received_q;
  assign ar_beats = OwedBits'(m_axi_arlen[3:0]) + 1'b1;
  assign owed = owed_q + (m_axi_arvalid ? ar_beats : '0);
  assign burst_last = received_q + 1'b1 == queue_end_q[queue_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      requested_q   <= '0;
      received_q    <= '0;
      beat_q        <= '0;
    end else begin
      if (ar_handshake) begin
        queue_write_q <= queue_write_q + 1'b1;
        requested_q   <= requested_q + ar_beats;
      end
      if (r_handshake) begin
        received_q <= received_q + 1'b1;
        beat_q     <= burst_last ? '0 : beat_q + 1'b1;
        if (burst_last) begin
          queue_read_q <= queue_read_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_handshake) begin
      queue_end_q[queue_write_q[QueueBits-1:0]] <= requested_q + ar_beats;
    end
  end

  // The slave takes no AR that would let it owe more than 224 beats. Twelve reads owe at most
  // 192, so this never holds back a correct fetch, and it bounds the totals for the induction.
  always_comb begin
    if (rst_n) begin
      assume (!m_axi_rvalid || accepted != '0);
      assume (!m_axi_rvalid || owed_q != '0);
      assume (!m_axi_rvalid || m_axi_rlast == burst_last);
      assume (!m_axi_arready || owed_q + ar_beats <= OwedBits'(224));
    end
  end

  // AR held until its handshake
  logic                     ar_waiting_q;
  logic [AXI_ADDR_BITS-1:0] ar_address_q;
  logic [              7:0] ar_length_q;
  logic                     started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting_q <= 1'b0;
      started_q    <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid && !m_axi_arready;
      started_q    <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ar_address_q <= m_axi_araddr;
    ar_length_q  <= m_axi_arlen;
  end

  // reads in flight
  logic [QueueBits+1:0] outstanding;

  assign outstanding = (QueueBits + 2)'(accepted) + (QueueBits + 2)'(m_axi_arvalid);

  always_comb begin
    if (rst_n) begin
`ifdef FORMAL_BUS
      // rready always high
      assert (!started_q || m_axi_rready);

      // no new AR under a soft reset, and the drain count is the beats still owed
      assert (!(clear_q && !ar_waiting_q && m_axi_arvalid));
      assert (!m_axi_arvalid || m_axi_arlen < 8'(BURST_BEATS_MAX));
      assert (owed_q <= OwedBits'(224));
      assert (u_fetch.drain_beats_q == 8'(owed));
      assert (fetch_host_drain_busy == (owed != '0));

`endif
`ifdef FORMAL_COUNT
      // at most twelve reads, one tag per burst, every beat counted in step
      assert (outstanding <= (QueueBits + 2)'(READS_OUTSTANDING_MAX));
      assert (accepted != '0 || beat_q == '0);
      if (!units_clear) begin
        assert ((QueueBits + 2)'(u_fetch.tag_count) == outstanding);
        assert (u_fetch.r_beat_q == beat_q);
        assert (!r_handshake || u_fetch.tag_valid);
      end
`endif
`ifdef FORMAL_ADDRESS
      // every AR held until taken, inside 16 beats and one 4 KB page
      assert (!ar_waiting_q || (m_axi_arvalid && m_axi_araddr == ar_address_q &&
                                m_axi_arlen == ar_length_q));
      if (m_axi_arvalid) begin
        assert (m_axi_arlen < 8'(BURST_BEATS_MAX));
        assert (m_axi_araddr[BUFFER_ALIGN_BITS-1:0] == '0);
        assert ({1'b0, m_axi_araddr[11:4]} + 9'(m_axi_arlen) < 9'd256);
        assert (m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 && m_axi_arid == '0);
      end

      // buffer bases and pitches stay 256-byte aligned while a frame runs
      if (u_fetch.frame_state_q == 2'd1 || u_fetch.frame_state_q == 2'd2) begin
        assert (u_fetch.frame_ref_base_q[BUFFER_ALIGN_BITS-1:0] == '0);
        assert (u_fetch.frame_ref_pitch_q[BUFFER_ALIGN_BITS-1:0] == '0);
        assert (u_fetch.frame_mv_base_q[BUFFER_ALIGN_BITS-1:0] == '0);
        assert (u_fetch.frame_mv_pitch_q[BUFFER_ALIGN_BITS-1:0] == '0);
      end
      if (u_fetch.frame_state_q == 2'd2) begin
        assert (u_fetch.frame_ref_pitch3_q[BUFFER_ALIGN_BITS-1:0] == '0);
        assert (u_fetch.tile_column_address_q[BUFFER_ALIGN_BITS-1:0] == '0);
        assert (u_fetch.tile_row_address_q[BUFFER_ALIGN_BITS-1:0] == '0);
        assert (u_fetch.vector_burst_address_q[BUFFER_ALIGN_BITS-1:0] == '0);
        assert (u_fetch.vector_row_address_q[BUFFER_ALIGN_BITS-1:0] == '0);
      end
`endif
`ifdef FORMAL_ROUTE
      // tile beats land in an allocated strip that still expects them
      if (!units_clear && r_handshake && !u_fetch.tag.vector) begin
        assert (u_fetch.u_strips.strip_busy_q[u_fetch.tag.target]);
        assert (!u_fetch.u_strips.strip_full_q[u_fetch.tag.target]);
        assert (u_fetch.u_strips.strip_lines_q[u_fetch.tag.target] == u_fetch.tag.line);
      end
      if (!units_clear && r_handshake && u_fetch.tag.vector) begin
        assert (u_fetch.tag.target < 2'(VECTOR_ROW_SLOTS));
      end
`endif
    end
  end

  logic unused_outputs;

  assign unused_outputs = ^{
    m_axi_rid,
    m_axi_rdata,
    fetch_host_read_error,
    fetch_host_read_error_address,
    fetch_host_busy,
    fetch_cache_write_valid,
    fetch_cache_write,
    fetch_motion_slot_error,
    fetch_motion_vector_write_valid,
    fetch_motion_vector_write_slot,
    fetch_motion_vector_write_beat,
    fetch_motion_vector_write_data,
    fetch_motion_vector_slot_error
  };

endmodule
