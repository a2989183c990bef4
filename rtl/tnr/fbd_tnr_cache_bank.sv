module fbd_tnr_cache_bank #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 320,
    localparam int unsigned AddressBits = $clog2(DEPTH)
) (
    input  logic                   clk,
    input  logic                   test_mode,
    input  logic                   read_enable,
    input  logic [AddressBits-1:0] read_address,
    input  logic                   write_enable,
    input  logic [AddressBits-1:0] write_address,
    input  logic [      WIDTH-1:0] write_data,
    output logic [      WIDTH-1:0] read_data
);

  logic                   bank_clk;
  logic                   chip_enable;
  logic [AddressBits-1:0] address;

  // The fill never targets a bank that a read uses in the same cycle, so the
  // write simply takes the port when both are asserted.
  assign chip_enable = read_enable || write_enable;
  assign address = write_enable ? write_address : read_address;

  fbd_clock_gate u_clock_gate_bank (
      .clk        (clk),
      .enable     (chip_enable),
      .test_enable(test_mode),
      .gated_clk  (bank_clk)
  );

  fbd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (bank_clk),
      .ce   (chip_enable),
      .we   (write_enable),
      .addr (address),
      .wdata(write_data),
      .rdata(read_data)
  );

endmodule
