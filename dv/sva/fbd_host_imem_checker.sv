module fbd_host_imem_checker
  import fbd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [AXIL_DATA_BITS-1:0] slave_imem_wdata,
    input logic [               1:0] word,
    input logic [       PC_BITS-1:0] bundle,
    input logic                      stage,
    input logic                      commit,
    input logic                      port_request,
    input logic                      host_grant,
    input logic                      dma_grant,

    input logic                   host_fetch_imem_valid,
    input logic                   host_fetch_imem_write,
    input logic [    PC_BITS-1:0] host_fetch_imem_address,
    input logic [BUNDLE_BITS-1:0] host_fetch_imem_wdata,

    input logic                   dma_host_imem_write,
    input logic [    PC_BITS-1:0] dma_host_imem_address,
    input logic [BUNDLE_BITS-1:0] dma_host_imem_wdata,
    input logic                   host_dma_imem_ready
);

  localparam int unsigned StagedWords = BUNDLE_BITS / AXIL_DATA_BITS - 1;

  // the words staged since reset
  logic [AXIL_DATA_BITS-1:0] staged_q       [StagedWords];
  logic [   StagedWords-1:0] staged_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_known_q <= '0;
    end else if (stage) begin
      staged_known_q[word] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage) begin
      staged_q[word] <= slave_imem_wdata;
    end
  end

  // each grant lands in the next cycle with its own address and data
  logic                   land_write_q;
  logic [    PC_BITS-1:0] land_address_q;
  logic [BUNDLE_BITS-1:0] land_wdata_q;
  logic [StagedWords-1:0] land_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_write_q <= 1'b0;
    end else begin
      land_write_q <= commit || dma_grant;
    end
  end

  always_ff @(posedge clk) begin
    land_known_q <= dma_grant ? '1 : staged_known_q;
    if (dma_grant) begin
      land_address_q <= dma_host_imem_address;
      land_wdata_q   <= dma_host_imem_wdata;
    end else begin
      land_address_q <= bundle;
      land_wdata_q   <= {slave_imem_wdata, staged_q[2], staged_q[1], staged_q[0]};
    end
  end

  logic [StagedWords:0] land_match;

  always_comb begin
    for (int part = 0; part < StagedWords; part++) begin
      land_match[part] = !land_known_q[part] ||
          host_fetch_imem_wdata[part*AXIL_DATA_BITS+:AXIL_DATA_BITS] ==
          land_wdata_q[part*AXIL_DATA_BITS+:AXIL_DATA_BITS];
    end
    land_match[StagedWords] = host_fetch_imem_wdata[BUNDLE_BITS-1-:AXIL_DATA_BITS] ==
        land_wdata_q[BUNDLE_BITS-1-:AXIL_DATA_BITS];
  end

  assert_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_grant && dma_grant));

  assert_grant_lands :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> host_fetch_imem_valid == $past(
      host_grant || dma_grant
  ));

  assert_write_lands_once :
  assert property (@(posedge clk) disable iff (!rst_n) host_fetch_imem_write == land_write_q);

  assert_write_contents :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_write_q |-> host_fetch_imem_address == land_address_q && land_match == '1);

  // each waits at most one access of the other
  assert_dma_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_host_imem_write && !host_dma_imem_ready |=> !dma_host_imem_write || host_dma_imem_ready);

  assert_host_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_request && !host_grant |=> !port_request || host_grant);

endmodule

bind fbd_host_imem fbd_host_imem_checker u_fbd_host_imem_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .slave_imem_wdata       (slave_imem_wdata),
    .word                   (word),
    .bundle                 (bundle),
    .stage                  (stage),
    .commit                 (commit),
    .port_request           (port_request),
    .host_grant             (host_grant),
    .dma_grant              (dma_grant),
    .host_fetch_imem_valid  (host_fetch_imem_valid),
    .host_fetch_imem_write  (host_fetch_imem_write),
    .host_fetch_imem_address(host_fetch_imem_address),
    .host_fetch_imem_wdata  (host_fetch_imem_wdata),
    .dma_host_imem_write    (dma_host_imem_write),
    .dma_host_imem_address  (dma_host_imem_address),
    .dma_host_imem_wdata    (dma_host_imem_wdata),
    .host_dma_imem_ready    (host_dma_imem_ready)
);
