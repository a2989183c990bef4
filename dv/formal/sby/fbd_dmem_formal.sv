module fbd_dmem_formal
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic                           scalar_valid,
    input mem_op_e                        scalar_op,
    input mem_size_e                      scalar_size,
    input logic      [DMEM_ADDR_BITS-1:0] scalar_addr,
    input logic                           dma_valid,
    input mem_op_e                        dma_op,
    input mem_size_e                      dma_size,
    input logic      [DMEM_ADDR_BITS-1:0] dma_addr,
    input logic                           host_valid,
    input mem_op_e                        host_op,
    input mem_size_e                      host_size,
    input logic      [DMEM_ADDR_BITS-1:0] host_addr,
    input logic                           core_reset,
    input logic                           dma_reset
);

  localparam int unsigned REQUESTERS = 3;
  localparam int unsigned DMA = 1;
  localparam int unsigned WORD_BITS = DMEM_ADDR_BITS - 2;
  localparam int unsigned COUNT_BITS = 5;
  localparam int unsigned VBYTES = 2 * LANES;
  localparam logic [DMEM_ADDR_BITS-1:0] SyncBase = DMEM_ADDR_BITS'(SYNC_BASE);

  // the window row and plain row 0, in banks 0 and 1
  function automatic logic small_address(logic [DMEM_ADDR_BITS-1:0] addr);
    return addr[11:4] == '0 && (addr[16:12] == '0 || addr[16:12] == '1);
  endfunction

  function automatic logic in_window(logic [DMEM_ADDR_BITS-1:0] addr);
    return addr >= SyncBase;
  endfunction

  function automatic logic atomic_op(mem_op_e op);
    return op == MEM_TAS || op == MEM_FAA;
  endfunction

  function automatic logic plain_op(mem_op_e op);
    return op == MEM_READ || op == MEM_WRITE;
  endfunction

  function automatic logic [COUNT_BITS-1:0] bound_of(logic dma, mem_op_e op,
                                                     logic [DMEM_ADDR_BITS-1:0] addr);
    if (atomic_op(op)) return COUNT_BITS'(18);
    if (in_window(addr) && dma) return COUNT_BITS'(op == MEM_READ ? 19 : 18);
    if (in_window(addr)) return COUNT_BITS'(op == MEM_READ ? 15 : 14);
    return COUNT_BITS'(op == MEM_READ ? 7 : 6);
  endfunction

  mem_req_t scalar_req;
  mem_req_t dma_req;
  mem_req_t host_req;
  logic     scalar_ready;
  logic     dma_ready;
  logic     host_ready;
  logic     scalar_rsp_valid;
  logic     dma_rsp_valid;
  logic     host_rsp_valid;
  mem_rsp_t scalar_rsp;
  mem_rsp_t dma_rsp;
  mem_rsp_t host_rsp;
  logic     core_idle;

  assign scalar_req = '{op: scalar_op, size: scalar_size, addr: scalar_addr, wdata: '0};
  assign dma_req = '{op: dma_op, size: dma_size, addr: dma_addr, wdata: '0};
  assign host_req = '{op: host_op, size: host_size, addr: host_addr, wdata: '0};

  fbd_dmem #(
      .LANES(LANES)
  ) u_dmem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .test_mode            (1'b0),
      .scalar_dmem_req_valid(scalar_valid),
      .scalar_dmem_req      (scalar_req),
      .dmem_scalar_req_ready(scalar_ready),
      .dmem_scalar_rsp_valid(scalar_rsp_valid),
      .dmem_scalar_rsp      (scalar_rsp),
      .dma_dmem_req_valid   (dma_valid),
      .dma_dmem_req         (dma_req),
      .dmem_dma_req_ready   (dma_ready),
      .dmem_dma_rsp_valid   (dma_rsp_valid),
      .dmem_dma_rsp         (dma_rsp),
      .host_dmem_req_valid  (host_valid),
      .host_dmem_req        (host_req),
      .dmem_host_req_ready  (host_ready),
      .dmem_host_rsp_valid  (host_rsp_valid),
      .dmem_host_rsp        (host_rsp),
      .host_dmem_core_reset (core_reset),
      .host_dmem_dma_reset  (dma_reset),
      .dmem_host_core_idle  (core_idle)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // legal requests of each requester at the small size
  always_comb begin
    assume (small_address(scalar_addr) && small_address(dma_addr) && small_address(host_addr));
    assume ((plain_op(
        scalar_op
    ) && scalar_size == MEM_WORD && scalar_addr[1:0] == '0) || (plain_op(
        scalar_op
    ) && scalar_size == MEM_VECTOR && !in_window(
        scalar_addr
    ) && scalar_addr % VBYTES == 0) || (atomic_op(
        scalar_op
    ) && scalar_size == MEM_WORD && in_window(
        scalar_addr
    ) && scalar_addr[1:0] == '0));
    assume (plain_op(dma_op) && dma_size == MEM_BEAT && dma_addr[3:0] == '0);
    assume (host_size == MEM_WORD && host_addr[1:0] == '0 && (plain_op(
        host_op
    ) || in_window(
        host_addr
    )));
  end

  // auxiliary state: each request from transfer to response, and the word each atomic holds
  logic     [REQUESTERS-1:0]                 transfer;
  logic     [REQUESTERS-1:0]                 respond;
  logic     [REQUESTERS-1:0]                 grant;
  logic     [REQUESTERS-1:0]                 store_grant;
  mem_req_t [REQUESTERS-1:0]                 request;
  logic     [REQUESTERS-1:0]                 outstanding_q;
  logic     [REQUESTERS-1:0][COUNT_BITS-1:0] elapsed_q;
  logic     [REQUESTERS-1:0][COUNT_BITS-1:0] bound_q;
  logic     [REQUESTERS-1:0]                 atomic_q;
  logic     [REQUESTERS-1:0][ WORD_BITS-1:0] word_q;
  logic     [REQUESTERS-1:0]                 owned_q;

  assign transfer = {
    host_valid && host_ready, dma_valid && dma_ready, scalar_valid && scalar_ready
  };
  assign respond = {
    u_dmem.u_host_port.respond_p, u_dmem.u_dma_port.respond_p, u_dmem.u_scalar_port.respond_p
  };
  assign grant = u_dmem.arbiter_port_grant_g;
  assign store_grant = u_dmem.arbiter_port_store_grant_g;
  assign request = {host_req, dma_req, scalar_req};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      elapsed_q     <= '0;
      owned_q       <= '0;
    end else begin
      for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
        if (transfer[requester]) begin
          outstanding_q[requester] <= 1'b1;
          elapsed_q[requester]     <= COUNT_BITS'(1);
        end else if (respond[requester]) begin
          outstanding_q[requester] <= 1'b0;
        end else if (outstanding_q[requester] && elapsed_q[requester] != '1) begin
          elapsed_q[requester] <= elapsed_q[requester] + 1'b1;
        end
        if (store_grant[requester]) begin
          owned_q[requester] <= 1'b0;
        end else if (grant[requester] && atomic_q[requester]) begin
          owned_q[requester] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      if (transfer[requester]) begin
        bound_q[requester] <= bound_of(
            requester == DMA, request[requester].op, request[requester].addr
        );
        atomic_q[requester] <= atomic_op(request[requester].op);
        word_q[requester] <= request[requester].addr[DMEM_ADDR_BITS-1:2];
      end
    end
  end

  // a macro access to a held word, other than the holder's own store phase
  logic [REQUESTERS-1:0] touched;
  logic [REQUESTERS-1:0] store_elsewhere;

  always_comb begin
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      logic [3:0] macro;
      logic hit;

      macro = word_q[requester][3:0];
      hit = u_dmem.bank_macro_enable_g[macro[3:1]][macro[0]] &&
          u_dmem.bank_row_g[macro[3:1]] == word_q[requester][WORD_BITS-1:4];
      touched[requester] = owned_q[requester] && hit && !store_grant[requester];
      store_elsewhere[requester] = store_grant[requester] &&
          !(owned_q[requester] && hit && u_dmem.bank_write_g[macro[3:1]]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
`ifdef FORMAL_OWNERSHIP
        assert (!touched[requester]);
        assert (!store_elsewhere[requester]);
`endif
`ifdef FORMAL_BOUND
        assert (!outstanding_q[requester] || elapsed_q[requester] + 1'b1 <= bound_q[requester]);
        assert (!respond[requester] || outstanding_q[requester]);
`endif
      end
    end
  end

endmodule
