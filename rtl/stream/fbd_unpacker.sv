module fbd_unpacker
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    localparam int unsigned GroupSlots = LANES * COMPONENTS_MAX / AXIS_LANES,
    localparam int unsigned SlotCountBits = $clog2(GroupSlots + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input logic [ 2:0] components,
    input logic [13:0] line_width,

    input  logic                 fifo_unpacker_beat_valid,
    input  logic                 fifo_unpacker_head_user,
    input  logic                 fifo_unpacker_head_last,
    output logic                 unpacker_fifo_read,
    input  logic [AXIS_BITS-1:0] fifo_unpacker_read_data,

    input  logic                       scalar_stream_in_pop_e,
    input  logic                       scalar_stream_in_wff_wait,
    output logic                       stream_in_scalar_pop_ready,
    output logic [LANES*LANE_BITS-1:0] stream_in_scalar_pop_data,
    output logic                       stream_in_scalar_pop_frame_start,
    output logic                       stream_in_scalar_wff_ready,

    output logic                     unpacker_held_release,
    output logic [SlotCountBits-1:0] unpacker_held_release_beats,
    output logic                     unpacker_held_release_last
);

  // one entry assembles while two complete groups wait for pops
  localparam int unsigned Entries = 3;
  localparam int unsigned EntryBits = 2;
  localparam int unsigned ViewEntries = 2 ** EntryBits;
  localparam int unsigned SlotBits = $clog2(GroupSlots);
  localparam int unsigned GroupContainers = LANES * COMPONENTS_MAX;
  localparam int unsigned ContainerBits = $clog2(GroupContainers + 1);
  localparam int unsigned LaneCountBits = $clog2(LANES + 1);
  localparam int unsigned PixelBits = 14;
  localparam int unsigned UsedBits = 2;

  // group entries
  logic [      Entries-1:0][GroupSlots-1:0][AXIS_BITS-1:0] group_data;
  logic [      Entries-1:0][GroupSlots-1:0]                beat_capture;
  logic [      Entries-1:0][GroupSlots-1:0]                beat_clk;
  logic [SlotCountBits-1:0]                                beats_q          [        Entries];
  logic [LaneCountBits-1:0]                                lanes_q          [        Entries];
  logic [      Entries-1:0]                                frame_start_q;
  logic [      Entries-1:0]                                has_last_q;
  logic [      Entries-1:0]                                complete_q;

  // read views, a power of two deep
  logic [  ViewEntries-1:0][GroupSlots-1:0][AXIS_BITS-1:0] group_view;
  logic [SlotCountBits-1:0]                                beats_view       [    ViewEntries];
  logic [LaneCountBits-1:0]                                lanes_view       [    ViewEntries];
  logic [  ViewEntries-1:0]                                frame_start_view;
  logic [  ViewEntries-1:0]                                has_last_view;
  logic [  ViewEntries-1:0]                                complete_view;

  logic [    EntryBits-1:0]                                write_pointer_q;
  logic [    EntryBits-1:0]                                read_pointer_q;
  logic [     UsedBits-1:0]                                used_q;
  logic [              1:0]                                component_q;

  // line and group position
  logic                                                    line_active_q;
  logic                                                    padding_q;
  logic                                                    group_open_q;
  logic [    PixelBits-1:0]                                pixels_left_q;
  logic [ContainerBits-1:0]                                group_left_q;
  logic [     SlotBits-1:0]                                slot_q;

  logic                                                    line_active_next;
  logic                                                    padding_next;
  logic                                                    group_open_next;
  logic [    PixelBits-1:0]                                pixels_left_next;
  logic [ContainerBits-1:0]                                group_left_next;
  logic [     SlotBits-1:0]                                slot_next;

  logic                                                    entry_free;
  logic [    PixelBits-1:0]                                line_pixels;
  logic [LaneCountBits-1:0]                                group_pixels;
  logic [ContainerBits-1:0]                                group_containers;
  logic [    PixelBits-1:0]                                pixels_after;
  logic                                                    read;
  logic                                                    allocate;
  logic                                                    finish;

  // capture stage
  logic                                                    capture_q;
  logic                                                    finish_q;
  logic [    EntryBits-1:0]                                op_entry_q;
  logic [     SlotBits-1:0]                                op_slot_q;

  // pop side
  logic                                                    consume;
  logic                                                    discard;
  logic                                                    release_entry;
  logic [   GroupSlots-1:0]                                slot_valid;
  logic [    LANE_BITS-1:0]                                container        [GroupContainers];
  logic [    LANE_BITS-1:0]                                lane_value       [          LANES];

  function automatic logic [EntryBits-1:0] next_entry(input logic [EntryBits-1:0] entry);
    return (entry == EntryBits'(Entries - 1)) ? '0 : entry + 1'b1;
  endfunction

  // next group of the line
  assign entry_free = used_q != UsedBits'(Entries);
  assign line_pixels = line_active_q ? pixels_left_q : line_width;
  assign group_pixels = (line_pixels >= PixelBits'(LANES)) ? LaneCountBits'(LANES) :
      LaneCountBits'(line_pixels);
  assign pixels_after = line_pixels - PixelBits'(group_pixels);

  always_comb begin
    unique case (components)
      3'd2: group_containers = ContainerBits'({group_pixels, 1'b0});
      3'd3: group_containers = ContainerBits'({group_pixels, 1'b0}) + ContainerBits'(group_pixels);
      3'd4: group_containers = ContainerBits'({group_pixels, 2'b0});
      default: group_containers = ContainerBits'(group_pixels);
    endcase
  end

  // read, pad or finish one group step per cycle
  always_comb begin
    read = 1'b0;
    allocate = 1'b0;
    finish = 1'b0;
    line_active_next = line_active_q;
    padding_next = padding_q;
    group_open_next = group_open_q;
    pixels_left_next = pixels_left_q;
    group_left_next = group_left_q;
    slot_next = slot_q;

    if (group_open_q) begin
      if (fifo_unpacker_beat_valid && fifo_unpacker_head_user) begin
        finish = 1'b1;
        group_open_next = 1'b0;
        if (pixels_left_q == '0) begin
          line_active_next = 1'b0;
        end else begin
          padding_next = 1'b1;
        end
      end else if (fifo_unpacker_beat_valid) begin
        read = 1'b1;
        if (fifo_unpacker_head_last || group_left_q <= ContainerBits'(AXIS_LANES)) begin
          finish = 1'b1;
          group_open_next = 1'b0;
          if (pixels_left_q == '0) begin
            line_active_next = 1'b0;
          end else if (fifo_unpacker_head_last) begin
            padding_next = 1'b1;
          end
        end else begin
          slot_next = slot_q + 1'b1;
          group_left_next = group_left_q - ContainerBits'(AXIS_LANES);
        end
      end
    end else if (padding_q) begin
      if (entry_free) begin
        allocate = 1'b1;
        finish = 1'b1;
        pixels_left_next = pixels_after;
        if (pixels_after == '0) begin
          padding_next = 1'b0;
          line_active_next = 1'b0;
        end
      end
    end else if (fifo_unpacker_beat_valid) begin
      if (line_active_q && fifo_unpacker_head_user) begin
        padding_next = 1'b1;
      end else if (entry_free) begin
        allocate = 1'b1;
        read = 1'b1;
        line_active_next = 1'b1;
        pixels_left_next = pixels_after;
        if (fifo_unpacker_head_last || group_containers <= ContainerBits'(AXIS_LANES)) begin
          finish = 1'b1;
          if (pixels_after == '0) begin
            line_active_next = 1'b0;
          end else if (fifo_unpacker_head_last) begin
            padding_next = 1'b1;
          end
        end else begin
          group_open_next = 1'b1;
          slot_next = SlotBits'(1);
          group_left_next = group_containers - ContainerBits'(AXIS_LANES);
        end
      end
    end
  end

  assign unpacker_fifo_read = read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_active_q <= 1'b0;
      padding_q <= 1'b0;
      group_open_q <= 1'b0;
      pixels_left_q <= '0;
      group_left_q <= '0;
      slot_q <= '0;
    end else begin
      line_active_q <= line_active_next;
      padding_q <= padding_next;
      group_open_q <= group_open_next;
      pixels_left_q <= pixels_left_next;
      group_left_q <= group_left_next;
      slot_q <= slot_next;
    end
  end

  // entry bookkeeping
  assign consume = scalar_stream_in_pop_e && (component_q == 2'(components - 3'd1));
  assign discard = scalar_stream_in_wff_wait && complete_view[read_pointer_q] &&
      !frame_start_view[read_pointer_q];
  assign release_entry = consume || discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      used_q <= '0;
      component_q <= '0;
    end else begin
      if (finish) begin
        write_pointer_q <= next_entry(write_pointer_q);
      end
      if (release_entry) begin
        read_pointer_q <= next_entry(read_pointer_q);
      end
      used_q <= used_q + UsedBits'(allocate) - UsedBits'(release_entry);
      if (release_entry) begin
        component_q <= '0;
      end else if (scalar_stream_in_pop_e) begin
        component_q <= component_q + 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic entry_write;

    assign entry_write = write_pointer_q == EntryBits'(entry);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_q[entry] <= '0;
        lanes_q[entry] <= '0;
        frame_start_q[entry] <= 1'b0;
        has_last_q[entry] <= 1'b0;
      end else if (entry_write && allocate) begin
        beats_q[entry] <= SlotCountBits'(read);
        lanes_q[entry] <= group_pixels;
        frame_start_q[entry] <= read && fifo_unpacker_head_user;
        has_last_q[entry] <= read && fifo_unpacker_head_last;
      end else if (entry_write && read) begin
        beats_q[entry] <= beats_q[entry] + 1'b1;
        has_last_q[entry] <= has_last_q[entry] || fifo_unpacker_head_last;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        complete_q[entry] <= 1'b0;
      end else if (finish_q && op_entry_q == EntryBits'(entry)) begin
        complete_q[entry] <= 1'b1;
      end else if (release_entry && read_pointer_q == EntryBits'(entry)) begin
        complete_q[entry] <= 1'b0;
      end
    end
  end

  // every launched fifo read is captured in the next cycle
  // Each beat of the group ring is its own enabled and gated register. An indexed write would make the
  // ring a memory.
  for (genvar entry = 0; entry < Entries; entry++) begin : g_ring_entry
    for (genvar slot = 0; slot < GroupSlots; slot++) begin : g_ring_slot
      logic [AXIS_BITS-1:0] data_q;

      assign beat_capture[entry][slot] = capture_q && (op_entry_q == EntryBits'(entry)) &&
          (op_slot_q == SlotBits'(slot));

      fbd_clock_gate u_clock_gate_group_ring (
          .clk        (clk),
          .enable     (beat_capture[entry][slot]),
          .test_enable(test_mode),
          .gated_clk  (beat_clk[entry][slot])
      );

      always_ff @(posedge beat_clk[entry][slot]) begin
        if (beat_capture[entry][slot]) begin
          data_q <= fifo_unpacker_read_data;
        end
      end

      assign group_data[entry][slot] = data_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
      finish_q  <= 1'b0;
    end else begin
      capture_q <= read;
      finish_q  <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (read || finish) begin
      op_entry_q <= write_pointer_q;
      op_slot_q  <= group_open_q ? slot_q : '0;
    end
  end

  // The read pointer wraps after entry 2. The spare view entry repeats that entry, so that no read of the
  // pointer can pass the end of an array.
  for (genvar entry = 0; entry < ViewEntries; entry++) begin : g_read_view
    localparam int unsigned Source = (entry < Entries) ? entry : Entries - 1;

    assign group_view[entry] = group_data[Source];
    assign beats_view[entry] = beats_q[Source];
    assign lanes_view[entry] = lanes_q[Source];
    assign frame_start_view[entry] = frame_start_q[Source];
    assign has_last_view[entry] = has_last_q[Source];
    assign complete_view[entry] = complete_q[Source];
  end

  // oldest group to the pop port
  always_comb begin
    for (int slot = 0; slot < GroupSlots; slot++) begin
      slot_valid[slot] = SlotCountBits'(slot) < beats_view[read_pointer_q];
    end
    for (int index = 0; index < GroupContainers; index++) begin
      container[index] = slot_valid[index/AXIS_LANES] ?
          group_view[read_pointer_q][index/AXIS_LANES][LANE_BITS*(index%AXIS_LANES)+:LANE_BITS] : '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (components)
        3'd2: lane_value[lane] = container[2*lane+int'(component_q[0])];
        3'd3: begin
          unique case (component_q)
            2'd0: lane_value[lane] = container[3*lane];
            2'd1: lane_value[lane] = container[3*lane+1];
            default: lane_value[lane] = container[3*lane+2];
          endcase
        end
        3'd4: begin
          unique case (component_q)
            2'd0: lane_value[lane] = container[4*lane];
            2'd1: lane_value[lane] = container[4*lane+1];
            2'd2: lane_value[lane] = container[4*lane+2];
            default: lane_value[lane] = container[4*lane+3];
          endcase
        end
        default: lane_value[lane] = container[lane];
      endcase
      stream_in_scalar_pop_data[lane*LANE_BITS+:LANE_BITS] =
          (LaneCountBits'(lane) < lanes_view[read_pointer_q]) ? lane_value[lane] : '0;
    end
  end

  assign stream_in_scalar_pop_ready = complete_view[read_pointer_q];
  assign stream_in_scalar_pop_frame_start = frame_start_view[read_pointer_q];

  // wff looks at the oldest entry, or at the fifo head when no entry is held
  assign stream_in_scalar_wff_ready = (used_q != '0) ? frame_start_view[read_pointer_q] :
      (!line_active_q && fifo_unpacker_beat_valid && fifo_unpacker_head_user);

  assign unpacker_held_release = release_entry;
  assign unpacker_held_release_beats = beats_view[read_pointer_q];
  assign unpacker_held_release_last = has_last_view[read_pointer_q];

endmodule
