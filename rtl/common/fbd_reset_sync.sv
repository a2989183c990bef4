module fbd_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic rst_n_data
);

  logic [STAGES:0] stage_q;

  assign stage_q[0] = 1'b1;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    fbd_reset_flop u_flop (
        .clk  (clk),
        .rst_n(rst_n_in),
        .d    (stage_q[stage-1]),
        .q    (stage_q[stage])
    );
  end

  // The output drives the reset pins of a whole domain and is not buffered
  // before placement. Logic that reads the reset as data takes this copy of
  // the last stage instead.
  fbd_reset_flop u_data_flop (
      .clk  (clk),
      .rst_n(rst_n_in),
      .d    (stage_q[STAGES-1]),
      .q    (rst_n_data)
  );

  assign rst_n_out = stage_q[STAGES];

endmodule
