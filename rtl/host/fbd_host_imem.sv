module fbd_host_imem
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                      slave_imem_valid,
    input  logic                      slave_imem_write,
    input  logic [       PC_BITS+1:0] slave_imem_word_address,
    input  logic [AXIL_DATA_BITS-1:0] slave_imem_wdata,
    input  logic                      regs_imem_allowed,
    output logic                      imem_slave_done,
    output logic                      imem_slave_error,
    output logic [AXIL_DATA_BITS-1:0] imem_slave_rdata,
    output logic                      imem_regs_access_error,

    output logic                   host_fetch_imem_valid,
    output logic                   host_fetch_imem_write,
    output logic [    PC_BITS-1:0] host_fetch_imem_address,
    output logic [BUNDLE_BITS-1:0] host_fetch_imem_wdata,
    input  logic                   fetch_host_imem_rvalid,
    input  logic [BUNDLE_BITS-1:0] fetch_host_imem_rdata,

    input  logic                   dma_host_imem_write,
    input  logic [    PC_BITS-1:0] dma_host_imem_address,
    input  logic [BUNDLE_BITS-1:0] dma_host_imem_wdata,
    output logic                   host_dma_imem_ready
);

  localparam int unsigned Words = BUNDLE_BITS / AXIL_DATA_BITS;
  localparam int unsigned StagedWords = Words - 1;

  logic [AXIL_DATA_BITS-1:0] staged_q       [StagedWords];
  logic [               1:0] word;
  logic [       PC_BITS-1:0] bundle;
  logic                      start;
  logic                      refuse;
  logic                      stage;
  logic                      port_request;
  logic                      host_grant;
  logic                      dma_grant;
  logic                      dma_first_q;
  logic                      commit;
  logic                      read_launch;
  logic                      read_wait_q;
  logic [               1:0] read_word_q;
  logic                      port_valid_q;
  logic                      port_write_q;
  logic [       PC_BITS-1:0] port_address_q;
  logic [   BUNDLE_BITS-1:0] port_wdata_q;

  assign word = slave_imem_word_address[1:0];
  assign bundle = slave_imem_word_address[PC_BITS+1:2];

  // the halted check is made in the cycle the access gets the port, or is staged
  assign start = slave_imem_valid && !read_wait_q;
  assign refuse = start && !regs_imem_allowed;
  assign stage = start && regs_imem_allowed && slave_imem_write && (word != 2'd3);
  assign port_request = start && regs_imem_allowed && (!slave_imem_write || word == 2'd3);

  // host and dma take turns on the port when both wait
  assign host_grant = port_request && (!dma_host_imem_write || !dma_first_q);
  assign dma_grant = dma_host_imem_write && (!port_request || dma_first_q);
  assign commit = host_grant && slave_imem_write;
  assign read_launch = host_grant && !slave_imem_write;
  assign host_dma_imem_ready = dma_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_first_q <= 1'b0;
    end else if (host_grant) begin
      dma_first_q <= 1'b1;
    end else if (dma_grant) begin
      dma_first_q <= 1'b0;
    end
  end

  assign imem_slave_done = refuse || stage || commit || (read_wait_q && fetch_host_imem_rvalid);
  assign imem_slave_error = refuse;
  assign imem_regs_access_error = refuse;
  assign imem_slave_rdata = fetch_host_imem_rdata[read_word_q*AXIL_DATA_BITS+:AXIL_DATA_BITS];

  // words 0 to 2 wait here for word 3
  for (genvar index = 0; index < StagedWords; index++) begin : g_staged
    always_ff @(posedge clk) begin
      if (stage && word == 2'(index)) begin
        staged_q[index] <= slave_imem_wdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= 1'b0;
    end else if (read_launch) begin
      read_wait_q <= 1'b1;
    end else if (fetch_host_imem_rvalid) begin
      read_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_launch) begin
      read_word_q <= word;
    end
  end

  // instruction memory port, one cycle per access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
      port_write_q <= 1'b0;
    end else begin
      port_valid_q <= host_grant || dma_grant;
      port_write_q <= commit || dma_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (host_grant) begin
      port_address_q <= bundle;
    end else if (dma_grant) begin
      port_address_q <= dma_host_imem_address;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      port_wdata_q <= {slave_imem_wdata, staged_q[2], staged_q[1], staged_q[0]};
    end else if (dma_grant) begin
      port_wdata_q <= dma_host_imem_wdata;
    end
  end

  assign host_fetch_imem_valid   = port_valid_q;
  assign host_fetch_imem_write   = port_write_q;
  assign host_fetch_imem_address = port_address_q;
  assign host_fetch_imem_wdata   = port_wdata_q;

endmodule
