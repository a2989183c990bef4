module fbd_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  logic unused_inputs;

  assign unused_inputs = ^{clk, ce, we, addr, wdata};
  // read data is left free, because the proofs cover control and addresses only
  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
