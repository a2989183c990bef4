module fbd_dma_buffer_checker
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     push,
    input logic [AXI_DATA_BITS-1:0] push_data,
    input logic [   BURST_BITS-1:0] reserve,
    input logic [  CREDIT_BITS-1:0] credit,
    input logic                     pop_valid,
    input logic                     pop_ready,
    input logic [AXI_DATA_BITS-1:0] pop_data,
    input logic                     full,
    input logic [  CREDIT_BITS-1:0] held
);

  localparam int unsigned IndexBits = $clog2(BUFFER_DEPTH);

  logic filled;
  logic taken;

  assign filled = push && !clear;
  assign taken  = pop_valid && pop_ready;

  // slots reserved and not yet filled
  logic [CREDIT_BITS:0] unfilled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unfilled_q <= '0;
    end else if (clear) begin
      unfilled_q <= '0;
    end else begin
      unfilled_q <= unfilled_q + (CREDIT_BITS + 1)'(reserve) - (CREDIT_BITS + 1)'(filled);
    end
  end

  // credits
  assert_credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_BITS'(BUFFER_DEPTH));

  assert_reserve_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear |-> CREDIT_BITS'(reserve) <= credit && reserve <= BURST_BITS'(DMA_MAX_BURST));

  assert_slots_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      9'(credit) + 9'(held) + 9'(unfilled_q) == 9'(BUFFER_DEPTH));

  // a push fills a reserved slot and never meets a full buffer
  assert_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) filled |-> unfilled_q != '0 && !full);

  // beats leave in order, checked against a shadow copy
  logic [AXI_DATA_BITS-1:0] shadow_q        [BUFFER_DEPTH];
  logic [      IndexBits:0] shadow_pushed_q;
  logic [      IndexBits:0] shadow_popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pushed_q <= '0;
      shadow_popped_q <= '0;
    end else if (clear) begin
      shadow_pushed_q <= '0;
      shadow_popped_q <= '0;
    end else begin
      shadow_pushed_q <= shadow_pushed_q + (IndexBits + 1)'(filled);
      shadow_popped_q <= shadow_popped_q + (IndexBits + 1)'(taken);
    end
  end

  always_ff @(posedge clk) begin
    if (filled) begin
      shadow_q[shadow_pushed_q[IndexBits-1:0]] <= push_data;
    end
  end

  assert_held_is_transfers :
  assert property (@(posedge clk) disable iff (!rst_n)
      held == CREDIT_BITS'(shadow_pushed_q - shadow_popped_q));

  assert_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> pop_data == shadow_q[shadow_popped_q[IndexBits-1:0]]);

endmodule

bind fbd_dma_buffer fbd_dma_buffer_checker u_fbd_dma_buffer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .push(push),
    .push_data(push_data),
    .reserve(reserve),
    .credit(credit),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .pop_data(pop_data),
    .full(full),
    .held     (CREDIT_BITS'(write_pointer_q - read_pointer_q) + CREDIT_BITS'(read_data_valid_q) +
               CREDIT_BITS'(stage_count))
);
