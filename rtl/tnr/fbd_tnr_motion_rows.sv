module fbd_tnr_motion_rows
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned RANGE_Y = RANGE_Y_DEFAULT,
    localparam int unsigned Slots = cache_slots(RANGE_Y),
    localparam int unsigned BlockCountBits = COLUMN_BITS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

    // host
    input  frame_set_t                         host_frame_set,
    input  logic       [FRAME_NUMBER_BITS-1:0] host_frame_number,
    input  logic                               host_frame_set_ready,
    output logic                               motion_host_busy,

    // current block rows
    input logic      input_motion_row_valid,
    input logic      input_motion_row_buffer,
    input row_info_t input_motion_row_info,

    // fill and release counters
    input  logic [      COUNT_BITS-1:0] fetch_motion_fill_count,
    input  logic [       SLOTS_MAX-1:0] fetch_motion_slot_error,
    output logic [      COUNT_BITS-1:0] motion_fetch_release_count,
    input  logic [      COUNT_BITS-1:0] fetch_motion_vector_fill_count,
    input  logic [VECTOR_ROW_SLOTS-1:0] fetch_motion_vector_slot_error,
    output logic [      COUNT_BITS-1:0] motion_fetch_vector_release_count,

    // output buffers
    input logic [1:0] output_motion_buffer_free,

    // row to the block sequencer
    output logic                           row_start,
    input  logic                           row_done,
    output row_info_t                      row_info,
    output logic                           row_input_buffer,
    output logic                           row_output_buffer,
    output logic                           row_pass,
    output logic                           row_below_valid,
    output logic      [BlockCountBits-1:0] row_blocks,
    output logic      [     SLOT_BITS-1:0] row_tile_slot,
    output logic      [               1:0] row_vector_slot,
    output logic      [               1:0] row_vector_below_slot,
    output logic                           row_vector_half,
    output logic      [4*PENALTY_BITS-1:0] row_penalty,
    output logic                           row_vector_write,
    output logic      [ AXI_ADDR_BITS-1:0] row_vector_address,
    output logic      [     SIZE_BITS-1:0] row_width,
    output logic      [     SIZE_BITS-1:0] row_height
);

  localparam int unsigned Lead = RANGE_Y / 4;
  localparam int unsigned RowCountBits = ROW_BITS + 1;
  localparam logic [SLOT_BITS-1:0] SlotLast = SLOT_BITS'(Slots - 1);
  localparam int unsigned SlotViews = 2 ** SLOT_BITS;
  localparam int unsigned VectorSlotViews = 2 ** $clog2(VECTOR_ROW_SLOTS);

  typedef enum logic [2:0] {
    ROW_IDLE,
    ROW_FRAME,
    ROW_LEAD,
    ROW_TARGET,
    ROW_WAIT,
    ROW_RUN
  } row_state_e;

  function automatic logic [SLOT_BITS-1:0] next_slot(input logic [SLOT_BITS-1:0] slot);
    return (slot == SlotLast) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [1:0] next_vector_slot(input logic [1:0] slot);
    return (slot == 2'd2) ? 2'd0 : slot + 2'd1;
  endfunction

  row_state_e                      state_q;
  row_info_t                       info_q;
  logic                            input_buffer_q;
  logic                            output_buffer_q;
  logic                            vector_half_q;
  logic                            pass_q;
  logic                            start_q;

  // frame set fields
  logic       [     SIZE_BITS-1:0] width_q;
  logic       [     SIZE_BITS-1:0] height_q;
  logic       [4*PENALTY_BITS-1:0] penalty_q;
  logic                            reference_valid_q;
  logic                            config_error_q;
  logic       [ AXI_ADDR_BITS-1:0] vector_pitch_q;

  // position of the row in the global tile row and vector row sequences
  logic       [    COUNT_BITS-1:0] tile_global_q;
  logic       [     SLOT_BITS-1:0] tile_slot_q;
  logic       [    COUNT_BITS-1:0] vector_global_q;
  logic       [               1:0] vector_slot_q;
  logic       [ AXI_ADDR_BITS-1:0] vector_address_q;
  logic       [    COUNT_BITS-1:0] release_count_q;
  logic       [     SLOT_BITS-1:0] release_slot_q;
  logic       [    COUNT_BITS-1:0] vector_release_count_q;
  logic       [               1:0] vector_release_slot_q;

  // readiness of the row
  logic       [               1:0] lead_q;
  logic                            below_valid_q;
  logic       [    COUNT_BITS-1:0] tile_needed_q;
  logic       [    COUNT_BITS-1:0] vector_needed_q;
  logic       [     SLOT_BITS-1:0] lead_slot_q;
  logic       [               1:0] vector_below_slot_q;

  logic       [  RowCountBits-1:0] rows_after;
  logic       [               1:0] lead;
  logic       [     SLOT_BITS-1:0] lead_slot_sum;
  logic       [    COUNT_BITS-1:0] tile_margin;
  logic       [    COUNT_BITS-1:0] vector_margin;
  logic                            resources_ready;
  logic                            set_ready;
  logic                            row_releases;

  // distance to the lowest tile row the row reads
  assign rows_after = RowCountBits'(height_q >> 2) - RowCountBits'(info_q.row) - 1'b1;

  always_comb begin
    if (rows_after < RowCountBits'(Lead)) begin
      lead = rows_after[1:0];
    end else begin
      lead = 2'(Lead);
    end
  end

  assign lead_slot_sum = tile_slot_q + SLOT_BITS'(lead_q);

  // wrapping distances to the fill counts
  assign tile_margin = fetch_motion_fill_count - tile_needed_q;
  assign vector_margin = fetch_motion_vector_fill_count - vector_needed_q;
  assign resources_ready = !tile_margin[COUNT_BITS-1] && !vector_margin[COUNT_BITS-1] &&
      output_motion_buffer_free[output_buffer_q];

  assign set_ready = host_frame_set_ready && (host_frame_number == info_q.frame);
  assign row_releases = (state_q == ROW_RUN) && row_done;

  // row state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ROW_IDLE;
      start_q <= 1'b0;
    end else if (units_clear) begin
      state_q <= ROW_IDLE;
      start_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      case (state_q)
        ROW_IDLE: begin
          if (input_motion_row_valid) begin
            state_q <= input_motion_row_info.first_row ? ROW_FRAME : ROW_LEAD;
          end
        end
        ROW_FRAME: begin
          if (set_ready) begin
            state_q <= ROW_LEAD;
          end
        end
        ROW_LEAD: state_q <= ROW_TARGET;
        ROW_TARGET: state_q <= ROW_WAIT;
        ROW_WAIT: begin
          if (resources_ready) begin
            state_q <= ROW_RUN;
            start_q <= 1'b1;
          end
        end
        ROW_RUN: begin
          if (row_done) begin
            state_q <= ROW_IDLE;
          end
        end
        default: state_q <= ROW_IDLE;
      endcase
    end
  end

  // row taken from the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q         <= '0;
      input_buffer_q <= 1'b0;
    end else if (units_clear) begin
      info_q         <= '0;
      input_buffer_q <= 1'b0;
    end else if (state_q == ROW_IDLE && input_motion_row_valid) begin
      info_q         <= input_motion_row_info;
      input_buffer_q <= input_motion_row_buffer;
    end
  end

  // frame set, taken at the first row of a frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_q           <= SIZE_BITS'(WIDTH_MIN);
      height_q          <= SIZE_BITS'(HEIGHT_MIN);
      penalty_q         <= '0;
      reference_valid_q <= 1'b0;
      config_error_q    <= 1'b0;
      vector_pitch_q    <= '0;
    end else if (units_clear) begin
      width_q           <= SIZE_BITS'(WIDTH_MIN);
      height_q          <= SIZE_BITS'(HEIGHT_MIN);
      penalty_q         <= '0;
      reference_valid_q <= 1'b0;
      config_error_q    <= 1'b0;
      vector_pitch_q    <= '0;
    end else if (state_q == ROW_FRAME && set_ready) begin
      width_q           <= host_frame_set.width;
      height_q          <= host_frame_set.height;
      penalty_q         <= host_frame_set.penalty;
      reference_valid_q <= host_frame_set.reference_valid;
      config_error_q    <= host_frame_set.config_error;
      vector_pitch_q    <= host_frame_set.mv_pitch;
    end
  end

  // row position, set at a frame start and stepped at every row end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_global_q    <= '0;
      tile_slot_q      <= '0;
      vector_global_q  <= '0;
      vector_slot_q    <= '0;
      vector_address_q <= '0;
      output_buffer_q  <= 1'b0;
      vector_half_q    <= 1'b0;
    end else if (units_clear) begin
      tile_global_q    <= '0;
      tile_slot_q      <= '0;
      vector_global_q  <= '0;
      vector_slot_q    <= '0;
      vector_address_q <= '0;
      output_buffer_q  <= 1'b0;
      vector_half_q    <= 1'b0;
    end else if (state_q == ROW_FRAME && set_ready) begin
      tile_global_q    <= release_count_q;
      tile_slot_q      <= release_slot_q;
      vector_global_q  <= vector_release_count_q;
      vector_slot_q    <= vector_release_slot_q;
      vector_address_q <= host_frame_set.mv_write_base;
    end else if (row_releases) begin
      tile_global_q    <= tile_global_q + 1'b1;
      tile_slot_q      <= next_slot(tile_slot_q);
      vector_global_q  <= vector_global_q + 1'b1;
      vector_slot_q    <= next_vector_slot(vector_slot_q);
      vector_address_q <= vector_address_q + vector_pitch_q;
      output_buffer_q  <= !output_buffer_q;
      vector_half_q    <= !vector_half_q;
    end
  end

  // lead tile row and vector row, then the counts that cover them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q              <= '0;
      below_valid_q       <= 1'b0;
      tile_needed_q       <= '0;
      vector_needed_q     <= '0;
      lead_slot_q         <= '0;
      vector_below_slot_q <= '0;
    end else if (units_clear) begin
      lead_q              <= '0;
      below_valid_q       <= 1'b0;
      tile_needed_q       <= '0;
      vector_needed_q     <= '0;
      lead_slot_q         <= '0;
      vector_below_slot_q <= '0;
    end else if (state_q == ROW_LEAD) begin
      lead_q        <= lead;
      below_valid_q <= (rows_after != '0);
    end else if (state_q == ROW_TARGET) begin
      tile_needed_q <= tile_global_q + COUNT_BITS'(lead_q) + 1'b1;
      vector_needed_q <= vector_global_q + COUNT_BITS'(below_valid_q) + 1'b1;
      lead_slot_q <= (lead_slot_sum > SlotLast) ? lead_slot_sum - SLOT_BITS'(Slots) : lead_slot_sum;
      vector_below_slot_q <= below_valid_q ? next_vector_slot(vector_slot_q) : vector_slot_q;
    end
  end

  // Slot indices never pass the last slot. The spare view entries repeat it, so that
  // no read through an index can pass the end of the error vectors.
  logic [SlotViews-1:0] slot_error_view;
  logic [VectorSlotViews-1:0] vector_slot_error_view;

  for (genvar view = 0; view < SlotViews; view++) begin : g_slot_error_view
    localparam int unsigned Source = (view < SLOTS_MAX) ? view : SLOTS_MAX - 1;

    assign slot_error_view[view] = fetch_motion_slot_error[Source];
  end

  for (genvar view = 0; view < VectorSlotViews; view++) begin : g_vector_slot_error_view
    localparam int unsigned Source = (view < VECTOR_ROW_SLOTS) ? view : VECTOR_ROW_SLOTS - 1;

    assign vector_slot_error_view[view] = fetch_motion_vector_slot_error[Source];
  end

  // pass-through decision at the row start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
    end else if (units_clear) begin
      pass_q <= 1'b0;
    end else if (state_q == ROW_WAIT && resources_ready) begin
      pass_q <= !reference_valid_q || config_error_q || slot_error_view[lead_slot_q] ||
          vector_slot_error_view[vector_below_slot_q];
    end
  end

  // releases at the row end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q        <= '0;
      release_slot_q         <= '0;
      vector_release_count_q <= '0;
      vector_release_slot_q  <= '0;
    end else if (units_clear) begin
      release_count_q        <= '0;
      release_slot_q         <= '0;
      vector_release_count_q <= '0;
      vector_release_slot_q  <= '0;
    end else if (row_releases) begin
      vector_release_count_q <= vector_release_count_q + 1'b1;
      vector_release_slot_q  <= next_vector_slot(vector_release_slot_q);
      if (info_q.last_row) begin
        release_count_q <= tile_global_q + 1'b1;
        release_slot_q  <= next_slot(tile_slot_q);
      end else if (info_q.row >= ROW_BITS'(Lead)) begin
        release_count_q <= release_count_q + 1'b1;
        release_slot_q  <= next_slot(release_slot_q);
      end
    end
  end

  logic unused_set;

  assign unused_set = ^{host_frame_set.output_delay, host_frame_set.sad_shift, host_frame_set.activity_shift,
                        host_frame_set.ref_read_base, host_frame_set.ref_write_base, host_frame_set.ref_pitch,
                        host_frame_set.mv_read_base};

  assign motion_host_busy = (state_q != ROW_IDLE);
  assign motion_fetch_release_count = release_count_q;
  assign motion_fetch_vector_release_count = vector_release_count_q;

  assign row_start = start_q;
  assign row_info = info_q;
  assign row_input_buffer = input_buffer_q;
  assign row_output_buffer = output_buffer_q;
  assign row_pass = pass_q;
  assign row_below_valid = below_valid_q;
  assign row_blocks = BlockCountBits'(width_q >> 3);
  assign row_tile_slot = tile_slot_q;
  assign row_vector_slot = vector_slot_q;
  assign row_vector_below_slot = vector_below_slot_q;
  assign row_vector_half = vector_half_q;
  assign row_penalty = penalty_q;
  assign row_vector_write = !config_error_q;
  assign row_vector_address = vector_address_q;
  assign row_width = width_q;
  assign row_height = height_q;

endmodule
