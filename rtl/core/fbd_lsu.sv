module fbd_lsu
  import fbd_pkg::*;
  import fbd_scalar_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input scalar_decode_t                       scalar_decode_e,
    input logic           [      SREG_BITS-1:0] ra_value_e,
    input logic           [      SREG_BITS-1:0] rb_value_e,
    input logic           [               15:0] imm_e,
    input logic           [                4:0] rd_e,
    input logic           [LANES*LANE_BITS-1:0] vector_data_e,
    input logic           [        PC_BITS-1:0] pc_e,
    input logic           [      SREG_BITS-1:0] mod_base,
    input logic           [      SREG_BITS-1:0] mod_size,

    input logic access_issue_e,
    input logic port_advance,

    output logic                 misaligned_e,
    output logic                 range_fault_e,
    output logic                 region_fault_e,
    output logic [SREG_BITS-1:0] update_value_e,

    output logic                       port_busy,
    output logic [PORT_COUNT_BITS-1:0] port_count,
    output logic                       port_bound,
    output logic [        PC_BITS-1:0] port_pc,

    output logic                       load_pending,
    output logic                       load_vector,
    output logic [VREG_INDEX_BITS-1:0] load_index,

    output logic                       srf_write_b,
    output logic [SREG_INDEX_BITS-1:0] srf_index_b,
    output logic [      SREG_BITS-1:0] srf_data_b,
    output logic                       vrf_write_l,
    output logic [VREG_INDEX_BITS-1:0] vrf_index_l,
    output logic [LANES*LANE_BITS-1:0] vrf_data_l,

    output logic     scalar_dmem_req_valid,
    output mem_req_t scalar_dmem_req,
    input  logic     dmem_scalar_req_ready,
    input  logic     dmem_scalar_rsp_valid,
    input  mem_rsp_t dmem_scalar_rsp
);

  localparam int unsigned VREG_BITS = LANES * LANE_BITS;
  localparam int unsigned VBYTES = 2 * LANES;
  localparam int unsigned VBYTES_BITS = $clog2(VBYTES);

  logic unused_decode_e;

  assign unused_decode_e = ^{scalar_decode_e.illegal, scalar_decode_e.alu, scalar_decode_e.alu_function,
      scalar_decode_e.alu_operand, scalar_decode_e.csrr, scalar_decode_e.csrw,
      scalar_decode_e.branch, scalar_decode_e.branch_condition, scalar_decode_e.loop,
      scalar_decode_e.loop_register, scalar_decode_e.halt, scalar_decode_e.wfl,
      scalar_decode_e.wff, scalar_decode_e.pop, scalar_decode_e.push, scalar_decode_e.adv,
      scalar_decode_e.mem, scalar_decode_e.mem_update};

  // address generation
  //
  // The wrapped values and the region compares add ra to offsets prepared from the immediate and the
  // region registers, so that every result is one add after the register read. The sums are equal
  // modulo 2^32 to the stepped address minus or plus the size, limit or base.
  logic [SREG_BITS-1:0] offset_e;
  logic [SREG_BITS-1:0] sum_e;
  logic [SREG_BITS-1:0] address_e;
  logic [SREG_BITS-1:0] mod_limit;
  logic [SREG_BITS-1:0] down_offset_e;
  logic [SREG_BITS-1:0] up_offset_e;
  logic [SREG_BITS-1:0] limit_offset_e;
  logic [SREG_BITS-1:0] base_offset_e;
  logic [SREG_BITS-1:0] wrap_down_e;
  logic [SREG_BITS-1:0] wrap_up_e;
  logic [SREG_BITS-1:0] limit_difference_e;
  logic [SREG_BITS-1:0] base_difference_e;
  logic                 above_region_e;
  logic                 below_region_e;

  assign offset_e = {{(SREG_BITS - 16) {imm_e[15]}}, imm_e};
  assign sum_e = SREG_BITS'(prefix_add(ra_value_e, offset_e, 1'b0));
  assign address_e = scalar_decode_e.mem_offset ? sum_e : ra_value_e;

  // modulo wrap, compared signed so that a step below a region based at zero wraps up
  assign mod_limit = SREG_BITS'(prefix_add(mod_base, mod_size, 1'b0));
  assign down_offset_e = SREG_BITS'(prefix_add(offset_e, ~mod_size, 1'b1));
  assign up_offset_e = SREG_BITS'(prefix_add(offset_e, mod_size, 1'b0));
  assign limit_offset_e = SREG_BITS'(prefix_add(offset_e, ~mod_limit, 1'b1));
  assign base_offset_e = SREG_BITS'(prefix_add(offset_e, ~mod_base, 1'b1));
  assign wrap_down_e = SREG_BITS'(prefix_add(ra_value_e, down_offset_e, 1'b0));
  assign wrap_up_e = SREG_BITS'(prefix_add(ra_value_e, up_offset_e, 1'b0));
  assign limit_difference_e = SREG_BITS'(prefix_add(ra_value_e, limit_offset_e, 1'b0));
  assign base_difference_e = SREG_BITS'(prefix_add(ra_value_e, base_offset_e, 1'b0));
  assign above_region_e = !less_signed(
      sum_e[SREG_BITS-1], mod_limit[SREG_BITS-1], limit_difference_e[SREG_BITS-1]
  );
  assign below_region_e = less_signed(
      sum_e[SREG_BITS-1], mod_base[SREG_BITS-1], base_difference_e[SREG_BITS-1]
  );

  always_comb begin
    if (!scalar_decode_e.mem_modulo) update_value_e = sum_e;
    else if (above_region_e) update_value_e = wrap_down_e;
    else if (below_region_e) update_value_e = wrap_up_e;
    else update_value_e = sum_e;
  end

  // address checks
  logic in_sync_window_e;

  assign misaligned_e = scalar_decode_e.mem_vector ? address_e[VBYTES_BITS-1:0] != '0 :
      address_e[1:0] != '0;
  assign range_fault_e = address_e[SREG_BITS-1:DMEM_ADDR_BITS] != '0;
  assign in_sync_window_e = address_e[DMEM_ADDR_BITS-1:0] >= DMEM_ADDR_BITS'(SYNC_BASE);
  assign region_fault_e = scalar_decode_e.mem_sync != in_sync_window_e;

  // port counter, frozen only by stream stalls
  logic [PORT_COUNT_BITS-1:0] count_q;
  logic                       count_end;

  assign count_end = count_q == PORT_COUNT_BITS'(1) && port_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (access_issue_e) begin
      count_q <= scalar_decode_e.mem_latency - PORT_COUNT_BITS'(1);
    end else if (count_q != '0 && port_advance) begin
      count_q <= count_q - PORT_COUNT_BITS'(1);
    end
  end

  assign port_busy  = count_q != '0;
  assign port_count = count_q;

  // access held in the port
  logic                       load_q;
  logic                       vector_q;
  logic [VREG_INDEX_BITS-1:0] index_q;
  logic [        PC_BITS-1:0] pc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else if (access_issue_e) begin
      load_q <= scalar_decode_e.mem_load;
    end
  end

  always_ff @(posedge clk) begin
    if (access_issue_e) begin
      vector_q <= scalar_decode_e.mem_vector;
      index_q  <= rd_e;
      pc_q     <= pc_e;
    end
  end

  assign load_pending = load_q && port_busy;
  assign load_vector  = vector_q;
  assign load_index   = index_q;
  assign port_pc      = pc_q;

  // request register
  logic     request_valid_q;
  mem_req_t request_e;

  always_comb begin
    request_e.op   = scalar_decode_e.mem_op;
    request_e.size = scalar_decode_e.mem_vector ? MEM_VECTOR : MEM_WORD;
    request_e.addr = address_e[DMEM_ADDR_BITS-1:0];
    if (scalar_decode_e.mem_vector) begin
      request_e.wdata = DMEM_VECTOR_BITS'(vector_data_e);
    end else begin
      request_e.wdata = DMEM_VECTOR_BITS'(rb_value_e);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (access_issue_e) begin
      request_valid_q <= 1'b1;
    end else if (dmem_scalar_req_ready || count_end) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (access_issue_e) begin
      scalar_dmem_req <= request_e;
    end
  end

  assign scalar_dmem_req_valid = request_valid_q;

  // response held until the latency ends
  logic                 response_held_q;
  logic                 response_capture;
  logic                 response_present;
  logic [SREG_BITS-1:0] response_word_q;
  logic [VREG_BITS-1:0] response_vector_q;

  assign response_capture = dmem_scalar_rsp_valid && port_busy && !response_held_q;
  assign response_present = response_held_q || response_capture;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_held_q <= 1'b0;
    end else if (access_issue_e || count_end) begin
      response_held_q <= 1'b0;
    end else if (response_capture) begin
      response_held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (response_capture && load_q && !vector_q) begin
      response_word_q <= dmem_scalar_rsp.rdata[SREG_BITS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (response_capture && load_q && vector_q) begin
      response_vector_q <= dmem_scalar_rsp.rdata[VREG_BITS-1:0];
    end
  end

  // completion
  assign port_bound  = count_end && !response_present;

  assign srf_write_b = count_end && response_present && load_q && !vector_q;
  assign srf_index_b = index_q[SREG_INDEX_BITS-1:0];
  assign srf_data_b  = response_held_q ? response_word_q : dmem_scalar_rsp.rdata[SREG_BITS-1:0];

  assign vrf_write_l = count_end && response_present && load_q && vector_q;
  assign vrf_index_l = index_q;
  assign vrf_data_l  = response_held_q ? response_vector_q : dmem_scalar_rsp.rdata[VREG_BITS-1:0];

endmodule
