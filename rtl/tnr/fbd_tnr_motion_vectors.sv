module fbd_tnr_motion_vectors
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    localparam int unsigned VectorBeats = MAX_LINE / (BLOCK_WIDTH * VECTORS_PER_BEAT),
    localparam int unsigned VectorBeatBits = $clog2(VectorBeats)
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // previous-frame rows from the fetch
    input logic                        fetch_motion_vector_write_valid,
    input logic [                 1:0] fetch_motion_vector_write_slot,
    input logic [VECTOR_BEAT_BITS-1:0] fetch_motion_vector_write_beat,
    input logic [       AXIS_BITS-1:0] fetch_motion_vector_write_data,

    // row
    input logic       row_below_valid,
    input logic [1:0] row_vector_slot,
    input logic [1:0] row_vector_below_slot,
    input logic       row_vector_half,

    // reads for the candidates
    input  logic                      previous_read,
    input  logic [VectorBeatBits-1:0] previous_read_beat,
    input  logic                      above_read,
    input  logic [VectorBeatBits-1:0] above_read_beat,
    output logic [     AXIS_BITS-1:0] previous_beat,
    output logic [     AXIS_BITS-1:0] below_beat,
    output logic [     AXIS_BITS-1:0] above_beat,

    // decided vectors of the current row
    input logic                      decided_valid,
    input vector_t                   decided_vector,
    input logic    [COLUMN_BITS-1:0] decided_column,
    input logic                      decided_last_block
);

  localparam int unsigned SlotViews = 2 ** $clog2(VECTOR_ROW_SLOTS);

  // beat address of a fetch write
  logic [VectorBeatBits-1:0] write_beat;

  if (VectorBeatBits < VECTOR_BEAT_BITS) begin : g_unused_beat
    logic unused_beat;

    assign unused_beat = ^fetch_motion_vector_write_beat[VECTOR_BEAT_BITS-1:VectorBeatBits];
  end

  assign write_beat = fetch_motion_vector_write_beat[VectorBeatBits-1:0];

  // previous-frame rows, one RAM per slot
  logic [VECTOR_ROW_SLOTS-1:0][AXIS_BITS-1:0] previous_data;
  logic [       SlotViews-1:0][AXIS_BITS-1:0] previous_view;
  logic                                       previous_loaded_q;
  logic                                       below_loaded_q;

  for (genvar slot = 0; slot < VECTOR_ROW_SLOTS; slot++) begin : g_previous
    logic write_enable;
    logic read_enable;
    logic ram_clk;

    assign write_enable = fetch_motion_vector_write_valid && (fetch_motion_vector_write_slot == 2'(slot));
    assign read_enable = previous_read &&
        ((row_vector_slot == 2'(slot)) || (row_below_valid && row_vector_below_slot == 2'(slot)));

    fbd_clock_gate u_clock_gate_ram (
        .clk        (clk),
        .enable     (write_enable || read_enable),
        .test_enable(test_mode),
        .gated_clk  (ram_clk)
    );

    fbd_ram_1r1w #(
        .DEPTH(VectorBeats),
        .WIDTH(AXIS_BITS)
    ) u_ram (
        .clk          (ram_clk),
        .write_enable (write_enable),
        .write_address(write_beat),
        .write_data   (fetch_motion_vector_write_data),
        .read_enable  (read_enable),
        .read_address (previous_read_beat),
        .read_data    (previous_data[slot])
    );
  end

  // the spare view entry repeats the last slot, so that no slot index passes the array end
  for (genvar view = 0; view < SlotViews; view++) begin : g_previous_view
    localparam int unsigned Source = (view < VECTOR_ROW_SLOTS) ? view : VECTOR_ROW_SLOTS - 1;

    assign previous_view[view] = previous_data[Source];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_loaded_q <= 1'b0;
      below_loaded_q    <= 1'b0;
    end else if (units_clear) begin
      previous_loaded_q <= 1'b0;
      below_loaded_q    <= 1'b0;
    end else begin
      previous_loaded_q <= previous_read;
      below_loaded_q    <= previous_read && row_below_valid;
    end
  end

  // beats held for eight blocks
  logic                 beat_clk;
  logic                 above_loaded_q;
  logic [AXIS_BITS-1:0] previous_beat_q;
  logic [AXIS_BITS-1:0] below_beat_q;
  logic [AXIS_BITS-1:0] above_beat_q;
  logic [AXIS_BITS-1:0] above_data;

  fbd_clock_gate u_clock_gate_beats (
      .clk        (clk),
      .enable     (previous_loaded_q || above_loaded_q),
      .test_enable(test_mode),
      .gated_clk  (beat_clk)
  );

  always_ff @(posedge beat_clk) begin
    if (previous_loaded_q) begin
      previous_beat_q <= previous_view[row_vector_slot];
    end
    if (below_loaded_q) begin
      below_beat_q <= previous_view[row_vector_below_slot];
    end
    if (above_loaded_q) begin
      above_beat_q <= above_data;
    end
  end

  assign previous_beat = previous_beat_q;
  assign below_beat = below_beat_q;
  assign above_beat = above_beat_q;

  // this frame's rows, above and current in two halves of one RAM
  logic [VECTORS_PER_BEAT-1:0][VECTOR_BITS-1:0] collect_q;
  logic [VECTORS_PER_BEAT-1:0][VECTOR_BITS-1:0] collect_next;
  logic                                         collect_clk;
  logic                                         row_write;
  logic                                         row_ram_clk;
  logic [    VectorBeatBits:0]                  row_write_address;
  logic [    VectorBeatBits:0]                  row_read_address;

  always_comb begin
    collect_next = collect_q;
    collect_next[decided_column[2:0]] = decided_vector;
  end

  fbd_clock_gate u_clock_gate_collect (
      .clk        (clk),
      .enable     (decided_valid),
      .test_enable(test_mode),
      .gated_clk  (collect_clk)
  );

  always_ff @(posedge collect_clk) begin
    if (decided_valid) begin
      collect_q <= collect_next;
    end
  end

  assign row_write = decided_valid && (decided_column[2:0] == 3'd7 || decided_last_block);
  assign row_write_address = {row_vector_half, VectorBeatBits'(decided_column >> 3)};
  assign row_read_address = {!row_vector_half, above_read_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_loaded_q <= 1'b0;
    end else if (units_clear) begin
      above_loaded_q <= 1'b0;
    end else begin
      above_loaded_q <= above_read;
    end
  end

  fbd_clock_gate u_clock_gate_row_ram (
      .clk        (clk),
      .enable     (row_write || above_read),
      .test_enable(test_mode),
      .gated_clk  (row_ram_clk)
  );

  fbd_ram_1r1w #(
      .DEPTH(2 * VectorBeats),
      .WIDTH(AXIS_BITS)
  ) u_row_ram (
      .clk          (row_ram_clk),
      .write_enable (row_write),
      .write_address(row_write_address),
      .write_data   (collect_next),
      .read_enable  (above_read),
      .read_address (row_read_address),
      .read_data    (above_data)
  );

endmodule
