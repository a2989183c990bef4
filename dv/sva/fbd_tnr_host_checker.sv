module fbd_tnr_host_checker
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   irq,
    input logic                                   host_units_clear,
    input logic                                   host_input_enable,
    input logic                                   input_host_frame_start,
    input frame_set_t                             host_frame_set,
    input logic          [ FRAME_NUMBER_BITS-1:0] host_frame_number,
    input logic                                   host_frame_set_ready,
    input weight_table_t                          host_luma_weights,
    input weight_table_t                          host_chroma_weights,
    input weight_table_t                          host_sad_factors,
    input logic                                   fetch_host_drain_busy,
    input logic                                   output_host_drain_busy,
    input logic                                   access_valid,
    input logic                                   access_write,
    input logic                                   access_error,
    input logic          [STATUS_STICKY_BITS-1:0] status,
    input logic          [STATUS_STICKY_BITS-1:0] irq_enable,
    input logic                                   enable,
    input logic                                   soft_reset,
    input logic          [         SIZE_BITS-1:0] width,
    input logic          [         SIZE_BITS-1:0] height,
    input logic          [        DELAY_BITS-1:0] output_delay,
    input logic          [    4*PENALTY_BITS-1:0] penalty,
    input logic          [  SHIFT_FIELD_BITS-1:0] sad_shift,
    input logic          [  SHIFT_FIELD_BITS-1:0] activity_shift,
    input logic          [     AXI_ADDR_BITS-1:0] ref_base0,
    input logic          [     AXI_ADDR_BITS-1:0] ref_base1,
    input logic          [     AXI_ADDR_BITS-1:0] ref_pitch,
    input logic          [     AXI_ADDR_BITS-1:0] mv_base0,
    input logic          [     AXI_ADDR_BITS-1:0] mv_base1,
    input logic          [     AXI_ADDR_BITS-1:0] mv_pitch,
    input weight_table_t                          luma_weights,
    input weight_table_t                          chroma_weights,
    input weight_table_t                          sad_factors
);

  localparam int unsigned SET_READY_CYCLES = 8;
  localparam int unsigned WAIT_BITS = 4;

  logic                 frame_start;
  logic                 set_pending_q;
  logic [WAIT_BITS-1:0] set_wait_q;
  logic                 weights_legal;

  assign frame_start = input_host_frame_start && !host_units_clear;

  // cycles from a frame start to its set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_pending_q <= 1'b0;
      set_wait_q    <= '0;
    end else if (host_units_clear) begin
      set_pending_q <= 1'b0;
      set_wait_q    <= '0;
    end else if (frame_start) begin
      set_pending_q <= 1'b1;
      set_wait_q    <= 1;
    end else if (host_frame_set_ready) begin
      set_pending_q <= 1'b0;
    end else if (set_pending_q) begin
      set_wait_q <= set_wait_q + 1'b1;
    end
  end

  // frame set handshake
  assert_set_ready_drops :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> !host_frame_set_ready);

  assert_set_ready_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_pending_q && !host_frame_set_ready |-> set_wait_q < WAIT_BITS'(SET_READY_CYCLES));

  assert_start_after_set :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !set_pending_q);

  assert_set_held :
  assert property (@(posedge clk) disable iff (!rst_n) host_frame_set_ready && $past(
      host_frame_set_ready
  ) |-> $stable(
      host_frame_set
  ) && $stable(
      host_frame_number
  ) && $stable(
      {host_luma_weights, host_chroma_weights, host_sad_factors}
  ));

  assert_number_counts :
  assert property (@(posedge clk) disable iff (!rst_n || host_units_clear)
      frame_start && host_frame_set_ready |=> host_frame_number == $past(
      host_frame_number
  ) + 1'b1);

  assert_valid_without_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_frame_set_ready |-> !(host_frame_set.reference_valid && host_frame_set.config_error));

  // soft reset
  assert_clear_with_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset |-> host_units_clear);

  assert_clear_until_drained :
  assert property (@(posedge clk) disable iff (!rst_n) host_units_clear && $past(
      host_units_clear
  ) && $past(
      fetch_host_drain_busy || output_host_drain_busy
  ) |-> host_units_clear);

  assert_no_input_while_clear :
  assert property (@(posedge clk) disable iff (!rst_n) host_units_clear |-> !host_input_enable);

  assert_input_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_input_enable == (enable && !host_units_clear));

  // a refused write changes no register
  assert_refused_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_write && access_error |=> $stable(
      {enable, soft_reset, irq_enable, width, height, output_delay, penalty, sad_shift}
  ) && $stable(
      {activity_shift, ref_base0, ref_base1, ref_pitch, mv_base0, mv_base1, mv_pitch}
  ) && $stable(
      {luma_weights, chroma_weights, sad_factors}
  ));

  // registers stay in their ranges
  always_comb begin
    weights_legal = 1'b1;
    for (int entry = 0; entry < TABLE_ENTRIES; entry++) begin
      if (luma_weights[WEIGHT_BITS*entry+:WEIGHT_BITS] > WEIGHT_BITS'(WEIGHT_ONE) ||
          chroma_weights[WEIGHT_BITS*entry+:WEIGHT_BITS] > WEIGHT_BITS'(WEIGHT_ONE) ||
          sad_factors[WEIGHT_BITS*entry+:WEIGHT_BITS] > WEIGHT_BITS'(WEIGHT_ONE)) begin
        weights_legal = 1'b0;
      end
    end
  end

  assert_width_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      width[2:0] == '0 && width >= SIZE_BITS'(WIDTH_MIN) && width <= SIZE_BITS'(MAX_LINE));

  assert_height_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      height[1:0] == '0 && height >= SIZE_BITS'(HEIGHT_MIN) && height <= SIZE_BITS'(HEIGHT_MAX));

  assert_addresses_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      {ref_base0[7:0], ref_base1[7:0], ref_pitch[7:0], mv_base0[7:0], mv_base1[7:0], mv_pitch[7:0]} ==
      '0);

  assert_weights_range :
  assert property (@(posedge clk) disable iff (!rst_n) weights_legal);

  // interrupt
  assert_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(status & irq_enable)));

  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {irq, host_units_clear, host_input_enable, host_frame_set_ready, host_frame_number}
  ));

endmodule

bind fbd_tnr_host fbd_tnr_host_checker #(
    .MAX_LINE(MAX_LINE)
) u_fbd_tnr_host_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .irq                   (irq),
    .host_units_clear      (host_units_clear),
    .host_input_enable     (host_input_enable),
    .input_host_frame_start(input_host_frame_start),
    .host_frame_set        (host_frame_set),
    .host_frame_number     (host_frame_number),
    .host_frame_set_ready  (host_frame_set_ready),
    .host_luma_weights     (host_luma_weights),
    .host_chroma_weights   (host_chroma_weights),
    .host_sad_factors      (host_sad_factors),
    .fetch_host_drain_busy (fetch_host_drain_busy),
    .output_host_drain_busy(output_host_drain_busy),
    .access_valid          (slave_regs_valid),
    .access_write          (slave_regs_write),
    .access_error          (regs_slave_error),
    .status                (u_regs.status_q),
    .irq_enable            (u_regs.irq_enable_q),
    .enable                (u_regs.enable_q),
    .soft_reset            (u_regs.soft_reset_q),
    .width                 (regs_frame_width),
    .height                (regs_frame_height),
    .output_delay          (regs_frame_output_delay),
    .penalty               (regs_frame_penalty),
    .sad_shift             (regs_frame_sad_shift),
    .activity_shift        (regs_frame_activity_shift),
    .ref_base0             (regs_frame_ref_base0),
    .ref_base1             (regs_frame_ref_base1),
    .ref_pitch             (regs_frame_ref_pitch),
    .mv_base0              (regs_frame_mv_base0),
    .mv_base1              (regs_frame_mv_base1),
    .mv_pitch              (regs_frame_mv_pitch),
    .luma_weights          (regs_frame_luma_weights),
    .chroma_weights        (regs_frame_chroma_weights),
    .sad_factors           (regs_frame_sad_factors)
);
