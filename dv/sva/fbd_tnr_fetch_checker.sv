module fbd_tnr_fetch_checker
  import fbd_tnr_pkg::*;
#(
    parameter  int unsigned RANGE_Y = RANGE_Y_DEFAULT,
    localparam int unsigned Slots   = cache_slots(RANGE_Y)
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    input logic [  AXI_ID_BITS-1:0] arid,
    input logic [AXI_ADDR_BITS-1:0] araddr,
    input logic [              7:0] arlen,
    input logic [              2:0] arsize,
    input logic [              1:0] arburst,
    input logic                     arvalid,
    input logic                     arready,
    input logic [              1:0] rresp,
    input logic                     rlast,
    input logic                     rvalid,
    input logic                     rready,

    input logic                         fetch_cache_write_valid,
    input logic [        SLOT_BITS-1:0] fetch_cache_write_slot,
    input logic [      COLUMN_BITS-1:0] fetch_cache_write_column,
    input logic [         ROW_BITS-1:0] fetch_cache_write_row,
    input logic [FRAME_NUMBER_BITS-1:0] fetch_cache_write_frame,
    input logic [       COUNT_BITS-1:0] fetch_motion_fill_count,
    input logic [       COUNT_BITS-1:0] motion_fetch_release_count,

    input logic                  fetch_motion_vector_write_valid,
    input logic [           1:0] fetch_motion_vector_write_slot,
    input logic [COUNT_BITS-1:0] fetch_motion_vector_fill_count,
    input logic [COUNT_BITS-1:0] motion_fetch_vector_release_count,

    input logic fetch_host_read_error,
    input logic fetch_host_drain_busy
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'($clog2(AXI_BEAT_BYTES));

  logic ar_handshake;
  logic r_handshake;
  logic ar_shape_ok;

  assign ar_handshake = arvalid && arready;
  assign r_handshake = rvalid && rready;

  // ID 0, INCR, 16-byte beats, at most 16 beats and inside one 4 KB page
  assign ar_shape_ok = arid == '0 && arsize == BeatSize && arburst == BurstIncr &&
      32'(arlen) < BURST_BEATS_MAX && araddr[3:0] == '0 &&
      32'(araddr[11:0]) + (32'(arlen) + 1) * AXI_BEAT_BYTES <= PageBytes;

  // address channel
  assert_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  assert_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> ar_shape_ok);

  assert_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(arvalid));

  assert_ar_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown({araddr, arlen}));

  assert_no_ar_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      units_clear && (!arvalid || arready) |=> !arvalid);

  // bursts from AR handshake to last beat, soft reset included
  logic [QueueBits:0] reads_q;
  logic [7:0] length_q[QueueDepth];
  logic [QueueBits:0] head_q;
  logic [QueueBits:0] tail_q;
  logic [7:0] beat_q;
  logic queue_empty;

  assign queue_empty = head_q == tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      beat_q  <= '0;
    end else begin
      reads_q <= reads_q + (QueueBits + 1)'(ar_handshake) -
          (QueueBits + 1)'(r_handshake && rlast && !queue_empty);
      if (ar_handshake) begin
        tail_q <= tail_q + 1'b1;
      end
      if (r_handshake && !queue_empty) begin
        beat_q <= rlast ? '0 : beat_q + 1'b1;
        if (rlast) begin
          head_q <= head_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_handshake) begin
      length_q[tail_q[QueueBits-1:0]] <= arlen;
    end
  end

  assert_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reads_q) <= READS_OUTSTANDING_MAX);

  assert_drain_covers_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fetch_host_drain_busy |-> !arvalid && reads_q == '0);

  // these three check the memory side, which must return exactly arlen + 1 beats per
  // accepted AR with rlast on the last, because the fetch routes beats by it
  assert_slave_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !queue_empty);

  assert_slave_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rresp, rlast}));

  assert_slave_rlast_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !queue_empty |->
      rlast == (beat_q == length_q[head_q[QueueBits-1:0]]));

  // data channel
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assert_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> rready);

  assert_read_error_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_host_read_error |-> $past(
      r_handshake && rresp[1]
  ));

  // fill order and slot ownership
  logic [COUNT_BITS-1:0] fill_count_q;
  logic [SLOT_BITS-1:0] fill_slot_q;
  logic row_ended_q;
  logic row_ended;
  logic written_q;
  logic [ROW_BITS-1:0] last_row_q;
  logic [COLUMN_BITS-1:0] last_column_q;
  logic [FRAME_NUMBER_BITS-1:0] last_frame_q;
  logic fill_step;
  logic [SLOT_BITS-1:0] fill_slot;

  assign fill_step = fetch_motion_fill_count != fill_count_q;
  assign fill_slot = !fill_step ? fill_slot_q :
      (fill_slot_q == SLOT_BITS'(Slots - 1)) ? '0 : fill_slot_q + 1'b1;
  assign row_ended = row_ended_q || fill_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q <= '0;
      fill_slot_q  <= '0;
      row_ended_q  <= 1'b1;
      written_q    <= 1'b0;
    end else if (units_clear) begin
      fill_count_q <= '0;
      fill_slot_q  <= '0;
      row_ended_q  <= 1'b1;
      written_q    <= 1'b0;
    end else begin
      fill_count_q <= fetch_motion_fill_count;
      fill_slot_q  <= fill_slot;
      if (fetch_cache_write_valid) begin
        row_ended_q <= 1'b0;
        written_q   <= 1'b1;
      end else if (fill_step) begin
        row_ended_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_cache_write_valid) begin
      last_row_q    <= fetch_cache_write_row;
      last_column_q <= fetch_cache_write_column;
      last_frame_q  <= fetch_cache_write_frame;
    end
  end

  assert_fill_step :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_motion_fill_count == fill_count_q || fetch_motion_fill_count == fill_count_q + 1'b1);

  assert_fill_slot_released :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_cache_write_valid |->
      (fetch_motion_fill_count - motion_fetch_release_count) < COUNT_BITS'(Slots));

  assert_fill_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_cache_write_valid |-> fetch_cache_write_slot == fill_slot);

  assert_fill_row_order :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_cache_write_valid && row_ended |-> fetch_cache_write_column == '0 &&
      (fetch_cache_write_row == '0 || (written_q && fetch_cache_write_row == last_row_q + 1'b1)));

  assert_fill_column_order :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_cache_write_valid && !row_ended |-> written_q &&
      fetch_cache_write_column == last_column_q + 1'b1 && fetch_cache_write_row == last_row_q &&
      fetch_cache_write_frame == last_frame_q);

  // vector rows
  logic [COUNT_BITS-1:0] vector_fill_count_q;
  logic [1:0] vector_slot_q;
  logic vector_step;
  logic [1:0] vector_slot;

  assign vector_step = fetch_motion_vector_fill_count != vector_fill_count_q;
  assign vector_slot = !vector_step ? vector_slot_q :
      (vector_slot_q == 2'(VECTOR_ROW_SLOTS - 1)) ? '0 : vector_slot_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_fill_count_q <= '0;
      vector_slot_q <= '0;
    end else if (units_clear) begin
      vector_fill_count_q <= '0;
      vector_slot_q <= '0;
    end else begin
      vector_fill_count_q <= fetch_motion_vector_fill_count;
      vector_slot_q <= vector_slot;
    end
  end

  assert_vector_fill_step :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_motion_vector_fill_count == vector_fill_count_q ||
      fetch_motion_vector_fill_count == vector_fill_count_q + 1'b1);

  assert_vector_slot_released :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_motion_vector_write_valid |->
      (fetch_motion_vector_fill_count - motion_fetch_vector_release_count) <
      COUNT_BITS'(VECTOR_ROW_SLOTS));

  assert_vector_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || units_clear)
      fetch_motion_vector_write_valid |-> fetch_motion_vector_write_slot == vector_slot);

endmodule

bind fbd_tnr_fetch fbd_tnr_fetch_checker #(
    .RANGE_Y(RANGE_Y)
) u_fetch_checker (
    .clk                              (clk),
    .rst_n                            (rst_n),
    .units_clear                      (units_clear),
    .arid                             (m_axi_arid),
    .araddr                           (m_axi_araddr),
    .arlen                            (m_axi_arlen),
    .arsize                           (m_axi_arsize),
    .arburst                          (m_axi_arburst),
    .arvalid                          (m_axi_arvalid),
    .arready                          (m_axi_arready),
    .rresp                            (m_axi_rresp),
    .rlast                            (m_axi_rlast),
    .rvalid                           (m_axi_rvalid),
    .rready                           (m_axi_rready),
    .fetch_cache_write_valid          (fetch_cache_write_valid),
    .fetch_cache_write_slot           (fetch_cache_write.slot),
    .fetch_cache_write_column         (fetch_cache_write.column),
    .fetch_cache_write_row            (fetch_cache_write.row),
    .fetch_cache_write_frame          (fetch_cache_write.frame),
    .fetch_motion_fill_count          (fetch_motion_fill_count),
    .motion_fetch_release_count       (motion_fetch_release_count),
    .fetch_motion_vector_write_valid  (fetch_motion_vector_write_valid),
    .fetch_motion_vector_write_slot   (fetch_motion_vector_write_slot),
    .fetch_motion_vector_fill_count   (fetch_motion_vector_fill_count),
    .motion_fetch_vector_release_count(motion_fetch_vector_release_count),
    .fetch_host_read_error            (fetch_host_read_error),
    .fetch_host_drain_busy            (fetch_host_drain_busy)
);
