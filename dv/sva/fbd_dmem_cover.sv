module fbd_dmem_cover
  import fbd_pkg::*;
  import fbd_dmem_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input dmem_port_status_t [REQUESTERS-1:0] status,
    input logic              [REQUESTERS-1:0] grant,
    input logic              [REQUESTERS-1:0] store_grant,
    input mem_op_e                            scalar_op,
    input mem_size_e                          scalar_size,
    input mem_op_e                            host_op
);

  typedef enum logic [1:0] {
    PHASE_NONE,
    PHASE_LOAD,
    PHASE_STORE
  } atomic_phase_e;

  typedef enum logic [1:0] {
    WINNER_NONE,
    WINNER_VECTOR_STORE,
    WINNER_ATOMIC
  } winner_e;

  logic          vector_store;
  logic          same_bank;
  atomic_phase_e host_phase;
  mem_op_e       host_atomic_op;
  winner_e       winner;

  assign vector_store = status[REQ_SCALAR].waiting && scalar_op == MEM_WRITE && scalar_size == MEM_VECTOR;
  assign same_bank = (status[REQ_SCALAR].banks & status[REQ_HOST].banks) != '0;

  always_comb begin
    if (status[REQ_HOST].atomic && status[REQ_HOST].waiting) begin
      host_phase = PHASE_LOAD;
    end else if (status[REQ_HOST].atomic && status[REQ_HOST].store_ready) begin
      host_phase = PHASE_STORE;
    end else begin
      host_phase = PHASE_NONE;
    end
  end

  assign host_atomic_op = host_phase == PHASE_NONE ? MEM_READ : host_op;

  always_comb begin
    if (grant[REQ_SCALAR]) begin
      winner = WINNER_VECTOR_STORE;
    end else if (grant[REQ_HOST] || store_grant[REQ_HOST]) begin
      winner = WINNER_ATOMIC;
    end else begin
      winner = WINNER_NONE;
    end
  end

  // a host atomic and a vector store of the load-store slot on one bank in the same cycle
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup atomic_vector_store_cg @(posedge clk iff (rst_n && vector_store && same_bank &&
      host_phase != PHASE_NONE));
    phase_cp: coverpoint host_phase {bins load = {PHASE_LOAD}; bins store = {PHASE_STORE};}
    operation_cp: coverpoint host_atomic_op {
      bins test_and_set = {MEM_TAS}; bins fetch_and_add = {MEM_FAA};
    }
    winner_cp: coverpoint winner {
      bins vector_store = {WINNER_VECTOR_STORE}; bins atomic = {WINNER_ATOMIC};
    }
    phase_by_operation: cross phase_cp, operation_cp;
    phase_by_winner: cross phase_cp, winner_cp;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */

  atomic_vector_store_cg atomic_vector_store = new();

endmodule

bind fbd_dmem fbd_dmem_cover u_dmem_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .status     (port_arbiter_status),
    .grant      (arbiter_port_grant_g),
    .store_grant(arbiter_port_store_grant_g),
    .scalar_op  (u_scalar_port.op_q),
    .scalar_size(u_scalar_port.size_q),
    .host_op    (u_host_port.op_q)
);
