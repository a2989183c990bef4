module fbd_tnr_output_write
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE   = MAX_LINE_DEFAULT,
    parameter int unsigned DATA_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,
    input logic units_clear,

    // system memory writes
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

    // reference lines from the output buffers
    input  logic                         output_write_frame_start,
    input  logic [FRAME_NUMBER_BITS-1:0] output_write_frame_number,
    input  logic                         output_write_job_valid,
    input  logic [    AXI_ADDR_BITS-1:0] output_write_job_address,
    input  logic [        BEAT_BITS-1:0] output_write_job_last_beat,
    input  logic [         ROW_BITS-1:0] output_write_job_row,
    input  logic [FRAME_NUMBER_BITS-1:0] output_write_job_frame,
    output logic                         write_output_job_ready,
    input  logic                         output_write_data_valid,
    input  logic [  BEAT_PIXEL_BITS-1:0] output_write_data,
    output logic [ $clog2(DATA_DEPTH):0] write_output_data_free,

    // motion field rows
    input  logic              motion_output_vector_valid,
    input  vector_out_t       motion_output_vector,
    output logic        [1:0] write_output_vector_busy,

    // status and progress
    output logic                                   output_host_write_error,
    output logic [AXI_ADDR_BITS-1:0]               output_host_write_error_address,
    output logic                                   output_host_drain_busy,
    output logic                                   write_output_busy,
    output logic [   COUNT_BITS-1:0]               output_fetch_line_count,
    output logic [              1:0]               output_fetch_line_error_valid,
    output logic [              1:0][ROW_BITS-1:0] output_fetch_line_error_row,
    output logic [   COUNT_BITS-1:0]               output_fetch_vector_count,
    output logic [              1:0]               output_fetch_vector_error_valid,
    output logic [              1:0][ROW_BITS-1:0] output_fetch_vector_error_row
);

  localparam int unsigned VectorDepth = (MAX_LINE / 32 > 256) ? MAX_LINE / 32 : 256;
  localparam int unsigned VectorAddressBits = $clog2(VectorDepth);
  localparam int unsigned VectorBeatBits = VectorAddressBits - 1;
  localparam int unsigned VectorIndexBits = $clog2(VECTORS_PER_BEAT);
  localparam int unsigned BurstBits = $clog2(BURST_BEATS_MAX);
  localparam int unsigned OutstandingDepth = 32;
  localparam int unsigned OutstandingCountBits = $clog2(OutstandingDepth) + 1;
  localparam int unsigned OwedDepth = 16;
  localparam int unsigned OwedCountBits = $clog2(OwedDepth) + 1;
  localparam int unsigned LineJobDepth = 4;
  localparam int unsigned LineJobCountBits = $clog2(LineJobDepth) + 1;
  localparam int unsigned DataCountBits = $clog2(DATA_DEPTH) + 1;
  localparam int unsigned VectorReadDepth = 4;
  localparam int unsigned VectorReadCountBits = $clog2(VectorReadDepth) + 1;
  localparam int unsigned BeatAddressShift = $clog2(AXI_BEAT_BYTES);
  localparam logic [2:0] BurstSize = 3'($clog2(AXI_BEAT_BYTES));
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef enum logic {
    KIND_LINE,
    KIND_VECTOR
  } write_kind_e;

  // a reference line to be written
  typedef struct packed {
    logic [AXI_ADDR_BITS-1:0]     address;
    logic [BEAT_BITS-1:0]         last_beat;
    logic [ROW_BITS-1:0]          row;
    logic [FRAME_NUMBER_BITS-1:0] frame;
  } line_job_t;

  // a burst whose W beats are owed
  typedef struct packed {
    write_kind_e               kind;
    logic [BurstBits-1:0]      length;
    logic                      area_last;
    logic                      area;
    logic [VectorBeatBits-1:0] start;
  } data_entry_t;

  // a burst whose response is owed
  typedef struct packed {
    write_kind_e                  kind;
    logic                         job_last;
    logic [AXI_ADDR_BITS-1:0]     address;
    logic [ROW_BITS-1:0]          row;
    logic [FRAME_NUMBER_BITS-1:0] frame;
  } response_entry_t;

  // line jobs
  line_job_t                                                         line_job_in;
  line_job_t                                                         line_job;
  logic                                                              line_job_valid;
  logic                                                              line_job_pop;
  logic            [    LineJobCountBits-1:0]                        line_job_count;
  logic            [    LineJobCountBits-1:0]                        line_job_free;

  // line data
  logic                                                              data_valid;
  logic                                                              data_pop;
  logic            [     BEAT_PIXEL_BITS-1:0]                        data_head;
  logic            [       DataCountBits-1:0]                        data_count;
  logic                                                              data_push_ready;

  // vector packing
  logic                                                              pack_clk;
  logic            [    VECTORS_PER_BEAT-1:0][      VECTOR_BITS-1:0] pack_q;
  logic            [    VECTORS_PER_BEAT-1:0][      VECTOR_BITS-1:0] pack_beat;
  logic            [     VectorIndexBits-1:0]                        pack_index_q;
  logic            [      VectorBeatBits-1:0]                        pack_beat_q;
  logic                                                              pack_area_q;
  logic                                                              pack_full;
  logic                                                              vector_write_valid_q;
  logic            [   VectorAddressBits-1:0]                        vector_write_address_q;
  logic            [           AXIS_BITS-1:0]                        vector_write_data_q;

  // vector rows waiting for their bursts
  logic            [                     1:0]                        vector_pending_q;
  logic            [                     1:0]                        vector_busy_q;
  logic                                                              vector_issue_area_q;
  logic            [       AXI_ADDR_BITS-1:0]                        vector_address_q       [2];
  logic            [      VectorBeatBits-1:0]                        vector_last_beat_q     [2];
  logic            [            ROW_BITS-1:0]                        vector_row_q           [2];
  logic            [   FRAME_NUMBER_BITS-1:0]                        vector_frame_q         [2];
  logic            [                     1:0]                        vector_write_q;

  // vector memory
  logic                                                              vector_ram_clk;
  logic                                                              vector_ram_enable;
  logic            [   VectorAddressBits-1:0]                        vector_read_address;
  logic            [           AXIS_BITS-1:0]                        vector_ram_write_data;
  logic            [           AXIS_BITS-1:0]                        vector_read_data;
  logic                                                              vector_read;
  logic                                                              vector_read_valid_q;
  logic            [             BurstBits:0]                        vector_read_count_q;
  logic                                                              vector_fifo_valid;
  logic                                                              vector_fifo_pop;
  logic            [           AXIS_BITS-1:0]                        vector_fifo_head;
  logic            [ VectorReadCountBits-1:0]                        vector_fifo_count;
  logic            [ VectorReadCountBits-1:0]                        vector_fifo_free;
  logic                                                              vector_fifo_push_ready;

  // burst generation
  logic                                                              job_active_q;
  write_kind_e                                                       job_kind_q;
  logic            [       AXI_ADDR_BITS-1:0]                        job_address_q;
  logic            [           BEAT_BITS-1:0]                        job_last_beat_q;
  logic            [           BEAT_BITS-1:0]                        job_beat_q;
  logic            [            ROW_BITS-1:0]                        job_row_q;
  logic            [   FRAME_NUMBER_BITS-1:0]                        job_frame_q;
  logic                                                              job_area_q;
  logic                                                              vector_take;
  logic                                                              job_start_vector;
  logic                                                              job_start_line;
  logic            [           BEAT_BITS-1:0]                        job_remaining;
  logic                                                              job_burst_last;
  logic                                                              burst_issue;
  logic                                                              aw_clk;
  logic                                                              awvalid_q;
  data_entry_t                                                       aw_data_q;
  response_entry_t                                                   aw_response_q;
  logic                                                              aw_accept;

  // W channel
  logic                                                              data_queue_ready;
  logic                                                              data_queue_valid;
  data_entry_t                                                       data_queue_head;
  logic            [       OwedCountBits-1:0]                        data_queue_count;
  logic            [       OwedCountBits-1:0]                        data_queue_free;
  logic            [           BurstBits-1:0]                        w_beat_q;
  logic                                                              w_beat_last;
  logic                                                              w_source_valid;
  logic                                                              w_load;
  logic                                                              w_clk;
  logic                                                              wvalid_q;
  logic            [       AXI_DATA_BITS-1:0]                        wdata_q;
  logic                                                              wstrb_q;
  logic                                                              wlast_q;
  logic            [       AXI_DATA_BITS-1:0]                        line_container_data;

  // B channel
  logic                                                              response_ready;
  logic                                                              response_valid;
  response_entry_t                                                   response_head;
  logic            [OutstandingCountBits-1:0]                        response_count;
  logic            [OutstandingCountBits-1:0]                        response_free;
  logic                                                              bready_q;
  logic                                                              response_take;
  logic                                                              response_error;
  logic                                                              write_error_q;
  logic            [       AXI_ADDR_BITS-1:0]                        write_error_address_q;
  logic            [          COUNT_BITS-1:0]                        line_count_q;
  logic            [          COUNT_BITS-1:0]                        vector_count_q;
  logic            [                     1:0]                        line_error_valid_q;
  logic            [                     1:0][         ROW_BITS-1:0] line_error_row_q;
  logic            [                     1:0]                        vector_error_valid_q;
  logic            [                     1:0][         ROW_BITS-1:0] vector_error_row_q;
  logic            [                     1:0][FRAME_NUMBER_BITS-1:0] line_error_frame_q;
  logic            [                     1:0][FRAME_NUMBER_BITS-1:0] vector_error_frame_q;
  logic                                                              response_parity;
  logic                                                              line_error_record;
  logic                                                              vector_error_record;
  logic                                                              vector_frame_start;
  logic                                                              unused_signals;

  // line jobs from the buffer reads
  assign line_job_in = '{
          address: output_write_job_address,
          last_beat: output_write_job_last_beat,
          row: output_write_job_row,
          frame: output_write_job_frame
      };

  fbd_fifo #(
      .WIDTH($bits(line_job_t)),
      .DEPTH(LineJobDepth)
  ) u_line_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (units_clear),
      .push_valid(output_write_job_valid && !units_clear),
      .push_ready(write_output_job_ready),
      .push_data (line_job_in),
      .pop_valid (line_job_valid),
      .pop_ready (line_job_pop),
      .pop_data  (line_job),
      .count     (line_job_count),
      .free_count(line_job_free)
  );

  // line data in step with the m_axis beats
  fbd_fifo #(
      .WIDTH(BEAT_PIXEL_BITS),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (units_clear),
      .push_valid(output_write_data_valid && !units_clear),
      .push_ready(data_push_ready),
      .push_data (output_write_data),
      .pop_valid (data_valid),
      .pop_ready (data_pop),
      .pop_data  (data_head),
      .count     (data_count),
      .free_count(write_output_data_free)
  );

  // vector packing, eight to a beat, the row's last beat padded with zeros
  assign pack_full = pack_index_q == VectorIndexBits'(VECTORS_PER_BEAT - 1) ||
      motion_output_vector.last_in_row;
  assign vector_frame_start = motion_output_vector_valid && pack_index_q == '0 &&
      pack_beat_q == '0 && motion_output_vector.row == '0;

  always_comb begin
    for (int index = 0; index < VECTORS_PER_BEAT; index++) begin
      if (VectorIndexBits'(index) < pack_index_q) begin
        pack_beat[index] = pack_q[index];
      end else if (VectorIndexBits'(index) == pack_index_q) begin
        pack_beat[index] = motion_output_vector.vector;
      end else begin
        pack_beat[index] = '0;
      end
    end
  end

  fbd_clock_gate u_clock_gate_pack (
      .clk        (clk),
      .enable     (motion_output_vector_valid),
      .test_enable(test_mode),
      .gated_clk  (pack_clk)
  );

  always_ff @(posedge pack_clk) begin
    if (motion_output_vector_valid) begin
      pack_q[pack_index_q] <= motion_output_vector.vector;
      vector_write_address_q <= {pack_area_q, pack_beat_q};
      vector_write_data_q <= pack_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_index_q <= '0;
      pack_beat_q <= '0;
      pack_area_q <= 1'b0;
      vector_write_valid_q <= 1'b0;
    end else if (units_clear) begin
      pack_index_q <= '0;
      pack_beat_q <= '0;
      pack_area_q <= 1'b0;
      vector_write_valid_q <= 1'b0;
    end else begin
      vector_write_valid_q <= motion_output_vector_valid && pack_full && motion_output_vector.write;
      if (motion_output_vector_valid) begin
        pack_index_q <= pack_full ? '0 : pack_index_q + 1'b1;
        if (motion_output_vector.last_in_row) begin
          pack_beat_q <= '0;
          pack_area_q <= !pack_area_q;
        end else if (pack_full) begin
          pack_beat_q <= pack_beat_q + 1'b1;
        end
      end
    end
  end

  // rows take their turn in row order, and a row that writes nothing frees its
  // area only at its turn to keep the areas in step with the output buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_pending_q <= '0;
      vector_busy_q <= '0;
      vector_write_q <= '0;
      vector_issue_area_q <= 1'b0;
      vector_address_q[0] <= '0;
      vector_address_q[1] <= '0;
      vector_last_beat_q[0] <= '0;
      vector_last_beat_q[1] <= '0;
      vector_row_q[0] <= '0;
      vector_row_q[1] <= '0;
      vector_frame_q[0] <= '0;
      vector_frame_q[1] <= '0;
    end else if (units_clear) begin
      vector_pending_q <= '0;
      vector_busy_q <= '0;
      vector_write_q <= '0;
      vector_issue_area_q <= 1'b0;
      vector_address_q[0] <= '0;
      vector_address_q[1] <= '0;
      vector_last_beat_q[0] <= '0;
      vector_last_beat_q[1] <= '0;
      vector_row_q[0] <= '0;
      vector_row_q[1] <= '0;
      vector_frame_q[0] <= '0;
      vector_frame_q[1] <= '0;
    end else begin
      if (vector_take) begin
        vector_pending_q[vector_issue_area_q] <= 1'b0;
        vector_issue_area_q <= !vector_issue_area_q;
        if (!vector_write_q[vector_issue_area_q]) begin
          vector_busy_q[vector_issue_area_q] <= 1'b0;
        end
      end
      if (w_load && w_beat_last && data_queue_head.kind == KIND_VECTOR &&
          data_queue_head.area_last) begin
        vector_busy_q[data_queue_head.area] <= 1'b0;
      end
      if (motion_output_vector_valid && motion_output_vector.last_in_row) begin
        vector_pending_q[pack_area_q] <= 1'b1;
        vector_busy_q[pack_area_q] <= 1'b1;
        vector_write_q[pack_area_q] <= motion_output_vector.write;
        vector_address_q[pack_area_q] <= motion_output_vector.row_address;
        vector_last_beat_q[pack_area_q] <= pack_beat_q;
        vector_row_q[pack_area_q] <= motion_output_vector.row;
        vector_frame_q[pack_area_q] <= motion_output_vector.frame;
      end
    end
  end

  assign write_output_vector_busy = vector_busy_q;

  // vector memory, a packed beat always wins over a W read
  assign vector_read = data_queue_valid && data_queue_head.kind == KIND_VECTOR && !units_clear &&
      !vector_write_valid_q && vector_read_count_q <= (BurstBits + 1)'(data_queue_head.length) &&
      vector_fifo_free > VectorReadCountBits'(vector_read_valid_q);
  assign vector_read_address = {
    data_queue_head.area, data_queue_head.start + VectorBeatBits'(vector_read_count_q)
  };
  assign vector_ram_enable = vector_write_valid_q || vector_read;

  // Gated with the write enable only to lengthen the hold path to the macro's wd_in pins.
  assign vector_ram_write_data = vector_write_data_q & {AXIS_BITS{vector_write_valid_q}};

  fbd_clock_gate u_clock_gate_vector_ram (
      .clk        (clk),
      .enable     (vector_ram_enable),
      .test_enable(test_mode),
      .gated_clk  (vector_ram_clk)
  );

  fbd_ram_sp #(
      .DEPTH(VectorDepth),
      .WIDTH(AXIS_BITS)
  ) u_vector_ram (
      .clk  (vector_ram_clk),
      .ce   (vector_ram_enable),
      .we   (vector_write_valid_q),
      .addr (vector_write_valid_q ? vector_write_address_q : vector_read_address),
      .wdata(vector_ram_write_data),
      .rdata(vector_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_read_valid_q <= 1'b0;
      vector_read_count_q <= '0;
    end else if (units_clear) begin
      vector_read_valid_q <= 1'b0;
      vector_read_count_q <= '0;
    end else begin
      vector_read_valid_q <= vector_read;
      if (w_load && w_beat_last) begin
        vector_read_count_q <= '0;
      end else if (vector_read) begin
        vector_read_count_q <= vector_read_count_q + 1'b1;
      end
    end
  end

  fbd_fifo #(
      .WIDTH(AXIS_BITS),
      .DEPTH(VectorReadDepth)
  ) u_vector_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (units_clear),
      .push_valid(vector_read_valid_q && !units_clear),
      .push_ready(vector_fifo_push_ready),
      .push_data (vector_read_data),
      .pop_valid (vector_fifo_valid),
      .pop_ready (vector_fifo_pop),
      .pop_data  (vector_fifo_head),
      .count     (vector_fifo_count),
      .free_count(vector_fifo_free)
  );

  // bursts of a job, motion field rows ahead of reference lines
  assign vector_take = !job_active_q && !units_clear && vector_pending_q[vector_issue_area_q];
  assign job_start_vector = vector_take && vector_write_q[vector_issue_area_q];
  assign job_start_line = !job_active_q && !units_clear && !vector_pending_q[vector_issue_area_q] &&
      line_job_valid;
  assign line_job_pop = job_start_line;
  assign job_remaining = job_last_beat_q - job_beat_q;
  assign job_burst_last = job_remaining < BEAT_BITS'(BURST_BEATS_MAX);
  assign burst_issue = job_active_q && !awvalid_q && !units_clear && response_ready &&
      data_queue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      job_kind_q <= KIND_LINE;
      job_address_q <= '0;
      job_last_beat_q <= '0;
      job_beat_q <= '0;
      job_row_q <= '0;
      job_frame_q <= '0;
      job_area_q <= 1'b0;
    end else if (units_clear) begin
      job_active_q <= 1'b0;
      job_kind_q <= KIND_LINE;
      job_address_q <= '0;
      job_last_beat_q <= '0;
      job_beat_q <= '0;
      job_row_q <= '0;
      job_frame_q <= '0;
      job_area_q <= 1'b0;
    end else if (job_start_vector) begin
      job_active_q <= 1'b1;
      job_kind_q <= KIND_VECTOR;
      job_address_q <= vector_address_q[vector_issue_area_q];
      job_last_beat_q <= BEAT_BITS'(vector_last_beat_q[vector_issue_area_q]);
      job_beat_q <= '0;
      job_row_q <= vector_row_q[vector_issue_area_q];
      job_frame_q <= vector_frame_q[vector_issue_area_q];
      job_area_q <= vector_issue_area_q;
    end else if (job_start_line) begin
      job_active_q <= 1'b1;
      job_kind_q <= KIND_LINE;
      job_address_q <= line_job.address;
      job_last_beat_q <= line_job.last_beat;
      job_beat_q <= '0;
      job_row_q <= line_job.row;
      job_frame_q <= line_job.frame;
      job_area_q <= 1'b0;
    end else if (burst_issue) begin
      job_beat_q <= job_beat_q + BEAT_BITS'(BURST_BEATS_MAX);
      if (job_burst_last) begin
        job_active_q <= 1'b0;
      end
    end
  end

  // AW register, an address on offer stays through a clear until it is taken
  assign aw_accept = awvalid_q && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (burst_issue) begin
      awvalid_q <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_q <= 1'b0;
    end
  end

  fbd_clock_gate u_clock_gate_aw (
      .clk        (clk),
      .enable     (burst_issue),
      .test_enable(test_mode),
      .gated_clk  (aw_clk)
  );

  always_ff @(posedge aw_clk) begin
    if (burst_issue) begin
      aw_data_q <= '{
          kind: job_kind_q,
          length: job_burst_last ? BurstBits'(job_remaining) : BurstBits'(BURST_BEATS_MAX - 1),
          area_last: job_burst_last,
          area: job_area_q,
          start: VectorBeatBits'(job_beat_q)
      };
      aw_response_q <= '{
          kind: job_kind_q,
          job_last: job_burst_last,
          address: job_address_q + (AXI_ADDR_BITS'(job_beat_q) << BeatAddressShift),
          row: job_row_q,
          frame: job_frame_q
      };
    end
  end

  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_response_q.address;
  assign m_axi_awlen = 8'(aw_data_q.length);
  assign m_axi_awsize = BurstSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awvalid = awvalid_q;

  // bursts owed W beats, kept through a clear
  fbd_fifo #(
      .WIDTH($bits(data_entry_t)),
      .DEPTH(OwedDepth)
  ) u_data_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(aw_accept),
      .push_ready(data_queue_ready),
      .push_data (aw_data_q),
      .pop_valid (data_queue_valid),
      .pop_ready (w_load && w_beat_last),
      .pop_data  (data_queue_head),
      .count     (data_queue_count),
      .free_count(data_queue_free)
  );

  // W beats, with zero strobes for every beat still owed in a clear
  assign w_beat_last = w_beat_q == data_queue_head.length;

  always_comb begin
    if (units_clear) begin
      w_source_valid = 1'b1;
    end else if (data_queue_head.kind == KIND_VECTOR) begin
      w_source_valid = vector_fifo_valid;
    end else begin
      w_source_valid = data_valid;
    end
  end

  assign w_load = data_queue_valid && (!wvalid_q || m_axi_wready) && w_source_valid;
  assign data_pop = w_load && !units_clear && data_queue_head.kind == KIND_LINE;
  assign vector_fifo_pop = w_load && !units_clear && data_queue_head.kind == KIND_VECTOR;

  always_comb begin
    line_container_data = '0;
    for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
      line_container_data[2*pixel*CONTAINER_BITS+:SAMPLE_BITS] =
          data_head[pixel*PIXEL_BITS+:SAMPLE_BITS];
      line_container_data[(2*pixel+1)*CONTAINER_BITS+:SAMPLE_BITS] =
          data_head[pixel*PIXEL_BITS+SAMPLE_BITS+:SAMPLE_BITS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
      w_beat_q <= '0;
    end else if (w_load) begin
      wvalid_q <= 1'b1;
      w_beat_q <= w_beat_last ? '0 : w_beat_q + 1'b1;
    end else if (m_axi_wready) begin
      wvalid_q <= 1'b0;
    end
  end

  fbd_clock_gate u_clock_gate_w (
      .clk        (clk),
      .enable     (w_load),
      .test_enable(test_mode),
      .gated_clk  (w_clk)
  );

  always_ff @(posedge w_clk) begin
    if (w_load) begin
      if (units_clear) begin
        wdata_q <= '0;
      end else if (data_queue_head.kind == KIND_VECTOR) begin
        wdata_q <= vector_fifo_head;
      end else begin
        wdata_q <= line_container_data;
      end
      wstrb_q <= !units_clear;
      wlast_q <= w_beat_last;
    end
  end

  assign m_axi_wdata  = wdata_q;
  assign m_axi_wstrb  = {(AXI_DATA_BITS / 8) {wstrb_q}};
  assign m_axi_wlast  = wlast_q;
  assign m_axi_wvalid = wvalid_q;

  // bursts owed a response, kept through a clear
  fbd_fifo #(
      .WIDTH($bits(response_entry_t)),
      .DEPTH(OutstandingDepth)
  ) u_response_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(aw_accept),
      .push_ready(response_ready),
      .push_data (aw_response_q),
      .pop_valid (response_valid),
      .pop_ready (response_take),
      .pop_data  (response_head),
      .count     (response_count),
      .free_count(response_free)
  );

  // bready is low only in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready   = bready_q;
  assign response_take  = m_axi_bvalid && bready_q && response_valid;
  assign response_error = m_axi_bresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_error_q <= 1'b0;
      write_error_address_q <= '0;
    end else begin
      write_error_q <= response_take && response_error && !units_clear;
      if (response_take && response_error && !units_clear) begin
        write_error_address_q <= response_head.address;
      end
    end
  end

  assign output_host_write_error = write_error_q;
  assign output_host_write_error_address = write_error_address_q;

  // an error is recorded only for the newest frame of its parity, because a
  // late answer to an older frame must not mark a newer one
  assign response_parity = response_head.frame[0];
  assign line_error_record = response_take && response_error && response_head.kind == KIND_LINE &&
      !line_error_valid_q[response_parity] &&
      response_head.frame == line_error_frame_q[response_parity];
  assign vector_error_record = response_take && response_error &&
      response_head.kind == KIND_VECTOR && !vector_error_valid_q[response_parity] &&
      response_head.frame == vector_error_frame_q[response_parity];

  // lines and rows answered, and the first error of each frame parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_count_q <= '0;
      vector_count_q <= '0;
      line_error_valid_q <= '0;
      line_error_row_q <= '0;
      line_error_frame_q <= '0;
      vector_error_valid_q <= '0;
      vector_error_row_q <= '0;
      vector_error_frame_q <= '0;
    end else if (units_clear) begin
      line_count_q <= '0;
      vector_count_q <= '0;
      line_error_valid_q <= '0;
      line_error_row_q <= '0;
      line_error_frame_q <= '0;
      vector_error_valid_q <= '0;
      vector_error_row_q <= '0;
      vector_error_frame_q <= '0;
    end else begin
      if (response_take && response_head.job_last) begin
        if (response_head.kind == KIND_LINE) begin
          line_count_q <= line_count_q + 1'b1;
        end else begin
          vector_count_q <= vector_count_q + 1'b1;
        end
      end

      if (output_write_frame_start) begin
        line_error_valid_q[output_write_frame_number[0]] <= 1'b0;
        line_error_frame_q[output_write_frame_number[0]] <= output_write_frame_number;
      end else if (line_error_record) begin
        line_error_valid_q[response_parity] <= 1'b1;
        line_error_row_q[response_parity]   <= response_head.row;
      end

      if (vector_frame_start) begin
        vector_error_valid_q[motion_output_vector.frame[0]] <= 1'b0;
        vector_error_frame_q[motion_output_vector.frame[0]] <= motion_output_vector.frame;
      end else if (vector_error_record) begin
        vector_error_valid_q[response_parity] <= 1'b1;
        vector_error_row_q[response_parity]   <= response_head.row;
      end
    end
  end

  assign output_fetch_line_count = line_count_q;
  assign output_fetch_line_error_valid = line_error_valid_q;
  assign output_fetch_line_error_row = line_error_row_q;
  assign output_fetch_vector_count = vector_count_q;
  assign output_fetch_vector_error_valid = vector_error_valid_q;
  assign output_fetch_vector_error_row = vector_error_row_q;

  // drain and activity
  assign output_host_drain_busy = response_valid || data_queue_valid || awvalid_q || wvalid_q;
  assign write_output_busy = output_host_drain_busy || line_job_valid || data_valid ||
      job_active_q || (|vector_pending_q) || (|vector_busy_q) || pack_index_q != '0 ||
      pack_beat_q != '0 || vector_write_valid_q;

  assign unused_signals = ^{
          m_axi_bid,
          m_axi_bresp,
          line_job_count,
          line_job_free,
          data_count,
          data_push_ready,
          vector_fifo_count,
          vector_fifo_push_ready,
          data_queue_count,
          data_queue_free,
          response_count,
          response_free
      };

endmodule
