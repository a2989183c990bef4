module fbd_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             pick
);

  localparam int CountWidth = $clog2(DEPTH) + 1;
  localparam logic [CountWidth-1:0] Depth = CountWidth'(DEPTH);

  logic                  push_ready;
  logic                  pop_valid;
  logic [     WIDTH-1:0] pop_data;
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] free_count;

  fbd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count),
      .free_count(free_count)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // no transfer meets a clear
  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  always_comb begin
    if (rst_n) begin
      assume (!clear || (!push_valid && !pop_ready));
    end
  end

  // push and pop sequence numbers, and one word picked at any push
  logic [CountWidth-1:0] pushed_q;
  logic [CountWidth-1:0] popped_q;
  logic                  tracked_q;
  logic [CountWidth-1:0] tracked_number_q;
  logic [     WIDTH-1:0] tracked_data_q;
  logic                  tracked_pop;

  assign tracked_pop = tracked_q && pop && popped_q == tracked_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q  <= '0;
      popped_q  <= '0;
      tracked_q <= 1'b0;
    end else if (clear) begin
      pushed_q  <= '0;
      popped_q  <= '0;
      tracked_q <= 1'b0;
    end else begin
      pushed_q <= pushed_q + CountWidth'(push);
      popped_q <= popped_q + CountWidth'(pop);
      if (tracked_pop) begin
        tracked_q <= 1'b0;
      end else if (push && pick && !tracked_q) begin
        tracked_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && pick && !tracked_q) begin
      tracked_number_q <= pushed_q;
      tracked_data_q   <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef FORMAL_ORDER
      // the tracked word leaves at its own turn, unchanged
      assert (!tracked_pop || pop_data == tracked_data_q);
      assert (!tracked_q || CountWidth'(tracked_number_q - popped_q) < count);
`endif
`ifdef FORMAL_OCCUPANCY
      // nothing lost or duplicated, no push when full, no pop when empty
      assert (count == CountWidth'(pushed_q - popped_q));
      assert (count <= Depth);
      assert (push_ready == (count != Depth));
      assert (pop_valid == (count != '0));
      assert (count + free_count == Depth);
`endif
    end
  end

endmodule
