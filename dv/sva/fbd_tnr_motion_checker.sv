module fbd_tnr_motion_checker
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned RANGE_Y = RANGE_Y_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,
    input logic motion_host_busy,

    // current block rows
    input logic input_motion_row_valid,
    input logic input_motion_row_buffer,
    input logic motion_input_read_enable,
    input logic motion_input_read_buffer,

    // counters
    input logic      [COUNT_BITS-1:0] fetch_motion_fill_count,
    input logic      [COUNT_BITS-1:0] motion_fetch_release_count,
    input logic      [COUNT_BITS-1:0] fetch_motion_vector_fill_count,
    input logic      [COUNT_BITS-1:0] motion_fetch_vector_release_count,
    input logic      [COUNT_BITS-1:0] row_tile_global,
    input row_info_t                  row_info,

    // cache
    input logic                         motion_cache_read_valid,
    input logic signed [COORD_BITS-1:0] cache_read_x,
    input logic signed [COORD_BITS-1:0] cache_read_y,
    input logic signed [COORD_BITS-1:0] cache_read_chroma_x,
    input logic        [  ROW_BITS-1:0] cache_read_row,
    input logic        [ SLOT_BITS-1:0] cache_read_row_slot,
    input logic        [ SIZE_BITS-1:0] motion_cache_height,
    input logic                         cache_read_valid,

    // blend and write-back
    input logic    motion_blend_valid,
    input logic    blend_pass,
    input logic    blend_last_block,
    input logic    motion_output_vector_valid,
    input vector_t output_vector,

    // clock gate enables of the datapath
    input logic [6:0] gate_enable
);

  localparam int unsigned Slots = cache_slots(RANGE_Y);
  localparam logic [COUNT_BITS-1:0] SlotCount = COUNT_BITS'(Slots);
  localparam logic signed [COMPONENT_BITS-1:0] RangeX = COMPONENT_BITS'(RANGE_X);
  localparam logic signed [COMPONENT_BITS-1:0] RangeY = COMPONENT_BITS'(RANGE_Y);

  function automatic logic [COUNT_BITS-1:0] tile_row_of(input logic signed [COORD_BITS-1:0] line,
                                                        input logic [SIZE_BITS-1:0] height);
    logic signed [COORD_BITS-1:0] last;
    last = COORD_BITS'(height) - 1'sb1;
    if (line < 0) begin
      return '0;
    end else if (line > last) begin
      return COUNT_BITS'(last >>> 2);
    end
    return COUNT_BITS'(line >>> 2);
  endfunction

  // global tile rows of the window's top and bottom lines
  logic [COUNT_BITS-1:0] top_global;
  logic [COUNT_BITS-1:0] bottom_global;
  logic [COUNT_BITS-1:0] top_filled;
  logic [COUNT_BITS-1:0] bottom_filled;
  logic [COUNT_BITS-1:0] top_held;
  logic [COUNT_BITS-1:0] bottom_held;

  assign top_global = row_tile_global + tile_row_of(
      cache_read_y, motion_cache_height
  ) - COUNT_BITS'(cache_read_row);
  assign bottom_global = row_tile_global + tile_row_of(
      cache_read_y + COORD_BITS'(3), motion_cache_height
  ) - COUNT_BITS'(cache_read_row);
  assign top_filled = fetch_motion_fill_count - top_global - 1'b1;
  assign bottom_filled = fetch_motion_fill_count - bottom_global - 1'b1;
  assign top_held = top_global - motion_fetch_release_count;
  assign bottom_held = bottom_global - motion_fetch_release_count;

  // reads only of filled, unreleased tile rows
  assert_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) motion_cache_read_valid |->
      !top_filled[COUNT_BITS-1] && !bottom_filled[COUNT_BITS-1]);

  assert_read_unreleased :
  assert property (@(posedge clk) disable iff (!rst_n) motion_cache_read_valid |->
      !top_held[COUNT_BITS-1] && !bottom_held[COUNT_BITS-1]);

  // chroma window on the even column at or left of the luma window
  assert_read_chroma_even :
  assert property (@(posedge clk) disable iff (!rst_n) motion_cache_read_valid |->
      cache_read_chroma_x == (cache_read_x & ~COORD_BITS'(1)));

  assert_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) motion_cache_read_valid |->
      cache_read_row_slot < SLOT_BITS'(Slots));

  // release counts only grow and never pass the fill counts
  logic [COUNT_BITS-1:0] release_q;
  logic [COUNT_BITS-1:0] vector_release_q;
  logic                  clear_q;
  logic [COUNT_BITS-1:0] release_step;
  logic [COUNT_BITS-1:0] vector_release_step;
  logic [COUNT_BITS-1:0] release_margin;
  logic [COUNT_BITS-1:0] vector_release_margin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q        <= '0;
      vector_release_q <= '0;
      clear_q          <= 1'b0;
    end else begin
      release_q        <= motion_fetch_release_count;
      vector_release_q <= motion_fetch_vector_release_count;
      clear_q          <= units_clear;
    end
  end

  assign release_step = motion_fetch_release_count - release_q;
  assign vector_release_step = motion_fetch_vector_release_count - vector_release_q;
  assign release_margin = fetch_motion_fill_count - motion_fetch_release_count;
  assign vector_release_margin = fetch_motion_vector_fill_count - motion_fetch_vector_release_count;

  assert_release_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_q |-> release_step <= SlotCount);

  assert_vector_release_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_q |-> vector_release_step <= 1);

  assert_release_within_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !release_margin[COUNT_BITS-1]);

  assert_vector_release_within_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !vector_release_margin[COUNT_BITS-1]);

  // eight cycles per block within a row
  logic       block_open_q;
  logic [3:0] block_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open_q   <= 1'b0;
      block_cycles_q <= '0;
    end else if (units_clear) begin
      block_open_q   <= 1'b0;
      block_cycles_q <= '0;
    end else if (motion_blend_valid) begin
      block_open_q   <= !blend_last_block;
      block_cycles_q <= 4'd1;
    end else if (block_cycles_q != 4'hf) begin
      block_cycles_q <= block_cycles_q + 1'b1;
    end
  end

  assert_block_cadence :
  assert property (@(posedge clk) disable iff (!rst_n) block_open_q && !units_clear |->
      (motion_blend_valid == (block_cycles_q == 4'(BLOCK_CYCLES))));

  // each blend block is answered by the cache unless passed through
  assert_blend_answered :
  assert property (@(posedge clk) disable iff (!rst_n) motion_blend_valid && !blend_pass |->
      cache_read_valid);

  // the unit only reads a full buffer
  assert_input_read_full :
  assert property (@(posedge clk) disable iff (!rst_n) motion_input_read_enable |->
      input_motion_row_valid && (motion_input_read_buffer == input_motion_row_buffer));

  // decided vectors stay in range
  assert_vector_range :
  assert property (@(posedge clk) disable iff (!rst_n) motion_output_vector_valid |->
      (output_vector.x <= RangeX) && (output_vector.x >= -RangeX) &&
      (output_vector.y <= RangeY) && (output_vector.y >= -RangeY));

  // an idle unit loads no datapath register
  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !motion_host_busy |-> gate_enable == '0);

  assert_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        motion_cache_read_valid,
        motion_blend_valid,
        motion_output_vector_valid,
        motion_input_read_enable
      }
  ));


  // row information back to its reset value after a soft reset
  assert_row_info_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) units_clear |=> row_info == '0);

endmodule

bind fbd_tnr_motion fbd_tnr_motion_checker #(
    .RANGE_Y(RANGE_Y)
) u_motion_checker (
    .clk(clk),
    .rst_n(rst_n),
    .units_clear(units_clear),
    .motion_host_busy(motion_host_busy),
    .input_motion_row_valid(input_motion_row_valid),
    .input_motion_row_buffer(input_motion_row_buffer),
    .motion_input_read_enable(motion_input_read_enable),
    .motion_input_read_buffer(motion_input_read_buffer),
    .fetch_motion_fill_count(fetch_motion_fill_count),
    .motion_fetch_release_count(motion_fetch_release_count),
    .fetch_motion_vector_fill_count(fetch_motion_vector_fill_count),
    .motion_fetch_vector_release_count(motion_fetch_vector_release_count),
    .row_tile_global(u_rows.tile_global_q),
    .row_info(u_rows.info_q),
    .motion_cache_read_valid(motion_cache_read_valid),
    .cache_read_x(motion_cache_read.x),
    .cache_read_y(motion_cache_read.y),
    .cache_read_chroma_x(motion_cache_read.chroma_x),
    .cache_read_row(motion_cache_read.row),
    .cache_read_row_slot(motion_cache_read.row_slot),
    .motion_cache_height(motion_cache_height),
    .cache_read_valid(cache_read_valid),
    .motion_blend_valid(motion_blend_valid),
    .blend_pass(motion_blend_block.pass),
    .blend_last_block(motion_blend_block.last_block),
    .motion_output_vector_valid(motion_output_vector_valid),
    .output_vector(motion_output_vector.vector),
    .gate_enable({
      u_issue.address_load,
      u_decide.pixel_capture,
      u_decide.pixel_block_load,
      u_decide.sad_load || u_decide.cost_load,
      u_decide.compare_load || u_decide.decide,
      u_decide.blend_load || u_decide.pixel_blend_load,
      u_vectors.decided_valid
    })
);
