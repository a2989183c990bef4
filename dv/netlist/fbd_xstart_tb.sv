`timescale 1ns / 1ps

module fbd_xstart_tb;
  import fbd_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  logic                        clk;
  logic                        rst_n;
  logic                        test_mode;

  logic                        s_axis_tvalid;
  logic                        s_axis_tready;
  logic [       AXIS_BITS-1:0] s_axis_tdata;
  logic                        s_axis_tlast;
  logic                        s_axis_tuser;
  logic                        m_axis_tvalid;
  logic                        m_axis_tready;
  logic [       AXIS_BITS-1:0] m_axis_tdata;
  logic                        m_axis_tlast;
  logic                        m_axis_tuser;

  logic [     AXI_ID_BITS-1:0] m_axi_awid;
  logic [   AXI_ADDR_BITS-1:0] m_axi_awaddr;
  logic [                 7:0] m_axi_awlen;
  logic [                 2:0] m_axi_awsize;
  logic [                 1:0] m_axi_awburst;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic [   AXI_DATA_BITS-1:0] m_axi_wdata;
  logic [ AXI_DATA_BITS/8-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic [     AXI_ID_BITS-1:0] m_axi_bid;
  logic [                 1:0] m_axi_bresp;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic [     AXI_ID_BITS-1:0] m_axi_arid;
  logic [   AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic [                 7:0] m_axi_arlen;
  logic [                 2:0] m_axi_arsize;
  logic [                 1:0] m_axi_arburst;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic [     AXI_ID_BITS-1:0] m_axi_rid;
  logic [   AXI_DATA_BITS-1:0] m_axi_rdata;
  logic [                 1:0] m_axi_rresp;
  logic                        m_axi_rlast;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;

  logic [  AXIL_ADDR_BITS-1:0] s_axil_awaddr;
  logic [                 2:0] s_axil_awprot;
  logic                        s_axil_awvalid;
  logic                        s_axil_awready;
  logic [  AXIL_DATA_BITS-1:0] s_axil_wdata;
  logic [AXIL_DATA_BITS/8-1:0] s_axil_wstrb;
  logic                        s_axil_wvalid;
  logic                        s_axil_wready;
  logic [                 1:0] s_axil_bresp;
  logic                        s_axil_bvalid;
  logic                        s_axil_bready;
  logic [  AXIL_ADDR_BITS-1:0] s_axil_araddr;
  logic [                 2:0] s_axil_arprot;
  logic                        s_axil_arvalid;
  logic                        s_axil_arready;
  logic [  AXIL_DATA_BITS-1:0] s_axil_rdata;
  logic [                 1:0] s_axil_rresp;
  logic                        s_axil_rvalid;
  logic                        s_axil_rready;

  logic                        irq;

  // Ports are matched by name, so test_mode is tied low as soon as the top has that input.
  fbd_top u_dut (.*);

  // idle inputs
  assign test_mode      = 1'b0;
  assign s_axis_tvalid  = 1'b0;
  assign s_axis_tdata   = '0;
  assign s_axis_tlast   = 1'b0;
  assign s_axis_tuser   = 1'b0;
  assign m_axis_tready  = 1'b1;
  assign m_axi_awready  = 1'b0;
  assign m_axi_wready   = 1'b0;
  assign m_axi_bid      = '0;
  assign m_axi_bresp    = '0;
  assign m_axi_bvalid   = 1'b0;
  assign m_axi_arready  = 1'b0;
  assign m_axi_rid      = '0;
  assign m_axi_rdata    = '0;
  assign m_axi_rresp    = '0;
  assign m_axi_rlast    = 1'b0;
  assign m_axi_rvalid   = 1'b0;
  assign s_axil_awaddr  = '0;
  assign s_axil_awprot  = '0;
  assign s_axil_awvalid = 1'b0;
  assign s_axil_wdata   = '0;
  assign s_axil_wstrb   = '0;
  assign s_axil_wvalid  = 1'b0;
  assign s_axil_bready  = 1'b1;
  assign s_axil_araddr  = '0;
  assign s_axil_arprot  = '0;
  assign s_axil_arvalid = 1'b0;
  assign s_axil_rready  = 1'b1;

  initial clk = 1'b0;
  always #1.389 clk = !clk;

  task automatic check_known(input string name, input logic value, input int cycle);
    if ($isunknown(value)) begin
      $error("%s is unknown in cycle %0d after the release of rst_n", name, cycle);
    end
  endtask

  // Every register starts unknown. After the release of rst_n every valid, ready and interrupt
  // output must be known in every checked cycle.
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("s_axis_tready", s_axis_tready, cycle);
      check_known("m_axis_tvalid", m_axis_tvalid, cycle);
      check_known("m_axi_awvalid", m_axi_awvalid, cycle);
      check_known("m_axi_wvalid", m_axi_wvalid, cycle);
      check_known("m_axi_bready", m_axi_bready, cycle);
      check_known("m_axi_arvalid", m_axi_arvalid, cycle);
      check_known("m_axi_rready", m_axi_rready, cycle);
      check_known("s_axil_awready", s_axil_awready, cycle);
      check_known("s_axil_wready", s_axil_wready, cycle);
      check_known("s_axil_bvalid", s_axil_bvalid, cycle);
      check_known("s_axil_arready", s_axil_arready, cycle);
      check_known("s_axil_rvalid", s_axil_rvalid, cycle);
      check_known("irq", irq, cycle);
    end
    $display("xstart: %0d cycles checked after %0d cycles of reset", CHECK_CYCLES, RESET_CYCLES);
    $finish;
  end

endmodule
