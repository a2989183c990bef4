module fbd_pixel_checker
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT,
    localparam int Halves = LANES / GAMMA_COPIES,
    localparam int DatapathBits = LANE_BITS * (17 * LANES / 2 + 24) + GAMMA_COPIES * (2 * LANE_BITS + 2),
    localparam int HoldGates = 2 * Halves,
    localparam int Gates = 10 + 2 * HoldGates,
    localparam int GammaIssueBits = LANES * LANE_BITS + GAMMA_TABLE_BITS + 2,
    localparam int GammaProductBits = GAMMA_COPIES * (2 * LANE_BITS + 2) + LANE_BITS,
    localparam int GammaResultBits = GAMMA_COPIES * LANE_BITS,
    localparam int PointBits = GAMMA_COPIES * (GAMMA_FRACTION_BITS + 1),
    localparam int RowBits = GAMMA_COPIES * GAMMA_ROW_BITS,
    localparam int DownIssueBits = 4 * LANES * LANE_BITS + 2 * DOWN_TAPS_HALF * LANE_BITS + $bits(
        chroma_down_t
    ) + CHROMA_SUM_BITS + VREG_INDEX_BITS,
    localparam int DownProductBits = LANES * $bits(carry_pair_t) + VREG_INDEX_BITS + 3,
    localparam int UpIssueBits = $bits(chroma_up_t) + CHROMA_SUM_BITS + 1 + VREG_INDEX_BITS,
    localparam int UpProductBits = LANES / 2 * (LANE_BITS + $bits(
        carry_pair_t
    )) + VREG_INDEX_BITS + 4,
    localparam int UpFilterBits = (LANES + 1) * LANE_BITS,
    localparam int PackBits = LANES * LANE_BITS + VREG_INDEX_BITS
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    test_mode,
    input logic                                    system_rst_n,
    input logic                                    scalar_core_stall,
    input logic                                    scalar_pixel_issue_e,
    input logic                                    scalar_pixel_pop_frame_start_e,
    input logic                                    pixel_scalar_busy,
    input logic                                    pixel_vector_write,
    input logic                                    host_pixel_gamma_write,
    input logic         [GAMMA_HOST_ADDR_BITS-1:0] host_pixel_gamma_address,
    input logic         [                    31:0] host_pixel_gamma_wdata,
    input logic         [           LANE_BITS-1:0] host_pixel_gamma_zero_wdata,
    input logic                                    pixel_host_gamma_ready,
    input logic                                    pixel_host_gamma_bank,
    input logic                                    gamma_swap,
    input logic                                    gamma_port_open,
    input logic         [                     1:0] gamma_bank_read,
    input logic         [                     1:0] gamma_bank_write,
    input logic         [              Halves-1:0] gamma_read_half,
    input logic         [              Halves-1:0] gamma_capture_half,
    input logic         [                     5:1] gamma_stage_valid,
    input logic         [                     3:0] pixel_writers,
    input logic         [                     3:0] chroma_pack_valid,
    input logic                                    down_multiply_valid,
    input chroma_down_t                            down_coefficients,
    input chroma_sum_t                             down_correction,
    input logic                                    up_multiply_valid,
    input chroma_up_t                              up_coefficients,
    input chroma_sum_t                             up_correction,
    input logic         [        DatapathBits-1:0] datapath,

    input logic [           Gates-1:0]                   gate_enable,
    input logic [           Gates-1:0]                   gate_clk,
    input logic [  GammaIssueBits-1:0]                   gamma_issue_group,
    input logic [GammaProductBits-1:0]                   gamma_product_group,
    input logic [ GammaResultBits-1:0]                   gamma_result_group,
    input logic [       HoldGates-1:0][   PointBits-1:0] gamma_hold_point,
    input logic [       HoldGates-1:0][     RowBits-1:0] gamma_hold_row,
    input logic [                 1:0][   LANE_BITS-1:0] gamma_hold_zero,
    input logic [   DownIssueBits-1:0]                   down_issue_group,
    input logic [ DownProductBits-1:0]                   down_product_group,
    input logic [     UpIssueBits-1:0]                   up_issue_group,
    input logic [   UpProductBits-1:0]                   up_product_group,
    input logic [                 1:0][UpFilterBits-1:0] up_filter_group,
    input logic [        PackBits-1:0]                   pack_group
);

  localparam int GammaIssueGate = 0;
  localparam int GammaProductGate = 1;
  localparam int GammaResultGate = 2;
  localparam int DownIssueGate = 3;
  localparam int DownProductGate = 4;
  localparam int UpIssueGate = 5;
  localparam int UpProductGate = 6;
  localparam int UpFilterGate = 7;
  localparam int PackGate = 9;
  localparam int PointGate = 10;
  localparam int RowGate = PointGate + HoldGates;

  logic slot_empty;

  assign slot_empty = !scalar_pixel_issue_e && !(|gamma_read_half) && !(|gamma_capture_half) &&
      !(|gamma_stage_valid) && !(|chroma_pack_valid);

  // issue rules
  assert_issue_unstalled :
  assert property (@(posedge clk) disable iff (!rst_n) scalar_pixel_issue_e |-> !scalar_core_stall);

  assert_no_issue_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) scalar_pixel_issue_e |-> !pixel_scalar_busy);

  assert_frame_start_unstalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_pixel_pop_frame_start_e |-> !scalar_core_stall);

  // write port P
  assert_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pixel_writers));

  assert_write_unstalled :
  assert property (@(posedge clk) disable iff (!rst_n) pixel_vector_write |-> !scalar_core_stall);

  // The correction row is R plus, for every product of a coefficient c of n bits, 2^(n-1) when c
  // is negative less c read as unsigned times 2^16. Every pair coefficient has two products.
  function automatic chroma_sum_t expected_correction(input int shift, input int coefficients[7],
                                                      input int widths[7]);
    longint total;
    int     unsigned_value;

    total = (shift == 0) ? 0 : longint'(1) << (shift - 1);
    for (int index = 0; index < 7; index++) begin
      unsigned_value = coefficients[index] & ((1 << widths[index]) - 1);
      if (coefficients[index] < 0) begin
        total += longint'(1) << (widths[index] - 1);
      end
      total -= longint'(unsigned_value) << 16;
    end
    return CHROMA_SUM_BITS'(total);
  endfunction

  assert_down_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      down_multiply_valid |-> down_correction == expected_correction(
      int'(down_coefficients.shift),
      '{
          int'(down_coefficients.c0),
          int'(down_coefficients.c1),
          int'(down_coefficients.c1),
          int'(down_coefficients.c2),
          int'(down_coefficients.c2),
          int'(down_coefficients.c3),
          int'(down_coefficients.c3)
      },
      '{8, 7, 7, 7, 7, 7, 7}
  ));

  assert_up_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_multiply_valid |-> up_correction == expected_correction(
      int'(up_coefficients.shift),
      '{
          int'(up_coefficients.u0),
          int'(up_coefficients.u0),
          int'(up_coefficients.u1),
          int'(up_coefficients.u1),
          0,
          0,
          0
      },
      '{8, 8, 8, 8, 1, 1, 1}
  ));

  // idle slot
  assert_idle_datapath_stable :
  assert property (@(posedge clk) disable iff (!rst_n) slot_empty |=> $stable(datapath));

  // The toggles are read through this vector, because the simulator took a wrong sampled value of a
  // generate-local flop in $changed and $stable.
  logic [Gates-1:0] pulse;

  // clock gates: a pulse in every enabled or test-mode cycle and none otherwise
  for (genvar gate = 0; gate < Gates; gate++) begin : g_gate
    logic pulse_q;

    // The toggle has no reset, so that it changes only on a gated pulse. Its first pulse turns an
    // unknown start value into a one.
    always_ff @(posedge gate_clk[gate]) begin
      pulse_q <= pulse_q !== 1'b1;
    end

    assign pulse[gate] = pulse_q;

    assert_gate_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        gate_enable[gate] || test_mode |=> $changed(
        pulse[gate]
    ));

    assert_gate_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !gate_enable[gate] && !test_mode |=> $stable(
        pulse[gate]
    ));
  end

  // gated groups hold while their enable is low
  assert_gamma_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[GammaIssueGate] |=> $stable(
      gamma_issue_group
  ));

  assert_gamma_product_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[GammaProductGate] |=> $stable(
      gamma_product_group
  ));

  assert_gamma_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[GammaResultGate] |=> $stable(
      gamma_result_group
  ));

  assert_down_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[DownIssueGate] |=> $stable(
      down_issue_group
  ));

  assert_down_product_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[DownProductGate] |=> $stable(
      down_product_group
  ));

  assert_up_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[UpIssueGate] |=> $stable(
      up_issue_group
  ));

  assert_up_product_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[UpProductGate] |=> $stable(
      up_product_group
  ));

  assert_pack_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[PackGate] |=> $stable(
      pack_group
  ));

  for (genvar component = 0; component < 2; component++) begin : g_up_filter
    assert_up_filter_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !gate_enable[UpFilterGate+component] |=> $stable(
        up_filter_group[component]
    ));
  end

  // hold registers, entry-major as in the slot
  for (genvar hold = 0; hold < HoldGates; hold++) begin : g_hold
    assert_hold_point_held :
    assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[PointGate+hold] |=> $stable(
        gamma_hold_point[hold]
    ));

    assert_hold_row_held :
    assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[RowGate+hold] |=> $stable(
        gamma_hold_row[hold]
    ));

    if (hold % Halves == 0) begin : g_zero
      assert_hold_zero_held :
      assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[PointGate+hold] |=> $stable(
          gamma_hold_zero[hold/Halves]
      ));
    end
  end

  // table reads
  for (genvar half = 0; half < Halves; half++) begin : g_half
    assert_read_captured :
    assert property (@(posedge clk) disable iff (!rst_n)
        gamma_read_half[half] |=> gamma_capture_half[half]);
  end

  assert_read_write_apart :
  assert property (@(posedge clk) disable iff (!system_rst_n)
      (gamma_bank_read & gamma_bank_write) == '0);

  assert_read_one_bank :
  assert property (@(posedge clk) disable iff (!system_rst_n) gamma_bank_read != 2'b11);

  // shadow writes and swaps
  assert_host_write_held :
  assert property (@(posedge clk) disable iff (!system_rst_n)
      host_pixel_gamma_write && !pixel_host_gamma_ready |=>
      host_pixel_gamma_write && $stable(
      host_pixel_gamma_address
  ) && $stable(
      host_pixel_gamma_wdata
  ) && $stable(
      host_pixel_gamma_zero_wdata
  ));

  assert_ready_low_after_swap :
  assert property (@(posedge clk) disable iff (!system_rst_n)
      gamma_port_open && !pixel_host_gamma_ready |-> $past(
      gamma_swap
  ) || $past(
      gamma_swap, 2
  ));

  assert_bank_changes_on_swap :
  assert property (@(posedge clk) disable iff (!system_rst_n) $changed(
      pixel_host_gamma_bank
  ) |-> $past(
      gamma_swap
  ));

endmodule

bind fbd_pixel fbd_pixel_checker #(
    .LANES(LANES)
) u_pixel_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .system_rst_n(system_rst_n),
    .scalar_core_stall(scalar_core_stall),
    .scalar_pixel_issue_e(scalar_pixel_issue_e),
    .scalar_pixel_pop_frame_start_e(scalar_pixel_pop_frame_start_e),
    .pixel_scalar_busy(pixel_scalar_busy),
    .pixel_vector_write(pixel_vector_write),
    .host_pixel_gamma_write(host_pixel_gamma_write),
    .host_pixel_gamma_address(host_pixel_gamma_address),
    .host_pixel_gamma_wdata(host_pixel_gamma_wdata),
    .host_pixel_gamma_zero_wdata(host_pixel_gamma_zero_wdata),
    .pixel_host_gamma_ready(pixel_host_gamma_ready),
    .pixel_host_gamma_bank(pixel_host_gamma_bank),
    .gamma_swap(u_gamma_tables.swap),
    .gamma_port_open(u_gamma_tables.port_open_q),
    .gamma_bank_read(u_gamma_tables.bank_read),
    .gamma_bank_write(u_gamma_tables.bank_write),
    .gamma_read_half(u_gamma.read_half_q),
    .gamma_capture_half(u_gamma.capture_half_q),
    .gamma_stage_valid(u_gamma.stage_valid_q),
    .pixel_writers({
      gamma_pixel_write, down_pixel_write, up_pixel_write, pack_valid_q && !scalar_core_stall
    }),
    .chroma_pack_valid({
      u_chroma_down.multiply_valid_q,
      u_chroma_down.sum_valid_q,
      u_chroma_up.multiply_valid_q,
      u_chroma_up.sum_valid_q || pack_valid_q
    }),
    .down_multiply_valid(u_chroma_down.multiply_valid_q),
    .down_coefficients(u_chroma_down.coefficients_q),
    .down_correction(u_chroma_down.correction_q),
    .up_multiply_valid(u_chroma_up.multiply_valid_q),
    .up_coefficients(u_chroma_up.coefficients_q),
    .up_correction(u_chroma_up.correction_q),
    .datapath({
      u_gamma.operand_q,
      u_gamma.result_low_q,
      u_gamma.product_q,
      u_chroma_down.current_q[0],
      u_chroma_down.current_q[1],
      u_chroma_down.previous_q[0],
      u_chroma_down.previous_q[1],
      u_chroma_down.tail_q[0],
      u_chroma_down.tail_q[1],
      u_chroma_up.g_component[0].current_q,
      u_chroma_up.g_component[1].current_q,
      u_chroma_up.g_component[0].previous_q,
      u_chroma_up.g_component[1].previous_q,
      u_chroma_up.g_component[0].tail_q,
      u_chroma_up.g_component[1].tail_q,
      u_chroma_up.even_q,
      pack_result_q
    }),
    .gate_enable({
      u_gamma.row_enable,
      u_gamma.point_enable,
      pack_issue,
      u_chroma_up.g_component[1].component_issue,
      u_chroma_up.g_component[0].component_issue,
      u_chroma_up.multiply,
      u_chroma_up.issue,
      u_chroma_down.multiply,
      u_chroma_down.issue,
      u_gamma.add,
      u_gamma.multiply,
      u_gamma.gamma_issue
    }),
    .gate_clk({
      u_gamma.row_clk,
      u_gamma.point_clk,
      pack_clk,
      u_chroma_up.g_component[1].filter_clk,
      u_chroma_up.g_component[0].filter_clk,
      u_chroma_up.product_clk,
      u_chroma_up.issue_clk,
      u_chroma_down.product_clk,
      u_chroma_down.issue_clk,
      u_gamma.result_clk,
      u_gamma.product_clk,
      u_gamma.issue_clk
    }),
    .gamma_issue_group({
      u_gamma.operand_q, u_gamma.read_bank_q, u_gamma.read_table_q, u_gamma.read_entry_q
    }),
    .gamma_product_group({u_gamma.product_q, u_gamma.zero_value_q}),
    .gamma_result_group(u_gamma.result_low_q),
    .gamma_hold_point(u_gamma.hold_point),
    .gamma_hold_row(u_gamma.hold_row),
    .gamma_hold_zero(u_gamma.hold_zero),
    .down_issue_group({
      u_chroma_down.current_q,
      u_chroma_down.previous_q,
      u_chroma_down.tail_q,
      u_chroma_down.coefficients_q,
      u_chroma_down.correction_q,
      u_chroma_down.multiply_vd_q
    }),
    .down_product_group({u_chroma_down.product_q, u_chroma_down.sum_vd_q, u_chroma_down.shift_q}),
    .up_issue_group({
      u_chroma_up.coefficients_q,
      u_chroma_up.correction_q,
      u_chroma_up.multiply_component_q,
      u_chroma_up.multiply_vd_q
    }),
    .up_product_group({
      u_chroma_up.even_q, u_chroma_up.product_q, u_chroma_up.sum_vd_q, u_chroma_up.shift_q
    }),
    .up_filter_group({
      u_chroma_up.g_component[1].current_q,
      u_chroma_up.g_component[1].previous_q,
      u_chroma_up.g_component[1].tail_q,
      u_chroma_up.g_component[0].current_q,
      u_chroma_up.g_component[0].previous_q,
      u_chroma_up.g_component[0].tail_q
    }),
    .pack_group({pack_result_q, pack_vd_q})
);
