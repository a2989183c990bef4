module fbd_scalar_checker
  import fbd_pkg::*;
  import fbd_scalar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input logic     scalar_core_stall,
    input logic     fetch_scalar_valid_e,
    input logic     scalar_fetch_stop,
    input logic     scalar_fetch_start,
    input logic     scalar_host_halted,
    input logic     scalar_host_error,
    input logic     scalar_host_halt_event,
    input logic     scalar_host_csr_write,
    input logic     scalar_vector_issue_e,
    input logic     scalar_pixel_issue_e,
    input logic     pixel_scalar_busy,
    input logic     scalar_pixel_pop_frame_start_e,
    input logic     scalar_stream_in_pop_e,
    input logic     stream_in_scalar_pop_ready,
    input logic     scalar_stream_out_push_e,
    input logic     stream_out_scalar_push_ready,
    input logic     scalar_window_adv_e,
    input logic     window_scalar_adv_ready,
    input logic     scalar_dmem_req_valid,
    input mem_req_t scalar_dmem_req,
    input logic     dmem_scalar_req_ready,

    input logic                       scalar_trace_issue,
    input logic                       scalar_trace_srf_write_a,
    input logic [SREG_INDEX_BITS-1:0] scalar_trace_srf_index_a,
    input logic                       scalar_trace_srf_write_b,
    input logic [SREG_INDEX_BITS-1:0] scalar_trace_srf_index_b,
    input logic                       scalar_trace_error,

    input logic                       pop_go_e,
    input logic                       load_write_l,
    input logic                       access_issue_e,
    input logic                       port_advance,
    input logic [PORT_COUNT_BITS-1:0] port_count
);

  // issue and stall
  assert property (@(posedge clk) disable iff (!rst_n) !(scalar_trace_issue && scalar_core_stall));
  assert property (@(posedge clk) disable iff (!rst_n) scalar_core_stall |-> fetch_scalar_valid_e);
  assert property (@(posedge clk) disable iff (!rst_n) scalar_host_halted |-> !scalar_trace_issue);
  assert property (@(posedge clk) disable iff (!rst_n)
      (scalar_vector_issue_e || scalar_pixel_issue_e || scalar_host_csr_write
      || scalar_trace_srf_write_a) |-> scalar_trace_issue);

  // pixel slot
  assert property (@(posedge clk) disable iff (!rst_n) scalar_pixel_issue_e |-> !pixel_scalar_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_pixel_pop_frame_start_e |-> scalar_stream_in_pop_e);

  // one write per port and cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_go_e && load_write_l));
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_trace_srf_write_a && scalar_trace_srf_write_b
      |-> scalar_trace_srf_index_a != scalar_trace_srf_index_b);

  // port counter
  assert property (@(posedge clk) disable iff (!rst_n) access_issue_e |-> port_count == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      port_count != '0 && port_advance |=> port_count == $past(
      port_count
  ) - PORT_COUNT_BITS'(1));
  assert property (@(posedge clk) disable iff (!rst_n)
      port_count != '0 && !port_advance |=> port_count == $past(
      port_count
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      port_count == '0 && !access_issue_e |=> port_count == '0);

  // request held until accepted or until its latency ends
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_dmem_req_valid && !dmem_scalar_req_ready
      && !(port_count == PORT_COUNT_BITS'(1) && port_advance)
      |=> scalar_dmem_req_valid && $stable(
      scalar_dmem_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) scalar_dmem_req_valid |-> port_count != '0);

  // errors stop fetch and end the run
  assert property (@(posedge clk) disable iff (!rst_n) scalar_trace_error |=> scalar_fetch_stop);
  assert property (@(posedge clk) disable iff (!rst_n) scalar_trace_error |=> !scalar_trace_issue);
  assert property (@(posedge clk) disable iff (!rst_n) scalar_host_error |=> !scalar_host_error);
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_host_halt_event |-> scalar_host_halted);
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_host_halt_event |=> !scalar_host_halt_event);
  assert property (@(posedge clk) disable iff (!rst_n) scalar_fetch_start |-> !scalar_fetch_stop);

  // stream and window handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_stream_in_pop_e |-> stream_in_scalar_pop_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_stream_out_push_e |-> stream_out_scalar_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_window_adv_e |-> window_scalar_adv_ready);

  // register file write groups, which hold without their enable and load with it
  for (genvar index = 0; index < SREG_COUNT; index++) begin : g_register
    assert property (@(posedge clk) disable iff (!rst_n)
        !fbd_scalar.u_regfile.g_register[index].register_write |=> $stable(
        fbd_scalar.u_regfile.g_register[index].register_q
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        fbd_scalar.u_regfile.g_register[index].register_write
        |=> fbd_scalar.u_regfile.g_register[index].register_q === $past(
        fbd_scalar.u_regfile.g_register[index].register_wdata
    ));
  end

  // register file clocks against the write enables, every gate open in test mode
  logic [SREG_COUNT-1:0] gate_clock;
  logic [SREG_COUNT-1:0] gate_load;

  for (genvar index = 0; index < SREG_COUNT; index++) begin : g_register_gate
    assign gate_clock[index] = fbd_scalar.u_regfile.g_register[index].register_clk;
    assign gate_load[index]  = fbd_scalar.u_regfile.g_register[index].register_write;
  end

  // The toggles are read through this vector, because the simulator took a wrong sampled value of a
  // generate-local flop in $changed and $stable.
  logic [SREG_COUNT-1:0] gate_pulse;

  for (genvar gate = 0; gate < SREG_COUNT; gate++) begin : g_gate
    logic pulse_q;

    // The toggle has no reset, so that it changes only on a gated pulse.
    always_ff @(posedge gate_clock[gate]) begin
      pulse_q <= pulse_q !== 1'b1;
    end

    assign gate_pulse[gate] = pulse_q;

    assert_gate_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) gate_load[gate] || test_mode |=> $changed(
        gate_pulse[gate]
    ));

    assert_gate_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !gate_load[gate] && !test_mode |=> $stable(
        gate_pulse[gate]
    ));
  end

endmodule

bind fbd_scalar fbd_scalar_checker u_scalar_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .test_mode                     (test_mode),
    .scalar_core_stall             (scalar_core_stall),
    .fetch_scalar_valid_e          (fetch_scalar_valid_e),
    .scalar_fetch_stop             (scalar_fetch_stop),
    .scalar_fetch_start            (scalar_fetch_start),
    .scalar_host_halted            (scalar_host_halted),
    .scalar_host_error             (scalar_host_error),
    .scalar_host_halt_event        (scalar_host_halt_event),
    .scalar_host_csr_write         (scalar_host_csr_write),
    .scalar_vector_issue_e         (scalar_vector_issue_e),
    .scalar_pixel_issue_e          (scalar_pixel_issue_e),
    .pixel_scalar_busy             (pixel_scalar_busy),
    .scalar_pixel_pop_frame_start_e(scalar_pixel_pop_frame_start_e),
    .scalar_stream_in_pop_e        (scalar_stream_in_pop_e),
    .stream_in_scalar_pop_ready    (stream_in_scalar_pop_ready),
    .scalar_stream_out_push_e      (scalar_stream_out_push_e),
    .stream_out_scalar_push_ready  (stream_out_scalar_push_ready),
    .scalar_window_adv_e           (scalar_window_adv_e),
    .window_scalar_adv_ready       (window_scalar_adv_ready),
    .scalar_dmem_req_valid         (scalar_dmem_req_valid),
    .scalar_dmem_req               (scalar_dmem_req),
    .dmem_scalar_req_ready         (dmem_scalar_req_ready),
    .scalar_trace_issue            (scalar_trace_issue),
    .scalar_trace_srf_write_a      (scalar_trace_srf_write_a),
    .scalar_trace_srf_index_a      (scalar_trace_srf_index_a),
    .scalar_trace_srf_write_b      (scalar_trace_srf_write_b),
    .scalar_trace_srf_index_b      (scalar_trace_srf_index_b),
    .scalar_trace_error            (scalar_trace_error),
    .pop_go_e                      (pop_go_e),
    .load_write_l                  (load_write_l),
    .access_issue_e                (access_issue_e),
    .port_advance                  (port_advance),
    .port_count                    (port_count)
);
