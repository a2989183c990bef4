module fbd_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  typedef enum int {
    MACRO_NONE,
    MACRO_FLOPS,
    MACRO_256X256,
    MACRO_64X256,
    MACRO_256X128,
    MACRO_2048X39,
    MACRO_256X64,
    MACRO_128X64,
    MACRO_256X32
  } macro_kind_e;

  localparam int FlopBitsMax = 4096;

  // shape to macro
  function automatic macro_kind_e select_macro(int depth, int width);
    if (width % 256 == 0 && depth % 256 == 0) return MACRO_256X256;
    if (width % 256 == 0 && depth == 64) return MACRO_64X256;
    if (width % 128 == 0 && depth % 256 == 0) return MACRO_256X128;
    if (width <= 39 && depth % 2048 == 0) return MACRO_2048X39;
    if (width % 64 == 0 && depth % 256 == 0) return MACRO_256X64;
    if (width % 64 == 0 && depth % 128 == 0) return MACRO_128X64;
    if (width % 32 == 0 && depth % 256 == 0) return MACRO_256X32;
    if (depth * width <= FlopBitsMax) return MACRO_FLOPS;
    return MACRO_NONE;
  endfunction

  localparam macro_kind_e MacroKind = select_macro(DEPTH, WIDTH);

  if (MacroKind == MACRO_NONE) begin : g_shape_check
    $error("fbd_ram_sp: no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (ce && we) begin
      memory[addr] <= wdata;
    end
  end

  // The macros do not hold their output past the next access, so the model
  // drives x after every cycle without a read to expose a reader that relies on it.
  always_ff @(posedge clk) begin
    if (ce && !we) begin
      rdata <= memory[addr];
    end else begin
      rdata <= 'x;
    end
  end

`else

  localparam int AddressWidth = $clog2(DEPTH);

  function automatic int macro_depth(macro_kind_e kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 64;
      MACRO_256X128: return 256;
      MACRO_2048X39: return 2048;
      MACRO_256X64:  return 256;
      MACRO_128X64:  return 128;
      MACRO_256X32:  return 256;
      default:       return DEPTH;
    endcase
  endfunction

  function automatic int macro_width(macro_kind_e kind);
    case (kind)
      MACRO_256X256: return 256;
      MACRO_64X256:  return 256;
      MACRO_256X128: return 128;
      MACRO_2048X39: return 39;
      MACRO_256X64:  return 64;
      MACRO_128X64:  return 64;
      MACRO_256X32:  return 32;
      default:       return WIDTH;
    endcase
  endfunction

  if (MacroKind == MACRO_FLOPS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        memory[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= memory[addr];
      end
    end

  end else if (MacroKind != MACRO_NONE) begin : g_macros
    localparam int MacroDepth = macro_depth(MacroKind);
    localparam int MacroWidth = macro_width(MacroKind);
    localparam int MacroAddressWidth = $clog2(MacroDepth);
    localparam int Rows = DEPTH / MacroDepth;
    localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int PaddedWidth = Columns * MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [      PaddedWidth-1:0] wdata_padded;
    logic [      PaddedWidth-1:0] rdata_row     [Rows];
    logic [MacroAddressWidth-1:0] macro_address;
    logic [         RowWidth-1:0] row_select;

    // unused macro bits are written as zero
    assign wdata_padded  = PaddedWidth'(wdata);
    assign macro_address = addr[MacroAddressWidth-1:0];

    if (Rows > 1) begin : g_row_select
      logic [RowWidth-1:0] read_row_q;

      assign row_select = addr[AddressWidth-1:MacroAddressWidth];

      always_ff @(posedge clk) begin
        if (ce && !we) begin
          read_row_q <= row_select;
        end
      end

      assign rdata = rdata_row[read_row_q][WIDTH-1:0];
    end else begin : g_single_row
      assign row_select = '0;
      assign rdata = rdata_row[0][WIDTH-1:0];
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_enable;

      assign row_enable = ce && (row_select == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroKind == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_address),
              .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_address),
              .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == MACRO_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_address),
              .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_address),
              .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == MACRO_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_address),
              .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_address),
              .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_address),
              .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  end

`endif

endmodule
