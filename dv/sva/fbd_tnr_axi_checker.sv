module fbd_tnr_axi_checker
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_READS = READS_OUTSTANDING_MAX,
    parameter int unsigned MAX_BURST = BURST_BEATS_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic units_clear,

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
    input logic                       bvalid,
    input logic                       bready,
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

  localparam int unsigned SIZE = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE_DEPTH);
  localparam int unsigned OWED_BITS = 16;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic ar_handshake;
  logic r_last_handshake;

  assign aw_handshake = awvalid && awready;
  assign w_handshake = wvalid && wready;
  assign b_handshake = bvalid && bready;
  assign ar_handshake = arvalid && arready;
  assign r_last_handshake = rvalid && rready && rlast;

  // offers pending from the cycle before
  logic ar_pending_q;
  logic aw_pending_q;
  logic w_pending_q;
  logic clear_q;
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending_q <= 1'b0;
      aw_pending_q <= 1'b0;
      w_pending_q <= 1'b0;
      clear_q <= 1'b0;
      out_of_reset_q <= 1'b0;
    end else begin
      ar_pending_q <= arvalid && !arready;
      aw_pending_q <= awvalid && !awready;
      w_pending_q <= wvalid && !wready;
      clear_q <= units_clear;
      out_of_reset_q <= 1'b1;
    end
  end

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
      arid == '0 && arsize == 3'(SIZE) && arburst == BURST_INCR && 32'(arlen) < MAX_BURST &&
      araddr[SIZE-1:0] == '0 &&
      32'(araddr[11:0]) + (32'(arlen) + 1) * AXI_BEAT_BYTES <= PAGE_BYTES);

  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awid == '0 && awsize == 3'(SIZE) && awburst == BURST_INCR && 32'(awlen) < MAX_BURST &&
      awaddr[SIZE-1:0] == '0 &&
      32'(awaddr[11:0]) + (32'(awlen) + 1) * AXI_BEAT_BYTES <= PAGE_BYTES);

  assert_strobe_whole :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1 || wstrb == '0);

  assert_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> rready);

  // reads from AR handshake to the last R beat
  logic [4:0] reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + 5'(ar_handshake) - 5'(r_last_handshake && reads_q != '0);
    end
  end

  assert_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reads_q) <= MAX_READS);

  // W beats and B responses owed for accepted AWs
  logic [7:0] length_q[QUEUE_DEPTH];
  logic [QUEUE_BITS:0] head_q;
  logic [QUEUE_BITS:0] tail_q;
  logic [7:0] beat_q;
  logic [OWED_BITS-1:0] beats_owed_q;
  logic [OWED_BITS-1:0] responses_owed_q;
  logic queue_empty;
  logic [QUEUE_BITS:0] queue_count;
  logic [7:0] head_length;
  logic w_has_aw;

  assign queue_empty = head_q == tail_q;
  assign queue_count = tail_q - head_q;
  assign head_length = queue_empty ? awlen : length_q[head_q[QUEUE_BITS-1:0]];
  assign w_has_aw = !queue_empty || aw_handshake;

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
      beats_owed_q <= '0;
      responses_owed_q <= '0;
    end else begin
      if (aw_handshake) begin
        tail_q <= tail_q + 1'b1;
      end
      if (w_handshake && w_has_aw) begin
        beat_q <= wlast ? '0 : beat_q + 1'b1;
        if (wlast) begin
          head_q <= head_q + 1'b1;
        end
      end
      beats_owed_q <= beats_owed_q + (aw_handshake ? OWED_BITS'(awlen) + 1'b1 : '0) -
          OWED_BITS'(w_handshake);
      responses_owed_q <= responses_owed_q + OWED_BITS'(aw_handshake) - OWED_BITS'(b_handshake);
    end
  end

  // A W beat may pass in the same cycle as its AW, so the queue is bypassed for that case.
  assert_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_handshake |-> w_has_aw);

  assert_wlast_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) w_handshake && w_has_aw |->
      wlast == (beat_q == head_length));

  assert_aw_queue :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) < QUEUE_DEPTH);

  assert_b_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) b_handshake |-> responses_owed_q != '0);

  // soft reset drain
  assert_no_new_ar_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) units_clear && clear_q && !ar_pending_q |->
      !arvalid);

  assert_no_new_aw_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) units_clear && clear_q && !aw_pending_q |->
      !awvalid);

  assert_drain_strobe_zero :
  assert property (@(posedge clk) disable iff (!rst_n) units_clear && clear_q && wvalid &&
      !w_pending_q |-> wstrb == '0);

  assert_strobe_zero_only_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wstrb == '0 |-> units_clear ||
      w_pending_q);

  assert_drained_at_clear_end :
  assert property (@(posedge clk) disable iff (!rst_n) clear_q && !units_clear |->
      reads_q == '0 && beats_owed_q == '0 && responses_owed_q == '0);

  assert_beats_owed_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) queue_empty |-> beats_owed_q == '0 &&
      beat_q == '0);

  // reset and known controls
  assert_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid);

  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ));

  assert_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid ? {araddr, arlen} : '0, awvalid ? {awaddr, awlen} : '0, wvalid ? {wstrb, wlast} : '0}
  ));

  cover_soft_reset_drain :
  cover property (@(posedge clk) disable iff (!rst_n) units_clear && beats_owed_q != '0);

endmodule

bind fbd_tnr_top fbd_tnr_axi_checker u_fbd_tnr_axi_checker (
    .clk        (clk),
    .rst_n      (system_rst_n),
    .units_clear(host_units_clear),
    .awid       (m_axi_awid),
    .awaddr     (m_axi_awaddr),
    .awlen      (m_axi_awlen),
    .awsize     (m_axi_awsize),
    .awburst    (m_axi_awburst),
    .awvalid    (m_axi_awvalid),
    .awready    (m_axi_awready),
    .wdata      (m_axi_wdata),
    .wstrb      (m_axi_wstrb),
    .wlast      (m_axi_wlast),
    .wvalid     (m_axi_wvalid),
    .wready     (m_axi_wready),
    .bvalid     (m_axi_bvalid),
    .bready     (m_axi_bready),
    .arid       (m_axi_arid),
    .araddr     (m_axi_araddr),
    .arlen      (m_axi_arlen),
    .arsize     (m_axi_arsize),
    .arburst    (m_axi_arburst),
    .arvalid    (m_axi_arvalid),
    .arready    (m_axi_arready),
    .rlast      (m_axi_rlast),
    .rvalid     (m_axi_rvalid),
    .rready     (m_axi_rready)
);
