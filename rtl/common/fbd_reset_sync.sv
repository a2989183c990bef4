module fbd_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic rst_n_data
);

  logic [STAGES:0] stage_q;

  // The output drives the reset pins of a whole domain and is not buffered
  // before placement. Logic that reads the reset as data takes this copy of
  // the last stage instead, which synthesis must not merge back.
  (* keep *) logic data_q;

  assign stage_q[0] = 1'b1;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage_q[STAGES:1] <= '0;
      data_q <= 1'b0;
    end else begin
      stage_q[STAGES:1] <= stage_q[STAGES-1:0];
      data_q <= stage_q[STAGES-1];
    end
  end

  assign rst_n_out  = stage_q[STAGES];
  assign rst_n_data = data_q;

endmodule
