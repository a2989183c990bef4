module fbd_host_gamma_formal
  import fbd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               core_rst_n,
    input logic        [  AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input logic        [                 2:0] s_axil_awprot,
    input logic                               s_axil_awvalid,
    input logic        [  AXIL_DATA_BITS-1:0] s_axil_wdata,
    input logic        [AXIL_DATA_BITS/8-1:0] s_axil_wstrb,
    input logic                               s_axil_wvalid,
    input logic                               s_axil_bready,
    input logic        [  AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input logic        [                 2:0] s_axil_arprot,
    input logic                               s_axil_arvalid,
    input logic                               s_axil_rready,
    input logic                               fetch_host_imem_rvalid,
    input logic        [     BUNDLE_BITS-1:0] fetch_host_imem_rdata,
    input logic                               pixel_host_gamma_ready,
    input logic                               pixel_host_gamma_armed,
    input logic                               pixel_host_gamma_bank,
    input logic                               pixel_host_gamma_swap,
    input logic        [                11:0] scalar_host_csr_raddr,
    input logic                               scalar_host_csr_write,
    input logic        [                11:0] scalar_host_csr_waddr,
    input logic        [       SREG_BITS-1:0] scalar_host_csr_wdata,
    input logic                               scalar_host_running,
    input logic                               scalar_host_halted,
    input logic                               scalar_host_waiting,
    input logic        [         PC_BITS-1:0] scalar_host_pc,
    input logic                               scalar_host_error,
    input cause_e                             scalar_host_cause,
    input logic        [         PC_BITS-1:0] scalar_host_error_pc,
    input logic                               scalar_host_halt_event,
    input logic                               scalar_host_line_start,
    input logic                               scalar_host_line_stop,
    input logic                               stream_in_host_line_short,
    input logic                               stream_in_host_line_long,
    input logic        [                 6:0] stream_in_host_fifo_count,
    input logic        [                 4:0] stream_out_host_fifo_count,
    input logic                               dmem_host_req_ready,
    input logic                               dmem_host_rsp_valid,
    input mem_rsp_t                           dmem_host_rsp,
    input logic                               dma_host_busy,
    input logic                               dma_host_draining,
    input logic                               dma_host_finish,
    input dma_result_t                        dma_host_result,
    input logic                               dma_host_imem_write,
    input logic        [         PC_BITS-1:0] dma_host_imem_address,
    input logic        [     BUNDLE_BITS-1:0] dma_host_imem_wdata,
    input logic                               dma_host_gamma_write,
    input logic        [                 8:0] dma_host_gamma_address,
    input logic        [                31:0] dma_host_gamma_wdata
);

  logic                                           s_axil_awready;
  logic                                           s_axil_wready;
  logic         [                            1:0] s_axil_bresp;
  logic                                           s_axil_bvalid;
  logic                                           s_axil_arready;
  logic         [             AXIL_DATA_BITS-1:0] s_axil_rdata;
  logic         [                            1:0] s_axil_rresp;
  logic                                           s_axil_rvalid;
  logic                                           irq;
  logic                                           host_core_reset;
  logic                                           host_dma_reset;
  logic                                           host_scalar_run;
  logic                                           host_scalar_halt;
  logic         [                    PC_BITS-1:0] host_scalar_start_pc;
  logic         [                  SREG_BITS-1:0] host_scalar_mod_base;
  logic         [                  SREG_BITS-1:0] host_scalar_mod_size;
  logic         [                  SREG_BITS-1:0] host_scalar_csr_rdata;
  logic         [COEF_SETS*$bits(coef_set_t)-1:0] host_vector_coef;
  logic         [                           13:0] host_window_line_width;
  logic         [                            2:0] host_stream_in_components;
  logic         [                           13:0] host_stream_in_line_width;
  logic         [                            6:0] host_stream_in_wfl_threshold;
  logic         [                           15:0] host_stream_out_width;
  logic                                           host_fetch_imem_valid;
  logic                                           host_fetch_imem_write;
  logic         [                    PC_BITS-1:0] host_fetch_imem_address;
  logic         [                BUNDLE_BITS-1:0] host_fetch_imem_wdata;
  logic                                           host_pixel_gamma_write;
  logic         [                            9:0] host_pixel_gamma_address;
  logic         [                           31:0] host_pixel_gamma_wdata;
  logic                                           host_pixel_gamma_arm_write;
  logic                                           host_pixel_gamma_arm;
  logic         [                           31:0] host_pixel_chroma_down;
  logic         [                           19:0] host_pixel_chroma_up;
  logic         [                           13:0] host_pixel_line_width;
  logic                                           host_dmem_req_valid;
  mem_req_t                                       host_dmem_req;
  logic                                           host_dma_start;
  dma_command_t                                   host_dma_command;
  logic                                           host_dma_core_halted;
  logic                                           host_dma_imem_ready;
  logic                                           host_dma_gamma_ready;

  fbd_host u_host (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .core_rst_n                  (core_rst_n),
      .s_axil_awaddr               (s_axil_awaddr),
      .s_axil_awprot               (s_axil_awprot),
      .s_axil_awvalid              (s_axil_awvalid),
      .s_axil_awready              (s_axil_awready),
      .s_axil_wdata                (s_axil_wdata),
      .s_axil_wstrb                (s_axil_wstrb),
      .s_axil_wvalid               (s_axil_wvalid),
      .s_axil_wready               (s_axil_wready),
      .s_axil_bresp                (s_axil_bresp),
      .s_axil_bvalid               (s_axil_bvalid),
      .s_axil_bready               (s_axil_bready),
      .s_axil_araddr               (s_axil_araddr),
      .s_axil_arprot               (s_axil_arprot),
      .s_axil_arvalid              (s_axil_arvalid),
      .s_axil_arready              (s_axil_arready),
      .s_axil_rdata                (s_axil_rdata),
      .s_axil_rresp                (s_axil_rresp),
      .s_axil_rvalid               (s_axil_rvalid),
      .s_axil_rready               (s_axil_rready),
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
      .host_fetch_imem_valid       (host_fetch_imem_valid),
      .host_fetch_imem_write       (host_fetch_imem_write),
      .host_fetch_imem_address     (host_fetch_imem_address),
      .host_fetch_imem_wdata       (host_fetch_imem_wdata),
      .fetch_host_imem_rvalid      (fetch_host_imem_rvalid),
      .fetch_host_imem_rdata       (fetch_host_imem_rdata),
      .host_pixel_gamma_write      (host_pixel_gamma_write),
      .host_pixel_gamma_address    (host_pixel_gamma_address),
      .host_pixel_gamma_wdata      (host_pixel_gamma_wdata),
      .pixel_host_gamma_ready      (pixel_host_gamma_ready),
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
      .host_dmem_req_valid         (host_dmem_req_valid),
      .host_dmem_req               (host_dmem_req),
      .dmem_host_req_ready         (dmem_host_req_ready),
      .dmem_host_rsp_valid         (dmem_host_rsp_valid),
      .dmem_host_rsp               (dmem_host_rsp),
      .host_dma_start              (host_dma_start),
      .host_dma_command            (host_dma_command),
      .host_dma_core_halted        (host_dma_core_halted),
      .dma_host_busy               (dma_host_busy),
      .dma_host_draining           (dma_host_draining),
      .dma_host_finish             (dma_host_finish),
      .dma_host_result             (dma_host_result),
      .dma_host_imem_write         (dma_host_imem_write),
      .dma_host_imem_address       (dma_host_imem_address),
      .dma_host_imem_wdata         (dma_host_imem_wdata),
      .host_dma_imem_ready         (host_dma_imem_ready),
      .dma_host_gamma_write        (dma_host_gamma_write),
      .dma_host_gamma_address      (dma_host_gamma_address),
      .dma_host_gamma_wdata        (dma_host_gamma_wdata),
      .host_dma_gamma_ready        (host_dma_gamma_ready)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // The slave, the registers and the memory ports are cut, so their outputs are free. The slave
  // holds an access unchanged until it is done, and a zero-value write comes only with a
  // control-page access.
  logic                      access_valid;
  logic                      access_write;
  logic [AXIL_ADDR_BITS-1:0] access_address;
  logic [AXIL_DATA_BITS-1:0] access_wdata;
  logic                      access_done;
  logic                      zero_write;
  logic [               1:0] zero_table;
  logic                      access_waiting_q;
  logic                      access_write_q;
  logic [AXIL_ADDR_BITS-1:0] access_address_q;
  logic [AXIL_DATA_BITS-1:0] access_wdata_q;
  logic                      zero_write_q;
  logic [               1:0] zero_table_q;
  logic                      dma_waiting_q;
  logic [               8:0] dma_address_q;
  logic [              31:0] dma_wdata_q;

  assign access_valid   = u_host.slave_host_access_valid;
  assign access_write   = u_host.slave_host_access_write;
  assign access_address = u_host.slave_host_access_address;
  assign access_wdata   = u_host.slave_host_access_wdata;
  assign access_done    = u_host.host_slave_access_done;
  assign zero_write     = u_host.regs_gamma_zero_write;
  assign zero_table     = u_host.regs_gamma_zero_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_waiting_q <= 1'b0;
      dma_waiting_q    <= 1'b0;
    end else begin
      access_waiting_q <= access_valid && !access_done;
      dma_waiting_q    <= dma_host_gamma_write && !host_dma_gamma_ready;
    end
  end

  always_ff @(posedge clk) begin
    access_write_q   <= access_write;
    access_address_q <= access_address;
    access_wdata_q   <= access_wdata;
    zero_write_q     <= zero_write;
    zero_table_q     <= zero_table;
    dma_address_q    <= dma_host_gamma_address;
    dma_wdata_q      <= dma_host_gamma_wdata;
  end

  always_comb begin
    if (rst_n) begin
      assume (!zero_write || (access_valid && access_write && u_host.control_page));
      assume (!access_waiting_q || (access_valid && access_write == access_write_q &&
                                    access_address == access_address_q &&
                                    access_wdata == access_wdata_q && zero_write == zero_write_q &&
                                    zero_table == zero_table_q));
      assume (!dma_waiting_q || (dma_host_gamma_write && dma_host_gamma_address == dma_address_q &&
                                 dma_host_gamma_wdata == dma_wdata_q));
    end
  end

  // every accepted write sits in the register until the table unit takes it
  logic        host_accept;
  logic        dma_accept;
  logic        taken;
  logic        expected_valid_q;
  logic        expected_from_host_q;
  logic [ 9:0] expected_address_q;
  logic [31:0] expected_wdata_q;

  assign host_accept = u_host.host_gamma_grant;
  assign dma_accept  = dma_host_gamma_write && host_dma_gamma_ready;
  assign taken       = host_pixel_gamma_write && pixel_host_gamma_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q     <= 1'b0;
      expected_from_host_q <= 1'b0;
    end else if (host_accept || dma_accept) begin
      expected_valid_q     <= 1'b1;
      expected_from_host_q <= host_accept;
    end else if (taken) begin
      expected_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (host_accept) begin
      expected_address_q <= zero_write ? {1'b1, 7'd0, zero_table} : {1'b0, access_address[10:2]};
      expected_wdata_q   <= access_wdata;
    end else if (dma_accept) begin
      expected_address_q <= {1'b0, dma_host_gamma_address};
      expected_wdata_q   <= dma_host_gamma_wdata;
    end
  end

  // a writer offering in a cycle where the register could take it and passed over
  logic stage_free;
  logic host_asking;
  logic host_passed_q;
  logic dma_passed_q;

  assign stage_free  = !host_pixel_gamma_write || pixel_host_gamma_ready;
  assign host_asking = u_host.host_gamma_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_passed_q <= 1'b0;
      dma_passed_q  <= 1'b0;
    end else begin
      if (stage_free) begin
        host_passed_q <= host_asking && !host_accept;
        dma_passed_q  <= dma_host_gamma_write && !dma_accept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // one write accepted at a time, and it lands once with its own address and data
      assert (!(host_accept && dma_accept));
      assert (!(host_accept || dma_accept) || stage_free);
      assert (host_pixel_gamma_write == expected_valid_q);
      assert (!expected_valid_q || (host_pixel_gamma_address == expected_address_q &&
                                    host_pixel_gamma_wdata == expected_wdata_q));

      // the host access is done when its own write is taken
      assert (!(access_valid && access_write && (u_host.gamma_window || zero_write)) ||
              access_done == (taken && expected_from_host_q));

      // passed over once, taken at the next cycle the register is free
      assert (!(dma_passed_q && stage_free && dma_host_gamma_write) || dma_accept);
      assert (!(host_passed_q && stage_free && host_asking) || host_accept);
    end
  end

endmodule
