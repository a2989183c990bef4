module fbd_reset_flop (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

`ifndef SYNTHESIS

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= 1'b0;
    end else begin
      q <= d;
    end
  end

`else

  // The asynchronous flip-flop of the asap7 kit stores the complement of its D
  // input. An inferred register in its place stores the complement of the RTL
  // value, and the equivalence checker then finds no partner for a register
  // that drives reset pins. The cell is placed by hand so that the reference
  // holds the same cell as the netlist.
  logic q_n;

  DFFASRHQNx1_ASAP7_75t_R u_flop (
      .CLK   (clk),
      .D     (d),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .QN    (q_n)
  );

  assign q = !q_n;

`endif

endmodule
