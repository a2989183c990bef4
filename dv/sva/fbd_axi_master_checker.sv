module fbd_axi_master_checker
  import fbd_pkg::*;
#(
    parameter int unsigned MAX_READS = DMA_MAX_READS,
    parameter int unsigned MAX_BURST = DMA_MAX_BURST
) (
    input logic clk,
    input logic rst_n,

    input logic [    AXI_ID_BITS-1:0] awid,
    input logic [  AXI_ADDR_BITS-1:0] awaddr,
    input logic [                7:0] awlen,
    input logic [                2:0] awsize,
    input logic [                1:0] awburst,
    input logic                       awvalid,
    input logic                       awready,
    input logic [  AXI_DATA_BITS-1:0] wdata,
    input logic [AXI_DATA_BITS/8-1:0] wstrb,
    input logic                       wlast,
    input logic                       wvalid,
    input logic                       wready,
    input logic [    AXI_ID_BITS-1:0] arid,
    input logic [  AXI_ADDR_BITS-1:0] araddr,
    input logic [                7:0] arlen,
    input logic [                2:0] arsize,
    input logic [                1:0] arburst,
    input logic                       arvalid,
    input logic                       arready,
    input logic                       rlast,
    input logic                       rvalid,
    input logic                       rready
);

  localparam int unsigned SIZE = $clog2(AXI_DATA_BITS / 8);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE_DEPTH);

  logic aw_handshake;
  logic w_handshake;
  logic ar_handshake;
  logic r_last_handshake;

  assign aw_handshake = awvalid && awready;
  assign w_handshake = wvalid && wready;
  assign ar_handshake = arvalid && arready;
  assign r_last_handshake = rvalid && rready && rlast;

  // offers held until taken
  assert_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  assert_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  assert_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  // burst shape
  assert_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arid == '0 && arsize == 3'(SIZE) && arburst == 2'b01 && 32'(arlen) < MAX_BURST &&
      araddr[SIZE-1:0] == '0 &&
      32'(araddr[11:0]) + (32'(arlen) + 1) * (AXI_DATA_BITS / 8) <= PAGE_BYTES);

  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awid == '0 && awsize == 3'(SIZE) && awburst == 2'b01 && 32'(awlen) < MAX_BURST &&
      awaddr[SIZE-1:0] == '0 &&
      32'(awaddr[11:0]) + (32'(awlen) + 1) * (AXI_DATA_BITS / 8) <= PAGE_BYTES);

  assert_strobe_whole :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1 || wstrb == '0);

  // read bursts from AR handshake to the last R beat
  logic [3:0] reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + 4'(ar_handshake) - 4'(r_last_handshake && reads_q != '0);
    end
  end

  assert_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reads_q) <= MAX_READS);

  // W beats against the lengths of accepted AWs, in order
  logic [7:0] length_q[QUEUE_DEPTH];
  logic [QUEUE_BITS:0] head_q;
  logic [QUEUE_BITS:0] tail_q;
  logic [7:0] beat_q;
  logic queue_empty;
  logic [QUEUE_BITS:0] queue_count;

  assign queue_empty = head_q == tail_q;
  assign queue_count = tail_q - head_q;

  always_ff @(posedge clk) begin
    if (aw_handshake) begin
      length_q[tail_q[QUEUE_BITS-1:0]] <= awlen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      beat_q <= '0;
    end else begin
      if (aw_handshake) begin
        tail_q <= tail_q + 1'b1;
      end
      if (w_handshake && !queue_empty) begin
        beat_q <= wlast ? '0 : beat_q + 1'b1;
        if (wlast) begin
          head_q <= head_q + 1'b1;
        end
      end
    end
  end

  // the master offers W beats only for an AW already accepted
  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !queue_empty);

  assert_wlast_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !queue_empty |->
      wlast == (beat_q == length_q[head_q[QUEUE_BITS-1:0]]));

  assert_aw_queue :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) < QUEUE_DEPTH);

  // reset and known controls
  assert_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid);

  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready}
  ));

  assert_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid ? {araddr, arlen} : '0, awvalid ? {awaddr, awlen} : '0, wvalid ? {wstrb, wlast} : '0}
  ));

endmodule

bind fbd_dma fbd_axi_master_checker u_fbd_axi_master_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);
