module fbd_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

  logic unused_inputs;

  assign unused_inputs = ^{enable, test_enable};

  // The proofs run on one clock. Every gated flop keeps its own enable, so an open gate leaves the
  // behaviour unchanged.
  assign gated_clk = clk;

endmodule
