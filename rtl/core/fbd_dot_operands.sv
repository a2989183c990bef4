module fbd_dot_operands
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT
) (
    input logic [WIN_ROWS*(LANES+WIN_ROWS-1)*LANE_BITS-1:0] window_cells,
    input logic vertical,
    input logic [3:0] row,
    input logic [3:0] column,
    output logic [DOT_TERMS_MAX-1:0][LANES-1:0][LANE_BITS-1:0] operands
);

  localparam int HALO = (WIN_ROWS - 1) / 2;
  localparam int WIN_COLS = LANES + 2 * HALO;
  localparam int CENTRE = (DOT_TERMS_MAX - 1) / 2;
  localparam int INDEX_BITS = 6;

  typedef logic [WIN_COLS-1:0][LANE_BITS-1:0] window_row_t;

  window_row_t window_row[WIN_ROWS];
  window_row_t term_cells[DOT_TERMS_MAX];
  logic signed [INDEX_BITS-1:0] row_signed;
  logic signed [INDEX_BITS-1:0] row_unsigned;
  logic signed [INDEX_BITS-1:0] column_signed;
  logic signed [INDEX_BITS-1:0] term_row[DOT_TERMS_MAX];
  logic signed [INDEX_BITS-1:0] term_offset[DOT_TERMS_MAX];

  for (genvar r = 0; r < WIN_ROWS; r++) begin : gen_window_row
    assign window_row[r] = window_cells[r*WIN_COLS*LANE_BITS+:WIN_COLS*LANE_BITS];
  end

  // doth takes an absolute row, dotv a signed offset from the centre row
  assign row_signed = INDEX_BITS'(signed'(row));
  assign row_unsigned = INDEX_BITS'(row);
  assign column_signed = INDEX_BITS'(signed'(column));

  always_comb begin
    for (int p = 0; p < DOT_TERMS_MAX; p++) begin
      if (vertical) begin
        term_row[p] = row_signed + INDEX_BITS'(HALO + p - CENTRE);
        term_offset[p] = column_signed;
      end else begin
        term_row[p] = row_unsigned;
        term_offset[p] = column_signed + INDEX_BITS'(p - CENTRE);
      end
    end
  end

  // row select per term
  always_comb begin
    for (int p = 0; p < DOT_TERMS_MAX; p++) begin
      term_cells[p] = window_row[HALO];
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (term_row[p] == INDEX_BITS'(r)) begin
          term_cells[p] = window_row[r];
        end
      end
    end
  end

  // Offsets outside the halo only occur for the unused outer terms of a
  // three-term product, so they fall back to the centre column.
  always_comb begin
    for (int p = 0; p < DOT_TERMS_MAX; p++) begin
      for (int i = 0; i < LANES; i++) begin
        operands[p][i] = term_cells[p][HALO+i];
        for (int e = -HALO; e <= HALO; e++) begin
          if (term_offset[p] == INDEX_BITS'(e)) begin
            operands[p][i] = term_cells[p][HALO+i+e];
          end
        end
      end
    end
  end

endmodule
