module fbd_loop_buffer
  import fbd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   capture_reset,
    input  logic                   lookup_enable,
    input  logic [      PC_BITS:0] fetch_pc,
    input  logic                   inner_valid,
    input  logic [    PC_BITS-1:0] inner_start,
    input  logic [    PC_BITS-1:0] inner_end,
    input  logic                   inner_short,
    input  logic [BUNDLE_BITS-1:0] fill_data,
    output logic                   buffer_read,
    output logic                   buffer_bypass,
    output logic [BUNDLE_BITS-1:0] buffer_read_data
);

  localparam int unsigned IndexBits = $clog2(LOOP_BUFFER_DEPTH);

  logic                         tag_valid_q;
  logic [          PC_BITS-1:0] tag_start_q;
  logic [          PC_BITS-1:0] tag_end_q;
  logic [LOOP_BUFFER_DEPTH-1:0] entry_valid_q;
  logic                         fill_pending_q;
  logic [        IndexBits-1:0] fill_index_q;

  logic [        IndexBits-1:0] index;
  logic                         in_body;
  logic                         tag_match;
  logic                         new_capture;
  logic                         entry_valid;
  logic                         fill_same_entry;
  logic                         buffer_fill;

  // lookup of the presented address
  assign index = fetch_pc[IndexBits-1:0];
  assign in_body = inner_valid && inner_short && (fetch_pc >= {1'b0, inner_start}) &&
      (fetch_pc <= {1'b0, inner_end});
  assign tag_match = tag_valid_q && (tag_start_q == inner_start) && (tag_end_q == inner_end);
  assign entry_valid = entry_valid_q[index];
  assign fill_same_entry = fill_pending_q && (fill_index_q == index);

  assign new_capture = lookup_enable && in_body && !tag_match;
  assign buffer_read = lookup_enable && in_body && tag_match && entry_valid;

  // A one-bundle body presents the entry again while its fill is being written, and the
  // macro would return the old row. The fill data is forwarded through the hold register instead.
  assign buffer_bypass = lookup_enable && in_body && tag_match && !entry_valid && fill_same_entry;
  assign buffer_fill = lookup_enable && in_body && !buffer_read && !buffer_bypass;

  // captured body
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else if (capture_reset) begin
      tag_valid_q <= 1'b0;
    end else if (new_capture) begin
      tag_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (new_capture) begin
      tag_start_q <= inner_start;
      tag_end_q   <= inner_end;
    end
  end

  // entry valid bits, cleared when a new capture starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (new_capture) begin
      entry_valid_q <= '0;
    end else if (fill_pending_q) begin
      entry_valid_q[fill_index_q] <= 1'b1;
    end
  end

  // fill one cycle after the instruction memory read, whatever the stall
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pending_q <= 1'b0;
    end else begin
      fill_pending_q <= buffer_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_fill) begin
      fill_index_q <= index;
    end
  end

  fbd_ram_1r1w #(
      .DEPTH(LOOP_BUFFER_DEPTH),
      .WIDTH(BUNDLE_BITS)
  ) u_buffer_ram (
      .clk          (clk),
      .write_enable (fill_pending_q),
      .write_address(fill_index_q),
      .write_data   (fill_data),
      .read_enable  (buffer_read),
      .read_address (index),
      .read_data    (buffer_read_data)
  );

endmodule
