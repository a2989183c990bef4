module fbd_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  // Only the row at tracked_address is stored, and every other read returns free data. The proofs
  // pick their word at this row, so the other rows cannot matter to them. The address register
  // has no reset and keeps its value, so the solver chooses it once.
  logic [$clog2(DEPTH)-1:0] tracked_address;
  logic [        WIDTH-1:0] free_data;
  logic [        WIDTH-1:0] tracked_q;

  always_ff @(posedge clk) begin
    tracked_address <= tracked_address;
  end

  always_ff @(posedge clk) begin
    if (write_enable && write_address == tracked_address) begin
      tracked_q <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    read_data <= (read_enable && read_address == tracked_address) ? tracked_q : free_data;
  end

endmodule
