module fbd_tnr_top
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y  = RANGE_Y_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    // input stream
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [AXIS_BITS-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,
    input  logic                 s_axis_tuser,

    // output stream
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [AXIS_BITS-1:0] m_axis_tdata,
    output logic                 m_axis_tlast,
    output logic                 m_axis_tuser,

    // system memory master
    output logic [    AXI_ID_BITS-1:0] m_axi_awid,
    output logic [  AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [  AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_DATA_BITS/8-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic [    AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic [    AXI_ID_BITS-1:0] m_axi_arid,
    output logic [  AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [                7:0] m_axi_arlen,
    output logic [                2:0] m_axi_arsize,
    output logic [                1:0] m_axi_arburst,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic [    AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [  AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [                1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,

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

    output logic irq
);

  // parameter checks
  if (MAX_LINE % 64 != 0 || MAX_LINE < 2048 || MAX_LINE > 8192) begin : g_max_line_check
    $error("fbd_tnr_top: MAX_LINE %0d is not a multiple of 64 from 2048 to 8192", MAX_LINE);
  end

  if (RANGE_Y != 4 && RANGE_Y != 8) begin : g_range_y_check
    $error("fbd_tnr_top: RANGE_Y %0d is neither 4 nor 8", RANGE_Y);
  end

  logic system_rst_n;

  // host to units
  logic host_units_clear;
  logic host_input_enable;
  logic [SIZE_BITS-1:0] host_input_width;
  logic [SIZE_BITS-1:0] host_input_height;
  frame_set_t host_frame_set;
  logic [FRAME_NUMBER_BITS-1:0] host_frame_number;
  logic host_frame_set_ready;
  weight_table_t host_luma_weights;
  weight_table_t host_chroma_weights;
  weight_table_t host_sad_factors;

  // units to host
  logic input_host_frame_start;
  logic input_host_line_error;
  logic input_host_frame_error;
  logic input_host_busy;
  logic fetch_host_read_error;
  logic [AXI_ADDR_BITS-1:0] fetch_host_read_error_address;
  logic fetch_host_drain_busy;
  logic fetch_host_busy;
  logic motion_host_busy;
  logic blend_host_busy;
  logic output_host_frame_done;
  logic output_host_late_line;
  logic output_host_write_error;
  logic [AXI_ADDR_BITS-1:0] output_host_write_error_address;
  logic output_host_drain_busy;
  logic output_host_busy;

  // input and motion
  logic input_output_line_start;
  logic output_input_arrival_space;
  logic input_motion_row_valid;
  logic input_motion_row_buffer;
  row_info_t input_motion_row_info;
  logic motion_input_row_release;
  logic motion_input_read_enable;
  logic motion_input_read_buffer;
  logic [1:0] motion_input_read_line;
  logic [BEAT_BITS-1:0] motion_input_read_beat;
  logic [BEAT_PIXEL_BITS-1:0] input_motion_read_data;

  // fetch, cache and motion
  logic fetch_cache_write_valid;
  cache_write_t fetch_cache_write;
  logic [COUNT_BITS-1:0] fetch_motion_fill_count;
  logic [SLOTS_MAX-1:0] fetch_motion_slot_error;
  logic [COUNT_BITS-1:0] motion_fetch_release_count;
  logic fetch_motion_vector_write_valid;
  logic [1:0] fetch_motion_vector_write_slot;
  logic [VECTOR_BEAT_BITS-1:0] fetch_motion_vector_write_beat;
  logic [AXIS_BITS-1:0] fetch_motion_vector_write_data;
  logic [COUNT_BITS-1:0] fetch_motion_vector_fill_count;
  logic [VECTOR_ROW_SLOTS-1:0] fetch_motion_vector_slot_error;
  logic [COUNT_BITS-1:0] motion_fetch_vector_release_count;
  logic motion_cache_read_valid;
  cache_read_t motion_cache_read;
  logic [SIZE_BITS-1:0] motion_cache_width;
  logic [SIZE_BITS-1:0] motion_cache_height;
  logic cache_read_valid;
  logic [TILE_BITS-1:0] cache_read_luma;
  logic [TILE_BITS-1:0] cache_read_chroma;

  // motion, blend and output
  logic [1:0] output_motion_buffer_free;
  logic motion_blend_valid;
  blend_block_t motion_blend_block;
  logic motion_output_vector_valid;
  vector_out_t motion_output_vector;
  logic blend_output_write_valid;
  logic blend_output_write_buffer;
  logic [1:0] blend_output_write_line;
  logic [BEAT_BITS-1:0] blend_output_write_beat;
  logic [BEAT_PIXEL_BITS-1:0] blend_output_write_data;
  logic blend_output_row_done;
  logic blend_output_row_buffer;
  row_info_t blend_output_row_info;

  // write-back progress
  logic [COUNT_BITS-1:0] output_fetch_line_count;
  logic [1:0] output_fetch_line_error_valid;
  logic [1:0][ROW_BITS-1:0] output_fetch_line_error_row;
  logic [COUNT_BITS-1:0] output_fetch_vector_count;
  logic [1:0] output_fetch_vector_error_valid;
  logic [1:0][ROW_BITS-1:0] output_fetch_vector_error_row;

  // reset
  // Nothing in the block reads the reset as data, so the data copy is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic system_rst_n_data;
  /* verilator lint_on UNUSEDSIGNAL */

  fbd_reset_sync u_system_reset_sync (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_out (system_rst_n),
      .rst_n_data(system_rst_n_data)
  );

  // host
  fbd_tnr_host #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_host (
      .clk                            (clk),
      .rst_n                          (system_rst_n),
      .test_mode                      (test_mode),
      .s_axil_awaddr                  (s_axil_awaddr),
      .s_axil_awprot                  (s_axil_awprot),
      .s_axil_awvalid                 (s_axil_awvalid),
      .s_axil_awready                 (s_axil_awready),
      .s_axil_wdata                   (s_axil_wdata),
      .s_axil_wstrb                   (s_axil_wstrb),
      .s_axil_wvalid                  (s_axil_wvalid),
      .s_axil_wready                  (s_axil_wready),
      .s_axil_bresp                   (s_axil_bresp),
      .s_axil_bvalid                  (s_axil_bvalid),
      .s_axil_bready                  (s_axil_bready),
      .s_axil_araddr                  (s_axil_araddr),
      .s_axil_arprot                  (s_axil_arprot),
      .s_axil_arvalid                 (s_axil_arvalid),
      .s_axil_arready                 (s_axil_arready),
      .s_axil_rdata                   (s_axil_rdata),
      .s_axil_rresp                   (s_axil_rresp),
      .s_axil_rvalid                  (s_axil_rvalid),
      .s_axil_rready                  (s_axil_rready),
      .irq                            (irq),
      .host_units_clear               (host_units_clear),
      .host_input_enable              (host_input_enable),
      .host_input_width               (host_input_width),
      .host_input_height              (host_input_height),
      .input_host_frame_start         (input_host_frame_start),
      .host_frame_set                 (host_frame_set),
      .host_frame_number              (host_frame_number),
      .host_frame_set_ready           (host_frame_set_ready),
      .host_luma_weights              (host_luma_weights),
      .host_chroma_weights            (host_chroma_weights),
      .host_sad_factors               (host_sad_factors),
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

  // input
  fbd_tnr_input #(
      .MAX_LINE(MAX_LINE)
  ) u_input (
      .clk                       (clk),
      .rst_n                     (system_rst_n),
      .test_mode                 (test_mode),
      .units_clear               (host_units_clear),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .s_axis_tdata              (s_axis_tdata),
      .s_axis_tlast              (s_axis_tlast),
      .s_axis_tuser              (s_axis_tuser),
      .host_input_enable         (host_input_enable),
      .host_input_width          (host_input_width),
      .host_input_height         (host_input_height),
      .input_host_frame_start    (input_host_frame_start),
      .input_host_line_error     (input_host_line_error),
      .input_host_frame_error    (input_host_frame_error),
      .input_host_busy           (input_host_busy),
      .input_output_line_start   (input_output_line_start),
      .output_input_arrival_space(output_input_arrival_space),
      .input_motion_row_valid    (input_motion_row_valid),
      .input_motion_row_buffer   (input_motion_row_buffer),
      .input_motion_row_info     (input_motion_row_info),
      .motion_input_row_release  (motion_input_row_release),
      .motion_input_read_enable  (motion_input_read_enable),
      .motion_input_read_buffer  (motion_input_read_buffer),
      .motion_input_read_line    (motion_input_read_line),
      .motion_input_read_beat    (motion_input_read_beat),
      .input_motion_read_data    (input_motion_read_data)
  );

  // reference fetch
  fbd_tnr_fetch #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_fetch (
      .clk                              (clk),
      .rst_n                            (system_rst_n),
      .test_mode                        (test_mode),
      .units_clear                      (host_units_clear),
      .m_axi_arid                       (m_axi_arid),
      .m_axi_araddr                     (m_axi_araddr),
      .m_axi_arlen                      (m_axi_arlen),
      .m_axi_arsize                     (m_axi_arsize),
      .m_axi_arburst                    (m_axi_arburst),
      .m_axi_arvalid                    (m_axi_arvalid),
      .m_axi_arready                    (m_axi_arready),
      .m_axi_rid                        (m_axi_rid),
      .m_axi_rdata                      (m_axi_rdata),
      .m_axi_rresp                      (m_axi_rresp),
      .m_axi_rlast                      (m_axi_rlast),
      .m_axi_rvalid                     (m_axi_rvalid),
      .m_axi_rready                     (m_axi_rready),
      .host_frame_set                   (host_frame_set),
      .host_frame_number                (host_frame_number),
      .host_frame_set_ready             (host_frame_set_ready),
      .fetch_host_read_error            (fetch_host_read_error),
      .fetch_host_read_error_address    (fetch_host_read_error_address),
      .fetch_host_drain_busy            (fetch_host_drain_busy),
      .fetch_host_busy                  (fetch_host_busy),
      .fetch_cache_write_valid          (fetch_cache_write_valid),
      .fetch_cache_write                (fetch_cache_write),
      .fetch_motion_fill_count          (fetch_motion_fill_count),
      .fetch_motion_slot_error          (fetch_motion_slot_error),
      .motion_fetch_release_count       (motion_fetch_release_count),
      .fetch_motion_vector_write_valid  (fetch_motion_vector_write_valid),
      .fetch_motion_vector_write_slot   (fetch_motion_vector_write_slot),
      .fetch_motion_vector_write_beat   (fetch_motion_vector_write_beat),
      .fetch_motion_vector_write_data   (fetch_motion_vector_write_data),
      .fetch_motion_vector_fill_count   (fetch_motion_vector_fill_count),
      .fetch_motion_vector_slot_error   (fetch_motion_vector_slot_error),
      .motion_fetch_vector_release_count(motion_fetch_vector_release_count),
      .output_fetch_line_count          (output_fetch_line_count),
      .output_fetch_line_error_valid    (output_fetch_line_error_valid),
      .output_fetch_line_error_row      (output_fetch_line_error_row),
      .output_fetch_vector_count        (output_fetch_vector_count),
      .output_fetch_vector_error_valid  (output_fetch_vector_error_valid),
      .output_fetch_vector_error_row    (output_fetch_vector_error_row)
  );

  // reference tile cache
  fbd_tnr_cache #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_cache (
      .clk                    (clk),
      .rst_n                  (system_rst_n),
      .test_mode              (test_mode),
      .units_clear            (host_units_clear),
      .fetch_cache_write_valid(fetch_cache_write_valid),
      .fetch_cache_write      (fetch_cache_write),
      .motion_cache_read_valid(motion_cache_read_valid),
      .motion_cache_read      (motion_cache_read),
      .motion_cache_width     (motion_cache_width),
      .motion_cache_height    (motion_cache_height),
      .cache_read_valid       (cache_read_valid),
      .cache_read_luma        (cache_read_luma),
      .cache_read_chroma      (cache_read_chroma)
  );

  // motion estimation
  fbd_tnr_motion #(
      .MAX_LINE(MAX_LINE),
      .RANGE_Y (RANGE_Y)
  ) u_motion (
      .clk                              (clk),
      .rst_n                            (system_rst_n),
      .test_mode                        (test_mode),
      .units_clear                      (host_units_clear),
      .host_frame_set                   (host_frame_set),
      .host_frame_number                (host_frame_number),
      .host_frame_set_ready             (host_frame_set_ready),
      .motion_host_busy                 (motion_host_busy),
      .input_motion_row_valid           (input_motion_row_valid),
      .input_motion_row_buffer          (input_motion_row_buffer),
      .input_motion_row_info            (input_motion_row_info),
      .motion_input_row_release         (motion_input_row_release),
      .motion_input_read_enable         (motion_input_read_enable),
      .motion_input_read_buffer         (motion_input_read_buffer),
      .motion_input_read_line           (motion_input_read_line),
      .motion_input_read_beat           (motion_input_read_beat),
      .input_motion_read_data           (input_motion_read_data),
      .fetch_motion_fill_count          (fetch_motion_fill_count),
      .fetch_motion_slot_error          (fetch_motion_slot_error),
      .motion_fetch_release_count       (motion_fetch_release_count),
      .fetch_motion_vector_write_valid  (fetch_motion_vector_write_valid),
      .fetch_motion_vector_write_slot   (fetch_motion_vector_write_slot),
      .fetch_motion_vector_write_beat   (fetch_motion_vector_write_beat),
      .fetch_motion_vector_write_data   (fetch_motion_vector_write_data),
      .fetch_motion_vector_fill_count   (fetch_motion_vector_fill_count),
      .fetch_motion_vector_slot_error   (fetch_motion_vector_slot_error),
      .motion_fetch_vector_release_count(motion_fetch_vector_release_count),
      .motion_cache_read_valid          (motion_cache_read_valid),
      .motion_cache_read                (motion_cache_read),
      .motion_cache_width               (motion_cache_width),
      .motion_cache_height              (motion_cache_height),
      .cache_read_valid                 (cache_read_valid),
      .cache_read_luma                  (cache_read_luma),
      .output_motion_buffer_free        (output_motion_buffer_free),
      .motion_blend_valid               (motion_blend_valid),
      .motion_blend_block               (motion_blend_block),
      .motion_output_vector_valid       (motion_output_vector_valid),
      .motion_output_vector             (motion_output_vector)
  );

  // blend
  fbd_tnr_blend u_blend (
      .clk                      (clk),
      .rst_n                    (system_rst_n),
      .test_mode                (test_mode),
      .units_clear              (host_units_clear),
      .host_frame_set           (host_frame_set),
      .host_luma_weights        (host_luma_weights),
      .host_chroma_weights      (host_chroma_weights),
      .host_sad_factors         (host_sad_factors),
      .motion_blend_valid       (motion_blend_valid),
      .motion_blend_block       (motion_blend_block),
      .cache_read_luma          (cache_read_luma),
      .cache_read_chroma        (cache_read_chroma),
      .blend_output_write_valid (blend_output_write_valid),
      .blend_output_write_buffer(blend_output_write_buffer),
      .blend_output_write_line  (blend_output_write_line),
      .blend_output_write_beat  (blend_output_write_beat),
      .blend_output_write_data  (blend_output_write_data),
      .blend_output_row_done    (blend_output_row_done),
      .blend_output_row_buffer  (blend_output_row_buffer),
      .blend_output_row_info    (blend_output_row_info),
      .blend_host_busy          (blend_host_busy)
  );

  // output and write-back
  fbd_tnr_output #(
      .MAX_LINE(MAX_LINE)
  ) u_output (
      .clk                            (clk),
      .rst_n                          (system_rst_n),
      .test_mode                      (test_mode),
      .units_clear                    (host_units_clear),
      .m_axis_tvalid                  (m_axis_tvalid),
      .m_axis_tready                  (m_axis_tready),
      .m_axis_tdata                   (m_axis_tdata),
      .m_axis_tlast                   (m_axis_tlast),
      .m_axis_tuser                   (m_axis_tuser),
      .m_axi_awid                     (m_axi_awid),
      .m_axi_awaddr                   (m_axi_awaddr),
      .m_axi_awlen                    (m_axi_awlen),
      .m_axi_awsize                   (m_axi_awsize),
      .m_axi_awburst                  (m_axi_awburst),
      .m_axi_awvalid                  (m_axi_awvalid),
      .m_axi_awready                  (m_axi_awready),
      .m_axi_wdata                    (m_axi_wdata),
      .m_axi_wstrb                    (m_axi_wstrb),
      .m_axi_wlast                    (m_axi_wlast),
      .m_axi_wvalid                   (m_axi_wvalid),
      .m_axi_wready                   (m_axi_wready),
      .m_axi_bid                      (m_axi_bid),
      .m_axi_bresp                    (m_axi_bresp),
      .m_axi_bvalid                   (m_axi_bvalid),
      .m_axi_bready                   (m_axi_bready),
      .host_frame_set                 (host_frame_set),
      .host_frame_number              (host_frame_number),
      .host_frame_set_ready           (host_frame_set_ready),
      .output_host_frame_done         (output_host_frame_done),
      .output_host_late_line          (output_host_late_line),
      .output_host_write_error        (output_host_write_error),
      .output_host_write_error_address(output_host_write_error_address),
      .output_host_drain_busy         (output_host_drain_busy),
      .output_host_busy               (output_host_busy),
      .input_output_line_start        (input_output_line_start),
      .output_input_arrival_space     (output_input_arrival_space),
      .blend_output_write_valid       (blend_output_write_valid),
      .blend_output_write_buffer      (blend_output_write_buffer),
      .blend_output_write_line        (blend_output_write_line),
      .blend_output_write_beat        (blend_output_write_beat),
      .blend_output_write_data        (blend_output_write_data),
      .blend_output_row_done          (blend_output_row_done),
      .blend_output_row_buffer        (blend_output_row_buffer),
      .blend_output_row_info          (blend_output_row_info),
      .output_motion_buffer_free      (output_motion_buffer_free),
      .motion_output_vector_valid     (motion_output_vector_valid),
      .motion_output_vector           (motion_output_vector),
      .output_fetch_line_count        (output_fetch_line_count),
      .output_fetch_line_error_valid  (output_fetch_line_error_valid),
      .output_fetch_line_error_row    (output_fetch_line_error_row),
      .output_fetch_vector_count      (output_fetch_vector_count),
      .output_fetch_vector_error_valid(output_fetch_vector_error_valid),
      .output_fetch_vector_error_row  (output_fetch_vector_error_row)
  );

endmodule
