module fbd_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH):0] count,
    input logic [$clog2(DEPTH):0] free_count
);

  localparam int CountWidth = $clog2(DEPTH) + 1;
  localparam logic [CountWidth-1:0] Depth = CountWidth'(DEPTH);

  logic                  push;
  logic                  pop;
  logic                  first_word;
  logic [CountWidth-1:0] count_expected;
  logic [     WIDTH-1:0] first_data_q;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // reset state
  assert_empty_in_reset :
  assert property (@(posedge clk) !rst_n |-> count == '0 && !pop_valid && push_ready);

  // occupancy
  assert_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= Depth);

  assert_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) count + free_count == Depth);

  assert_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  assert_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != Depth));

  // A push or pop that meets a clear is dropped, so the user must not send one.
  assert_no_transfer_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !push && !pop);

  // occupancy update
  always_comb begin
    count_expected = count;
    if (clear) begin
      count_expected = '0;
    end else if (push && !pop) begin
      count_expected = count + 1'b1;
    end else if (pop && !push) begin
      count_expected = count - 1'b1;
    end
  end

  assert_count_update :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(count_expected));

  // first word through an empty fifo
  assign first_word = !clear && push && count == '0;

  always_ff @(posedge clk) begin
    if (first_word) begin
      first_data_q <= push_data;
    end
  end

  assert_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) first_word |=> pop_data == first_data_q);

  // order against a shadow copy, so no word is lost, duplicated or reordered
  logic [     WIDTH-1:0] shadow_q        [DEPTH];
  logic [CountWidth-1:0] shadow_pushed_q;
  logic [CountWidth-1:0] shadow_popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pushed_q <= '0;
      shadow_popped_q <= '0;
    end else if (clear) begin
      shadow_pushed_q <= '0;
      shadow_popped_q <= '0;
    end else begin
      shadow_pushed_q <= shadow_pushed_q + CountWidth'(push);
      shadow_popped_q <= shadow_popped_q + CountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !clear) begin
      shadow_q[shadow_pushed_q[CountWidth-2:0]] <= push_data;
    end
  end

  assert_count_is_transfers :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == CountWidth'(shadow_pushed_q - shadow_popped_q));

  assert_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> pop_data == shadow_q[shadow_popped_q[CountWidth-2:0]]);

  // known controls
  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, push_valid, pop_ready}));

endmodule

bind fbd_fifo fbd_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fbd_fifo_checker (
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
