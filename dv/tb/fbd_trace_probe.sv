module fbd_trace_probe
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input logic                       clk,
    input logic                       trace_issue,
    input logic [        PC_BITS-1:0] trace_pc,
    input logic [                1:0] trace_stall,
    input logic                       trace_srf_write_a,
    input logic [SREG_INDEX_BITS-1:0] trace_srf_index_a,
    input logic [      SREG_BITS-1:0] trace_srf_data_a,
    input logic                       trace_srf_write_b,
    input logic [SREG_INDEX_BITS-1:0] trace_srf_index_b,
    input logic [      SREG_BITS-1:0] trace_srf_data_b,
    input logic                       trace_vrf_write_l,
    input logic [VREG_INDEX_BITS-1:0] trace_vrf_index_l,
    input logic [LANES*LANE_BITS-1:0] trace_vrf_data_l,
    input logic                       trace_vrf_write_v,
    input logic [VREG_INDEX_BITS-1:0] trace_vrf_index_v,
    input logic [LANES*LANE_BITS-1:0] trace_vrf_data_v,
    input logic                       trace_vrf_write_p,
    input logic [VREG_INDEX_BITS-1:0] trace_vrf_index_p,
    input logic [LANES*LANE_BITS-1:0] trace_vrf_data_p,
    input logic                       trace_error,
    input logic [                3:0] trace_cause
);

  localparam int unsigned TRACE_VECTOR_BITS = 32 * LANE_BITS;

  import "DPI-C" function void fbd_trace_cycle(
    input bit issue,
    input int pc,
    input int stall,
    input bit error,
    input int cause
  );

  import "DPI-C" function void fbd_trace_scalar_write(
    input int port,
    input int index,
    input int data
  );

  import "DPI-C" function void fbd_trace_vector_write(
    input int port,
    input int index,
    input int lanes,
    input bit [TRACE_VECTOR_BITS-1:0] data
  );

  // port numbers as in the model, 0 to 4 for scalar A, scalar B, vector L, vector V and vector P
  always @(posedge clk) begin
    fbd_trace_cycle(trace_issue, int'(trace_pc), int'(trace_stall), trace_error, int'(trace_cause));
    if (trace_srf_write_a) begin
      fbd_trace_scalar_write(0, int'(trace_srf_index_a), trace_srf_data_a);
    end
    if (trace_srf_write_b) begin
      fbd_trace_scalar_write(1, int'(trace_srf_index_b), trace_srf_data_b);
    end
    if (trace_vrf_write_l) begin
      fbd_trace_vector_write(2, int'(trace_vrf_index_l), LANES,
                             TRACE_VECTOR_BITS'(trace_vrf_data_l));
    end
    if (trace_vrf_write_v) begin
      fbd_trace_vector_write(3, int'(trace_vrf_index_v), LANES,
                             TRACE_VECTOR_BITS'(trace_vrf_data_v));
    end
    if (trace_vrf_write_p) begin
      fbd_trace_vector_write(4, int'(trace_vrf_index_p), LANES,
                             TRACE_VECTOR_BITS'(trace_vrf_data_p));
    end
  end

endmodule

bind fbd_top fbd_trace_probe #(.LANES(LANES)) u_trace_probe (.*);

module fbd_dmem_probe (
    input logic clk,
    input logic host_dmem_core_reset,
    input logic dmem_host_core_idle,
    input logic dmem_host_req_ready
);

  import "DPI-C" function void fbd_dmem_probe_cycle(
    input bit core_reset,
    input bit core_idle,
    input bit host_ready
  );

  always @(posedge clk) begin
    fbd_dmem_probe_cycle(host_dmem_core_reset, dmem_host_core_idle, dmem_host_req_ready);
  end

endmodule

bind fbd_dmem fbd_dmem_probe u_dmem_probe (.*);

module fbd_dmem_wait_probe
  import fbd_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     scalar_dmem_req_valid,
    input mem_req_t scalar_dmem_req,
    input logic     dmem_scalar_req_ready,
    input logic     dmem_scalar_rsp_valid,
    input logic     dma_dmem_req_valid,
    input mem_req_t dma_dmem_req,
    input logic     dmem_dma_req_ready,
    input logic     dmem_dma_rsp_valid,
    input logic     host_dmem_req_valid,
    input mem_req_t host_dmem_req,
    input logic     dmem_host_req_ready,
    input logic     dmem_host_rsp_valid
);

  localparam int unsigned REQUESTERS = 3;

  // request classes as the harness numbers them: 0 read, 1 write, 2 and 3 the same in the
  // synchronisation window, 4 atomic
  import "DPI-C" function void fbd_dmem_wait(
    input int requester,
    input int kind,
    input int cycles
  );

  function automatic int kind_of(mem_req_t request);
    logic in_window;

    in_window = request.addr >= DMEM_ADDR_BITS'(SYNC_BASE);
    if (request.op == MEM_TAS || request.op == MEM_FAA) return 4;
    if (request.op == MEM_READ) return in_window ? 2 : 0;
    return in_window ? 3 : 1;
  endfunction

  logic     [REQUESTERS-1:0] transfer;
  logic     [REQUESTERS-1:0] response;
  mem_req_t [REQUESTERS-1:0] request;
  logic     [REQUESTERS-1:0] open_q;
  int                        kind_q   [REQUESTERS];
  int                        elapsed_q[REQUESTERS];

  assign transfer = {host_dmem_req_valid && dmem_host_req_ready, dma_dmem_req_valid && dmem_dma_req_ready,
                     scalar_dmem_req_valid && dmem_scalar_req_ready};
  assign response = {dmem_host_rsp_valid, dmem_dma_rsp_valid, dmem_scalar_rsp_valid};
  assign request = {host_dmem_req, dma_dmem_req, scalar_dmem_req};

  // cycles from the transfer to the response, both included
  always @(posedge clk) begin
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      if (!rst_n) begin
        open_q[requester] <= 1'b0;
      end else if (transfer[requester]) begin
        open_q[requester]    <= 1'b1;
        kind_q[requester]    <= kind_of(request[requester]);
        elapsed_q[requester] <= 1;
      end else if (open_q[requester] && response[requester]) begin
        fbd_dmem_wait(requester, kind_q[requester], elapsed_q[requester] + 1);
        open_q[requester] <= 1'b0;
      end else if (open_q[requester]) begin
        elapsed_q[requester] <= elapsed_q[requester] + 1;
      end
    end
  end

endmodule

bind fbd_dmem fbd_dmem_wait_probe u_dmem_wait_probe (.*);
