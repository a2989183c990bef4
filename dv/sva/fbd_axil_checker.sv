module fbd_axil_checker
  import fbd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      awvalid,
    input logic                      awready,
    input logic                      wvalid,
    input logic                      wready,
    input logic [               1:0] bresp,
    input logic                      bvalid,
    input logic                      bready,
    input logic                      arvalid,
    input logic                      arready,
    input logic [AXIL_DATA_BITS-1:0] rdata,
    input logic [               1:0] rresp,
    input logic                      rvalid,
    input logic                      rready
);

  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  logic       aw_handshake;
  logic       w_handshake;
  logic       b_handshake;
  logic       ar_handshake;
  logic       r_handshake;

  assign aw_handshake = awvalid && awready;
  assign w_handshake  = wvalid && wready;
  assign b_handshake  = bvalid && bready;
  assign ar_handshake = arvalid && arready;
  assign r_handshake  = rvalid && rready;

  // requests accepted and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_handshake) - 2'(b_handshake);
      w_open_q  <= w_open_q + 2'(w_handshake) - 2'(b_handshake);
      ar_open_q <= ar_open_q + 2'(ar_handshake) - 2'(r_handshake);
    end
  end

  // one request at a time, one response for each
  assert_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= 2'd1 && w_open_q <= 2'd1);

  assert_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open_q <= 2'd1);

  assert_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> aw_open_q == 2'd1 && w_open_q == 2'd1);

  assert_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_open_q == 2'd1);

  // responses held until accepted
  assert_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  assert_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rresp
  ) && $stable(
      rdata
  ));

  assert_response_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!bvalid || bresp == AXI_RESP_OKAY || bresp == AXI_RESP_SLVERR) &&
      (!rvalid || rresp == AXI_RESP_OKAY || rresp == AXI_RESP_SLVERR));

  assert_slave_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ));

  assert_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid);

endmodule

bind fbd_host fbd_axil_checker u_fbd_axil_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bresp  (s_axil_bresp),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready)
);
