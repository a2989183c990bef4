module fbd_window
  import fbd_pkg::*;
#(
    parameter int LANES = LANES_DEFAULT,
    parameter int WIN_ROWS = WIN_ROWS_DEFAULT,
    parameter int MAX_LINE = MAX_LINE_DEFAULT
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  test_mode,
    input  logic                                                  scalar_core_stall,
    input  logic                                                  scalar_window_adv_e,
    input  adv_mode_e                                             scalar_window_adv_mode_e,
    input  logic      [                      LANES*LANE_BITS-1:0] vector_lsu_rdata_e,
    input  logic      [                                     13:0] host_window_line_width,
    output logic                                                  window_scalar_adv_ready,
    output logic      [WIN_ROWS*(LANES+WIN_ROWS-1)*LANE_BITS-1:0] window_vector_cells
);

  localparam int Halo = (WIN_ROWS - 1) / 2;
  localparam int WinCols = LANES + 2 * Halo;
  localparam int Buffers = WIN_ROWS - 1;
  localparam int MacroLanes = 16;
  localparam int MacroBits = MacroLanes * LANE_BITS;
  localparam int RowsPerWord = LANES / MacroLanes;
  localparam int LineWords = MAX_LINE / LANES;
  localparam int BufferDepth = LineWords * RowsPerWord;
  localparam int AddressBits = $clog2(BufferDepth);
  localparam int WordBits = $clog2(LineWords + 1);
  localparam int LaneBits = $clog2(LANES);
  localparam int BufferBits = $clog2(Buffers);
  localparam int WidthBits = 14;
  localparam int Slots = 2 * RowsPerWord;
  localparam int SlotBits = $clog2(Slots);
  localparam int HoldEntries = 2;

  // Each advance reads the next word of every stored line ahead, so the rows
  // shift from registered data in slot ROWS_PER_WORD. At 16 lanes the read goes
  // first and lands in the other hold entry. At 32 lanes both entries hold the
  // current word until the update, so the writes go first.
  localparam int ReadSlot = (RowsPerWord == 1) ? 0 : RowsPerWord;
  localparam int WriteSlot = (RowsPerWord == 1) ? 1 : 0;
  localparam int UpdateSlot = RowsPerWord;

  typedef struct packed {
    logic                first_line;
    logic                flush;
    logic                write;
    logic                read;
    logic [WordBits-1:0] write_word;
    logic [WordBits-1:0] read_word;
  } access_t;

  typedef struct packed {
    logic                update;
    logic                end_of_pass;
    logic                left_border;
    logic [LaneBits-1:0] last_lane;
    access_t access;
  } advance_t;

  localparam advance_t BootRead = '{access : '{read: 1'b1, default: '0}, default: '0};

  // pass state
  logic     [       WordBits-1:0] word_q;
  logic     [       WordBits-1:0] pass_words_q;
  logic     [       LaneBits-1:0] pass_last_lane_q;
  logic                           pass_first_q;
  logic                           pass_flush_q;
  logic     [     BufferBits-1:0] oldest_q;
  logic     [     BufferBits-1:0] newest;

  // advance sequence
  logic                           busy_q;
  logic     [       SlotBits-1:0] slot_q;
  logic     [       SlotBits-1:0] slot_now;
  advance_t                       advance_q;
  advance_t                       advance_new;
  access_t                        access_now;
  logic                           adv_accept;
  logic                           step;

  // geometry of a pass starting now
  logic     [      WidthBits-1:0] line_width;
  logic     [       WordBits-1:0] words_new;
  logic     [       LaneBits-1:0] last_lane_new;
  logic                           first_advance;
  logic     [       WordBits-1:0] pass_words;
  logic     [       LaneBits-1:0] pass_last_lane;
  logic                           pass_first;
  logic                           pass_flush;

  // line buffers
  logic     [        Buffers-1:0] buffer_ce;
  logic     [        Buffers-1:0] buffer_we;
  logic     [    AddressBits-1:0] buffer_address;
  logic     [      MacroBits-1:0] buffer_wdata;
  logic     [      MacroBits-1:0] buffer_rdata     [ Buffers];
  logic                           line_read;
  logic                           macro_row;
  logic                           line_write;
  logic     [    AddressBits-1:0] read_address;
  logic     [    AddressBits-1:0] write_address;
  logic                           hold_capture;
  logic                           hold_entry_q;
  logic     [    HoldEntries-1:0] hold_load;
  logic     [      MacroBits-1:0] hold_q           [ Buffers] [HoldEntries];
  logic     [LANES*LANE_BITS-1:0] hold_word        [ Buffers];

  // window rows
  logic                           incoming_load;
  logic                           incoming_clk;
  logic     [LANES*LANE_BITS-1:0] incoming_q;
  logic     [LANES*LANE_BITS-1:0] row_word         [WIN_ROWS];
  logic     [     BufferBits-1:0] row_buffer       [ Buffers];
  logic     [          LANES-1:0] lane_valid;
  logic                           window_shift;

  // pass geometry
  always_comb begin
    if (host_window_line_width > WidthBits'(MAX_LINE)) begin
      line_width = WidthBits'(MAX_LINE);
    end else if (host_window_line_width == '0) begin
      line_width = WidthBits'(1);
    end else begin
      line_width = host_window_line_width;
    end
  end

  assign words_new = WordBits'(({1'b0, line_width} + (WidthBits + 1)'(LANES - 1)) >> LaneBits);
  assign last_lane_new = LaneBits'(line_width - WidthBits'(1));

  assign first_advance = (word_q == '0);
  assign pass_words = first_advance ? words_new : pass_words_q;
  assign pass_last_lane = first_advance ? last_lane_new : pass_last_lane_q;
  assign pass_first = first_advance ? (scalar_window_adv_mode_e == ADV_FIRST) : pass_first_q;
  assign pass_flush = first_advance ? (scalar_window_adv_mode_e == ADV_FLUSH) : pass_flush_q;

  // advance decode
  always_comb begin
    advance_new = '0;
    advance_new.update = 1'b1;
    advance_new.end_of_pass = !first_advance && (word_q == pass_words_q);
    advance_new.left_border = (word_q == WordBits'(1));
    advance_new.access.first_line = pass_first;
    advance_new.access.flush = pass_flush;
    advance_new.access.write = !advance_new.end_of_pass;
    advance_new.access.write_word = word_q;
    advance_new.last_lane = (word_q == pass_words - WordBits'(1)) ? pass_last_lane : LaneBits'(LANES - 1);

    // The read of word 0 for the next pass is issued before its mode is known,
    // so a first-line pass still reads word 0 once and drops it.
    if (advance_new.end_of_pass) begin
      advance_new.access.read = 1'b1;
      advance_new.access.read_word = '0;
    end else begin
      advance_new.access.read = !pass_first && (word_q + WordBits'(1) != pass_words);
      advance_new.access.read_word = word_q + WordBits'(1);
    end
  end

  // sequencer
  assign window_scalar_adv_ready = !busy_q;
  assign adv_accept = scalar_window_adv_e && !scalar_core_stall && !busy_q;
  assign step = (adv_accept || busy_q) && !scalar_core_stall;
  assign slot_now = busy_q ? slot_q : '0;
  assign access_now = busy_q ? advance_q.access : advance_new.access;

  always_ff @(posedge clk or negedge rst_n) begin
    // reset starts with the read of word 0 for the first pass
    if (!rst_n) begin
      busy_q <= 1'b1;
      slot_q <= SlotBits'(ReadSlot);
    end else if (step) begin
      busy_q <= (slot_now != SlotBits'(Slots - 1));
      slot_q <= slot_now + SlotBits'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= BootRead;
    end else if (adv_accept) begin
      advance_q <= advance_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      pass_words_q <= WordBits'(1);
      pass_last_lane_q <= '0;
      pass_first_q <= 1'b0;
      pass_flush_q <= 1'b0;
      oldest_q <= '0;
    end else if (adv_accept) begin
      if (first_advance) begin
        pass_words_q <= words_new;
        pass_last_lane_q <= last_lane_new;
        pass_first_q <= pass_first;
        pass_flush_q <= pass_flush;
      end
      if (advance_new.end_of_pass) begin
        word_q   <= '0;
        oldest_q <= (oldest_q == BufferBits'(Buffers - 1)) ? '0 : oldest_q + BufferBits'(1);
      end else begin
        word_q <= word_q + WordBits'(1);
      end
    end
  end

  assign newest = (oldest_q == '0) ? BufferBits'(Buffers - 1) : oldest_q - BufferBits'(1);

  // line buffer access
  assign line_read = step && access_now.read && (int'(slot_now) >= ReadSlot)
      && (int'(slot_now) < ReadSlot + RowsPerWord);
  assign line_write = step && access_now.write && (int'(slot_now) >= WriteSlot)
      && (int'(slot_now) < WriteSlot + RowsPerWord);

  // at 32 lanes the macro row of a word is the low slot bit
  assign macro_row = (RowsPerWord == 2) ? slot_now[0] : 1'b0;
  assign read_address = AddressBits'(int'(access_now.read_word) * RowsPerWord + int'(macro_row));
  assign write_address = AddressBits'(int'(access_now.write_word) * RowsPerWord + int'(macro_row));
  assign buffer_address = line_read ? read_address : write_address;

  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      buffer_we[buffer] = line_write && (access_now.first_line
          || (oldest_q == BufferBits'(buffer)));
      buffer_ce[buffer] = line_read || buffer_we[buffer];
    end
  end

  // Row 0 of a word is written in the accept cycle at 32 lanes, before the
  // incoming register is loaded.
  always_comb begin
    if (access_now.flush) begin
      buffer_wdata = hold_q[newest][write_address[0]];
    end else if (WriteSlot == 0 && !busy_q) begin
      buffer_wdata = vector_lsu_rdata_e[MacroBits-1:0];
    end else begin
      buffer_wdata = incoming_q[macro_row*MacroBits+:MacroBits];
    end
  end

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
    fbd_ram_sp #(
        .DEPTH(BufferDepth),
        .WIDTH(MacroBits)
    ) u_line_buffer (
        .clk  (clk),
        .ce   (buffer_ce[buffer]),
        .we   (buffer_we[buffer]),
        .addr (buffer_address),
        .wdata(buffer_wdata),
        .rdata(buffer_rdata[buffer])
    );
  end

  // hold registers, loaded the cycle after every read even when stalled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_capture <= 1'b0;
      hold_entry_q <= 1'b0;
    end else begin
      hold_capture <= line_read;
      if (line_read) begin
        hold_entry_q <= read_address[0];
      end
    end
  end

  // one clock per hold entry
  for (genvar entry = 0; entry < HoldEntries; entry++) begin : g_hold_entry
    logic [Buffers-1:0][MacroBits-1:0] entry_q;
    logic                              entry_clk;

    assign hold_load[entry] = hold_capture && (hold_entry_q == 1'(entry));

    fbd_clock_gate u_clock_gate_hold (
        .clk        (clk),
        .enable     (hold_load[entry]),
        .test_enable(test_mode),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (hold_load[entry]) begin
        for (int buffer = 0; buffer < Buffers; buffer++) begin
          entry_q[buffer] <= buffer_rdata[buffer];
        end
      end
    end

    for (genvar buffer = 0; buffer < Buffers; buffer++) begin : g_buffer
      assign hold_q[buffer][entry] = entry_q[buffer];
    end
  end

  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      if (RowsPerWord == 2) begin
        hold_word[buffer] = (LANES * LANE_BITS)'({hold_q[buffer][1], hold_q[buffer][0]});
      end else begin
        hold_word[buffer] = (LANES * LANE_BITS)'(hold_q[buffer][advance_q.access.write_word[0]]);
      end
    end
  end

  // incoming word
  assign incoming_load = adv_accept && advance_new.access.write && !advance_new.access.flush;

  fbd_clock_gate u_clock_gate_incoming (
      .clk        (clk),
      .enable     (incoming_load),
      .test_enable(test_mode),
      .gated_clk  (incoming_clk)
  );

  always_ff @(posedge incoming_clk) begin
    if (incoming_load) begin
      incoming_q <= vector_lsu_rdata_e;
    end
  end

  // row sources
  always_comb begin
    for (int row = 0; row < Buffers; row++) begin
      if (int'(oldest_q) + row >= Buffers) begin
        row_buffer[row] = BufferBits'(int'(oldest_q) + row - Buffers);
      end else begin
        row_buffer[row] = BufferBits'(int'(oldest_q) + row);
      end
    end
  end

  always_comb begin
    for (int row = 0; row < Buffers; row++) begin
      row_word[row] = advance_q.access.first_line ? incoming_q : hold_word[row_buffer[row]];
    end
    row_word[Buffers] = advance_q.access.flush ? hold_word[newest] : incoming_q;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = (LaneBits'(lane) <= advance_q.last_lane);
    end
  end

  // the update slot is never slot 0, so only registered state reaches the rows
  assign window_shift = busy_q && !scalar_core_stall && advance_q.update
      && (slot_q == SlotBits'(UpdateSlot));

  for (genvar row = 0; row < WIN_ROWS; row++) begin : g_row
    fbd_window_row #(
        .LANES(LANES),
        .HALO (Halo)
    ) u_row (
        .clk        (clk),
        .test_mode  (test_mode),
        .shift      (window_shift),
        .end_of_pass(advance_q.end_of_pass),
        .left_border(advance_q.left_border),
        .lane_valid (lane_valid),
        .last_lane  (advance_q.last_lane),
        .word       (row_word[row]),
        .cells      (window_vector_cells[row*WinCols*LANE_BITS+:WinCols*LANE_BITS])
    );
  end

endmodule
