module fbd_host_gamma_checker
  import fbd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      access_valid,
    input logic                      access_write,
    input logic [               8:0] access_row,
    input logic [AXIL_DATA_BITS-1:0] access_wdata,
    input logic                      access_done,
    input logic                      gamma_window,
    input logic                      zero_write,
    input logic [               1:0] zero_table,
    input logic                      host_asking,
    input logic                      host_accept,

    input logic        dma_host_gamma_write,
    input logic [ 8:0] dma_host_gamma_address,
    input logic [31:0] dma_host_gamma_wdata,
    input logic        host_dma_gamma_ready,

    input logic        host_pixel_gamma_write,
    input logic [ 9:0] host_pixel_gamma_address,
    input logic [31:0] host_pixel_gamma_wdata,
    input logic        pixel_host_gamma_ready
);

  // every accepted write sits in the register until the table unit takes it
  logic        dma_accept;
  logic        taken;
  logic        stage_free;
  logic        expected_valid_q;
  logic        expected_from_host_q;
  logic [ 9:0] expected_address_q;
  logic [31:0] expected_wdata_q;

  assign dma_accept = dma_host_gamma_write && host_dma_gamma_ready;
  assign taken      = host_pixel_gamma_write && pixel_host_gamma_ready;
  assign stage_free = !host_pixel_gamma_write || pixel_host_gamma_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q     <= 1'b0;
      expected_from_host_q <= 1'b0;
    end else if (host_accept || dma_accept) begin
      expected_valid_q     <= 1'b1;
      expected_from_host_q <= host_accept;
    end else if (taken) begin
      expected_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (host_accept) begin
      expected_address_q <= zero_write ? {1'b1, 7'd0, zero_table} : {1'b0, access_row};
      expected_wdata_q   <= access_wdata;
    end else if (dma_accept) begin
      expected_address_q <= {1'b0, dma_host_gamma_address};
      expected_wdata_q   <= dma_host_gamma_wdata;
    end
  end

  assert_gamma_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(host_accept && dma_accept) && (!(host_accept || dma_accept) || stage_free));

  assert_gamma_lands_once :
  assert property (@(posedge clk) disable iff (!rst_n) host_pixel_gamma_write == expected_valid_q);

  assert_gamma_contents :
  assert property (@(posedge clk) disable iff (!rst_n) expected_valid_q |->
      host_pixel_gamma_address == expected_address_q && host_pixel_gamma_wdata == expected_wdata_q);

  assert_gamma_host_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_write && (gamma_window || zero_write) |->
      access_done == (taken && expected_from_host_q));

  // passed over once, taken at the next cycle the register is free
  logic host_passed_q;
  logic dma_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_passed_q <= 1'b0;
      dma_passed_q  <= 1'b0;
    end else if (stage_free) begin
      host_passed_q <= host_asking && !host_accept;
      dma_passed_q  <= dma_host_gamma_write && !dma_accept;
    end
  end

  assert_gamma_dma_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_passed_q && stage_free && dma_host_gamma_write |-> dma_accept);

  assert_gamma_host_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_passed_q && stage_free && host_asking |-> host_accept);

endmodule

bind fbd_host fbd_host_gamma_checker u_fbd_host_gamma_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .access_valid            (slave_host_access_valid),
    .access_write            (slave_host_access_write),
    .access_row              (slave_host_access_address[10:2]),
    .access_wdata            (slave_host_access_wdata),
    .access_done             (host_slave_access_done),
    .gamma_window            (gamma_window),
    .zero_write              (regs_gamma_zero_write),
    .zero_table              (regs_gamma_zero_table),
    .host_asking             (host_gamma_request),
    .host_accept             (host_gamma_grant),
    .dma_host_gamma_write    (dma_host_gamma_write),
    .dma_host_gamma_address  (dma_host_gamma_address),
    .dma_host_gamma_wdata    (dma_host_gamma_wdata),
    .host_dma_gamma_ready    (host_dma_gamma_ready),
    .host_pixel_gamma_write  (host_pixel_gamma_write),
    .host_pixel_gamma_address(host_pixel_gamma_address),
    .host_pixel_gamma_wdata  (host_pixel_gamma_wdata),
    .pixel_host_gamma_ready  (pixel_host_gamma_ready)
);
