module fbd_tnr_fetch
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y  = RANGE_Y_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // system memory reads
    output logic [  AXI_ID_BITS-1:0] m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    // host
    input  frame_set_t                         host_frame_set,
    input  logic       [FRAME_NUMBER_BITS-1:0] host_frame_number,
    input  logic                               host_frame_set_ready,
    output logic                               fetch_host_read_error,
    output logic       [    AXI_ADDR_BITS-1:0] fetch_host_read_error_address,
    output logic                               fetch_host_drain_busy,
    output logic                               fetch_host_busy,

    // tile cache fill
    output logic         fetch_cache_write_valid,
    output cache_write_t fetch_cache_write,

    // tile rows
    output logic [COUNT_BITS-1:0] fetch_motion_fill_count,
    output logic [ SLOTS_MAX-1:0] fetch_motion_slot_error,
    input  logic [COUNT_BITS-1:0] motion_fetch_release_count,

    // previous-frame vector rows
    output logic                        fetch_motion_vector_write_valid,
    output logic [                 1:0] fetch_motion_vector_write_slot,
    output logic [VECTOR_BEAT_BITS-1:0] fetch_motion_vector_write_beat,
    output logic [       AXIS_BITS-1:0] fetch_motion_vector_write_data,
    output logic [      COUNT_BITS-1:0] fetch_motion_vector_fill_count,
    output logic [VECTOR_ROW_SLOTS-1:0] fetch_motion_vector_slot_error,
    input  logic [      COUNT_BITS-1:0] motion_fetch_vector_release_count,

    // write-back progress of earlier frames
    input logic [COUNT_BITS-1:0]               output_fetch_line_count,
    input logic [           1:0]               output_fetch_line_error_valid,
    input logic [           1:0][ROW_BITS-1:0] output_fetch_line_error_row,
    input logic [COUNT_BITS-1:0]               output_fetch_vector_count,
    input logic [           1:0]               output_fetch_vector_error_valid,
    input logic [           1:0][ROW_BITS-1:0] output_fetch_vector_error_row
);

  localparam int unsigned Slots = cache_slots(RANGE_Y);
  localparam int unsigned StripBits = $clog2(STRIPS);
  localparam int unsigned LineBits = $clog2(STRIP_LINES);
  localparam int unsigned TileBits = $clog2(STRIP_BEATS / BLOCK_BEATS);
  localparam int unsigned BeatBits = $clog2(BURST_BEATS_MAX);
  localparam int unsigned StripColumnBits = COLUMN_BITS - TileBits;
  localparam int unsigned VectorBurstBits = StripColumnBits - BeatBits;
  localparam int unsigned VectorSlotBits = $clog2(VECTOR_ROW_SLOTS);
  localparam int unsigned LineLastBits = StripColumnBits + BeatBits;
  localparam int unsigned TagDepth = 16;
  localparam int unsigned TagCountBits = $clog2(TagDepth) + 1;
  localparam int unsigned DrainBits = $clog2(READS_OUTSTANDING_MAX * BURST_BEATS_MAX + 1);
  localparam int unsigned LengthBits = 8;

  if (MAX_LINE / BLOCK_WIDTH > (1 << COLUMN_BITS)) begin : g_line_check
    $error(
        "fbd_tnr_fetch: MAX_LINE %0d has more tile columns than the cache write carries", MAX_LINE
    );
  end

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_SETUP,
    FRAME_RUN
  } frame_state_e;

  // what each outstanding burst is for, in AR order
  typedef struct packed {
    logic                       vector;
    logic [StripBits-1:0]       target;
    logic [LineBits-1:0]        line;
    logic [VectorBurstBits-1:0] burst;
    logic                       row_last;
    logic                       frame_first;
    logic                       write_error;
    logic [AXI_ADDR_BITS-1:0]   address;
  } read_tag_t;

  // frame take
  frame_state_e                         frame_state_q;
  logic         [FRAME_NUMBER_BITS-1:0] frame_expected_q;
  logic         [FRAME_NUMBER_BITS-1:0] frame_current_q;
  logic                                 frame_reads_q;
  logic                                 frame_writes_q;
  logic                                 frame_take;
  logic                                 frame_setup;
  logic                                 frame_clk;
  logic         [    AXI_ADDR_BITS-1:0] frame_ref_base_q;
  logic         [    AXI_ADDR_BITS-1:0] frame_ref_pitch_q;
  logic         [    AXI_ADDR_BITS-1:0] frame_ref_pitch3_q;
  logic         [    AXI_ADDR_BITS-1:0] frame_mv_base_q;
  logic         [    AXI_ADDR_BITS-1:0] frame_mv_pitch_q;
  logic         [        SIZE_BITS-1:0] frame_height_q;
  logic         [        SIZE_BITS-1:0] frame_height_less_four_q;
  logic         [           ROW_BITS:0] frame_rows_q;
  logic         [         ROW_BITS-1:0] frame_last_row_q;
  logic         [     LineLastBits-1:0] frame_line_last_q;
  logic         [  StripColumnBits-1:0] frame_last_column;
  logic         [         BeatBits-1:0] frame_last_length;
  logic         [  VectorBurstBits-1:0] frame_last_burst;
  logic                                 previous_parity;

  // lines and vector rows written by earlier frames
  logic         [       COUNT_BITS-1:0] written_lines_q;
  logic         [       COUNT_BITS-1:0] written_vector_rows_q;

  assign frame_take = frame_state_q == FRAME_IDLE && host_frame_set_ready &&
      host_frame_number == frame_expected_q;
  assign frame_setup = frame_state_q == FRAME_SETUP;
  assign frame_last_column = frame_line_last_q[BeatBits+:StripColumnBits];
  assign frame_last_length = frame_line_last_q[BeatBits-1:0];
  assign frame_last_burst = frame_last_column[BeatBits+:VectorBurstBits];
  assign previous_parity = !frame_current_q[0];

  // tile rows
  logic                             tile_active;
  logic                             tile_slot_free;
  logic      [      COUNT_BITS-1:0] tile_line_margin;
  logic                             tile_open;
  logic                             tile_skip;
  logic                             tile_request;
  logic                             tile_wins;
  logic                             tile_grant;
  logic                             tile_last_column;
  logic      [        TileBits-1:0] tile_last_tile;
  logic                             tile_column_end;
  logic                             tile_row_end;
  logic                             tile_write_error;
  logic      [        ROW_BITS-1:0] tile_row_q;
  logic      [ StripColumnBits-1:0] tile_column_q;
  logic      [        LineBits-1:0] tile_line_q;
  logic      [       StripBits-1:0] tile_strip_q;
  logic      [       StripBits-1:0] tile_strip;
  logic                             tile_open_q;
  logic                             tile_done_q;
  logic      [      COUNT_BITS-1:0] tile_needed_line_q;
  logic      [      COUNT_BITS-1:0] tile_issue_count_q;
  logic      [       SLOT_BITS-1:0] tile_issue_slot_q;
  logic      [       SLOT_BITS-1:0] tile_row_slot_q;
  logic                             tile_row_write_error_q;
  logic      [      COUNT_BITS-1:0] tile_fill_count_q;
  logic      [       SLOTS_MAX-1:0] tile_slot_error_q;

  // assembly strips
  logic      [       StripBits-1:0] strips_issue_next;
  logic                             strips_issue_free;
  logic                             strips_fill_row_done;
  logic      [       SLOT_BITS-1:0] strips_fill_row_slot;
  logic                             strips_fill_row_error;

  // vector rows
  logic                             vector_active;
  logic                             vector_slot_free;
  logic      [      COUNT_BITS-1:0] vector_row_margin;
  logic                             vector_open;
  logic                             vector_skip;
  logic                             vector_request;
  logic                             vector_grant;
  logic                             vector_last_burst;
  logic                             vector_row_end;
  logic                             vector_write_error;
  logic      [        ROW_BITS-1:0] vector_row_q;
  logic      [ VectorBurstBits-1:0] vector_burst_q;
  logic                             vector_open_q;
  logic                             vector_done_q;
  logic      [      COUNT_BITS-1:0] vector_needed_row_q;
  logic      [      COUNT_BITS-1:0] vector_issue_count_q;
  logic      [  VectorSlotBits-1:0] vector_issue_slot_q;
  logic      [  VectorSlotBits-1:0] vector_row_slot_q;
  logic                             vector_row_write_error_q;
  logic      [      COUNT_BITS-1:0] vector_fill_count_q;
  logic      [VECTOR_ROW_SLOTS-1:0] vector_slot_error_q;

  // read address channel
  logic                             ar_space;
  logic                             ar_load;
  logic                             ar_last_vector_q;
  logic      [   AXI_ADDR_BITS-1:0] ar_line_offset;
  logic      [   AXI_ADDR_BITS-1:0] ar_address;
  logic      [        BeatBits-1:0] ar_length;
  logic                             ar_clk;

  // read data channel
  read_tag_t                        tag_push;
  read_tag_t                        tag;
  logic                             tag_valid;
  logic                             tag_push_ready;
  logic      [    TagCountBits-1:0] tag_count;
  logic      [    TagCountBits-1:0] tag_free;
  logic                             r_beat;
  logic                             r_accept;
  logic                             r_error;
  logic                             r_tile;
  logic                             r_vector;
  logic      [        BeatBits-1:0] r_beat_q;
  logic                             r_ready_q;
  logic      [       DrainBits-1:0] drain_beats_q;

  // frame sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q    <= FRAME_IDLE;
      frame_expected_q <= '0;
      frame_current_q  <= '0;
      frame_reads_q    <= 1'b0;
      frame_writes_q   <= 1'b0;
    end else if (units_clear) begin
      frame_state_q    <= FRAME_IDLE;
      frame_expected_q <= '0;
      frame_current_q  <= '0;
      frame_reads_q    <= 1'b0;
      frame_writes_q   <= 1'b0;
    end else begin
      case (frame_state_q)
        FRAME_IDLE: begin
          if (frame_take) begin
            frame_state_q    <= FRAME_SETUP;
            frame_expected_q <= frame_expected_q + 1'b1;
            frame_current_q  <= frame_expected_q;
            frame_reads_q    <= host_frame_set.reference_valid && !host_frame_set.config_error;
            frame_writes_q   <= !host_frame_set.config_error;
          end
        end
        FRAME_SETUP: begin
          frame_state_q <= FRAME_RUN;
        end
        default: begin
          if (tile_done_q && vector_done_q) begin
            frame_state_q <= FRAME_IDLE;
          end
        end
      endcase
    end
  end

  fbd_clock_gate u_clock_gate_frame (
      .clk        (clk),
      .enable     (frame_take || frame_setup),
      .test_enable(test_mode),
      .gated_clk  (frame_clk)
  );

  always_ff @(posedge frame_clk) begin
    if (frame_take) begin
      frame_ref_base_q         <= host_frame_set.ref_read_base;
      frame_ref_pitch_q        <= host_frame_set.ref_pitch;
      frame_mv_base_q          <= host_frame_set.mv_read_base;
      frame_mv_pitch_q         <= host_frame_set.mv_pitch;
      frame_height_q           <= host_frame_set.height;
      frame_height_less_four_q <= host_frame_set.height - SIZE_BITS'(BLOCK_HEIGHT);
      frame_rows_q             <= (ROW_BITS + 1)'(host_frame_set.height >> 2);
      frame_last_row_q         <= ROW_BITS'((host_frame_set.height >> 2) - 1'b1);
      frame_line_last_q        <= LineLastBits'((host_frame_set.width >> 2) - 1'b1);
    end
    if (frame_setup) begin
      frame_ref_pitch3_q <= frame_ref_pitch_q + (frame_ref_pitch_q << 1);
    end
  end

  // a frame counts as written when it has no configuration error. The previous
  // frame's first line then sits HEIGHT lines below the running total.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_lines_q       <= '0;
      written_vector_rows_q <= '0;
    end else if (units_clear) begin
      written_lines_q       <= '0;
      written_vector_rows_q <= '0;
    end else if (frame_setup && frame_writes_q) begin
      written_lines_q       <= written_lines_q + COUNT_BITS'(frame_height_q);
      written_vector_rows_q <= written_vector_rows_q + COUNT_BITS'(frame_rows_q);
    end
  end

  // tile row sequence
  assign tile_active = frame_state_q == FRAME_RUN && !tile_done_q;
  assign tile_slot_free = (tile_issue_count_q - motion_fetch_release_count) < COUNT_BITS'(Slots);
  assign tile_line_margin = output_fetch_line_count - tile_needed_line_q;
  assign tile_open = tile_active && frame_reads_q && !tile_open_q && tile_slot_free &&
      !tile_line_margin[COUNT_BITS-1];
  assign tile_skip = tile_active && !frame_reads_q && tile_slot_free &&
      tile_fill_count_q == tile_issue_count_q;
  assign tile_request = tile_active && tile_open_q && (tile_line_q != '0 || strips_issue_free);
  assign tile_last_column = tile_column_q == frame_last_column;
  assign tile_last_tile = tile_last_column ? frame_last_length[BeatBits-1:1] : '1;
  assign tile_column_end = tile_grant && tile_line_q == LineBits'(STRIP_LINES - 1);
  assign tile_row_end = (tile_column_end && tile_last_column) || tile_skip;
  assign tile_strip = (tile_line_q == '0) ? strips_issue_next : tile_strip_q;
  assign tile_write_error = output_fetch_line_error_valid[previous_parity] &&
      tile_row_q >= output_fetch_line_error_row[previous_parity];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_row_q             <= '0;
      tile_column_q          <= '0;
      tile_line_q            <= '0;
      tile_strip_q           <= '0;
      tile_open_q            <= 1'b0;
      tile_done_q            <= 1'b0;
      tile_row_slot_q        <= '0;
      tile_row_write_error_q <= 1'b0;
    end else if (units_clear || frame_setup) begin
      tile_row_q             <= '0;
      tile_column_q          <= '0;
      tile_line_q            <= '0;
      tile_strip_q           <= '0;
      tile_open_q            <= 1'b0;
      tile_done_q            <= 1'b0;
      tile_row_slot_q        <= '0;
      tile_row_write_error_q <= 1'b0;
    end else begin
      if (tile_open) begin
        tile_open_q            <= 1'b1;
        tile_row_slot_q        <= tile_issue_slot_q;
        tile_row_write_error_q <= tile_write_error;
      end
      if (tile_grant) begin
        tile_line_q  <= tile_line_q + 1'b1;
        tile_strip_q <= tile_strip;
      end
      if (tile_column_end) begin
        tile_column_q <= tile_last_column ? '0 : tile_column_q + 1'b1;
      end
      if (tile_row_end) begin
        tile_open_q <= 1'b0;
        tile_row_q  <= tile_row_q + 1'b1;
        if (tile_row_q == frame_last_row_q) begin
          tile_done_q <= 1'b1;
        end
      end
    end
  end

  // the line count must pass the last line of the tile row in the previous frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_needed_line_q <= '0;
    end else if (units_clear) begin
      tile_needed_line_q <= '0;
    end else if (frame_setup) begin
      tile_needed_line_q <= written_lines_q - COUNT_BITS'(frame_height_less_four_q);
    end else if (tile_open) begin
      tile_needed_line_q <= tile_needed_line_q + COUNT_BITS'(BLOCK_HEIGHT);
    end
  end

  // slots and fill count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_issue_count_q <= '0;
      tile_issue_slot_q  <= '0;
      tile_fill_count_q  <= '0;
      tile_slot_error_q  <= '0;
    end else if (units_clear) begin
      tile_issue_count_q <= '0;
      tile_issue_slot_q  <= '0;
      tile_fill_count_q  <= '0;
      tile_slot_error_q  <= '0;
    end else begin
      if (tile_open || tile_skip) begin
        tile_issue_count_q <= tile_issue_count_q + 1'b1;
        tile_issue_slot_q <= (tile_issue_slot_q == SLOT_BITS'(Slots - 1)) ? '0 :
            tile_issue_slot_q + 1'b1;
      end
      if (strips_fill_row_done || tile_skip) begin
        tile_fill_count_q <= tile_fill_count_q + 1'b1;
      end
      if (strips_fill_row_done) begin
        tile_slot_error_q[strips_fill_row_slot] <= strips_fill_row_error;
      end
      if (tile_skip) begin
        tile_slot_error_q[tile_issue_slot_q] <= 1'b0;
      end
    end
  end

  assign fetch_motion_fill_count = tile_fill_count_q;
  assign fetch_motion_slot_error = tile_slot_error_q;

  fbd_tnr_fetch_strips u_strips (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .test_mode               (test_mode),
      .units_clear             (units_clear),
      .issue_strips_allocate   (tile_grant && tile_line_q == '0),
      .issue_strips_slot       (tile_row_slot_q),
      .issue_strips_row        (tile_row_q),
      .issue_strips_column     (tile_column_q),
      .issue_strips_frame      (frame_current_q),
      .issue_strips_last_tile  (tile_last_tile),
      .issue_strips_last_column(tile_last_column),
      .issue_strips_frame_first(tile_row_q == '0 && tile_column_q == '0),
      .issue_strips_write_error(tile_row_write_error_q),
      .strips_issue_next       (strips_issue_next),
      .strips_issue_free       (strips_issue_free),
      .response_strips_valid   (r_tile),
      .response_strips_strip   (tag.target),
      .response_strips_line    (tag.line),
      .response_strips_beat    (r_beat_q),
      .response_strips_last    (m_axi_rlast),
      .response_strips_error   (r_error),
      .response_strips_data    (m_axi_rdata),
      .fetch_cache_write_valid (fetch_cache_write_valid),
      .fetch_cache_write       (fetch_cache_write),
      .strips_fill_row_done    (strips_fill_row_done),
      .strips_fill_row_slot    (strips_fill_row_slot),
      .strips_fill_row_error   (strips_fill_row_error)
  );

  // vector row sequence
  assign vector_active = frame_state_q == FRAME_RUN && !vector_done_q;
  assign vector_slot_free = (vector_issue_count_q - motion_fetch_vector_release_count) <
      COUNT_BITS'(VECTOR_ROW_SLOTS);
  assign vector_row_margin = output_fetch_vector_count - vector_needed_row_q;
  assign vector_open = vector_active && frame_reads_q && !vector_open_q && vector_slot_free &&
      !vector_row_margin[COUNT_BITS-1];
  assign vector_skip = vector_active && !frame_reads_q && vector_slot_free &&
      vector_fill_count_q == vector_issue_count_q;
  assign vector_request = vector_active && vector_open_q;
  assign vector_last_burst = vector_burst_q == frame_last_burst;
  assign vector_row_end = (vector_grant && vector_last_burst) || vector_skip;
  assign vector_write_error = output_fetch_vector_error_valid[previous_parity] &&
      vector_row_q >= output_fetch_vector_error_row[previous_parity];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_row_q             <= '0;
      vector_burst_q           <= '0;
      vector_open_q            <= 1'b0;
      vector_done_q            <= 1'b0;
      vector_row_slot_q        <= '0;
      vector_row_write_error_q <= 1'b0;
    end else if (units_clear || frame_setup) begin
      vector_row_q             <= '0;
      vector_burst_q           <= '0;
      vector_open_q            <= 1'b0;
      vector_done_q            <= 1'b0;
      vector_row_slot_q        <= '0;
      vector_row_write_error_q <= 1'b0;
    end else begin
      if (vector_open) begin
        vector_open_q            <= 1'b1;
        vector_row_slot_q        <= vector_issue_slot_q;
        vector_row_write_error_q <= vector_write_error;
      end
      if (vector_grant) begin
        vector_burst_q <= vector_last_burst ? '0 : vector_burst_q + 1'b1;
      end
      if (vector_row_end) begin
        vector_open_q <= 1'b0;
        vector_row_q  <= vector_row_q + 1'b1;
        if (vector_row_q == frame_last_row_q) begin
          vector_done_q <= 1'b1;
        end
      end
    end
  end

  // the vector count must pass the same row of the previous frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_needed_row_q <= '0;
    end else if (units_clear) begin
      vector_needed_row_q <= '0;
    end else if (frame_setup) begin
      vector_needed_row_q <= written_vector_rows_q - COUNT_BITS'(frame_last_row_q);
    end else if (vector_open) begin
      vector_needed_row_q <= vector_needed_row_q + 1'b1;
    end
  end

  // vector slots and fill count
  logic                      vector_write_clk;
  logic                      vector_error_q;
  logic                      vector_error;
  logic                      vector_row_done_q;
  logic [VectorSlotBits-1:0] vector_row_done_slot_q;
  logic                      vector_row_done_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_issue_count_q <= '0;
      vector_issue_slot_q  <= '0;
      vector_fill_count_q  <= '0;
      vector_slot_error_q  <= '0;
    end else if (units_clear) begin
      vector_issue_count_q <= '0;
      vector_issue_slot_q  <= '0;
      vector_fill_count_q  <= '0;
      vector_slot_error_q  <= '0;
    end else begin
      if (vector_open || vector_skip) begin
        vector_issue_count_q <= vector_issue_count_q + 1'b1;
        vector_issue_slot_q <= (vector_issue_slot_q == VectorSlotBits'(VECTOR_ROW_SLOTS - 1)) ?
            '0 : vector_issue_slot_q + 1'b1;
      end
      if (vector_row_done_q || vector_skip) begin
        vector_fill_count_q <= vector_fill_count_q + 1'b1;
      end
      if (vector_row_done_q) begin
        vector_slot_error_q[vector_row_done_slot_q] <= vector_row_done_error_q;
      end
      if (vector_skip) begin
        vector_slot_error_q[vector_issue_slot_q] <= 1'b0;
      end
    end
  end

  assign fetch_motion_vector_fill_count = vector_fill_count_q;
  assign fetch_motion_vector_slot_error = vector_slot_error_q;

  // address generation
  logic address_clk;
  logic [AXI_ADDR_BITS-1:0] tile_row_address_q;
  logic [AXI_ADDR_BITS-1:0] tile_column_address_q;
  logic [AXI_ADDR_BITS-1:0] tile_next_row_address;
  logic [AXI_ADDR_BITS-1:0] vector_row_address_q;
  logic [AXI_ADDR_BITS-1:0] vector_burst_address_q;
  logic [AXI_ADDR_BITS-1:0] vector_next_row_address;

  assign tile_next_row_address   = tile_row_address_q + (frame_ref_pitch_q << 2);
  assign vector_next_row_address = vector_row_address_q + frame_mv_pitch_q;

  fbd_clock_gate u_clock_gate_address (
      .clk        (clk),
      .enable     (frame_setup || tile_column_end || vector_grant),
      .test_enable(test_mode),
      .gated_clk  (address_clk)
  );

  always_ff @(posedge address_clk) begin
    if (frame_setup) begin
      tile_row_address_q     <= frame_ref_base_q;
      tile_column_address_q  <= frame_ref_base_q;
      vector_row_address_q   <= frame_mv_base_q;
      vector_burst_address_q <= frame_mv_base_q;
    end else begin
      if (tile_column_end && tile_last_column) begin
        tile_row_address_q    <= tile_next_row_address;
        tile_column_address_q <= tile_next_row_address;
      end else if (tile_column_end) begin
        tile_column_address_q <= tile_column_address_q + AXI_ADDR_BITS'(BURST_BYTES);
      end
      if (vector_grant && vector_last_burst) begin
        vector_row_address_q   <= vector_next_row_address;
        vector_burst_address_q <= vector_next_row_address;
      end else if (vector_grant) begin
        vector_burst_address_q <= vector_burst_address_q + AXI_ADDR_BITS'(BURST_BYTES);
      end
    end
  end

  // arbitration, alternating when both sides wait
  assign ar_space = (!m_axi_arvalid || m_axi_arready) && !units_clear &&
      tag_count < TagCountBits'(READS_OUTSTANDING_MAX);
  assign tile_wins = tile_request && (!vector_request || ar_last_vector_q);
  assign tile_grant = ar_space && tile_wins;
  assign vector_grant = ar_space && vector_request && !tile_wins;
  assign ar_load = tile_grant || vector_grant;

  always_comb begin
    case (tile_line_q)
      2'd0: ar_line_offset = '0;
      2'd1: ar_line_offset = frame_ref_pitch_q;
      2'd2: ar_line_offset = frame_ref_pitch_q << 1;
      default: ar_line_offset = frame_ref_pitch3_q;
    endcase
  end

  always_comb begin
    if (tile_wins) begin
      ar_address =
          AXI_ADDR_BITS'(fbd_scalar_pkg::prefix_add(tile_column_address_q, ar_line_offset, 1'b0));
      ar_length = tile_last_column ? frame_last_length : '1;
    end else begin
      ar_address = vector_burst_address_q;
      ar_length  = vector_last_burst ? frame_last_column[BeatBits-1:0] : '1;
    end
  end

  // an offered AR stays up through a soft reset until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_last_vector_q <= 1'b0;
    end else if (units_clear) begin
      ar_last_vector_q <= 1'b0;
    end else if (ar_load) begin
      ar_last_vector_q <= vector_grant;
    end
  end

  fbd_clock_gate u_clock_gate_ar (
      .clk        (clk),
      .enable     (ar_load),
      .test_enable(test_mode),
      .gated_clk  (ar_clk)
  );

  always_ff @(posedge ar_clk) begin
    if (ar_load) begin
      m_axi_araddr <= ar_address;
      m_axi_arlen  <= LengthBits'(ar_length);
    end
  end

  assign m_axi_arid = '0;
  assign m_axi_arsize = 3'($clog2(AXI_BEAT_BYTES));
  assign m_axi_arburst = 2'b01;

  // burst tags
  assign tag_push = '{
          vector: vector_grant,
          target: vector_grant ? StripBits'(vector_row_slot_q) : tile_strip,
          line: tile_line_q,
          burst: vector_burst_q,
          row_last: vector_last_burst,
          frame_first: vector_row_q == '0 && vector_burst_q == '0,
          write_error: vector_row_write_error_q,
          address: ar_address
      };

  fbd_fifo #(
      .WIDTH($bits(read_tag_t)),
      .DEPTH(TagDepth)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (units_clear),
      .push_valid(ar_load),
      .push_ready(tag_push_ready),
      .push_data (tag_push),
      .pop_valid (tag_valid),
      .pop_ready (r_beat && m_axi_rlast),
      .pop_data  (tag),
      .count     (tag_count),
      .free_count(tag_free)
  );

  // read data, rready high from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  assign m_axi_rready = r_ready_q;
  assign r_beat = m_axi_rvalid && m_axi_rready;
  assign r_accept = r_beat && tag_valid && !units_clear;
  assign r_error = m_axi_rresp[1];
  assign r_tile = r_accept && !tag.vector;
  assign r_vector = r_accept && tag.vector;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat_q <= '0;
    end else if (units_clear) begin
      r_beat_q <= '0;
    end else if (r_beat) begin
      r_beat_q <= m_axi_rlast ? '0 : r_beat_q + 1'b1;
    end
  end

  // beats owed by the bus are counted from the AR load, also through a soft reset,
  // because the host holds units_clear until this count is zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_beats_q <= '0;
    end else if (ar_load || r_beat) begin
      drain_beats_q <= drain_beats_q + (ar_load ? DrainBits'(ar_length) + 1'b1 : '0) -
          DrainBits'(r_beat && drain_beats_q != '0);
    end
  end

  assign fetch_host_drain_busy = drain_beats_q != '0;
  assign fetch_host_busy = frame_state_q != FRAME_IDLE || drain_beats_q != '0 ||
      tile_fill_count_q != tile_issue_count_q || vector_fill_count_q != vector_issue_count_q;

  // vector beats to the motion unit
  assign vector_error = ((tag.frame_first && r_beat_q == '0) ? 1'b0 : vector_error_q) || r_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_motion_vector_write_valid <= 1'b0;
      vector_error_q <= 1'b0;
      vector_row_done_q <= 1'b0;
      vector_row_done_slot_q <= '0;
      vector_row_done_error_q <= 1'b0;
    end else if (units_clear) begin
      fetch_motion_vector_write_valid <= 1'b0;
      vector_error_q <= 1'b0;
      vector_row_done_q <= 1'b0;
      vector_row_done_slot_q <= '0;
      vector_row_done_error_q <= 1'b0;
    end else begin
      fetch_motion_vector_write_valid <= r_vector;
      vector_row_done_q <= r_vector && m_axi_rlast && tag.row_last;
      if (r_vector) begin
        vector_error_q <= vector_error;
      end
      if (r_vector && m_axi_rlast && tag.row_last) begin
        vector_row_done_slot_q  <= VectorSlotBits'(tag.target);
        vector_row_done_error_q <= vector_error || tag.write_error;
      end
    end
  end

  fbd_clock_gate u_clock_gate_vector_write (
      .clk        (clk),
      .enable     (r_vector),
      .test_enable(test_mode),
      .gated_clk  (vector_write_clk)
  );

  always_ff @(posedge vector_write_clk) begin
    if (r_vector) begin
      fetch_motion_vector_write_slot <= VectorSlotBits'(tag.target);
      fetch_motion_vector_write_beat <= VECTOR_BEAT_BITS'({tag.burst, r_beat_q});
      fetch_motion_vector_write_data <= m_axi_rdata;
    end
  end

  // read errors to the host
  logic error_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_host_read_error <= 1'b0;
    end else begin
      fetch_host_read_error <= r_accept && r_error;
    end
  end

  fbd_clock_gate u_clock_gate_error (
      .clk        (clk),
      .enable     (r_accept && r_error),
      .test_enable(test_mode),
      .gated_clk  (error_clk)
  );

  always_ff @(posedge error_clk) begin
    if (r_accept && r_error) begin
      fetch_host_read_error_address <= tag.address;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    m_axi_rid,
    m_axi_rresp[0],
    host_frame_set.width[1:0],
    host_frame_set.output_delay,
    host_frame_set.penalty,
    host_frame_set.sad_shift,
    host_frame_set.activity_shift,
    host_frame_set.ref_write_base,
    host_frame_set.mv_write_base,
    tag_free,
    tag_push_ready
  };

endmodule
