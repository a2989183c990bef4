module fbd_host
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT,
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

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

    output logic irq,

    output logic                                   host_core_reset,
    output logic                                   host_dma_reset,
    output logic                                   host_scalar_run,
    output logic                                   host_scalar_halt,
    output logic [                    PC_BITS-1:0] host_scalar_start_pc,
    output logic [                  SREG_BITS-1:0] host_scalar_mod_base,
    output logic [                  SREG_BITS-1:0] host_scalar_mod_size,
    output logic [                  SREG_BITS-1:0] host_scalar_csr_rdata,
    output logic [COEF_SETS*$bits(coef_set_t)-1:0] host_vector_coef,
    output logic [                           13:0] host_window_line_width,
    output logic [                            2:0] host_stream_in_components,
    output logic [                           13:0] host_stream_in_line_width,
    output logic [                            6:0] host_stream_in_wfl_threshold,
    output logic [                           15:0] host_stream_out_width,

    output logic                   host_fetch_imem_valid,
    output logic                   host_fetch_imem_write,
    output logic [    PC_BITS-1:0] host_fetch_imem_address,
    output logic [BUNDLE_BITS-1:0] host_fetch_imem_wdata,
    input  logic                   fetch_host_imem_rvalid,
    input  logic [BUNDLE_BITS-1:0] fetch_host_imem_rdata,

    output logic                 host_pixel_gamma_write,
    output logic [          9:0] host_pixel_gamma_address,
    output logic [         31:0] host_pixel_gamma_wdata,
    output logic [LANE_BITS-1:0] host_pixel_gamma_zero_wdata,
    input  logic                 pixel_host_gamma_ready,
    output logic                 host_pixel_gamma_arm_write,
    output logic                 host_pixel_gamma_arm,
    input  logic                 pixel_host_gamma_armed,
    input  logic                 pixel_host_gamma_bank,
    input  logic                 pixel_host_gamma_swap,
    output logic [         31:0] host_pixel_chroma_down,
    output logic [         19:0] host_pixel_chroma_up,
    output logic [         13:0] host_pixel_line_width,

    input logic   [         11:0] scalar_host_csr_raddr,
    input logic                   scalar_host_csr_write,
    input logic   [         11:0] scalar_host_csr_waddr,
    input logic   [SREG_BITS-1:0] scalar_host_csr_wdata,
    input logic                   scalar_host_running,
    input logic                   scalar_host_halted,
    input logic                   scalar_host_waiting,
    input logic   [  PC_BITS-1:0] scalar_host_pc,
    input logic                   scalar_host_error,
    input cause_e                 scalar_host_cause,
    input logic   [  PC_BITS-1:0] scalar_host_error_pc,
    input logic                   scalar_host_halt_event,
    input logic                   scalar_host_line_start,
    input logic                   scalar_host_line_stop,

    input logic       stream_in_host_line_short,
    input logic       stream_in_host_line_long,
    input logic [6:0] stream_in_host_fifo_count,
    input logic [4:0] stream_out_host_fifo_count,

    output logic     host_dmem_req_valid,
    output mem_req_t host_dmem_req,
    input  logic     dmem_host_req_ready,
    input  logic     dmem_host_rsp_valid,
    input  mem_rsp_t dmem_host_rsp,

    output logic         host_dma_start,
    output dma_command_t host_dma_command,
    output logic         host_dma_core_halted,
    input  logic         dma_host_busy,
    input  logic         dma_host_draining,
    input  logic         dma_host_finish,
    input  dma_result_t  dma_host_result,

    input  logic                   dma_host_imem_write,
    input  logic [    PC_BITS-1:0] dma_host_imem_address,
    input  logic [BUNDLE_BITS-1:0] dma_host_imem_wdata,
    output logic                   host_dma_imem_ready,

    input  logic        dma_host_gamma_write,
    input  logic [ 8:0] dma_host_gamma_address,
    input  logic [31:0] dma_host_gamma_wdata,
    output logic        host_dma_gamma_ready
);

  logic                        slave_host_access_valid;
  logic                        slave_host_access_write;
  logic [  AXIL_ADDR_BITS-1:0] slave_host_access_address;
  logic [  AXIL_DATA_BITS-1:0] slave_host_access_wdata;
  logic [AXIL_DATA_BITS/8-1:0] slave_host_access_strobe;
  logic                        host_slave_access_done;
  logic                        host_slave_access_error;
  logic [  AXIL_DATA_BITS-1:0] host_slave_access_rdata;

  logic                        control_page;
  logic                        imem_window;
  logic                        gamma_window;
  logic                        dmem_window;
  logic                        gamma_window_write;
  logic                        regs_gamma_zero_write;
  logic [                 1:0] regs_gamma_zero_table;
  logic                        regs_slave_done;
  logic                        regs_slave_error;
  logic [  AXIL_DATA_BITS-1:0] regs_slave_rdata;
  logic                        imem_slave_done;
  logic                        imem_slave_error;
  logic [  AXIL_DATA_BITS-1:0] imem_slave_rdata;
  logic                        imem_regs_access_error;
  logic                        regs_imem_allowed;
  logic [  AXIL_DATA_BITS-1:0] regs_dmem_faa_addend;
  logic                        dmem_slave_done;
  logic                        dmem_slave_error;
  logic [  AXIL_DATA_BITS-1:0] dmem_slave_rdata;
  logic                        unused_prot;

  logic                        gamma_valid_q;
  logic                        gamma_from_host_q;
  logic                        gamma_dma_first_q;
  logic [                 9:0] gamma_address_q;
  logic [                31:0] gamma_wdata_q;
  logic [                31:0] gamma_table_wdata;
  logic [                31:0] gamma_table_wdata_q;
  logic [       LANE_BITS-1:0] gamma_zero_wdata_q;
  logic                        gamma_stage_free;
  logic                        host_gamma_request;
  logic                        host_gamma_grant;
  logic                        dma_gamma_grant;
  logic                        host_gamma_done;

  // protection bits carry no meaning here
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  fbd_axil_slave u_axil_slave (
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
      .slave_host_access_valid  (slave_host_access_valid),
      .slave_host_access_write  (slave_host_access_write),
      .slave_host_access_address(slave_host_access_address),
      .slave_host_access_wdata  (slave_host_access_wdata),
      .slave_host_access_strobe (slave_host_access_strobe),
      .host_slave_access_done   (host_slave_access_done),
      .host_slave_access_error  (host_slave_access_error),
      .host_slave_access_rdata  (host_slave_access_rdata)
  );

  // address map
  assign control_page = slave_host_access_address[AXIL_ADDR_BITS-1:12] == '0;
  assign imem_window = slave_host_access_address[AXIL_ADDR_BITS-1:15] ==
      HOST_IMEM_BASE[AXIL_ADDR_BITS-1:15];
  assign gamma_window = slave_host_access_address[AXIL_ADDR_BITS-1:11] ==
      HOST_GAMMA_BASE[AXIL_ADDR_BITS-1:11];
  assign dmem_window = slave_host_access_address[AXIL_ADDR_BITS-1:17] ==
      HOST_DMEM_BASE[AXIL_ADDR_BITS-1:17] || slave_host_access_address[AXIL_ADDR_BITS-1:13] ==
      HOST_TAS_BASE[AXIL_ADDR_BITS-1:13];

  // a shadow write holds the slave until the table unit takes it
  always_comb begin
    if (control_page) begin
      host_slave_access_done  = regs_gamma_zero_write ? host_gamma_done : regs_slave_done;
      host_slave_access_error = regs_slave_error;
      host_slave_access_rdata = regs_slave_rdata;
    end else if (gamma_window) begin
      host_slave_access_done  = !slave_host_access_write || host_gamma_done;
      host_slave_access_error = 1'b0;
      host_slave_access_rdata = '0;
    end else if (imem_window) begin
      host_slave_access_done  = imem_slave_done;
      host_slave_access_error = imem_slave_error;
      host_slave_access_rdata = imem_slave_rdata;
    end else if (dmem_window) begin
      host_slave_access_done  = dmem_slave_done;
      host_slave_access_error = dmem_slave_error;
      host_slave_access_rdata = dmem_slave_rdata;
    end else begin
      host_slave_access_done  = 1'b1;
      host_slave_access_error = 1'b1;
      host_slave_access_rdata = '0;
    end
  end

  // Shadow writes of the host (window rows and zero values) and of the DMA pass
  // through one register before the table unit, because its address and data
  // fan out to every table macro. The two alternate when both wait.
  assign gamma_window_write = slave_host_access_valid && slave_host_access_write && gamma_window;
  assign host_gamma_request = (gamma_window_write || regs_gamma_zero_write) &&
      !(gamma_valid_q && gamma_from_host_q);
  assign gamma_stage_free = !gamma_valid_q || pixel_host_gamma_ready;
  assign host_gamma_grant = gamma_stage_free && host_gamma_request &&
      (!dma_host_gamma_write || !gamma_dma_first_q);
  assign dma_gamma_grant = gamma_stage_free && dma_host_gamma_write &&
      (!host_gamma_request || gamma_dma_first_q);
  assign host_gamma_done = gamma_valid_q && gamma_from_host_q && pixel_host_gamma_ready;
  assign host_dma_gamma_ready = dma_gamma_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gamma_valid_q     <= 1'b0;
      gamma_from_host_q <= 1'b0;
      gamma_dma_first_q <= 1'b0;
    end else begin
      if (gamma_stage_free) begin
        gamma_valid_q     <= host_gamma_grant || dma_gamma_grant;
        gamma_from_host_q <= host_gamma_grant;
      end
      if (host_gamma_grant) begin
        gamma_dma_first_q <= 1'b1;
      end else if (dma_gamma_grant) begin
        gamma_dma_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_gamma_grant) begin
      gamma_address_q <= gamma_window_write ? {1'b0, slave_host_access_address[10:2]} :
          {1'b1, 7'd0, regs_gamma_zero_table};
      gamma_wdata_q <= slave_host_access_wdata;
    end else if (dma_gamma_grant) begin
      gamma_address_q <= {1'b0, dma_host_gamma_address};
      gamma_wdata_q   <= dma_host_gamma_wdata;
    end
  end

  // The table data pins load the data register heavily, so the value held for
  // a waiting write is kept in gamma_wdata_q, and the register that drives the
  // pins never reads itself back. It is cleared while the stage is empty.
  always_comb begin
    if (host_gamma_grant) begin
      gamma_table_wdata = slave_host_access_wdata;
    end else if (dma_gamma_grant) begin
      gamma_table_wdata = dma_host_gamma_wdata;
    end else if (gamma_stage_free) begin
      gamma_table_wdata = '0;
    end else begin
      gamma_table_wdata = gamma_wdata_q;
    end
  end

  always_ff @(posedge clk) begin
    gamma_table_wdata_q <= gamma_table_wdata;
  end

  // The zero values have a data register of their own, because the table data
  // register drives the data pins of every table macro.
  always_ff @(posedge clk) begin
    if (host_gamma_grant && !gamma_window_write) begin
      gamma_zero_wdata_q <= slave_host_access_wdata[LANE_BITS-1:0];
    end
  end

  assign host_pixel_gamma_write = gamma_valid_q;
  assign host_pixel_gamma_address = gamma_address_q;
  assign host_pixel_gamma_wdata = gamma_table_wdata_q;
  assign host_pixel_gamma_zero_wdata = gamma_zero_wdata_q;

  fbd_host_regs #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS),
      .MAX_LINE(MAX_LINE)
  ) u_regs (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .core_rst_n                  (core_rst_n),
      .slave_regs_valid            (slave_host_access_valid && control_page),
      .slave_regs_write            (slave_host_access_write),
      .slave_regs_offset           (slave_host_access_address[11:0]),
      .slave_regs_wdata            (slave_host_access_wdata),
      .slave_regs_strobe           (slave_host_access_strobe),
      .regs_slave_done             (regs_slave_done),
      .regs_slave_error            (regs_slave_error),
      .regs_slave_rdata            (regs_slave_rdata),
      .imem_regs_access_error      (imem_regs_access_error),
      .regs_imem_allowed           (regs_imem_allowed),
      .regs_dmem_faa_addend        (regs_dmem_faa_addend),
      .irq                         (irq),
      .host_core_reset             (host_core_reset),
      .host_dma_reset              (host_dma_reset),
      .host_scalar_run             (host_scalar_run),
      .host_scalar_halt            (host_scalar_halt),
      .host_scalar_start_pc        (host_scalar_start_pc),
      .host_scalar_mod_base        (host_scalar_mod_base),
      .host_scalar_mod_size        (host_scalar_mod_size),
      .host_scalar_csr_rdata       (host_scalar_csr_rdata),
      .host_vector_coef            (host_vector_coef),
      .host_window_line_width      (host_window_line_width),
      .host_stream_in_components   (host_stream_in_components),
      .host_stream_in_line_width   (host_stream_in_line_width),
      .host_stream_in_wfl_threshold(host_stream_in_wfl_threshold),
      .host_stream_out_width       (host_stream_out_width),
      .regs_gamma_zero_write       (regs_gamma_zero_write),
      .regs_gamma_zero_table       (regs_gamma_zero_table),
      .host_pixel_gamma_arm_write  (host_pixel_gamma_arm_write),
      .host_pixel_gamma_arm        (host_pixel_gamma_arm),
      .pixel_host_gamma_armed      (pixel_host_gamma_armed),
      .pixel_host_gamma_bank       (pixel_host_gamma_bank),
      .pixel_host_gamma_swap       (pixel_host_gamma_swap),
      .host_pixel_chroma_down      (host_pixel_chroma_down),
      .host_pixel_chroma_up        (host_pixel_chroma_up),
      .host_pixel_line_width       (host_pixel_line_width),
      .scalar_host_csr_raddr       (scalar_host_csr_raddr),
      .scalar_host_csr_write       (scalar_host_csr_write),
      .scalar_host_csr_waddr       (scalar_host_csr_waddr),
      .scalar_host_csr_wdata       (scalar_host_csr_wdata),
      .scalar_host_running         (scalar_host_running),
      .scalar_host_halted          (scalar_host_halted),
      .scalar_host_waiting         (scalar_host_waiting),
      .scalar_host_pc              (scalar_host_pc),
      .scalar_host_error           (scalar_host_error),
      .scalar_host_cause           (scalar_host_cause),
      .scalar_host_error_pc        (scalar_host_error_pc),
      .scalar_host_halt_event      (scalar_host_halt_event),
      .scalar_host_line_start      (scalar_host_line_start),
      .scalar_host_line_stop       (scalar_host_line_stop),
      .stream_in_host_line_short   (stream_in_host_line_short),
      .stream_in_host_line_long    (stream_in_host_line_long),
      .stream_in_host_fifo_count   (stream_in_host_fifo_count),
      .stream_out_host_fifo_count  (stream_out_host_fifo_count),
      .host_dma_start              (host_dma_start),
      .host_dma_command            (host_dma_command),
      .host_dma_core_halted        (host_dma_core_halted),
      .dma_host_busy               (dma_host_busy),
      .dma_host_draining           (dma_host_draining),
      .dma_host_finish             (dma_host_finish),
      .dma_host_result             (dma_host_result)
  );

  fbd_host_imem u_imem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slave_imem_valid       (slave_host_access_valid && imem_window),
      .slave_imem_write       (slave_host_access_write),
      .slave_imem_word_address(slave_host_access_address[PC_BITS+3:2]),
      .slave_imem_wdata       (slave_host_access_wdata),
      .regs_imem_allowed      (regs_imem_allowed),
      .imem_slave_done        (imem_slave_done),
      .imem_slave_error       (imem_slave_error),
      .imem_slave_rdata       (imem_slave_rdata),
      .imem_regs_access_error (imem_regs_access_error),
      .host_fetch_imem_valid  (host_fetch_imem_valid),
      .host_fetch_imem_write  (host_fetch_imem_write),
      .host_fetch_imem_address(host_fetch_imem_address),
      .host_fetch_imem_wdata  (host_fetch_imem_wdata),
      .fetch_host_imem_rvalid (fetch_host_imem_rvalid),
      .fetch_host_imem_rdata  (fetch_host_imem_rdata),
      .dma_host_imem_write    (dma_host_imem_write),
      .dma_host_imem_address  (dma_host_imem_address),
      .dma_host_imem_wdata    (dma_host_imem_wdata),
      .host_dma_imem_ready    (host_dma_imem_ready)
  );

  fbd_host_dmem u_dmem (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slave_dmem_valid    (slave_host_access_valid && dmem_window),
      .slave_dmem_write    (slave_host_access_write),
      .slave_dmem_address  (slave_host_access_address),
      .slave_dmem_wdata    (slave_host_access_wdata),
      .slave_dmem_strobe   (slave_host_access_strobe),
      .regs_dmem_faa_addend(regs_dmem_faa_addend),
      .dmem_slave_done     (dmem_slave_done),
      .dmem_slave_error    (dmem_slave_error),
      .dmem_slave_rdata    (dmem_slave_rdata),
      .host_dmem_req_valid (host_dmem_req_valid),
      .host_dmem_req       (host_dmem_req),
      .dmem_host_req_ready (dmem_host_req_ready),
      .dmem_host_rsp_valid (dmem_host_rsp_valid),
      .dmem_host_rsp       (dmem_host_rsp)
  );

endmodule
