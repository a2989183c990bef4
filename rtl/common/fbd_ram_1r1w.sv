module fbd_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  typedef enum int {
    MACRO_NONE,
    MACRO_FLOPS,
    MACRO_128X64,
    MACRO_64X64
  } macro_kind_e;

  localparam int FlopBitsMax = 4096;

  // shape to macro
  function automatic macro_kind_e select_macro(int depth, int width);
    if (width % 64 == 0 && depth % 128 == 0) return MACRO_128X64;
    if (width % 64 == 0 && depth == 64) return MACRO_64X64;
    if (depth * width <= FlopBitsMax) return MACRO_FLOPS;
    return MACRO_NONE;
  endfunction

  localparam macro_kind_e MacroKind = select_macro(DEPTH, WIDTH);

  if (MacroKind == MACRO_NONE) begin : g_shape_check
    $error("fbd_ram_1r1w: no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
  end

  // A read and a write of one row in one cycle return the old row. The output
  // is x after a cycle without a read because the macros do not hold it.
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory[read_address];
    end else begin
      read_data <= 'x;
    end
  end

`else

  localparam int AddressWidth = $clog2(DEPTH);

  if (MacroKind == MACRO_FLOPS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end
    end

  end else if (MacroKind != MACRO_NONE) begin : g_macros
    localparam int MacroDepth = (MacroKind == MACRO_128X64) ? 128 : 64;
    localparam int MacroWidth = 64;
    localparam int MacroAddressWidth = $clog2(MacroDepth);
    localparam int Rows = DEPTH / MacroDepth;
    localparam int Columns = WIDTH / MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [            WIDTH-1:0] read_data_row       [Rows];
    logic [MacroAddressWidth-1:0] macro_write_address;
    logic [MacroAddressWidth-1:0] macro_read_address;
    logic [         RowWidth-1:0] write_row;
    logic [         RowWidth-1:0] read_row;

    assign macro_write_address = write_address[MacroAddressWidth-1:0];
    assign macro_read_address  = read_address[MacroAddressWidth-1:0];

    if (Rows > 1) begin : g_row_select
      logic [RowWidth-1:0] read_row_q;

      assign write_row = write_address[AddressWidth-1:MacroAddressWidth];
      assign read_row  = read_address[AddressWidth-1:MacroAddressWidth];

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= read_row;
        end
      end

      assign read_data = read_data_row[read_row_q];
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
      assign read_data = read_data_row[0];
    end

    // The Liberty model does not say what a read of the row being written
    // returns. The wrapper assumes the old row, as the simulation model does.
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_write_enable;
      logic row_read_enable;

      assign row_write_enable = write_enable && (write_row == RowWidth'(row));
      assign row_read_enable  = read_enable && (read_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroKind == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (write_data[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(read_data_row[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (write_data[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(read_data_row[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  end

`endif

endmodule
