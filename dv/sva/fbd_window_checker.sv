module fbd_window_checker
  import fbd_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT,
    parameter int WIN_ROWS = WIN_ROWS_DEFAULT,
    parameter int MAX_LINE = MAX_LINE_DEFAULT,
    localparam int Buffers = WIN_ROWS - 1,
    localparam int BufferDepth = (MAX_LINE / LANES) * (LANES / 16),
    localparam int AddressBits = $clog2(BufferDepth),
    localparam int MacroBits = 16 * LANE_BITS,
    localparam int HoldEntries = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        test_mode,
    input logic                        scalar_core_stall,
    input logic                        scalar_window_adv_e,
    input adv_mode_e                   scalar_window_adv_mode_e,
    input logic      [           13:0] host_window_line_width,
    input logic                        window_scalar_adv_ready,
    input logic      [    Buffers-1:0] buffer_ce,
    input logic      [    Buffers-1:0] buffer_we,
    input logic      [AddressBits-1:0] buffer_address,
    input logic                        hold_capture,

    // clock gate enables and the values loaded under them
    input logic [    HoldEntries-1:0] hold_load,
    input logic [      MacroBits-1:0] buffer_rdata [Buffers],
    input logic                       incoming_load,
    input logic [LANES*LANE_BITS-1:0] incoming,
    input logic [LANES*LANE_BITS-1:0] lsu_rdata,
    input logic                       window_shift
);

  localparam int CountBits = $clog2(MAX_LINE / LANES + 1);
  localparam int BufferBits = $clog2(Buffers);

  logic                          adv_accept;
  logic        [    Buffers-1:0] buffer_read;
  logic                          any_read;
  int unsigned                   line_width;
  logic        [  CountBits-1:0] advance_count_q;
  logic        [  CountBits-1:0] pass_words_q;
  logic                          pass_first_q;
  logic                          pass_first_now;
  logic                          end_of_pass;
  logic        [ BufferBits-1:0] oldest_q;
  logic        [BufferDepth-1:0] read_seen_q        [Buffers];
  logic        [    Buffers-1:0] pass_read_complete;

  assign adv_accept  = scalar_window_adv_e && !scalar_core_stall && window_scalar_adv_ready;
  assign buffer_read = buffer_ce & ~buffer_we;
  assign any_read    = |buffer_read;

  // own count of the advances of a pass
  always_comb begin
    line_width = int'(host_window_line_width);
    if (line_width > MAX_LINE) begin
      line_width = MAX_LINE;
    end else if (line_width == 0) begin
      line_width = 1;
    end
  end

  assign end_of_pass = adv_accept && (advance_count_q != '0) && (advance_count_q == pass_words_q);
  assign pass_first_now = (adv_accept && advance_count_q == '0) ?
      (scalar_window_adv_mode_e == ADV_FIRST) : pass_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_count_q <= '0;
      pass_words_q <= '0;
      pass_first_q <= 1'b0;
      oldest_q <= '0;
    end else if (adv_accept) begin
      if (advance_count_q == '0) begin
        pass_words_q <= CountBits'((line_width + LANES - 1) / LANES);
        pass_first_q <= (scalar_window_adv_mode_e == ADV_FIRST);
      end
      if (end_of_pass) begin
        advance_count_q <= '0;
        oldest_q <= (int'(oldest_q) == Buffers - 1) ? '0 : oldest_q + 1'b1;
      end else begin
        advance_count_q <= advance_count_q + 1'b1;
      end
    end
  end

  // words read since the last end of pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        read_seen_q[buffer] <= '0;
      end
    end else begin
      for (int buffer = 0; buffer < Buffers; buffer++) begin
        if (end_of_pass) begin
          read_seen_q[buffer] <= '0;
        end
        if (buffer_read[buffer]) begin
          read_seen_q[buffer][buffer_address] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      pass_read_complete[buffer] = 1'b1;
      for (int address = 0; address < BufferDepth; address++) begin
        if (address < int'(pass_words_q) * (LANES / 16) && !read_seen_q[buffer][address]) begin
          pass_read_complete[buffer] = 1'b0;
        end
      end
    end
  end

  // advance handshake
  assert_adv_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      scalar_window_adv_e && !scalar_core_stall |-> window_scalar_adv_ready);

  assert_pass_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      adv_accept && advance_count_q == '0 |-> scalar_window_adv_mode_e != ADV_RSVD);

  assert_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scalar_core_stall, scalar_window_adv_e}
  ));

  // macro reads and their capture
  assert_no_access_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) scalar_core_stall |-> buffer_ce == '0);

  assert_read_captured :
  assert property (@(posedge clk) disable iff (!rst_n) any_read |=> hold_capture);

  assert_capture_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !any_read |=> !hold_capture);

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    assert_read_once_per_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        buffer_read[buffer] && !end_of_pass |-> !read_seen_q[buffer][buffer_address]);

    assert_every_word_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        end_of_pass && !pass_first_q |-> pass_read_complete[buffer]);

    assert_write_oldest_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        buffer_we[buffer] |-> pass_first_now || int'(oldest_q) == buffer);
  end

  // gated groups hold without their enable and load with it
  logic [Buffers-1:0][MacroBits-1:0] read_data;

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_read_data
    assign read_data[buffer] = buffer_rdata[buffer];
  end

  for (genvar entry = 0; entry < HoldEntries; entry++) begin : g_hold_entry
    assert_hold_entry_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !hold_load[entry] |=> $stable(
        fbd_window.g_hold_entry[entry].entry_q
    ));

    for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
      assert_hold_entry_load :
      assert property (@(posedge clk) disable iff (!rst_n)
          hold_load[entry] |=> fbd_window.g_hold_entry[entry].entry_q[buffer] === $past(
          read_data[buffer]
      ));
    end
  end

  assert_incoming_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !incoming_load |=> $stable(incoming));

  assert_incoming_load :
  assert property (@(posedge clk) disable iff (!rst_n) incoming_load |=> incoming === $past(
      lsu_rdata
  ));

  for (genvar row = 0; row < WIN_ROWS; row++) begin : g_row
    assert_cells_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !window_shift |=> $stable(
        fbd_window.g_row[row].u_row.cells_q
    ));

    assert_cells_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_shift |=> fbd_window.g_row[row].u_row.cells_q === $past(
        fbd_window.g_row[row].u_row.cells_next
    ));
  end

  // gated clocks against the enables of the flops behind them, every gate open in test mode
  localparam int Gates = HoldEntries + 1 + WIN_ROWS;

  logic [Gates-1:0] gate_clock;
  logic [Gates-1:0] gate_load;

  for (genvar entry = 0; entry < HoldEntries; entry++) begin : g_hold_gate
    assign gate_clock[entry] = fbd_window.g_hold_entry[entry].entry_clk;
    assign gate_load[entry]  = hold_load[entry];
  end

  assign gate_clock[HoldEntries] = fbd_window.incoming_clk;
  assign gate_load[HoldEntries]  = incoming_load;

  for (genvar row = 0; row < WIN_ROWS; row++) begin : g_row_gate
    assign gate_clock[HoldEntries+1+row] = fbd_window.g_row[row].u_row.cells_clk;
    assign gate_load[HoldEntries+1+row]  = window_shift;
  end

  // The toggles are read through this vector, because the simulator took a wrong sampled value of a
  // generate-local flop in $changed and $stable.
  logic [Gates-1:0] gate_pulse;

  for (genvar gate = 0; gate < Gates; gate++) begin : g_gate
    logic pulse_q;

    // The toggle has no reset, so that it changes only on a gated pulse.
    always_ff @(posedge gate_clock[gate]) begin
      pulse_q <= pulse_q !== 1'b1;
    end

    assign gate_pulse[gate] = pulse_q;

    assert_gate_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) gate_load[gate] || test_mode |=> $changed(
        gate_pulse[gate]
    ));

    assert_gate_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !gate_load[gate] && !test_mode |=> $stable(
        gate_pulse[gate]
    ));
  end

endmodule

bind fbd_window fbd_window_checker #(
    .LANES   (LANES),
    .WIN_ROWS(WIN_ROWS),
    .MAX_LINE(MAX_LINE)
) u_window_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .test_mode               (test_mode),
    .scalar_core_stall       (scalar_core_stall),
    .scalar_window_adv_e     (scalar_window_adv_e),
    .scalar_window_adv_mode_e(scalar_window_adv_mode_e),
    .host_window_line_width  (host_window_line_width),
    .window_scalar_adv_ready (window_scalar_adv_ready),
    .buffer_ce               (buffer_ce),
    .buffer_we               (buffer_we),
    .buffer_address          (buffer_address),
    .hold_capture            (hold_capture),
    .hold_load               (hold_load),
    .buffer_rdata            (buffer_rdata),
    .incoming_load           (incoming_load),
    .incoming                (incoming_q),
    .lsu_rdata               (vector_lsu_rdata_e),
    .window_shift            (window_shift)
);
