module fbd_host_dmem
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        slave_dmem_valid,
    input  logic                        slave_dmem_write,
    input  logic [  AXIL_ADDR_BITS-1:0] slave_dmem_address,
    input  logic [  AXIL_DATA_BITS-1:0] slave_dmem_wdata,
    input  logic [AXIL_DATA_BITS/8-1:0] slave_dmem_strobe,
    input  logic [  AXIL_DATA_BITS-1:0] regs_dmem_faa_addend,
    output logic                        dmem_slave_done,
    output logic                        dmem_slave_error,
    output logic [  AXIL_DATA_BITS-1:0] dmem_slave_rdata,

    output logic     host_dmem_req_valid,
    output mem_req_t host_dmem_req,
    input  logic     dmem_host_req_ready,
    input  logic     dmem_host_rsp_valid,
    input  mem_rsp_t dmem_host_rsp
);

  localparam int unsigned ALIAS_BITS = $clog2(SYNC_BYTES);
  localparam logic [DMEM_ADDR_BITS-1:0] SyncBase = DMEM_ADDR_BITS'(SYNC_BASE);

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_REQUEST,
    ACCESS_WAIT
  } access_state_e;

  access_state_e                      state_q;
  access_state_e                      state_next;
  mem_op_e                            op_q;
  logic          [DMEM_ADDR_BITS-1:0] address_q;
  logic          [AXIL_DATA_BITS-1:0] wdata_q;

  logic                               atomic_alias;
  logic                               add_alias;
  logic                               start;
  logic                               refuse;
  logic                               launch;
  mem_op_e                            op_r;
  logic          [DMEM_ADDR_BITS-1:0] address_r;
  logic          [AXIL_DATA_BITS-1:0] wdata_r;
  logic                               unused_bits;

  // window decode, the caller passes only data memory and alias accesses
  assign atomic_alias = slave_dmem_address[AXIL_ADDR_BITS-1:ALIAS_BITS+1] ==
      HOST_TAS_BASE[AXIL_ADDR_BITS-1:ALIAS_BITS+1];
  assign add_alias = atomic_alias && slave_dmem_address[ALIAS_BITS] == HOST_FAA_BASE[ALIAS_BITS];

  // the memory has no byte mask, so a partial write is refused, as is any alias write
  assign start = slave_dmem_valid && state_q == ACCESS_IDLE;
  assign refuse = start && slave_dmem_write && (atomic_alias || slave_dmem_strobe != '1);
  assign launch = start && !refuse;

  always_comb begin
    if (slave_dmem_write) begin
      op_r = MEM_WRITE;
    end else if (add_alias) begin
      op_r = MEM_FAA;
    end else if (atomic_alias) begin
      op_r = MEM_TAS;
    end else begin
      op_r = MEM_READ;
    end
  end

  assign address_r = atomic_alias ?
      SyncBase | DMEM_ADDR_BITS'({slave_dmem_address[ALIAS_BITS-1:2], 2'b00}) :
      {slave_dmem_address[DMEM_ADDR_BITS-1:2], 2'b00};
  assign wdata_r = add_alias ? regs_dmem_faa_addend : slave_dmem_wdata;

  // request register
  always_ff @(posedge clk) begin
    if (launch) begin
      op_q      <= op_r;
      address_q <= address_r;
      wdata_q   <= wdata_r;
    end
  end

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ACCESS_IDLE: begin
        if (launch) state_next = ACCESS_REQUEST;
      end
      ACCESS_REQUEST: begin
        if (dmem_host_req_ready) state_next = ACCESS_WAIT;
      end
      ACCESS_WAIT: begin
        if (dmem_host_rsp_valid) state_next = ACCESS_IDLE;
      end
      default: state_next = ACCESS_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACCESS_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  assign host_dmem_req_valid = state_q == ACCESS_REQUEST;
  assign host_dmem_req.op = op_q;
  assign host_dmem_req.size = MEM_WORD;
  assign host_dmem_req.addr = address_q;
  assign host_dmem_req.wdata = DMEM_VECTOR_BITS'(wdata_q);

  // the slave holds the access until the memory answers
  assign dmem_slave_done = refuse || (state_q == ACCESS_WAIT && dmem_host_rsp_valid);
  assign dmem_slave_error = refuse;
  assign dmem_slave_rdata = dmem_host_rsp.rdata[AXIL_DATA_BITS-1:0];

  assign unused_bits = ^{dmem_host_rsp.rdata[DMEM_VECTOR_BITS-1:AXIL_DATA_BITS], slave_dmem_address[1:0]};

endmodule
