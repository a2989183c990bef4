module fbd_common_tb #(
    parameter int FIFO_WIDTH = 16,
    parameter int FIFO_DEPTH = 4,
    parameter int RAM_SP_DEPTH = 2048,
    parameter int RAM_SP_WIDTH = 128,
    parameter int RAM_1R1W_DEPTH = 64,
    parameter int RAM_1R1W_WIDTH = 128
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              fifo_clear,
    input  logic                              fifo_push_valid,
    output logic                              fifo_push_ready,
    input  logic [            FIFO_WIDTH-1:0] fifo_push_data,
    output logic                              fifo_pop_valid,
    input  logic                              fifo_pop_ready,
    output logic [            FIFO_WIDTH-1:0] fifo_pop_data,
    output logic [      $clog2(FIFO_DEPTH):0] fifo_count,
    output logic [      $clog2(FIFO_DEPTH):0] fifo_free_count,
    input  logic                              ram_sp_ce,
    input  logic                              ram_sp_we,
    input  logic [  $clog2(RAM_SP_DEPTH)-1:0] ram_sp_addr,
    input  logic [          RAM_SP_WIDTH-1:0] ram_sp_wdata,
    output logic [          RAM_SP_WIDTH-1:0] ram_sp_rdata,
    input  logic                              ram_1r1w_write_enable,
    input  logic [$clog2(RAM_1R1W_DEPTH)-1:0] ram_1r1w_write_address,
    input  logic [        RAM_1R1W_WIDTH-1:0] ram_1r1w_write_data,
    input  logic                              ram_1r1w_read_enable,
    input  logic [$clog2(RAM_1R1W_DEPTH)-1:0] ram_1r1w_read_address,
    output logic [        RAM_1R1W_WIDTH-1:0] ram_1r1w_read_data
);

  fbd_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (fifo_clear),
      .push_valid(fifo_push_valid),
      .push_ready(fifo_push_ready),
      .push_data (fifo_push_data),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop_ready),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count),
      .free_count(fifo_free_count)
  );

  fbd_ram_sp #(
      .DEPTH(RAM_SP_DEPTH),
      .WIDTH(RAM_SP_WIDTH)
  ) u_ram_sp (
      .clk  (clk),
      .ce   (ram_sp_ce),
      .we   (ram_sp_we),
      .addr (ram_sp_addr),
      .wdata(ram_sp_wdata),
      .rdata(ram_sp_rdata)
  );

  fbd_ram_1r1w #(
      .DEPTH(RAM_1R1W_DEPTH),
      .WIDTH(RAM_1R1W_WIDTH)
  ) u_ram_1r1w (
      .clk          (clk),
      .write_enable (ram_1r1w_write_enable),
      .write_address(ram_1r1w_write_address),
      .write_data   (ram_1r1w_write_data),
      .read_enable  (ram_1r1w_read_enable),
      .read_address (ram_1r1w_read_address),
      .read_data    (ram_1r1w_read_data)
  );

endmodule
