module fbd_axil_slave
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXIL_ADDR_BITS-1:0] s_axil_awaddr,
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
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic [  AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [                 1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,

    output logic                        slave_host_access_valid,
    output logic                        slave_host_access_write,
    output logic [  AXIL_ADDR_BITS-1:0] slave_host_access_address,
    output logic [  AXIL_DATA_BITS-1:0] slave_host_access_wdata,
    output logic [AXIL_DATA_BITS/8-1:0] slave_host_access_strobe,
    input  logic                        host_slave_access_done,
    input  logic                        host_slave_access_error,
    input  logic [  AXIL_DATA_BITS-1:0] host_slave_access_rdata
);

  logic                        ready_q;

  logic                        aw_held_q;
  logic [  AXIL_ADDR_BITS-1:0] aw_address_q;
  logic                        w_held_q;
  logic [  AXIL_DATA_BITS-1:0] w_data_q;
  logic [AXIL_DATA_BITS/8-1:0] w_strobe_q;
  logic                        b_valid_q;
  logic [                 1:0] b_resp_q;

  logic                        ar_held_q;
  logic [  AXIL_ADDR_BITS-1:0] ar_address_q;
  logic                        read_active_q;
  logic                        r_valid_q;
  logic [                 1:0] r_resp_q;
  logic [  AXIL_DATA_BITS-1:0] r_data_q;

  logic                        write_pending;
  logic                        read_pending;
  logic                        select_read;
  logic                        write_done;
  logic                        read_done;

  // no channel is ready until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_axil_awready = ready_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready = ready_q && !w_held_q && !b_valid_q;
  assign s_axil_arready = ready_q && !ar_held_q && !r_valid_q;

  // one access per cycle, a started read keeps the port until it is answered
  assign write_pending = aw_held_q && w_held_q;
  assign read_pending = ar_held_q;
  assign select_read = read_active_q || (read_pending && !write_pending);

  assign slave_host_access_valid = write_pending || read_pending;
  assign slave_host_access_write = !select_read;
  assign slave_host_access_address = select_read ? ar_address_q : aw_address_q;
  assign slave_host_access_wdata = w_data_q;
  assign slave_host_access_strobe = w_strobe_q;

  assign write_done = slave_host_access_valid && !select_read && host_slave_access_done;
  assign read_done = slave_host_access_valid && select_read && host_slave_access_done;

  // write channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (s_axil_awvalid && s_axil_awready) begin
      aw_held_q <= 1'b1;
    end else if (write_done) begin
      aw_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (s_axil_wvalid && s_axil_wready) begin
      w_held_q <= 1'b1;
    end else if (write_done) begin
      w_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_address_q <= s_axil_awaddr;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q   <= s_axil_wdata;
      w_strobe_q <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else if (write_done) begin
      b_valid_q <= 1'b1;
      b_resp_q  <= host_slave_access_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (s_axil_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;

  // read channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      ar_held_q <= 1'b1;
    end else if (read_done) begin
      ar_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_address_q <= s_axil_araddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
    end else begin
      read_active_q <= slave_host_access_valid && select_read && !host_slave_access_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= AXI_RESP_OKAY;
    end else if (read_done) begin
      r_valid_q <= 1'b1;
      r_resp_q  <= host_slave_access_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (s_axil_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_done) begin
      r_data_q <= host_slave_access_error ? '0 : host_slave_access_rdata;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rresp  = r_resp_q;
  assign s_axil_rdata  = r_data_q;

endmodule
