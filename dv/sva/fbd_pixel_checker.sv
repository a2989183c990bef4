module fbd_pixel_checker
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT,
    localparam int Halves = LANES / GAMMA_COPIES,
    localparam int DatapathBits = LANE_BITS * (17 * LANES / 2 + 24) + GAMMA_COPIES * (2 * LANE_BITS + 2)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            system_rst_n,
    input logic                            scalar_core_stall,
    input logic                            scalar_pixel_issue_e,
    input logic                            scalar_pixel_pop_frame_start_e,
    input logic                            pixel_scalar_busy,
    input logic                            pixel_vector_write,
    input logic                            host_pixel_gamma_write,
    input logic [GAMMA_HOST_ADDR_BITS-1:0] host_pixel_gamma_address,
    input logic [                    31:0] host_pixel_gamma_wdata,
    input logic                            pixel_host_gamma_ready,
    input logic                            pixel_host_gamma_bank,
    input logic                            gamma_swap,
    input logic                            gamma_port_open,
    input logic [                     1:0] gamma_bank_read,
    input logic [                     1:0] gamma_bank_write,
    input logic [              Halves-1:0] gamma_read_half,
    input logic [              Halves-1:0] gamma_capture_half,
    input logic [                     5:1] gamma_stage_valid,
    input logic [                     3:0] pixel_writers,
    input logic [                     3:0] chroma_pack_valid,
    input logic [        DatapathBits-1:0] datapath
);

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

  // idle slot
  assert_idle_datapath_stable :
  assert property (@(posedge clk) disable iff (!rst_n) slot_empty |=> $stable(datapath));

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
    .system_rst_n(system_rst_n),
    .scalar_core_stall(scalar_core_stall),
    .scalar_pixel_issue_e(scalar_pixel_issue_e),
    .scalar_pixel_pop_frame_start_e(scalar_pixel_pop_frame_start_e),
    .pixel_scalar_busy(pixel_scalar_busy),
    .pixel_vector_write(pixel_vector_write),
    .host_pixel_gamma_write(host_pixel_gamma_write),
    .host_pixel_gamma_address(host_pixel_gamma_address),
    .host_pixel_gamma_wdata(host_pixel_gamma_wdata),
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
      u_chroma_up.current_q[0],
      u_chroma_up.current_q[1],
      u_chroma_up.previous_q[0],
      u_chroma_up.previous_q[1],
      u_chroma_up.tail_q[0],
      u_chroma_up.tail_q[1],
      u_chroma_up.even_q,
      pack_result_q
    })
);
