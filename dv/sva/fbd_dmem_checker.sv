module fbd_dmem_checker
  import fbd_pkg::*;
  import fbd_dmem_pkg::*;
#(
    localparam int unsigned PORT_GATES = 9,
    localparam int unsigned REQUEST_BITS = $bits(
        mem_op_e
    ) + $bits(
        mem_size_e
    ) + 2 * WORD_ADDR_BITS + 1 + DMEM_MACROS + DMEM_BANKS
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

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
    input logic     dmem_host_rsp_valid,
    input logic     host_dmem_core_reset,
    input logic     host_dmem_dma_reset,
    input logic     dmem_host_core_idle,

    input logic [2:0] arbiter_port_grant_g,
    input logic [2:0] arbiter_port_store_grant_g,
    input logic [2:0] port_respond_p,
    input logic [DMEM_BANKS-1:0][1:0] bank_macro_enable_g,
    input logic [DMEM_BANKS-1:0] bank_write_g,
    input logic [DMEM_BANKS-1:0][10:0] bank_row_g,

    input logic [PORT_GATES-1:0]                       port_gate_enable,
    input logic [PORT_GATES-1:0]                       port_gate_clk,
    input logic [REQUESTERS-1:0][    REQUEST_BITS-1:0] port_request,
    input logic [REQUESTERS-1:0][DMEM_VECTOR_BITS-1:0] port_data,
    input logic [REQUESTERS-1:0][      MACRO_BITS-1:0] port_old
);

  localparam int unsigned SCALAR = 0;
  localparam int unsigned DMA = 1;
  localparam int unsigned WORD_BITS = DMEM_ADDR_BITS - 2;
  localparam int unsigned COUNT_BITS = 5;

  // latency bounds, transfer and response cycles included
  localparam int unsigned BOUND_READ = 7;
  localparam int unsigned BOUND_WRITE = 6;
  localparam int unsigned BOUND_SYNC_READ = 15;
  localparam int unsigned BOUND_SYNC_WRITE = 14;
  localparam int unsigned BOUND_ATOMIC = 18;
  localparam int unsigned BOUND_BEAT_SYNC_READ = 19;
  localparam int unsigned BOUND_BEAT_SYNC_WRITE = 18;

  logic     [REQUESTERS-1:0] req_valid;
  logic     [REQUESTERS-1:0] req_ready;
  logic     [REQUESTERS-1:0] rsp_valid;
  logic     [REQUESTERS-1:0] requester_reset;
  mem_req_t [REQUESTERS-1:0] req;
  logic     [REQUESTERS-1:0] transfer;

  assign req_valid = {host_dmem_req_valid, dma_dmem_req_valid, scalar_dmem_req_valid};
  assign req_ready = {dmem_host_req_ready, dmem_dma_req_ready, dmem_scalar_req_ready};
  assign rsp_valid = {dmem_host_rsp_valid, dmem_dma_rsp_valid, dmem_scalar_rsp_valid};
  assign requester_reset = {1'b0, host_dmem_dma_reset, host_dmem_core_reset};
  assign req = {host_dmem_req, dma_dmem_req, scalar_dmem_req};
  assign transfer = req_valid & req_ready;

  function automatic logic [COUNT_BITS-1:0] bound_of(int unsigned requester, mem_op_e op,
                                                     logic [DMEM_ADDR_BITS-1:0] addr);
    logic in_window;

    in_window = addr >= DMEM_ADDR_BITS'(SYNC_BASE);
    if (op == MEM_TAS || op == MEM_FAA) return COUNT_BITS'(BOUND_ATOMIC);
    if (in_window && requester == DMA) begin
      return COUNT_BITS'(op == MEM_READ ? BOUND_BEAT_SYNC_READ : BOUND_BEAT_SYNC_WRITE);
    end
    if (in_window) return COUNT_BITS'(op == MEM_READ ? BOUND_SYNC_READ : BOUND_SYNC_WRITE);
    return COUNT_BITS'(op == MEM_READ ? BOUND_READ : BOUND_WRITE);
  endfunction

  // one request per requester, tracked from its transfer to its response cycle
  logic [REQUESTERS-1:0]                 outstanding_q;
  logic [REQUESTERS-1:0][COUNT_BITS-1:0] elapsed_q;
  logic [REQUESTERS-1:0][COUNT_BITS-1:0] bound_q;
  logic [REQUESTERS-1:0]                 atomic_q;
  logic [REQUESTERS-1:0][ WORD_BITS-1:0] word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      elapsed_q     <= '0;
    end else begin
      for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
        if (transfer[requester]) begin
          outstanding_q[requester] <= 1'b1;
          elapsed_q[requester]     <= COUNT_BITS'(1);
        end else if (port_respond_p[requester]) begin
          outstanding_q[requester] <= 1'b0;
        end else if (outstanding_q[requester] && elapsed_q[requester] != '1) begin
          elapsed_q[requester] <= elapsed_q[requester] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      if (transfer[requester]) begin
        bound_q[requester]  <= bound_of(requester, req[requester].op, req[requester].addr);
        atomic_q[requester] <= req[requester].op == MEM_TAS || req[requester].op == MEM_FAA;
        word_q[requester]   <= req[requester].addr[DMEM_ADDR_BITS-1:2];
      end
    end
  end

  // ownership of a word between the two phases of an atomic
  logic [REQUESTERS-1:0] owned_q;
  logic [REQUESTERS-1:0] owned_touched;
  logic [REQUESTERS-1:0] store_off_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
        if (arbiter_port_store_grant_g[requester]) begin
          owned_q[requester] <= 1'b0;
        end else if (arbiter_port_grant_g[requester] && atomic_q[requester]) begin
          owned_q[requester] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      logic [3:0] macro;
      logic hit;

      macro = word_q[requester][3:0];
      hit = bank_macro_enable_g[macro[3:1]][macro[0]] &&
          bank_row_g[macro[3:1]] == word_q[requester][WORD_BITS-1:4];
      owned_touched[requester] = owned_q[requester] && hit &&
          !arbiter_port_store_grant_g[requester];
      store_off_word[requester] = arbiter_port_store_grant_g[requester] &&
          !(owned_q[requester] && hit && bank_write_g[macro[3:1]]);
    end
  end

  for (genvar requester = 0; requester < REQUESTERS; requester++) begin : g_requester
    assert_ready_falls :
    assert property (@(posedge clk) disable iff (!rst_n) transfer[requester] |=> !req_ready[requester]);

    assert_ready_while_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_ready[requester] == (!outstanding_q[requester] && !requester_reset[requester]));

    assert_response_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_respond_p[requester] |-> outstanding_q[requester]);

    assert_response_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[requester] == (port_respond_p[requester] && !requester_reset[requester]));

    assert_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding_q[requester] |-> elapsed_q[requester] + 1'b1 <= bound_q[requester]);

    assert_no_access_between_phases :
    assert property (@(posedge clk) disable iff (!rst_n) !owned_touched[requester]);

    assert_store_on_own_word :
    assert property (@(posedge clk) disable iff (!rst_n) !store_off_word[requester]);

    // The arbiter takes a table entry's word from the request register, so it must not be replaced.
    assert_table_word_held :
    assert property (@(posedge clk) disable iff (!rst_n) owned_q[requester] |-> !transfer[requester]);

    assert_controls_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {req_valid[requester], req_ready[requester], rsp_valid[requester]}
    ));
  end

  // The toggles are read through this vector, because the simulator took a wrong sampled value of a
  // generate-local flop in $changed and $stable.
  logic [PORT_GATES-1:0] pulse;

  // port register clock gates: request, data and old word of each port
  for (genvar gate = 0; gate < PORT_GATES; gate++) begin : g_gate
    logic pulse_q;

    // The toggle has no reset, so that it changes only on a gated pulse. Its first pulse turns an
    // unknown start value into a one.
    always_ff @(posedge port_gate_clk[gate]) begin
      pulse_q <= pulse_q !== 1'b1;
    end

    assign pulse[gate] = pulse_q;

    assert_gate_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_gate_enable[gate] || test_mode |=> $changed(
        pulse[gate]
    ));

    assert_gate_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !port_gate_enable[gate] && !test_mode |=> $stable(
        pulse[gate]
    ));
  end

  for (genvar requester = 0; requester < REQUESTERS; requester++) begin : g_port_registers
    assert_request_held :
    assert property (@(posedge clk) disable iff (!rst_n) !port_gate_enable[3*requester] |=> $stable(
        port_request[requester]
    ));

    assert_data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !port_gate_enable[3*requester+1] |=> $stable(
        port_data[requester]
    ));

    assert_old_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !port_gate_enable[3*requester+2] |=> $stable(
        port_old[requester]
    ));
  end

  assert_core_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dmem_host_core_idle == !outstanding_q[SCALAR]);

  assert_dma_no_store :
  assert property (@(posedge clk) disable iff (!rst_n) !arbiter_port_store_grant_g[DMA]);

  assert_dma_owns_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) !owned_q[DMA]);

endmodule

bind fbd_dmem fbd_dmem_checker u_fbd_dmem_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_mode(test_mode),
    .scalar_dmem_req_valid(scalar_dmem_req_valid),
    .scalar_dmem_req(scalar_dmem_req),
    .dmem_scalar_req_ready(dmem_scalar_req_ready),
    .dmem_scalar_rsp_valid(dmem_scalar_rsp_valid),
    .dma_dmem_req_valid(dma_dmem_req_valid),
    .dma_dmem_req(dma_dmem_req),
    .dmem_dma_req_ready(dmem_dma_req_ready),
    .dmem_dma_rsp_valid(dmem_dma_rsp_valid),
    .host_dmem_req_valid(host_dmem_req_valid),
    .host_dmem_req(host_dmem_req),
    .dmem_host_req_ready(dmem_host_req_ready),
    .dmem_host_rsp_valid(dmem_host_rsp_valid),
    .host_dmem_core_reset(host_dmem_core_reset),
    .host_dmem_dma_reset(host_dmem_dma_reset),
    .dmem_host_core_idle(dmem_host_core_idle),
    .arbiter_port_grant_g(arbiter_port_grant_g),
    .arbiter_port_store_grant_g(arbiter_port_store_grant_g),
    .port_respond_p({u_host_port.respond_p, u_dma_port.respond_p, u_scalar_port.respond_p}),
    .bank_macro_enable_g(bank_macro_enable_g),
    .bank_write_g(bank_write_g),
    .bank_row_g(bank_row_g),
    .port_gate_enable({
      u_host_port.modify,
      u_host_port.transfer || u_host_port.modify,
      u_host_port.transfer,
      u_dma_port.modify,
      u_dma_port.transfer || u_dma_port.modify,
      u_dma_port.transfer,
      u_scalar_port.modify,
      u_scalar_port.transfer || u_scalar_port.modify,
      u_scalar_port.transfer
    }),
    .port_gate_clk({
      u_host_port.old_clk,
      u_host_port.data_clk,
      u_host_port.request_clk,
      u_dma_port.old_clk,
      u_dma_port.data_clk,
      u_dma_port.request_clk,
      u_scalar_port.old_clk,
      u_scalar_port.data_clk,
      u_scalar_port.request_clk
    }),
    .port_request({
      u_host_port.op_q,
      u_host_port.size_q,
      u_host_port.word_q,
      u_host_port.atomic_q,
      u_host_port.macros_q,
      u_host_port.banks_q,
      u_host_port.care_q,
      u_dma_port.op_q,
      u_dma_port.size_q,
      u_dma_port.word_q,
      u_dma_port.atomic_q,
      u_dma_port.macros_q,
      u_dma_port.banks_q,
      u_dma_port.care_q,
      u_scalar_port.op_q,
      u_scalar_port.size_q,
      u_scalar_port.word_q,
      u_scalar_port.atomic_q,
      u_scalar_port.macros_q,
      u_scalar_port.banks_q,
      u_scalar_port.care_q
    }),
    .port_data({
      DMEM_VECTOR_BITS'(u_host_port.data_q),
      DMEM_VECTOR_BITS'(u_dma_port.data_q),
      DMEM_VECTOR_BITS'(u_scalar_port.data_q)
    }),
    .port_old({u_host_port.old_q, u_dma_port.old_q, u_scalar_port.old_q})
);
