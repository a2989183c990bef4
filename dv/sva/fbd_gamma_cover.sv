module fbd_gamma_cover
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         system_rst_n,
    input logic                                         gamma_issue,
    input logic                                         swap,
    input logic                                         first_read,
    input logic [LANES/GAMMA_COPIES-1:0]                read_half,
    input logic [           L_GAMMA-1:1]                stage_valid,
    input logic [  GAMMA_TABLE_BITS-1:0]                read_table,
    input logic [             LANES-1:0][LANE_BITS-1:0] operand,
    input logic                                         host_pixel_gamma_write,
    input logic                                         pixel_host_gamma_ready
);

  typedef enum logic [2:0] {
    INPUT_OTHER,
    INPUT_ZERO,
    INPUT_SEGMENT_FIRST,
    INPUT_SEGMENT_LAST,
    INPUT_CODE_FULL_SCALE,
    INPUT_FULL_SCALE
  } input_class_e;

  typedef enum logic [1:0] {
    EDGE_NONE,
    EDGE_FIRST,
    EDGE_LAST
  } segment_edge_e;

  // Segments of leading-one position 3 hold one input each, so edges are counted from position 4 up.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup gamma_input_cg with function sample (
      logic [GAMMA_TABLE_BITS-1:0] table_index,
      input_class_e input_class,
      logic [3:0] leading_one,
      segment_edge_e segment_edge
  );
    table_cp: coverpoint table_index {bins table_index[] = {[0 : GAMMA_TABLES - 1]};}
    input_class_cp: coverpoint input_class {
      bins zero = {INPUT_ZERO};
      bins segment_first = {INPUT_SEGMENT_FIRST};
      bins segment_last = {INPUT_SEGMENT_LAST};
      bins code_full_scale = {INPUT_CODE_FULL_SCALE};
      bins full_scale = {INPUT_FULL_SCALE};
    }
    leading_one_cp: coverpoint leading_one {bins position[] = {[4 : 15]};}
    segment_edge_cp: coverpoint segment_edge {bins first = {EDGE_FIRST}; bins last = {EDGE_LAST};}
    table_by_class: cross table_cp, input_class_cp;
    position_by_edge: cross leading_one_cp, segment_edge_cp;
  endgroup
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  gamma_input_cg gamma_input = new();

  function automatic logic [3:0] leading_one_of(logic [LANE_BITS-1:0] value);
    logic [3:0] position;

    position = '0;
    for (int bit_index = 0; bit_index < LANE_BITS; bit_index++) begin
      if (value[bit_index]) begin
        position = 4'(bit_index);
      end
    end
    return position;
  endfunction

  // inputs of every gamma, once in its first table read cycle
  always_ff @(posedge clk) begin
    if (rst_n && first_read) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic          [LANE_BITS-1:0] value;
        logic          [          3:0] position;
        logic          [LANE_BITS-1:0] fraction_mask;
        segment_edge_e                 segment_edge;
        input_class_e                  input_class;

        value = operand[lane];
        position = leading_one_of(value);
        fraction_mask = (LANE_BITS'(1) << (position - 4'd3)) - LANE_BITS'(1);
        if (value == '0 || position < 4'd3) begin
          segment_edge = EDGE_NONE;
        end else if ((value & fraction_mask) == '0) begin
          segment_edge = EDGE_FIRST;
        end else if ((value & fraction_mask) == fraction_mask) begin
          segment_edge = EDGE_LAST;
        end else begin
          segment_edge = EDGE_NONE;
        end

        if (value == '0) begin
          input_class = INPUT_ZERO;
        end else if (value == '1) begin
          input_class = INPUT_FULL_SCALE;
        end else if (value == 16'hfff0) begin
          input_class = INPUT_CODE_FULL_SCALE;
        end else if (segment_edge == EDGE_FIRST) begin
          input_class = INPUT_SEGMENT_FIRST;
        end else if (segment_edge == EDGE_LAST) begin
          input_class = INPUT_SEGMENT_LAST;
        end else begin
          input_class = INPUT_OTHER;
        end

        gamma_input.sample(read_table, input_class, position, segment_edge);
      end
    end
  end

  // table swap with a gamma in flight
  cover_swap_with_gamma_in_bundle :
  cover property (@(posedge clk) disable iff (!rst_n) swap && gamma_issue);

  cover_swap_with_gamma_reading :
  cover property (@(posedge clk) disable iff (!rst_n) swap && (|read_half));

  cover_swap_with_gamma_in_pipeline :
  cover property (@(posedge clk) disable iff (!rst_n) swap && (|stage_valid));

  cover_gamma_on_new_bank_behind_old :
  cover property (@(posedge clk) disable iff (!rst_n) swap ##1 gamma_issue && (|read_half));

  cover_shadow_write_held_after_swap :
  cover property (@(posedge clk) disable iff (!system_rst_n)
      swap ##[1:2] host_pixel_gamma_write && !pixel_host_gamma_ready);

endmodule

bind fbd_pixel fbd_gamma_cover #(
    .LANES(LANES)
) u_gamma_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .system_rst_n          (system_rst_n),
    .gamma_issue           (gamma_issue),
    .swap                  (u_gamma_tables.swap),
    .first_read            (u_gamma.read_half_q[0]),
    .read_half             (u_gamma.read_half_q),
    .stage_valid           (u_gamma.stage_valid_q),
    .read_table            (u_gamma.read_table_q),
    .operand               (u_gamma.operand_q),
    .host_pixel_gamma_write(host_pixel_gamma_write),
    .pixel_host_gamma_ready(pixel_host_gamma_ready)
);
