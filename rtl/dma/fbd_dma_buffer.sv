module fbd_dma_buffer
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    input logic                     push,
    input logic [AXI_DATA_BITS-1:0] push_data,

    input  logic [ BURST_BITS-1:0] reserve,
    output logic [CREDIT_BITS-1:0] credit,

    output logic                     pop_valid,
    input  logic                     pop_ready,
    output logic [AXI_DATA_BITS-1:0] pop_data,

    output logic empty,
    output logic full
);

  localparam int unsigned INDEX_BITS = $clog2(BUFFER_DEPTH);
  localparam int unsigned STAGE_DEPTH = 4;
  localparam int unsigned STAGE_COUNT_BITS = $clog2(STAGE_DEPTH) + 1;

  logic [        INDEX_BITS:0] write_pointer_q;
  logic [        INDEX_BITS:0] read_pointer_q;
  logic                        ram_empty;
  logic                        read_launch;
  logic                        read_data_valid_q;
  logic [   AXI_DATA_BITS-1:0] ram_read_data;
  logic                        stage_push_ready;
  logic [STAGE_COUNT_BITS-1:0] stage_count;
  logic [STAGE_COUNT_BITS-1:0] stage_free;
  logic                        pop;

  assign ram_empty = write_pointer_q == read_pointer_q;
  assign full = (write_pointer_q[INDEX_BITS] != read_pointer_q[INDEX_BITS]) &&
      (write_pointer_q[INDEX_BITS-1:0] == read_pointer_q[INDEX_BITS-1:0]);

  // a read is launched only when the stage has room for it and for the one in flight
  assign read_launch = !ram_empty && !clear && (stage_free > STAGE_COUNT_BITS'(read_data_valid_q));
  assign pop = pop_valid && pop_ready;

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (clear) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (clear) begin
      read_pointer_q <= '0;
    end else if (read_launch) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_valid_q <= 1'b0;
    end else begin
      read_data_valid_q <= read_launch;
    end
  end

  fbd_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(AXI_DATA_BITS)
  ) u_ram (
      .clk          (clk),
      .write_enable (push && !clear),
      .write_address(write_pointer_q[INDEX_BITS-1:0]),
      .write_data   (push_data),
      .read_enable  (read_launch),
      .read_address (read_pointer_q[INDEX_BITS-1:0]),
      .read_data    (ram_read_data)
  );

  logic stage_push;
  logic stage_valid;

  // A read still in flight when the clear arrives is discarded here, and no beat is
  // shown during a clear, because the stage must see no push or pop in that cycle.
  assign stage_push = read_data_valid_q && !clear;
  assign pop_valid  = stage_valid && !clear;

  fbd_fifo #(
      .WIDTH(AXI_DATA_BITS),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(stage_push),
      .push_ready(stage_push_ready),
      .push_data (ram_read_data),
      .pop_valid (stage_valid),
      .pop_ready (pop),
      .pop_data  (pop_data),
      .count     (stage_count),
      .free_count(stage_free)
  );

  assign empty = ram_empty && !read_data_valid_q && !stage_valid;

  // credits, beats not yet held or reserved
  //
  // The pop settles late, behind the target's port ready, so both counts are formed ahead of it
  // and the pop only picks one.
  logic [CREDIT_BITS-1:0] credit_kept;
  logic [CREDIT_BITS-1:0] credit_returned;

  assign credit_kept = credit - CREDIT_BITS'(reserve);
  assign credit_returned = credit + 1'b1 - CREDIT_BITS'(reserve);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDIT_BITS'(BUFFER_DEPTH);
    end else if (clear) begin
      credit <= CREDIT_BITS'(BUFFER_DEPTH);
    end else begin
      credit <= pop ? credit_returned : credit_kept;
    end
  end

  logic unused_stage;
  assign unused_stage = ^{stage_push_ready, stage_count};

endmodule
