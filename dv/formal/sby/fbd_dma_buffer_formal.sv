module fbd_dma_buffer_formal
  import fbd_pkg::*;
  import fbd_dma_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     push,
    input logic [AXI_DATA_BITS-1:0] push_data,
    input logic [   BURST_BITS-1:0] reserve,
    input logic                     pop_ready,
    input logic                     pick
);

  localparam int unsigned IndexBits = $clog2(BUFFER_DEPTH);
  localparam logic [CREDIT_BITS-1:0] Depth = CREDIT_BITS'(BUFFER_DEPTH);

  logic [  CREDIT_BITS-1:0] credit;
  logic                     pop_valid;
  logic [AXI_DATA_BITS-1:0] pop_data;
  logic                     empty;
  logic                     full;

  fbd_dma_buffer u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .reserve  (reserve),
      .credit   (credit),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // slots reserved and not yet filled
  logic [CREDIT_BITS-1:0] unfilled_q;
  logic                   filled;
  logic                   taken;

  assign filled = push && !clear;
  assign taken  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unfilled_q <= '0;
    end else if (clear) begin
      unfilled_q <= '0;
    end else begin
      unfilled_q <= unfilled_q + CREDIT_BITS'(reserve) - CREDIT_BITS'(filled);
    end
  end

  // The reader and the target stage reserve at most one burst within the credit, and push only
  // into a reserved slot. The reader proof covers the credit, and the checkers cover the rest.
  always_comb begin
    if (rst_n) begin
      assume (reserve <= BURST_BITS'(DMA_MAX_BURST));
      assume (CREDIT_BITS'(reserve) <= credit || clear);
      assume (!filled || unfilled_q != '0);
    end
  end

  // beats held inside the buffer
  logic [CREDIT_BITS-1:0] held;

  assign held = CREDIT_BITS'(u_buffer.write_pointer_q - u_buffer.read_pointer_q) +
      CREDIT_BITS'(u_buffer.read_data_valid_q) + CREDIT_BITS'(u_buffer.stage_count);

  // one beat picked at any push
  logic [      IndexBits:0] pushed_q;
  logic [      IndexBits:0] popped_q;
  logic                     tracked_q;
  logic [      IndexBits:0] tracked_number_q;
  logic [AXI_DATA_BITS-1:0] tracked_data_q;
  logic                     tracked_pop;
  logic                     tracked_push;

  assign tracked_pop = tracked_q && taken && popped_q == tracked_number_q;
  assign tracked_push = filled && pick && !tracked_q &&
      u_buffer.write_pointer_q[IndexBits-1:0] == u_buffer.u_ram.tracked_address;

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
      pushed_q <= pushed_q + (IndexBits + 1)'(filled);
      popped_q <= popped_q + (IndexBits + 1)'(taken);
      if (tracked_pop) begin
        tracked_q <= 1'b0;
      end else if (tracked_push) begin
        tracked_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_push) begin
      tracked_number_q <= pushed_q;
      tracked_data_q   <= push_data;
    end
  end

  // position of the picked beat
  logic [IndexBits:0] ram_count;
  logic [IndexBits:0] ahead_of_ram;
  logic [IndexBits:0] ahead_of_stage;
  logic [        1:0] stage_index;

  assign ram_count = u_buffer.write_pointer_q - u_buffer.read_pointer_q;
  assign ahead_of_ram = tracked_number_q - u_buffer.read_pointer_q;
  assign ahead_of_stage = tracked_number_q - popped_q;
  assign stage_index = u_buffer.u_stage.read_pointer_q[1:0] + ahead_of_stage[1:0];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // every slot is free, held or reserved, and a push never meets a full buffer
      assert (credit <= Depth);
      assert (9'(credit) + 9'(held) + 9'(unfilled_q) == 9'(BUFFER_DEPTH));
      assert (!filled || !full);
      assert (held == CREDIT_BITS'(pushed_q - popped_q));

      // the picked beat leaves at its own turn, unchanged
      assert (!tracked_pop || pop_data == tracked_data_q);
      assert (!tracked_q || (IndexBits + 1)'(tracked_number_q - popped_q) < (IndexBits + 1)'(held));

      // inductive strengthening
      assert (held <= Depth);
      assert (unfilled_q <= Depth);
      assert (u_buffer.write_pointer_q == pushed_q);
      assert (u_buffer.read_pointer_q == popped_q + (IndexBits + 1)'(u_buffer.stage_count) +
              (IndexBits + 1)'(u_buffer.read_data_valid_q));
      assert (ram_count <= (IndexBits + 1)'(BUFFER_DEPTH));
      assert (4'(u_buffer.stage_count) + 4'(u_buffer.read_data_valid_q) <= 4'd4);
      assert (!tracked_q || tracked_number_q[IndexBits-1:0] == u_buffer.u_ram.tracked_address);
      assert (!tracked_q || ahead_of_ram >= ram_count || u_buffer.u_ram.tracked_q == tracked_data_q);
      assert (!tracked_q || !u_buffer.read_data_valid_q || ahead_of_stage !=
              (IndexBits + 1)'(u_buffer.stage_count) || u_buffer.ram_read_data == tracked_data_q);
      assert (!tracked_q || ahead_of_stage >= (IndexBits + 1)'(u_buffer.stage_count) ||
              u_buffer.u_stage.storage_q[stage_index] == tracked_data_q);
    end
  end

endmodule
