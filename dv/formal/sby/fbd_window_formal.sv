module fbd_window_formal
  import fbd_pkg::*;
#(
    parameter int LANES = 16,
    parameter int WIN_ROWS = 3,
    parameter int MAX_LINE = 64
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            scalar_core_stall,
    input logic                            scalar_window_adv_e,
    input adv_mode_e                       scalar_window_adv_mode_e,
    input logic      [LANES*LANE_BITS-1:0] vector_lsu_rdata_e,
    input logic      [               13:0] host_window_line_width
);

  localparam int Buffers = WIN_ROWS - 1;
  localparam int RowsPerWord = LANES / 16;
  localparam int BufferDepth = (MAX_LINE / LANES) * RowsPerWord;
  localparam int AddressBits = $clog2(BufferDepth);
  localparam int BufferBits = $clog2(Buffers);
  localparam int CountBits = $clog2(MAX_LINE / LANES + 1);

  logic                                             window_scalar_adv_ready;
  logic [WIN_ROWS*(LANES+WIN_ROWS-1)*LANE_BITS-1:0] window_vector_cells;

  fbd_window #(
      .LANES   (LANES),
      .WIN_ROWS(WIN_ROWS),
      .MAX_LINE(MAX_LINE)
  ) u_window (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .test_mode               (1'b0),
      .scalar_core_stall       (scalar_core_stall),
      .scalar_window_adv_e     (scalar_window_adv_e),
      .scalar_window_adv_mode_e(scalar_window_adv_mode_e),
      .vector_lsu_rdata_e      (vector_lsu_rdata_e),
      .host_window_line_width  (host_window_line_width),
      .window_scalar_adv_ready (window_scalar_adv_ready),
      .window_vector_cells     (window_vector_cells)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // own count of the advances of a pass
  logic [CountBits-1:0] advance_count_q;
  logic [CountBits-1:0] pass_words_q;
  logic                 pass_first_q;
  logic                 end_of_pass;
  logic [         13:0] line_width;
  logic                 adv_accept;

  // the sequencer offers an advance only when the window is ready, and a pass never starts reserved
  assign adv_accept = scalar_window_adv_e && !scalar_core_stall && window_scalar_adv_ready;

  always_comb begin
    if (rst_n) begin
      assume (!scalar_window_adv_e || scalar_core_stall || window_scalar_adv_ready);
      assume (!adv_accept || advance_count_q != '0 || scalar_window_adv_mode_e != ADV_RSVD);
    end
  end

  always_comb begin
    if (host_window_line_width > 14'(MAX_LINE)) begin
      line_width = 14'(MAX_LINE);
    end else if (host_window_line_width == '0) begin
      line_width = 14'd1;
    end else begin
      line_width = host_window_line_width;
    end
  end

  assign end_of_pass = adv_accept && advance_count_q != '0 && advance_count_q == pass_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_count_q <= '0;
      pass_words_q    <= '0;
      pass_first_q    <= 1'b0;
    end else if (adv_accept) begin
      if (advance_count_q == '0) begin
        pass_words_q <= CountBits'((15'(line_width) + 15'(LANES - 1)) / 15'(LANES));
        pass_first_q <= scalar_window_adv_mode_e == ADV_FIRST;
      end
      advance_count_q <= end_of_pass ? '0 : advance_count_q + 1'b1;
    end
  end

  // Reads of one macro row of one buffer since the last end of pass. The row registers have no
  // reset and keep their value, so the solver chooses the row once.
  logic [AddressBits-1:0] tracked_address;
  logic [ BufferBits-1:0] tracked_buffer;
  logic                   tracked_read;
  logic                   read_seen_q;

  always_ff @(posedge clk) begin
    tracked_address <= tracked_address;
    tracked_buffer  <= tracked_buffer;
  end

  always_comb begin
    assume (int'(tracked_buffer) < Buffers);
  end

  assign tracked_read = u_window.buffer_ce[tracked_buffer] && !u_window.buffer_we[tracked_buffer] &&
      u_window.buffer_address == tracked_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q <= 1'b0;
    end else if (end_of_pass) begin
      read_seen_q <= tracked_read;
    end else if (tracked_read) begin
      read_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // read at most once per pass, and read in every pass that uses it
      assert (!tracked_read || end_of_pass || !read_seen_q);
      assert (!end_of_pass || pass_first_q || read_seen_q ||
              int'(tracked_address) >= int'(pass_words_q) * RowsPerWord);
    end
  end

endmodule
