`timescale 1ns / 1ps

module fbd_tnr_xstart_tb;
  import fbd_tnr_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 256;
  localparam int unsigned CONTROL_OUTPUTS = 13;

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

  logic [ CONTROL_OUTPUTS-1:0] control_outputs;

  fbd_tnr_top u_dut (.*);

  // idle inputs
  assign test_mode           = 1'b0;
  assign s_axis_tvalid       = 1'b0;
  assign s_axis_tdata        = '0;
  assign s_axis_tlast        = 1'b0;
  assign s_axis_tuser        = 1'b0;
  assign m_axis_tready       = 1'b1;
  assign m_axi_awready       = 1'b0;
  assign m_axi_wready        = 1'b0;
  assign m_axi_bid           = '0;
  assign m_axi_bresp         = '0;
  assign m_axi_bvalid        = 1'b0;
  assign m_axi_arready       = 1'b0;
  assign m_axi_rid           = '0;
  assign m_axi_rdata         = '0;
  assign m_axi_rresp         = '0;
  assign m_axi_rlast         = 1'b0;
  assign m_axi_rvalid        = 1'b0;
  assign s_axil_awaddr       = '0;
  assign s_axil_awprot       = '0;
  assign s_axil_awvalid      = 1'b0;
  assign s_axil_wdata        = '0;
  assign s_axil_wstrb        = '0;
  assign s_axil_wvalid       = 1'b0;
  assign s_axil_bready       = 1'b1;
  assign s_axil_araddr       = '0;
  assign s_axil_arprot       = '0;
  assign s_axil_arvalid      = 1'b0;
  assign s_axil_rready       = 1'b1;

  // handshakes and interrupt
  assign control_outputs[0]  = s_axis_tready;
  assign control_outputs[1]  = m_axis_tvalid;
  assign control_outputs[2]  = m_axi_awvalid;
  assign control_outputs[3]  = m_axi_wvalid;
  assign control_outputs[4]  = m_axi_bready;
  assign control_outputs[5]  = m_axi_arvalid;
  assign control_outputs[6]  = m_axi_rready;
  assign control_outputs[7]  = s_axil_awready;
  assign control_outputs[8]  = s_axil_wready;
  assign control_outputs[9]  = s_axil_bvalid;
  assign control_outputs[10] = s_axil_arready;
  assign control_outputs[11] = s_axil_rvalid;
  assign control_outputs[12] = irq;

  function automatic string control_name(int unsigned index);
    case (index)
      0:       return "s_axis_tready";
      1:       return "m_axis_tvalid";
      2:       return "m_axi_awvalid";
      3:       return "m_axi_wvalid";
      4:       return "m_axi_bready";
      5:       return "m_axi_arvalid";
      6:       return "m_axi_rready";
      7:       return "s_axil_awready";
      8:       return "s_axil_wready";
      9:       return "s_axil_bvalid";
      10:      return "s_axil_arready";
      11:      return "s_axil_rvalid";
      12:      return "irq";
      default: return "?";
    endcase
  endfunction

  initial clk = 1'b0;
  always #1.389 clk = !clk;

  // rst_n starts high, so the outputs are sampled from the unknown registers before the reset clears
  // them. A run in which none is unknown there did not start from X.
  initial begin
    string unknown_names;
    int unsigned unknown_at_start;
    int unsigned failures;

    failures = 0;
    rst_n = 1'b1;
    #0.5;
    unknown_at_start = 0;
    unknown_names = "";
    for (int unsigned index = 0; index < CONTROL_OUTPUTS; index++) begin
      if ($isunknown(control_outputs[index])) begin
        unknown_at_start++;
        unknown_names = {unknown_names, " ", control_name(index)};
      end
    end
    $display("xstart: %0d of %0d control outputs unknown before reset:%s", unknown_at_start,
             CONTROL_OUTPUTS, unknown_names);
    if (unknown_at_start == 0) begin
      $error("every control output is known before reset, so the registers did not start unknown");
      failures++;
    end

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      for (int unsigned index = 0; index < CONTROL_OUTPUTS; index++) begin
        if ($isunknown(control_outputs[index])) begin
          $error("%s is unknown in cycle %0d after the release of rst_n", control_name(index),
                 cycle);
          failures++;
        end
      end
    end

    if (failures != 0) begin
      $fatal(1, "xstart: %0d unknown control outputs", failures);
    end
    $display("xstart: %0d control outputs known in all %0d cycles after %0d cycles of reset",
             CONTROL_OUTPUTS, CHECK_CYCLES, RESET_CYCLES);
    $finish;
  end

endmodule
