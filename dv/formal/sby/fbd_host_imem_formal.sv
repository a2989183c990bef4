module fbd_host_imem_formal
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      slave_imem_valid,
    input logic                      slave_imem_write,
    input logic [       PC_BITS+1:0] slave_imem_word_address,
    input logic [AXIL_DATA_BITS-1:0] slave_imem_wdata,
    input logic                      regs_imem_allowed,
    input logic                      fetch_host_imem_rvalid,
    input logic [   BUNDLE_BITS-1:0] fetch_host_imem_rdata,

    input logic                   dma_host_imem_write,
    input logic [    PC_BITS-1:0] dma_host_imem_address,
    input logic [BUNDLE_BITS-1:0] dma_host_imem_wdata
);

  localparam int unsigned StagedWords = BUNDLE_BITS / AXIL_DATA_BITS - 1;

  logic                      imem_slave_done;
  logic                      imem_slave_error;
  logic [AXIL_DATA_BITS-1:0] imem_slave_rdata;
  logic                      imem_regs_access_error;
  logic                      host_fetch_imem_valid;
  logic                      host_fetch_imem_write;
  logic [       PC_BITS-1:0] host_fetch_imem_address;
  logic [   BUNDLE_BITS-1:0] host_fetch_imem_wdata;
  logic                      host_dma_imem_ready;

  fbd_host_imem u_imem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slave_imem_valid       (slave_imem_valid),
      .slave_imem_write       (slave_imem_write),
      .slave_imem_word_address(slave_imem_word_address),
      .slave_imem_wdata       (slave_imem_wdata),
      .regs_imem_allowed      (regs_imem_allowed),
      .imem_slave_done        (imem_slave_done),
      .imem_slave_error       (imem_slave_error),
      .imem_slave_rdata       (imem_slave_rdata),
      .imem_regs_access_error (imem_regs_access_error),
      .host_fetch_imem_valid  (host_fetch_imem_valid),
      .host_fetch_imem_write  (host_fetch_imem_write),
      .host_fetch_imem_address(host_fetch_imem_address),
      .host_fetch_imem_wdata  (host_fetch_imem_wdata),
      .fetch_host_imem_rvalid (fetch_host_imem_rvalid),
      .fetch_host_imem_rdata  (fetch_host_imem_rdata),
      .dma_host_imem_write    (dma_host_imem_write),
      .dma_host_imem_address  (dma_host_imem_address),
      .dma_host_imem_wdata    (dma_host_imem_wdata),
      .host_dma_imem_ready    (host_dma_imem_ready)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // both writers hold their access until it is done, and a read answers only when one waits
  logic                      host_waiting_q;
  logic                      host_write_q;
  logic [       PC_BITS+1:0] host_address_q;
  logic [AXIL_DATA_BITS-1:0] host_wdata_q;
  logic                      dma_waiting_q;
  logic [       PC_BITS-1:0] dma_address_q;
  logic [   BUNDLE_BITS-1:0] dma_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_waiting_q <= 1'b0;
      dma_waiting_q  <= 1'b0;
    end else begin
      host_waiting_q <= slave_imem_valid && !imem_slave_done;
      dma_waiting_q  <= dma_host_imem_write && !host_dma_imem_ready;
    end
  end

  always_ff @(posedge clk) begin
    host_write_q   <= slave_imem_write;
    host_address_q <= slave_imem_word_address;
    host_wdata_q   <= slave_imem_wdata;
    dma_address_q  <= dma_host_imem_address;
    dma_wdata_q    <= dma_host_imem_wdata;
  end

  always_comb begin
    if (rst_n) begin
      assume (!host_waiting_q || (slave_imem_valid && slave_imem_write == host_write_q &&
                                  slave_imem_word_address == host_address_q &&
                                  slave_imem_wdata == host_wdata_q));
      assume (!dma_waiting_q || (dma_host_imem_write && dma_host_imem_address == dma_address_q &&
                                 dma_host_imem_wdata == dma_wdata_q));
      assume (!fetch_host_imem_rvalid || u_imem.read_wait_q);
    end
  end

  // the words staged by the host since reset
  logic [AXIL_DATA_BITS-1:0] staged_q       [StagedWords];
  logic [   StagedWords-1:0] staged_known_q;
  logic [               1:0] word;
  logic                      stage;

  assign word = slave_imem_word_address[1:0];
  assign stage = slave_imem_valid && slave_imem_write && word != 2'd3 && imem_slave_done &&
      !imem_slave_error;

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

  // the write or read each grant must land in the next cycle
  logic                   host_commit;
  logic                   dma_accept;
  logic                   land_valid_q;
  logic                   land_write_q;
  logic [    PC_BITS-1:0] land_address_q;
  logic [BUNDLE_BITS-1:0] land_wdata_q;
  logic [StagedWords-1:0] land_known_q;

  assign host_commit = slave_imem_valid && slave_imem_write && word == 2'd3 && imem_slave_done &&
      !imem_slave_error;
  assign dma_accept = dma_host_imem_write && host_dma_imem_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
      land_write_q <= 1'b0;
    end else begin
      land_valid_q <= u_imem.host_grant || dma_accept;
      land_write_q <= host_commit || dma_accept;
    end
  end

  always_ff @(posedge clk) begin
    land_known_q <= dma_accept ? '1 : staged_known_q;
    if (dma_accept) begin
      land_address_q <= dma_host_imem_address;
      land_wdata_q   <= dma_host_imem_wdata;
    end else begin
      land_address_q <= slave_imem_word_address[PC_BITS+1:2];
      land_wdata_q   <= {slave_imem_wdata, staged_q[2], staged_q[1], staged_q[0]};
    end
  end

  // a host access that asked for the port and was passed over
  logic host_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_passed_q <= 1'b0;
    end else begin
      host_passed_q <= u_imem.port_request && !u_imem.host_grant;
    end
  end

  // waits: each writer is taken in the cycle it asks or in the next one
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(u_imem.host_grant && dma_accept));
      assert (!dma_waiting_q || host_dma_imem_ready);
      assert (!(host_passed_q && u_imem.port_request) || u_imem.host_grant);

      // every accepted write lands once, with its address and data
      assert (host_fetch_imem_valid == land_valid_q);
      assert (host_fetch_imem_write == land_write_q);
      if (land_write_q) begin
        assert (host_fetch_imem_address == land_address_q);
        for (int part = 0; part < StagedWords; part++) begin
          assert (!land_known_q[part] || host_fetch_imem_wdata[part*AXIL_DATA_BITS+:AXIL_DATA_BITS] ==
                  land_wdata_q[part*AXIL_DATA_BITS+:AXIL_DATA_BITS]);
        end
        assert (host_fetch_imem_wdata[BUNDLE_BITS-1-:AXIL_DATA_BITS] ==
                land_wdata_q[BUNDLE_BITS-1-:AXIL_DATA_BITS]);
      end
    end
  end

endmodule
