module fbd_top_checker (
    input logic clk,
    input logic system_rst_n,
    input logic core_rst_n,
    input logic core_dmem_idle
);

  // The core reset request ORs core_rst_n with the registered idle flag. If one rose while
  // the other fell at the same edge, the request could pulse low and reset the core again.
  assert_idle_held_at_core_release :
  assert property (@(posedge clk) disable iff (!system_rst_n) $rose(
      core_rst_n
  ) |-> !$fell(
      core_dmem_idle
  ));

  cover_core_release :
  cover property (@(posedge clk) disable iff (!system_rst_n) $rose(core_rst_n));

endmodule

bind fbd_top fbd_top_checker u_top_checker (
    .clk           (clk),
    .system_rst_n  (system_rst_n),
    .core_rst_n    (core_rst_n),
    .core_dmem_idle(core_dmem_idle_q)
);
