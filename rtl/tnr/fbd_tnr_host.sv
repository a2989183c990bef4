module fbd_tnr_host
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y  = RANGE_Y_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    // host slave
    input  logic [  AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic [                 2:0] s_axil_awprot,
    input  logic                        s_axil_awvalid,
    output logic                        s_axil_awready,
    input  logic [  AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_BITS/8-1:0] s_axil_wstrb,
    input  logic                        s_axil_wvalid,
    output logic                        s_axil_wready,
    output logic [                 1:0] s_axil_bresp,
    output logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    input  logic [  AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic [                 2:0] s_axil_arprot,
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic [  AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [                 1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,
    output logic                        irq,

    // soft reset of every other unit
    output logic host_units_clear,

    // input framing
    output logic                 host_input_enable,
    output logic [SIZE_BITS-1:0] host_input_width,
    output logic [SIZE_BITS-1:0] host_input_height,
    input  logic                 input_host_frame_start,

    // the set of the newest frame
    output frame_set_t                            host_frame_set,
    output logic          [FRAME_NUMBER_BITS-1:0] host_frame_number,
    output logic                                  host_frame_set_ready,
    output weight_table_t                         host_luma_weights,
    output weight_table_t                         host_chroma_weights,
    output weight_table_t                         host_sad_factors,

    // status events
    input logic                     input_host_line_error,
    input logic                     input_host_frame_error,
    input logic                     fetch_host_read_error,
    input logic [AXI_ADDR_BITS-1:0] fetch_host_read_error_address,
    input logic                     output_host_write_error,
    input logic [AXI_ADDR_BITS-1:0] output_host_write_error_address,
    input logic                     output_host_late_line,
    input logic                     output_host_frame_done,
    input logic                     fetch_host_drain_busy,
    input logic                     output_host_drain_busy,
    input logic                     input_host_busy,
    input logic                     fetch_host_busy,
    input logic                     motion_host_busy,
    input logic                     blend_host_busy,
    input logic                     output_host_busy
);

  logic                                 slave_regs_valid;
  logic                                 slave_regs_write;
  logic          [  AXIL_ADDR_BITS-1:0] slave_regs_address;
  logic          [  AXIL_DATA_BITS-1:0] slave_regs_wdata;
  logic          [AXIL_DATA_BITS/8-1:0] slave_regs_strobe;
  logic                                 regs_slave_error;
  logic          [  AXIL_DATA_BITS-1:0] regs_slave_rdata;

  logic                                 regs_frame_clear;
  logic                                 regs_frame_enable_rise;
  logic                                 regs_input_enable;
  logic          [       SIZE_BITS-1:0] regs_frame_width;
  logic          [       SIZE_BITS-1:0] regs_frame_height;
  logic          [      DELAY_BITS-1:0] regs_frame_output_delay;
  logic          [  4*PENALTY_BITS-1:0] regs_frame_penalty;
  logic          [SHIFT_FIELD_BITS-1:0] regs_frame_sad_shift;
  logic          [SHIFT_FIELD_BITS-1:0] regs_frame_activity_shift;
  logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_base0;
  logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_base1;
  logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_pitch;
  logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_base0;
  logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_base1;
  logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_pitch;
  weight_table_t                        regs_frame_luma_weights;
  weight_table_t                        regs_frame_chroma_weights;
  weight_table_t                        regs_frame_sad_factors;
  logic                                 frame_regs_config_error;
  logic                                 frame_regs_reference_valid;

  logic                                 unused_prot;

  // protocol
  fbd_axil_slave u_slave (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .slave_host_access_valid  (slave_regs_valid),
      .slave_host_access_write  (slave_regs_write),
      .slave_host_access_address(slave_regs_address),
      .slave_host_access_wdata  (slave_regs_wdata),
      .slave_host_access_strobe (slave_regs_strobe),
      .host_slave_access_done   (slave_regs_valid),
      .host_slave_access_error  (regs_slave_error),
      .host_slave_access_rdata  (regs_slave_rdata)
  );

  // registers, status and soft reset
  fbd_tnr_host_regs #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_regs (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .test_mode                      (test_mode),
      .slave_regs_valid               (slave_regs_valid),
      .slave_regs_write               (slave_regs_write),
      .slave_regs_address             (slave_regs_address),
      .slave_regs_wdata               (slave_regs_wdata),
      .slave_regs_strobe              (slave_regs_strobe),
      .regs_slave_error               (regs_slave_error),
      .regs_slave_rdata               (regs_slave_rdata),
      .irq                            (irq),
      .regs_frame_clear               (regs_frame_clear),
      .regs_frame_enable_rise         (regs_frame_enable_rise),
      .regs_input_enable              (regs_input_enable),
      .regs_frame_width               (regs_frame_width),
      .regs_frame_height              (regs_frame_height),
      .regs_frame_output_delay        (regs_frame_output_delay),
      .regs_frame_penalty             (regs_frame_penalty),
      .regs_frame_sad_shift           (regs_frame_sad_shift),
      .regs_frame_activity_shift      (regs_frame_activity_shift),
      .regs_frame_ref_base0           (regs_frame_ref_base0),
      .regs_frame_ref_base1           (regs_frame_ref_base1),
      .regs_frame_ref_pitch           (regs_frame_ref_pitch),
      .regs_frame_mv_base0            (regs_frame_mv_base0),
      .regs_frame_mv_base1            (regs_frame_mv_base1),
      .regs_frame_mv_pitch            (regs_frame_mv_pitch),
      .regs_frame_luma_weights        (regs_frame_luma_weights),
      .regs_frame_chroma_weights      (regs_frame_chroma_weights),
      .regs_frame_sad_factors         (regs_frame_sad_factors),
      .frame_regs_config_error        (frame_regs_config_error),
      .frame_regs_reference_valid     (frame_regs_reference_valid),
      .input_host_line_error          (input_host_line_error),
      .input_host_frame_error         (input_host_frame_error),
      .fetch_host_read_error          (fetch_host_read_error),
      .fetch_host_read_error_address  (fetch_host_read_error_address),
      .output_host_write_error        (output_host_write_error),
      .output_host_write_error_address(output_host_write_error_address),
      .output_host_late_line          (output_host_late_line),
      .output_host_frame_done         (output_host_frame_done),
      .fetch_host_drain_busy          (fetch_host_drain_busy),
      .output_host_drain_busy         (output_host_drain_busy),
      .input_host_busy                (input_host_busy),
      .fetch_host_busy                (fetch_host_busy),
      .motion_host_busy               (motion_host_busy),
      .blend_host_busy                (blend_host_busy),
      .output_host_busy               (output_host_busy)
  );

  // frame sets
  fbd_tnr_host_frame u_frame (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .test_mode                 (test_mode),
      .regs_frame_clear          (regs_frame_clear),
      .regs_frame_enable_rise    (regs_frame_enable_rise),
      .input_host_frame_start    (input_host_frame_start),
      .regs_frame_width          (regs_frame_width),
      .regs_frame_height         (regs_frame_height),
      .regs_frame_output_delay   (regs_frame_output_delay),
      .regs_frame_penalty        (regs_frame_penalty),
      .regs_frame_sad_shift      (regs_frame_sad_shift),
      .regs_frame_activity_shift (regs_frame_activity_shift),
      .regs_frame_ref_base0      (regs_frame_ref_base0),
      .regs_frame_ref_base1      (regs_frame_ref_base1),
      .regs_frame_ref_pitch      (regs_frame_ref_pitch),
      .regs_frame_mv_base0       (regs_frame_mv_base0),
      .regs_frame_mv_base1       (regs_frame_mv_base1),
      .regs_frame_mv_pitch       (regs_frame_mv_pitch),
      .regs_frame_luma_weights   (regs_frame_luma_weights),
      .regs_frame_chroma_weights (regs_frame_chroma_weights),
      .regs_frame_sad_factors    (regs_frame_sad_factors),
      .frame_regs_config_error   (frame_regs_config_error),
      .frame_regs_reference_valid(frame_regs_reference_valid),
      .host_frame_set            (host_frame_set),
      .host_frame_number         (host_frame_number),
      .host_frame_set_ready      (host_frame_set_ready),
      .host_luma_weights         (host_luma_weights),
      .host_chroma_weights       (host_chroma_weights),
      .host_sad_factors          (host_sad_factors)
  );

  assign host_units_clear = regs_frame_clear;
  assign host_input_enable = regs_input_enable;
  assign host_input_width = regs_frame_width;
  assign host_input_height = regs_frame_height;

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
