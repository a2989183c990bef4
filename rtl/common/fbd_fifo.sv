module fbd_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   push_valid,
    output logic                   push_ready,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   pop_valid,
    input  logic                   pop_ready,
    output logic [      WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH):0] count,
    output logic [$clog2(DEPTH):0] free_count
);

  localparam int IndexWidth = $clog2(DEPTH);
  localparam int FlopBitsMax = 4096;

  // parameter checks
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("fbd_fifo: DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  if (DEPTH * WIDTH > FlopBitsMax) begin : g_size_check
    $error("fbd_fifo: %0d x %0d exceeds the flop limit, use a RAM-backed FIFO", DEPTH, WIDTH);
  end

  logic [   WIDTH-1:0] storage_q       [DEPTH];
  logic [IndexWidth:0] write_pointer_q;
  logic [IndexWidth:0] read_pointer_q;
  logic                push;
  logic                pop;
  logic                full;
  logic                empty;

  assign full  = (write_pointer_q[IndexWidth] != read_pointer_q[IndexWidth]) &&
                 (write_pointer_q[IndexWidth-1:0] == read_pointer_q[IndexWidth-1:0]);
  assign empty = (write_pointer_q == read_pointer_q);

  assign push_ready = !full;
  assign pop_valid = !empty;
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  assign count = write_pointer_q - read_pointer_q;
  assign free_count = (IndexWidth + 1)'(DEPTH) - count;

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_pointer_q[IndexWidth-1:0]] <= push_data;
    end
  end

  assign pop_data = storage_q[read_pointer_q[IndexWidth-1:0]];

  // pointers, a push or pop in a clear cycle is dropped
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
    end else if (pop) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

endmodule
