module fbd_sequencer
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               host_scalar_run,
    input logic               host_scalar_halt,
    input logic [PC_BITS-1:0] host_scalar_start_pc,

    input logic                 issue_e,
    input logic   [PC_BITS-1:0] pc_e,
    input logic                 halt_issue_e,
    input logic                 error_raise,
    input cause_e               error_cause,
    input logic   [PC_BITS-1:0] error_pc,
    input logic                 port_idle,

    output logic running,
    output logic error_first,

    output logic               scalar_fetch_start,
    output logic [PC_BITS-1:0] scalar_fetch_start_pc,
    output logic               scalar_fetch_stop,

    output logic                 scalar_host_running,
    output logic                 scalar_host_halted,
    output logic                 scalar_host_halt_event,
    output logic   [PC_BITS-1:0] scalar_host_pc,
    output logic                 scalar_host_error,
    output cause_e               scalar_host_cause,
    output logic   [PC_BITS-1:0] scalar_host_error_pc
);

  typedef enum logic [1:0] {
    SEQ_HALTED,
    SEQ_RUNNING,
    SEQ_DRAINING
  } sequencer_state_e;

  // after the last issue the dot product is the longest slot pipeline
  localparam int unsigned DRAIN_BITS = $clog2(L_DOT);
  localparam logic [DRAIN_BITS-1:0] DRAIN_START = DRAIN_BITS'(L_DOT - 2);

  sequencer_state_e state_q;
  logic [DRAIN_BITS-1:0] drain_q;
  logic start;
  logic halt_begin;
  logic drained;

  assign start = state_q == SEQ_HALTED && host_scalar_run && !host_scalar_halt;
  assign halt_begin = state_q == SEQ_RUNNING
      && (host_scalar_halt || (issue_e && halt_issue_e) || error_raise);
  assign drained = state_q == SEQ_DRAINING && drain_q == '0 && port_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_HALTED;
    end else if (start) begin
      state_q <= SEQ_RUNNING;
    end else if (halt_begin) begin
      state_q <= SEQ_DRAINING;
    end else if (drained) begin
      state_q <= SEQ_HALTED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (halt_begin) begin
      drain_q <= DRAIN_START;
    end else if (state_q == SEQ_DRAINING && drain_q != '0) begin
      drain_q <= drain_q - DRAIN_BITS'(1);
    end
  end

  assign running = state_q == SEQ_RUNNING;

  // fetch control
  logic stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= halt_begin || error_raise;
    end
  end

  assign scalar_fetch_start = start;
  assign scalar_fetch_start_pc = host_scalar_start_pc;
  assign scalar_fetch_stop = stop_q;

  // status
  logic halted_q;
  logic halt_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b1;
      halt_event_q <= 1'b0;
    end else begin
      halted_q <= (halted_q && !start) || drained;
      halt_event_q <= drained;
    end
  end

  assign scalar_host_halted = halted_q;
  assign scalar_host_running = !halted_q;
  assign scalar_host_halt_event = halt_event_q;

  logic [PC_BITS-1:0] pc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_q <= '0;
    end else if (issue_e) begin
      pc_q <= pc_e;
    end
  end

  assign scalar_host_pc = pc_q;

  // first error of a run
  logic recorded_q;
  logic error_q;
  cause_e cause_q;
  logic [PC_BITS-1:0] error_pc_q;

  assign error_first = error_raise && !recorded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded_q <= 1'b0;
      error_q <= 1'b0;
      cause_q <= CAUSE_NONE;
      error_pc_q <= '0;
    end else begin
      error_q <= error_first;
      if (start) begin
        recorded_q <= 1'b0;
      end else if (error_first) begin
        recorded_q <= 1'b1;
      end
      if (error_first) begin
        cause_q <= error_cause;
        error_pc_q <= error_pc;
      end
    end
  end

  assign scalar_host_error = error_q;
  assign scalar_host_cause = cause_q;
  assign scalar_host_error_pc = error_pc_q;

endmodule
