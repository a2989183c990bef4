module fbd_gamma_tables
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int COPIES = GAMMA_COPIES
) (
    input  logic                                                 clk,
    input  logic                                                 system_rst_n,
    input  logic                                                 gamma_tables_read,
    input  logic                                                 gamma_tables_read_bank,
    input  logic [              COPIES-1:0][GAMMA_ADDR_BITS-1:0] gamma_tables_read_address,
    output logic [              COPIES-1:0][ GAMMA_ROW_BITS-1:0] tables_gamma_read_data,
    input  logic                                                 gamma_tables_capture_bank,
    output logic [        GAMMA_TABLES-1:0][      LANE_BITS-1:0] tables_gamma_zero,
    input  logic                                                 scalar_pixel_pop_frame_start_e,
    input  logic                                                 host_pixel_gamma_write,
    input  logic [GAMMA_HOST_ADDR_BITS-1:0]                      host_pixel_gamma_address,
    input  logic [                    31:0]                      host_pixel_gamma_wdata,
    input  logic [           LANE_BITS-1:0]                      host_pixel_gamma_zero_wdata,
    output logic                                                 pixel_host_gamma_ready,
    input  logic                                                 host_pixel_gamma_arm_write,
    input  logic                                                 host_pixel_gamma_arm,
    output logic                                                 pixel_host_gamma_armed,
    output logic                                                 pixel_host_gamma_bank,
    output logic                                                 pixel_host_gamma_swap
);

  localparam int Banks = 2;
  localparam int TableDepth = GAMMA_TABLES * GAMMA_SEGMENTS;

  logic                                     active_bank_q;
  logic                                     armed_q;
  logic                                     swap;
  logic                                     swap_q;
  logic                                     port_open_q;
  logic                                     shadow_bank;
  logic                                     shadow_read;
  logic                                     write_accept;
  logic                                     zero_write;
  logic                                     row_write;
  logic [  GAMMA_TABLES-1:0][LANE_BITS-1:0] zero_q        [Banks];
  logic [         Banks-1:0]                bank_read;
  logic [         Banks-1:0]                bank_write;
  logic [GAMMA_ROW_BITS-1:0]                bank_rdata    [Banks] [COPIES];

  // bank select and swap
  assign swap = scalar_pixel_pop_frame_start_e && armed_q;
  assign shadow_bank = !active_bank_q;

  always_ff @(posedge clk or negedge system_rst_n) begin
    if (!system_rst_n) begin
      active_bank_q <= 1'b0;
      armed_q <= 1'b0;
      swap_q <= 1'b0;
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
      swap_q <= swap;
      if (swap) begin
        active_bank_q <= !active_bank_q;
      end
      if (host_pixel_gamma_arm_write) begin
        armed_q <= host_pixel_gamma_arm;
      end else if (swap) begin
        armed_q <= 1'b0;
      end
    end
  end

  assign pixel_host_gamma_armed = armed_q;
  assign pixel_host_gamma_bank = active_bank_q;
  assign pixel_host_gamma_swap = swap_q;

  // shadow writes
  // A gamma issued before a swap still reads the old bank for up to two
  // cycles after it, and that bank is now the shadow, so writes wait for it.
  assign shadow_read = gamma_tables_read && (gamma_tables_read_bank == shadow_bank);
  assign pixel_host_gamma_ready = port_open_q && !shadow_read;
  assign write_accept = host_pixel_gamma_write && pixel_host_gamma_ready;
  assign zero_write = write_accept && host_pixel_gamma_address[9];
  assign row_write = write_accept && !host_pixel_gamma_address[9];

  always_ff @(posedge clk) begin
    if (zero_write) begin
      zero_q[shadow_bank][host_pixel_gamma_address[GAMMA_TABLE_BITS-1:0]] <=
          host_pixel_gamma_zero_wdata;
    end
  end

  // the zero value is taken with the first table read of a gamma
  assign tables_gamma_zero = zero_q[gamma_tables_read_bank];

  // table copies, one macro set per copy and bank
  //
  // The address and the write enable are steered by the read, which is known early, rather than by
  // the write, which waits for the shadow read check and would drive every address and write pin
  // of the bank. A bank is never read and written in one cycle, and neither is used while the bank
  // is idle, so only the chip enable waits for the write.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign bank_read[bank]  = gamma_tables_read && (gamma_tables_read_bank == 1'(bank));
    assign bank_write[bank] = row_write && (shadow_bank == 1'(bank));

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      logic [GAMMA_ADDR_BITS-1:0] address;

      assign address = bank_read[bank] ? gamma_tables_read_address[copy] :
          host_pixel_gamma_address[GAMMA_ADDR_BITS-1:0];

      fbd_ram_sp #(
          .DEPTH(TableDepth),
          .WIDTH(GAMMA_ROW_BITS)
      ) u_table (
          .clk  (clk),
          .ce   (bank_read[bank] || bank_write[bank]),
          .we   (!bank_read[bank]),
          .addr (address),
          .wdata(host_pixel_gamma_wdata),
          .rdata(bank_rdata[bank][copy])
      );
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_read_data
    assign tables_gamma_read_data[copy] = bank_rdata[gamma_tables_capture_bank][copy];
  end

endmodule
