module fbd_dmem_bank
  import fbd_pkg::*;
  import fbd_dmem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [               1:0] bank_macro_enable_g,
    input logic                      bank_write_g,
    input logic [      ROW_BITS-1:0] bank_row_g,
    input logic [DMEM_BANK_BITS-1:0] bank_wdata_g,

    output logic [DMEM_BANK_BITS-1:0] bank_hold_p
);

  logic [1:0][MACRO_BITS-1:0] macro_rdata_a;
  logic [1:0]                 read_launched_q;
  logic [1:0][MACRO_BITS-1:0] hold_q;

  for (genvar half = 0; half < 2; half++) begin : g_macro
    fbd_ram_sp #(
        .DEPTH(DMEM_ROWS),
        .WIDTH(MACRO_BITS)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_macro_enable_g[half]),
        .we   (bank_write_g),
        .addr (bank_row_g),
        .wdata(bank_wdata_g[half*MACRO_BITS+:MACRO_BITS]),
        .rdata(macro_rdata_a[half])
    );
  end

  // hold registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_launched_q <= '0;
    end else begin
      read_launched_q <= bank_macro_enable_g & {2{!bank_write_g}};
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      if (read_launched_q[half]) begin
        hold_q[half] <= macro_rdata_a[half];
      end
    end
  end

  assign bank_hold_p = hold_q;

endmodule
