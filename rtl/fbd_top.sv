module fbd_top
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT,
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT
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

  localparam int unsigned VECTOR_WIDTH = LANES * LANE_BITS;

  logic system_rst_n;
  logic core_rst_n;
  logic core_rst_n_data;
  logic core_reset_request_n;
  logic core_reset_request_n_q;
  logic core_dmem_idle_q;

  // host to core
  logic host_core_reset;
  logic host_dma_reset;
  logic host_scalar_run;
  logic host_scalar_halt;
  logic [PC_BITS-1:0] host_scalar_start_pc;
  logic [SREG_BITS-1:0] host_scalar_mod_base;
  logic [SREG_BITS-1:0] host_scalar_mod_size;
  logic [SREG_BITS-1:0] host_scalar_csr_rdata;
  logic [COEF_SETS*$bits(coef_set_t)-1:0] host_vector_coef;
  logic [13:0] host_window_line_width;
  logic [2:0] host_stream_in_components;
  logic [13:0] host_stream_in_line_width;
  logic [6:0] host_stream_in_wfl_threshold;
  logic [15:0] host_stream_out_width;
  logic host_fetch_imem_valid;
  logic host_fetch_imem_write;
  logic [PC_BITS-1:0] host_fetch_imem_address;
  logic [BUNDLE_BITS-1:0] host_fetch_imem_wdata;
  logic fetch_host_imem_rvalid;
  logic [BUNDLE_BITS-1:0] fetch_host_imem_rdata;

  // host and pixel slot
  logic host_pixel_gamma_write;
  logic [GAMMA_HOST_ADDR_BITS-1:0] host_pixel_gamma_address;
  logic [31:0] host_pixel_gamma_wdata;
  logic [LANE_BITS-1:0] host_pixel_gamma_zero_wdata;
  logic pixel_host_gamma_ready;
  logic host_pixel_gamma_arm_write;
  logic host_pixel_gamma_arm;
  logic pixel_host_gamma_armed;
  logic pixel_host_gamma_bank;
  logic pixel_host_gamma_swap;
  chroma_down_t host_pixel_chroma_down;
  chroma_up_t host_pixel_chroma_up;
  logic [LINE_WIDTH_BITS-1:0] host_pixel_line_width;

  // core to host
  logic [11:0] scalar_host_csr_raddr;
  logic scalar_host_csr_write;
  logic [11:0] scalar_host_csr_waddr;
  logic [SREG_BITS-1:0] scalar_host_csr_wdata;
  logic scalar_host_running;
  logic scalar_host_halted;
  logic scalar_host_waiting;
  logic [PC_BITS-1:0] scalar_host_pc;
  logic scalar_host_error;
  cause_e scalar_host_cause;
  logic [PC_BITS-1:0] scalar_host_error_pc;
  logic scalar_host_halt_event;
  logic scalar_host_line_start;
  logic scalar_host_line_stop;

  // streams
  logic stream_in_scalar_pop_ready;
  logic [VECTOR_WIDTH-1:0] stream_in_scalar_pop_data;
  logic stream_in_scalar_pop_frame_start;
  logic stream_in_scalar_wfl_ready;
  logic stream_in_scalar_wff_ready;
  logic scalar_stream_in_pop_e;
  logic scalar_stream_in_wff_wait;
  logic stream_in_host_line_short;
  logic stream_in_host_line_long;
  logic [6:0] stream_in_host_fifo_count;
  logic stream_out_scalar_push_ready;
  logic scalar_stream_out_push_e;
  logic [1:0] scalar_stream_out_flags_e;
  logic [4:0] stream_out_host_fifo_count;
  logic [VECTOR_WIDTH-1:0] vector_lsu_rdata_e;

  // data memory
  logic scalar_dmem_req_valid;
  mem_req_t scalar_dmem_req;
  logic dmem_scalar_req_ready;
  logic dmem_scalar_rsp_valid;
  mem_rsp_t dmem_scalar_rsp;
  logic dma_dmem_req_valid;
  mem_req_t dma_dmem_req;
  logic dmem_dma_req_ready;
  logic dmem_dma_rsp_valid;
  mem_rsp_t dmem_dma_rsp;
  logic host_dmem_req_valid;
  mem_req_t host_dmem_req;
  logic dmem_host_req_ready;
  logic dmem_host_rsp_valid;
  mem_rsp_t dmem_host_rsp;
  logic host_dmem_core_reset;
  logic host_dmem_dma_reset;
  logic dmem_host_core_idle;

  // dma channel
  logic host_dma_start;
  dma_command_t host_dma_command;
  logic host_dma_core_halted;
  logic dma_host_busy;
  logic dma_host_draining;
  logic dma_host_finish;
  dma_result_t dma_host_result;
  logic dma_host_imem_write;
  logic [PC_BITS-1:0] dma_host_imem_address;
  logic [BUNDLE_BITS-1:0] dma_host_imem_wdata;
  logic host_dma_imem_ready;
  logic dma_host_gamma_write;
  logic [8:0] dma_host_gamma_address;
  logic [31:0] dma_host_gamma_wdata;
  logic host_dma_gamma_ready;

  // trace nets for the testbench
  // The bound trace probe is their only reader, so synthesis removes them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic trace_issue;
  logic [PC_BITS-1:0] trace_pc;
  stall_e trace_stall;
  logic trace_srf_write_a;
  logic [SREG_INDEX_BITS-1:0] trace_srf_index_a;
  logic [SREG_BITS-1:0] trace_srf_data_a;
  logic trace_srf_write_b;
  logic [SREG_INDEX_BITS-1:0] trace_srf_index_b;
  logic [SREG_BITS-1:0] trace_srf_data_b;
  logic trace_vrf_write_l;
  logic [VREG_INDEX_BITS-1:0] trace_vrf_index_l;
  logic [VECTOR_WIDTH-1:0] trace_vrf_data_l;
  logic trace_vrf_write_v;
  logic [VREG_INDEX_BITS-1:0] trace_vrf_index_v;
  logic [VECTOR_WIDTH-1:0] trace_vrf_data_v;
  logic trace_vrf_write_p;
  logic [VREG_INDEX_BITS-1:0] trace_vrf_index_p;
  logic [VECTOR_WIDTH-1:0] trace_vrf_data_p;
  logic trace_error;
  cause_e trace_cause;
  /* verilator lint_on UNUSEDSIGNAL */

  // resets
  // The system reset has no reader as data, so its data copy is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic system_rst_n_data;
  /* verilator lint_on UNUSEDSIGNAL */

  fbd_reset_sync u_system_reset_sync (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_out (system_rst_n),
      .rst_n_data(system_rst_n_data)
  );

  // The core leaves its soft reset only once the data memory holds nothing of it.
  always_ff @(posedge clk or negedge system_rst_n) begin
    if (!system_rst_n) begin
      core_dmem_idle_q <= 1'b1;
    end else begin
      core_dmem_idle_q <= dmem_host_core_idle;
    end
  end

  assign core_reset_request_n = !host_core_reset && (core_rst_n_data || core_dmem_idle_q);

  // The request is registered so that the synchronizer's reset pin sees a flop and no gate. That flop
  // drives reset pins, so it is the reset wrapper's cell like the synchronizer stages.
  fbd_reset_flop u_core_reset_request (
      .clk  (clk),
      .rst_n(system_rst_n),
      .d    (core_reset_request_n),
      .q    (core_reset_request_n_q)
  );

  // The request is already a register of this clock, so one stage is enough to drive the reset pins. A second
  // stage would release the core a cycle later, too late for a host write to instruction memory in the first
  // cycle after rst_n.
  fbd_reset_sync #(
      .STAGES(1)
  ) u_core_reset_sync (
      .clk       (clk),
      .rst_n_in  (core_reset_request_n_q),
      .rst_n_out (core_rst_n),
      .rst_n_data(core_rst_n_data)
  );

  // host
  fbd_host #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS),
      .MAX_LINE(MAX_LINE)
  ) u_host (
      .clk                         (clk),
      .rst_n                       (system_rst_n),
      .core_rst_n                  (core_rst_n_data),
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
      .host_pixel_gamma_zero_wdata (host_pixel_gamma_zero_wdata),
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

  // core
  fbd_core #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS),
      .MAX_LINE(MAX_LINE)
  ) u_core (
      .clk                             (clk),
      .rst_n                           (core_rst_n),
      .test_mode                       (test_mode),
      .system_rst_n                    (system_rst_n),
      .host_scalar_run                 (host_scalar_run),
      .host_scalar_halt                (host_scalar_halt),
      .host_scalar_start_pc            (host_scalar_start_pc),
      .host_scalar_mod_base            (host_scalar_mod_base),
      .host_scalar_mod_size            (host_scalar_mod_size),
      .host_scalar_csr_rdata           (host_scalar_csr_rdata),
      .host_vector_coef                (host_vector_coef),
      .host_window_line_width          (host_window_line_width),
      .host_fetch_imem_valid           (host_fetch_imem_valid),
      .host_fetch_imem_write           (host_fetch_imem_write),
      .host_fetch_imem_address         (host_fetch_imem_address),
      .host_fetch_imem_wdata           (host_fetch_imem_wdata),
      .fetch_host_imem_rvalid          (fetch_host_imem_rvalid),
      .fetch_host_imem_rdata           (fetch_host_imem_rdata),
      .scalar_host_csr_raddr           (scalar_host_csr_raddr),
      .scalar_host_csr_write           (scalar_host_csr_write),
      .scalar_host_csr_waddr           (scalar_host_csr_waddr),
      .scalar_host_csr_wdata           (scalar_host_csr_wdata),
      .scalar_host_running             (scalar_host_running),
      .scalar_host_halted              (scalar_host_halted),
      .scalar_host_waiting             (scalar_host_waiting),
      .scalar_host_pc                  (scalar_host_pc),
      .scalar_host_error               (scalar_host_error),
      .scalar_host_cause               (scalar_host_cause),
      .scalar_host_error_pc            (scalar_host_error_pc),
      .scalar_host_halt_event          (scalar_host_halt_event),
      .scalar_host_line_start          (scalar_host_line_start),
      .scalar_host_line_stop           (scalar_host_line_stop),
      .host_pixel_gamma_write          (host_pixel_gamma_write),
      .host_pixel_gamma_address        (host_pixel_gamma_address),
      .host_pixel_gamma_wdata          (host_pixel_gamma_wdata),
      .host_pixel_gamma_zero_wdata     (host_pixel_gamma_zero_wdata),
      .pixel_host_gamma_ready          (pixel_host_gamma_ready),
      .host_pixel_gamma_arm_write      (host_pixel_gamma_arm_write),
      .host_pixel_gamma_arm            (host_pixel_gamma_arm),
      .pixel_host_gamma_armed          (pixel_host_gamma_armed),
      .pixel_host_gamma_bank           (pixel_host_gamma_bank),
      .pixel_host_gamma_swap           (pixel_host_gamma_swap),
      .host_pixel_chroma_down          (host_pixel_chroma_down),
      .host_pixel_chroma_up            (host_pixel_chroma_up),
      .host_pixel_line_width           (host_pixel_line_width),
      .stream_in_scalar_pop_ready      (stream_in_scalar_pop_ready),
      .stream_in_scalar_pop_data       (stream_in_scalar_pop_data),
      .stream_in_scalar_pop_frame_start(stream_in_scalar_pop_frame_start),
      .stream_in_scalar_wfl_ready      (stream_in_scalar_wfl_ready),
      .stream_in_scalar_wff_ready      (stream_in_scalar_wff_ready),
      .scalar_stream_in_pop_e          (scalar_stream_in_pop_e),
      .scalar_stream_in_wff_wait       (scalar_stream_in_wff_wait),
      .stream_out_scalar_push_ready    (stream_out_scalar_push_ready),
      .scalar_stream_out_push_e        (scalar_stream_out_push_e),
      .scalar_stream_out_flags_e       (scalar_stream_out_flags_e),
      .vector_lsu_rdata_e              (vector_lsu_rdata_e),
      .scalar_dmem_req_valid           (scalar_dmem_req_valid),
      .scalar_dmem_req                 (scalar_dmem_req),
      .dmem_scalar_req_ready           (dmem_scalar_req_ready),
      .dmem_scalar_rsp_valid           (dmem_scalar_rsp_valid),
      .dmem_scalar_rsp                 (dmem_scalar_rsp),
      .trace_issue                     (trace_issue),
      .trace_pc                        (trace_pc),
      .trace_stall                     (trace_stall),
      .trace_srf_write_a               (trace_srf_write_a),
      .trace_srf_index_a               (trace_srf_index_a),
      .trace_srf_data_a                (trace_srf_data_a),
      .trace_srf_write_b               (trace_srf_write_b),
      .trace_srf_index_b               (trace_srf_index_b),
      .trace_srf_data_b                (trace_srf_data_b),
      .trace_vrf_write_l               (trace_vrf_write_l),
      .trace_vrf_index_l               (trace_vrf_index_l),
      .trace_vrf_data_l                (trace_vrf_data_l),
      .trace_vrf_write_v               (trace_vrf_write_v),
      .trace_vrf_index_v               (trace_vrf_index_v),
      .trace_vrf_data_v                (trace_vrf_data_v),
      .trace_vrf_write_p               (trace_vrf_write_p),
      .trace_vrf_index_p               (trace_vrf_index_p),
      .trace_vrf_data_p                (trace_vrf_data_p),
      .trace_error                     (trace_error),
      .trace_cause                     (trace_cause)
  );

  // data memory
  assign host_dmem_core_reset = host_core_reset | ~core_rst_n_data;
  assign host_dmem_dma_reset  = host_dma_reset;

  fbd_dmem #(
      .LANES(LANES)
  ) u_dmem (
      .clk                  (clk),
      .rst_n                (system_rst_n),
      .test_mode            (test_mode),
      .scalar_dmem_req_valid(scalar_dmem_req_valid),
      .scalar_dmem_req      (scalar_dmem_req),
      .dmem_scalar_req_ready(dmem_scalar_req_ready),
      .dmem_scalar_rsp_valid(dmem_scalar_rsp_valid),
      .dmem_scalar_rsp      (dmem_scalar_rsp),
      .dma_dmem_req_valid   (dma_dmem_req_valid),
      .dma_dmem_req         (dma_dmem_req),
      .dmem_dma_req_ready   (dmem_dma_req_ready),
      .dmem_dma_rsp_valid   (dmem_dma_rsp_valid),
      .dmem_dma_rsp         (dmem_dma_rsp),
      .host_dmem_req_valid  (host_dmem_req_valid),
      .host_dmem_req        (host_dmem_req),
      .dmem_host_req_ready  (dmem_host_req_ready),
      .dmem_host_rsp_valid  (dmem_host_rsp_valid),
      .dmem_host_rsp        (dmem_host_rsp),
      .host_dmem_core_reset (host_dmem_core_reset),
      .host_dmem_dma_reset  (host_dmem_dma_reset),
      .dmem_host_core_idle  (dmem_host_core_idle)
  );

  // dma engine
  fbd_dma u_dma (
      .clk                   (clk),
      .rst_n                 (system_rst_n),
      .host_dma_start        (host_dma_start),
      .host_dma_command      (host_dma_command),
      .host_dma_reset        (host_dma_reset),
      .host_dma_core_halted  (host_dma_core_halted),
      .dma_host_busy         (dma_host_busy),
      .dma_host_draining     (dma_host_draining),
      .dma_host_finish       (dma_host_finish),
      .dma_host_result       (dma_host_result),
      .dma_host_imem_write   (dma_host_imem_write),
      .dma_host_imem_address (dma_host_imem_address),
      .dma_host_imem_wdata   (dma_host_imem_wdata),
      .host_dma_imem_ready   (host_dma_imem_ready),
      .dma_host_gamma_write  (dma_host_gamma_write),
      .dma_host_gamma_address(dma_host_gamma_address),
      .dma_host_gamma_wdata  (dma_host_gamma_wdata),
      .host_dma_gamma_ready  (host_dma_gamma_ready),
      .dma_dmem_req_valid    (dma_dmem_req_valid),
      .dma_dmem_req          (dma_dmem_req),
      .dmem_dma_req_ready    (dmem_dma_req_ready),
      .dmem_dma_rsp_valid    (dmem_dma_rsp_valid),
      .dmem_dma_rsp          (dmem_dma_rsp),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready)
  );

  // streams
  fbd_stream_in #(
      .LANES   (LANES),
      .MAX_LINE(MAX_LINE)
  ) u_stream_in (
      .clk                             (clk),
      .rst_n                           (core_rst_n),
      .test_mode                       (test_mode),
      .s_axis_tvalid                   (s_axis_tvalid),
      .s_axis_tready                   (s_axis_tready),
      .s_axis_tdata                    (s_axis_tdata),
      .s_axis_tlast                    (s_axis_tlast),
      .s_axis_tuser                    (s_axis_tuser),
      .host_stream_in_components       (host_stream_in_components),
      .host_stream_in_line_width       (host_stream_in_line_width),
      .host_stream_in_wfl_threshold    (host_stream_in_wfl_threshold),
      .scalar_stream_in_pop_e          (scalar_stream_in_pop_e),
      .scalar_stream_in_wff_wait       (scalar_stream_in_wff_wait),
      .stream_in_scalar_pop_ready      (stream_in_scalar_pop_ready),
      .stream_in_scalar_pop_data       (stream_in_scalar_pop_data),
      .stream_in_scalar_pop_frame_start(stream_in_scalar_pop_frame_start),
      .stream_in_scalar_wfl_ready      (stream_in_scalar_wfl_ready),
      .stream_in_scalar_wff_ready      (stream_in_scalar_wff_ready),
      .stream_in_host_line_short       (stream_in_host_line_short),
      .stream_in_host_line_long        (stream_in_host_line_long),
      .stream_in_host_fifo_count       (stream_in_host_fifo_count)
  );

  fbd_stream_out #(
      .LANES(LANES)
  ) u_stream_out (
      .clk                         (clk),
      .rst_n                       (system_rst_n),
      .core_rst_n                  (core_rst_n),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tlast                (m_axis_tlast),
      .m_axis_tuser                (m_axis_tuser),
      .scalar_stream_out_push_e    (scalar_stream_out_push_e),
      .scalar_stream_out_flags_e   (scalar_stream_out_flags_e),
      .vector_lsu_rdata_e          (vector_lsu_rdata_e),
      .host_stream_out_width       (host_stream_out_width),
      .stream_out_scalar_push_ready(stream_out_scalar_push_ready),
      .stream_out_host_fifo_count  (stream_out_host_fifo_count)
  );

endmodule
