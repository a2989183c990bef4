module fbd_pixel
  import fbd_pkg::*;
  import fbd_pixel_pkg::*;
#(
    parameter int LANES    = LANES_DEFAULT,
    parameter int MAX_LINE = MAX_LINE_DEFAULT
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    test_mode,
    input  logic                                    system_rst_n,
    input  logic                                    scalar_core_stall,
    input  logic                                    scalar_pixel_issue_e,
    input  pixel_instr_t                            scalar_pixel_instr_e,
    input  logic                                    scalar_pixel_pop_frame_start_e,
    output logic                                    pixel_scalar_busy,
    output logic         [     VREG_INDEX_BITS-1:0] pixel_vector_raddr_a,
    output logic         [     VREG_INDEX_BITS-1:0] pixel_vector_raddr_b,
    input  logic         [     LANES*LANE_BITS-1:0] vector_pixel_rdata_a,
    input  logic         [     LANES*LANE_BITS-1:0] vector_pixel_rdata_b,
    output logic                                    pixel_vector_write,
    output logic         [     VREG_INDEX_BITS-1:0] pixel_vector_waddr,
    output logic         [     LANES*LANE_BITS-1:0] pixel_vector_wdata,
    input  logic                                    host_pixel_gamma_write,
    input  logic         [GAMMA_HOST_ADDR_BITS-1:0] host_pixel_gamma_address,
    input  logic         [                    31:0] host_pixel_gamma_wdata,
    input  logic         [           LANE_BITS-1:0] host_pixel_gamma_zero_wdata,
    output logic                                    pixel_host_gamma_ready,
    input  logic                                    host_pixel_gamma_arm_write,
    input  logic                                    host_pixel_gamma_arm,
    output logic                                    pixel_host_gamma_armed,
    output logic                                    pixel_host_gamma_bank,
    output logic                                    pixel_host_gamma_swap,
    input  chroma_down_t                            host_pixel_chroma_down,
    input  chroma_up_t                              host_pixel_chroma_up,
    input  logic         [     LINE_WIDTH_BITS-1:0] host_pixel_line_width,
    output logic                                    pixel_trace_write,
    output logic         [     VREG_INDEX_BITS-1:0] pixel_trace_waddr,
    output logic         [     LANES*LANE_BITS-1:0] pixel_trace_wdata
);

  localparam int HalfLanes = LANES / 2;

  typedef logic [LANE_BITS-1:0] lane_t;

  logic                                             advance;
  logic                                             issue;
  logic                                             gamma_issue;
  logic                                             down_issue;
  logic                                             up_issue;
  logic                                             pack_issue;

  // gamma
  logic                                             tables_gamma_active_bank;
  logic                                             gamma_tables_read;
  logic                                             gamma_tables_read_bank;
  logic                                             gamma_tables_capture_bank;
  logic  [   GAMMA_COPIES-1:0][GAMMA_ADDR_BITS-1:0] gamma_tables_read_address;
  logic  [   GAMMA_COPIES-1:0][ GAMMA_ROW_BITS-1:0] tables_gamma_read_data;
  logic  [   GAMMA_TABLES-1:0][      LANE_BITS-1:0] tables_gamma_zero;
  logic                                             gamma_pixel_write;
  logic  [VREG_INDEX_BITS-1:0]                      gamma_pixel_waddr;
  logic  [LANES*LANE_BITS-1:0]                      gamma_pixel_wdata;

  // chroma
  logic                                             down_pixel_write;
  logic  [VREG_INDEX_BITS-1:0]                      down_pixel_waddr;
  logic  [LANES*LANE_BITS-1:0]                      down_pixel_wdata;
  logic                                             up_pixel_write;
  logic  [VREG_INDEX_BITS-1:0]                      up_pixel_waddr;
  logic  [LANES*LANE_BITS-1:0]                      up_pixel_wdata;

  // pack and unpack
  lane_t [          LANES-1:0]                      operand_a;
  lane_t [          LANES-1:0]                      operand_b;
  lane_t [          LANES-1:0]                      pack_result;
  lane_t [          LANES-1:0]                      pack_result_q;
  logic                                             pack_valid_q;
  logic                                             pack_clk;
  logic  [VREG_INDEX_BITS-1:0]                      pack_vd_q;
  logic                                             unused_reserved_e;

  assign advance = !scalar_core_stall;
  assign issue = scalar_pixel_issue_e && advance;
  assign gamma_issue = issue && (scalar_pixel_instr_e.op == POP_GAMMA);
  assign down_issue = issue && (scalar_pixel_instr_e.op == POP_DOWN);
  assign up_issue = issue && (scalar_pixel_instr_e.op == POP_UP);
  assign pack_issue = issue && (scalar_pixel_instr_e.op inside {POP_PACKLO, POP_PACKHI, POP_UNPACKY,
      POP_UNPACKC});

  assign unused_reserved_e = ^scalar_pixel_instr_e.reserved;

  assign pixel_vector_raddr_a = scalar_pixel_instr_e.va;
  assign pixel_vector_raddr_b = scalar_pixel_instr_e.vb;

  // gamma
  fbd_gamma_tables u_gamma_tables (
      .clk                           (clk),
      .system_rst_n                  (system_rst_n),
      .gamma_tables_read             (gamma_tables_read),
      .gamma_tables_read_bank        (gamma_tables_read_bank),
      .gamma_tables_read_address     (gamma_tables_read_address),
      .tables_gamma_read_data        (tables_gamma_read_data),
      .gamma_tables_capture_bank     (gamma_tables_capture_bank),
      .tables_gamma_zero             (tables_gamma_zero),
      .scalar_pixel_pop_frame_start_e(scalar_pixel_pop_frame_start_e && advance),
      .host_pixel_gamma_write        (host_pixel_gamma_write),
      .host_pixel_gamma_address      (host_pixel_gamma_address),
      .host_pixel_gamma_wdata        (host_pixel_gamma_wdata),
      .host_pixel_gamma_zero_wdata   (host_pixel_gamma_zero_wdata),
      .pixel_host_gamma_ready        (pixel_host_gamma_ready),
      .host_pixel_gamma_arm_write    (host_pixel_gamma_arm_write),
      .host_pixel_gamma_arm          (host_pixel_gamma_arm),
      .pixel_host_gamma_armed        (pixel_host_gamma_armed),
      .pixel_host_gamma_bank         (pixel_host_gamma_bank),
      .pixel_host_gamma_swap         (pixel_host_gamma_swap)
  );

  assign tables_gamma_active_bank = pixel_host_gamma_bank;

  fbd_gamma #(
      .LANES(LANES)
  ) u_gamma (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .test_mode                (test_mode),
      .scalar_core_stall        (scalar_core_stall),
      .pixel_gamma_issue_e      (gamma_issue),
      .pixel_gamma_table_e      (scalar_pixel_instr_e.table_index),
      .pixel_gamma_vd_e         (scalar_pixel_instr_e.vd),
      .vector_pixel_rdata_a     (vector_pixel_rdata_a),
      .tables_gamma_active_bank (tables_gamma_active_bank),
      .gamma_tables_read        (gamma_tables_read),
      .gamma_tables_read_bank   (gamma_tables_read_bank),
      .gamma_tables_read_address(gamma_tables_read_address),
      .gamma_tables_capture_bank(gamma_tables_capture_bank),
      .tables_gamma_read_data   (tables_gamma_read_data),
      .tables_gamma_zero        (tables_gamma_zero),
      .gamma_pixel_write        (gamma_pixel_write),
      .gamma_pixel_waddr        (gamma_pixel_waddr),
      .gamma_pixel_wdata        (gamma_pixel_wdata),
      .gamma_pixel_busy         (pixel_scalar_busy)
  );

  // chroma resampling
  fbd_chroma_down #(
      .LANES   (LANES),
      .MAX_LINE(MAX_LINE)
  ) u_chroma_down (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .test_mode              (test_mode),
      .scalar_core_stall      (scalar_core_stall),
      .pixel_down_issue_e     (down_issue),
      .pixel_down_line_start_e(scalar_pixel_instr_e.line_start),
      .pixel_down_vd_e        (scalar_pixel_instr_e.vd),
      .vector_pixel_rdata_a   (vector_pixel_rdata_a),
      .vector_pixel_rdata_b   (vector_pixel_rdata_b),
      .host_pixel_chroma_down (host_pixel_chroma_down),
      .host_pixel_line_width  (host_pixel_line_width),
      .down_pixel_write       (down_pixel_write),
      .down_pixel_waddr       (down_pixel_waddr),
      .down_pixel_wdata       (down_pixel_wdata)
  );

  fbd_chroma_up #(
      .LANES   (LANES),
      .MAX_LINE(MAX_LINE)
  ) u_chroma_up (
      .clk                  (clk),
      .rst_n                (rst_n),
      .test_mode            (test_mode),
      .scalar_core_stall    (scalar_core_stall),
      .pixel_up_issue_e     (up_issue),
      .pixel_up_line_start_e(scalar_pixel_instr_e.line_start),
      .pixel_up_component_e (scalar_pixel_instr_e.component),
      .pixel_up_vd_e        (scalar_pixel_instr_e.vd),
      .vector_pixel_rdata_a (vector_pixel_rdata_a),
      .host_pixel_chroma_up (host_pixel_chroma_up),
      .host_pixel_line_width(host_pixel_line_width),
      .up_pixel_write       (up_pixel_write),
      .up_pixel_waddr       (up_pixel_waddr),
      .up_pixel_wdata       (up_pixel_wdata)
  );

  // pack and unpack
  assign operand_a = vector_pixel_rdata_a;
  assign operand_b = vector_pixel_rdata_b;

  always_comb begin
    pack_result = '0;
    for (int pixel = 0; pixel < HalfLanes; pixel++) begin
      case (scalar_pixel_instr_e.op)
        POP_PACKLO: begin
          pack_result[2*pixel]   = operand_a[pixel];
          pack_result[2*pixel+1] = operand_b[pixel];
        end
        POP_PACKHI: begin
          pack_result[2*pixel]   = operand_a[HalfLanes+pixel];
          pack_result[2*pixel+1] = operand_b[HalfLanes+pixel];
        end
        POP_UNPACKY: begin
          pack_result[pixel] = operand_a[2*pixel];
          pack_result[HalfLanes+pixel] = operand_b[2*pixel];
        end
        default: begin
          pack_result[pixel] = operand_a[2*pixel+1];
          pack_result[HalfLanes+pixel] = operand_b[2*pixel+1];
        end
      endcase
    end
  end

  fbd_clock_gate u_clock_gate_pack (
      .clk        (clk),
      .enable     (pack_issue),
      .test_enable(test_mode),
      .gated_clk  (pack_clk)
  );

  always_ff @(posedge pack_clk) begin
    if (pack_issue) begin
      pack_result_q <= pack_result;
      pack_vd_q <= scalar_pixel_instr_e.vd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid_q <= 1'b0;
    end else if (advance) begin
      pack_valid_q <= pack_issue;
    end
  end

  // write port P; the scalar slot never issues two results into one cycle
  always_comb begin
    pixel_vector_write = 1'b0;
    pixel_vector_waddr = '0;
    pixel_vector_wdata = '0;
    if (gamma_pixel_write) begin
      pixel_vector_write = 1'b1;
      pixel_vector_waddr = gamma_pixel_waddr;
      pixel_vector_wdata = gamma_pixel_wdata;
    end else if (down_pixel_write) begin
      pixel_vector_write = 1'b1;
      pixel_vector_waddr = down_pixel_waddr;
      pixel_vector_wdata = down_pixel_wdata;
    end else if (up_pixel_write) begin
      pixel_vector_write = 1'b1;
      pixel_vector_waddr = up_pixel_waddr;
      pixel_vector_wdata = up_pixel_wdata;
    end else if (pack_valid_q && advance) begin
      pixel_vector_write = 1'b1;
      pixel_vector_waddr = pack_vd_q;
      pixel_vector_wdata = pack_result_q;
    end
  end

  assign pixel_trace_write = pixel_vector_write;
  assign pixel_trace_waddr = pixel_vector_waddr;
  assign pixel_trace_wdata = pixel_vector_wdata;

endmodule
