module fbd_fetch
  import fbd_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          scalar_fetch_start,
    input  logic    [        PC_BITS-1:0] scalar_fetch_start_pc,
    input  logic                          scalar_fetch_stop,
    input  logic                          scalar_fetch_stall,
    input  logic                          scalar_fetch_redirect_e,
    input  logic    [        PC_BITS-1:0] scalar_fetch_target_e,
    input  logic                          scalar_fetch_loop_push_e,
    input  logic    [        PC_BITS-1:0] scalar_fetch_loop_end_e,
    input  logic    [LOOP_COUNT_BITS-1:0] scalar_fetch_loop_count_e,
    output logic                          fetch_scalar_loop_fault_e,
    output cause_e                        fetch_scalar_loop_cause_e,
    output logic                          fetch_scalar_valid_e,
    output bundle_t                       fetch_scalar_bundle_e,
    output logic    [        PC_BITS-1:0] fetch_scalar_pc_e,
    output logic                          fetch_scalar_range_fault_e,
    input  logic                          host_fetch_imem_valid,
    input  logic                          host_fetch_imem_write,
    input  logic    [        PC_BITS-1:0] host_fetch_imem_address,
    input  logic    [    BUNDLE_BITS-1:0] host_fetch_imem_wdata,
    output logic                          fetch_host_imem_rvalid,
    output logic    [    BUNDLE_BITS-1:0] fetch_host_imem_rdata
);

  // Fetch addresses carry one bit above the instruction memory range. It is set once sequential
  // fetch runs past the last bundle and marks every later bundle as a range fault.
  localparam int unsigned FetchPcBits = PC_BITS + 1;
  localparam logic [FetchPcBits-1:0] LoopStartOffset = FetchPcBits'(BRANCH_DELAY_SLOTS + 1);

  logic                      running_q;
  logic    [FetchPcBits-1:0] fetch_pc_q;

  logic                      f2_valid_q;
  logic    [FetchPcBits-1:0] f2_pc_q;
  logic                      f2_fresh_q;
  logic                      f2_buffer_q;
  logic    [BUNDLE_BITS-1:0] hold_bundle_q;

  logic                      e_valid_q;
  logic    [FetchPcBits-1:0] e_pc_q;
  bundle_t                   e_bundle_q;

  logic                      host_read_q;

  logic                      pipeline_flush;
  logic                      fetch_advance;
  logic                      fetch_in_range;
  logic                      redirect;
  logic                      push_request;
  logic    [FetchPcBits-1:0] push_start;
  logic                      loop_back;
  logic    [    PC_BITS-1:0] loop_back_pc;
  logic                      inner_valid;
  logic    [    PC_BITS-1:0] inner_start;
  logic    [    PC_BITS-1:0] inner_end;
  logic                      inner_short;
  logic                      buffer_read;
  logic                      buffer_bypass;
  logic    [BUNDLE_BITS-1:0] buffer_read_data;
  logic                      imem_fetch_read;
  logic                      fetch_launch;
  logic    [FetchPcBits-1:0] pc_increment;
  logic    [FetchPcBits-1:0] pc_next;
  logic                      host_access;
  logic                      imem_ce;
  logic                      imem_we;
  logic    [    PC_BITS-1:0] imem_address;
  logic    [BUNDLE_BITS-1:0] imem_rdata;
  logic    [BUNDLE_BITS-1:0] f2_bundle;
  logic                      issue_load;
  logic                      hold_load;

  // stage control
  assign pipeline_flush = scalar_fetch_start || scalar_fetch_stop;
  assign fetch_advance = running_q && !scalar_fetch_stall && !pipeline_flush;
  assign fetch_in_range = !fetch_pc_q[PC_BITS];
  assign redirect = scalar_fetch_redirect_e && e_valid_q;
  assign push_request = scalar_fetch_loop_push_e && e_valid_q;
  assign push_start = e_pc_q + LoopStartOffset;

  fbd_loop_stack u_loop_stack (
      .clk            (clk),
      .rst_n          (rst_n),
      .stack_clear    (scalar_fetch_start),
      .fetch_present  (running_q),
      .fetch_advance  (fetch_advance),
      .fetch_pc       (fetch_pc_q),
      .redirect       (redirect),
      .redirect_target(scalar_fetch_target_e),
      .push_request   (push_request),
      .push_start     (push_start),
      .push_end       (scalar_fetch_loop_end_e),
      .push_count     (scalar_fetch_loop_count_e),
      .loop_back      (loop_back),
      .loop_back_pc   (loop_back_pc),
      .push_fault     (fetch_scalar_loop_fault_e),
      .push_cause     (fetch_scalar_loop_cause_e),
      .inner_valid    (inner_valid),
      .inner_start    (inner_start),
      .inner_end      (inner_end),
      .inner_short    (inner_short)
  );

  fbd_loop_buffer u_loop_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .capture_reset   (scalar_fetch_start),
      .lookup_enable   (fetch_advance),
      .fetch_pc        (fetch_pc_q),
      .inner_valid     (inner_valid),
      .inner_start     (inner_start),
      .inner_end       (inner_end),
      .inner_short     (inner_short),
      .fill_data       (imem_rdata),
      .buffer_read     (buffer_read),
      .buffer_bypass   (buffer_bypass),
      .buffer_read_data(buffer_read_data)
  );

  // F1: next address
  assign pc_increment = {
    fetch_pc_q[PC_BITS] | (&fetch_pc_q[PC_BITS-1:0]), fetch_pc_q[PC_BITS-1:0] + 1'b1
  };

  always_comb begin
    if (redirect) begin
      pc_next = {1'b0, scalar_fetch_target_e};
    end else if (loop_back) begin
      pc_next = {1'b0, loop_back_pc};
    end else begin
      pc_next = pc_increment;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (scalar_fetch_start) begin
      running_q <= 1'b1;
    end else if (scalar_fetch_stop) begin
      running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pc_q <= '0;
    end else if (scalar_fetch_start) begin
      fetch_pc_q <= {1'b0, scalar_fetch_start_pc};
    end else if (fetch_advance) begin
      fetch_pc_q <= pc_next;
    end
  end

  // F1: macro reads
  assign imem_fetch_read = fetch_advance && fetch_in_range && !buffer_read && !buffer_bypass;
  assign fetch_launch = imem_fetch_read || buffer_read;

  assign host_access = host_fetch_imem_valid && !running_q;
  assign imem_ce = host_access || imem_fetch_read;
  assign imem_we = host_access && host_fetch_imem_write;
  assign imem_address = host_access ? host_fetch_imem_address : fetch_pc_q[PC_BITS-1:0];

  fbd_ram_sp #(
      .DEPTH(IMEM_DEPTH),
      .WIDTH(BUNDLE_BITS)
  ) u_imem (
      .clk  (clk),
      .ce   (imem_ce),
      .we   (imem_we),
      .addr (imem_address),
      .wdata(host_fetch_imem_wdata),
      .rdata(imem_rdata)
  );

  // F2: capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q  <= 1'b0;
      f2_fresh_q  <= 1'b0;
      f2_buffer_q <= 1'b0;
    end else begin
      f2_fresh_q  <= fetch_launch;
      f2_buffer_q <= buffer_read;
      if (pipeline_flush) begin
        f2_valid_q <= 1'b0;
      end else if (fetch_advance) begin
        f2_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_advance) begin
      f2_pc_q <= fetch_pc_q;
    end
  end

  always_comb begin
    if (f2_pc_q[PC_BITS]) begin
      f2_bundle = '0;
    end else if (!f2_fresh_q) begin
      f2_bundle = hold_bundle_q;
    end else if (f2_buffer_q) begin
      f2_bundle = buffer_read_data;
    end else begin
      f2_bundle = imem_rdata;
    end
  end

  // A read launched last cycle lands in the hold register when the issue register is frozen,
  // because the macro output is lost after the next cycle.
  assign hold_load = f2_fresh_q && (scalar_fetch_stall || buffer_bypass);

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_bundle_q <= f2_bundle;
    end
  end

  // issue register
  assign issue_load = f2_valid_q && !scalar_fetch_stall && !pipeline_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
    end else if (pipeline_flush) begin
      e_valid_q <= 1'b0;
    end else if (!scalar_fetch_stall) begin
      e_valid_q <= f2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      e_pc_q     <= f2_pc_q;
      e_bundle_q <= f2_bundle;
    end
  end

  assign fetch_scalar_valid_e = e_valid_q;
  assign fetch_scalar_bundle_e = e_bundle_q;
  assign fetch_scalar_pc_e = e_pc_q[PC_BITS-1:0];
  assign fetch_scalar_range_fault_e = e_valid_q && e_pc_q[PC_BITS];

  // host access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_read_q <= 1'b0;
    end else begin
      host_read_q <= host_access && !host_fetch_imem_write;
    end
  end

  assign fetch_host_imem_rvalid = host_read_q;
  assign fetch_host_imem_rdata  = imem_rdata;

endmodule
