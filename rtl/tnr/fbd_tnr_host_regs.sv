module fbd_tnr_host_regs
  import fbd_tnr_pkg::*;
#(
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT,
    parameter int unsigned RANGE_Y  = RANGE_Y_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    // register access from the slave
    input  logic                        slave_regs_valid,
    input  logic                        slave_regs_write,
    input  logic [  AXIL_ADDR_BITS-1:0] slave_regs_address,
    input  logic [  AXIL_DATA_BITS-1:0] slave_regs_wdata,
    input  logic [AXIL_DATA_BITS/8-1:0] slave_regs_strobe,
    output logic                        regs_slave_error,
    output logic [  AXIL_DATA_BITS-1:0] regs_slave_rdata,
    output logic                        irq,

    // control
    output logic regs_frame_clear,
    output logic regs_frame_enable_rise,
    output logic regs_input_enable,

    // live frame registers
    output logic          [       SIZE_BITS-1:0] regs_frame_width,
    output logic          [       SIZE_BITS-1:0] regs_frame_height,
    output logic          [      DELAY_BITS-1:0] regs_frame_output_delay,
    output logic          [  4*PENALTY_BITS-1:0] regs_frame_penalty,
    output logic          [SHIFT_FIELD_BITS-1:0] regs_frame_sad_shift,
    output logic          [SHIFT_FIELD_BITS-1:0] regs_frame_activity_shift,
    output logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_base0,
    output logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_base1,
    output logic          [   AXI_ADDR_BITS-1:0] regs_frame_ref_pitch,
    output logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_base0,
    output logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_base1,
    output logic          [   AXI_ADDR_BITS-1:0] regs_frame_mv_pitch,
    output weight_table_t                        regs_frame_luma_weights,
    output weight_table_t                        regs_frame_chroma_weights,
    output weight_table_t                        regs_frame_sad_factors,

    // frame checks
    input logic frame_regs_config_error,
    input logic frame_regs_reference_valid,

    // status events
    input logic                     input_host_line_error,
    input logic                     input_host_frame_error,
    input logic                     fetch_host_read_error,
    input logic [AXI_ADDR_BITS-1:0] fetch_host_read_error_address,
    input logic                     output_host_write_error,
    input logic [AXI_ADDR_BITS-1:0] output_host_write_error_address,
    input logic                     output_host_late_line,
    input logic                     output_host_frame_done,
    input logic                     fetch_host_drain_busy,
    input logic                     output_host_drain_busy,
    input logic                     input_host_busy,
    input logic                     fetch_host_busy,
    input logic                     motion_host_busy,
    input logic                     blend_host_busy,
    input logic                     output_host_busy
);

  localparam int unsigned WORD_BITS = AXIL_ADDR_BITS - 2;
  localparam int unsigned HEIGHT_ALIGN_BITS = 2;
  localparam int unsigned WIDTH_ALIGN_BITS = 3;
  localparam int unsigned DATA_BYTES = AXIL_DATA_BITS / 8;
  localparam logic [AXIL_DATA_BITS-1:0] ParamsValue = {8'(RANGE_X), 8'(RANGE_Y), 16'(MAX_LINE)};
  localparam logic [AXIL_DATA_BITS-1:0] CtrlFields = 32'h0000_0003;
  localparam logic [AXIL_DATA_BITS-1:0] IrqEnableFields = 32'h0000_007f;
  localparam logic [AXIL_DATA_BITS-1:0] DelayFields = 32'h00ff_ffff;
  localparam logic [AXIL_DATA_BITS-1:0] BlendShiftFields = 32'h0000_0f0f;
  localparam logic [AXIL_DATA_BITS-1:0] AddressFields = 32'hffff_ff00;

  typedef logic [WEIGHT_BITS-1:0] weight_t;

  typedef enum logic [1:0] {
    TABLE_NONE,
    TABLE_LUMA,
    TABLE_CHROMA,
    TABLE_SAD
  } table_e;

  typedef enum logic [1:0] {
    RANGE_FIELDS,
    RANGE_WEIGHT,
    RANGE_WIDTH,
    RANGE_HEIGHT
  } range_e;

  typedef struct packed {
    logic                      mapped;
    logic                      writable;
    range_e                    range;
    logic [AXIL_DATA_BITS-1:0] fields;
    logic [AXIL_DATA_BITS-1:0] value;
  } register_view_t;

  // control and status
  logic                                    enable_q;
  logic                                    soft_reset_q;
  logic                                    units_clear_q;
  logic           [STATUS_STICKY_BITS-1:0] status_q;
  logic           [STATUS_STICKY_BITS-1:0] irq_enable_q;
  logic           [    AXIL_DATA_BITS-1:0] frame_count_q;
  logic           [     AXI_ADDR_BITS-1:0] read_error_address_q;
  logic           [     AXI_ADDR_BITS-1:0] write_error_address_q;
  logic                                    irq_q;

  // frame registers
  logic           [         SIZE_BITS-1:0] width_q;
  logic           [         SIZE_BITS-1:0] height_q;
  logic           [        DELAY_BITS-1:0] output_delay_q;
  logic           [    4*PENALTY_BITS-1:0] penalty_q;
  logic           [  SHIFT_FIELD_BITS-1:0] sad_shift_q;
  logic           [  SHIFT_FIELD_BITS-1:0] activity_shift_q;
  logic           [     AXI_ADDR_BITS-1:0] ref_base0_q;
  logic           [     AXI_ADDR_BITS-1:0] ref_base1_q;
  logic           [     AXI_ADDR_BITS-1:0] ref_pitch_q;
  logic           [     AXI_ADDR_BITS-1:0] mv_base0_q;
  logic           [     AXI_ADDR_BITS-1:0] mv_base1_q;
  logic           [     AXI_ADDR_BITS-1:0] mv_pitch_q;
  weight_t                                 luma_weight_q         [TABLE_ENTRIES];
  weight_t                                 chroma_weight_q       [TABLE_ENTRIES];
  weight_t                                 sad_factor_q          [TABLE_ENTRIES];

  // access decode
  logic           [         WORD_BITS-1:0] access_word;
  table_e                                  access_table;
  logic           [  TABLE_INDEX_BITS-1:0] access_entry;
  register_view_t                          access_view;
  logic           [    AXIL_DATA_BITS-1:0] byte_mask;
  logic           [STATUS_STICKY_BITS-1:0] written_ones;
  logic           [    AXIL_DATA_BITS-1:0] merged;
  logic                                    merged_legal;
  logic                                    write_accept;
  logic           [STATUS_STICKY_BITS-1:0] status_events;
  logic           [STATUS_STICKY_BITS-1:0] status_clear;
  logic                                    busy;
  logic                                    unused_bits;

  function automatic logic word_is(input logic [WORD_BITS-1:0] word,
                                   input logic [AXIL_ADDR_BITS-1:0] address);
    return {word, 2'b00} == address;
  endfunction

  function automatic logic size_legal(input logic [AXIL_DATA_BITS-1:0] value,
                                      input int unsigned align_bits, input int unsigned low,
                                      input int unsigned high);
    logic [AXIL_DATA_BITS-1:0] align_mask;
    align_mask = AXIL_DATA_BITS'((1 << align_bits) - 1);
    return (value & align_mask) == '0 && value >= AXIL_DATA_BITS'(low) &&
        value <= AXIL_DATA_BITS'(high);
  endfunction

  // table region and entry
  always_comb begin
    access_word  = slave_regs_address[AXIL_ADDR_BITS-1:2];
    access_entry = slave_regs_address[TABLE_INDEX_BITS+1:2];
    unique case (slave_regs_address[AXIL_ADDR_BITS-1:7])
      REG_LUMA_WEIGHT[AXIL_ADDR_BITS-1:7]:   access_table = TABLE_LUMA;
      REG_CHROMA_WEIGHT[AXIL_ADDR_BITS-1:7]: access_table = TABLE_CHROMA;
      REG_SAD_FACTOR[AXIL_ADDR_BITS-1:7]:    access_table = TABLE_SAD;
      default:                               access_table = TABLE_NONE;
    endcase
  end

  // register view, fields a write may set and the value a read returns
  always_comb begin
    access_view = '{mapped: 1'b1, writable: 1'b1, range: RANGE_FIELDS, fields: '0, value: '0};
    if (access_table != TABLE_NONE) begin
      access_view.range = RANGE_WEIGHT;
      unique case (access_table)
        TABLE_LUMA:   access_view.value = AXIL_DATA_BITS'(luma_weight_q[access_entry]);
        TABLE_CHROMA: access_view.value = AXIL_DATA_BITS'(chroma_weight_q[access_entry]);
        default:      access_view.value = AXIL_DATA_BITS'(sad_factor_q[access_entry]);
      endcase
    end else begin
      unique case ({
        access_word, 2'b00
      })
        REG_CTRL: begin
          access_view.fields = CtrlFields;
          access_view.value[CTRL_ENABLE] = enable_q;
          access_view.value[CTRL_SOFT_RESET] = soft_reset_q;
        end
        REG_STATUS: begin
          access_view.fields = '1;
          access_view.value[STATUS_STICKY_BITS-1:0] = status_q;
          access_view.value[STATUS_BUSY] = busy;
          access_view.value[STATUS_RESET_ACTIVE] = units_clear_q;
          access_view.value[STATUS_REFERENCE_VALID] = frame_regs_reference_valid;
        end
        REG_IRQ_ENABLE: begin
          access_view.fields = IrqEnableFields;
          access_view.value  = AXIL_DATA_BITS'(irq_enable_q);
        end
        REG_FRAME_COUNT: begin
          access_view.writable = 1'b0;
          access_view.value = frame_count_q;
        end
        REG_READ_ERROR_ADDRESS: begin
          access_view.writable = 1'b0;
          access_view.value = read_error_address_q;
        end
        REG_WRITE_ERROR_ADDRESS: begin
          access_view.writable = 1'b0;
          access_view.value = write_error_address_q;
        end
        REG_PARAMS: begin
          access_view.writable = 1'b0;
          access_view.value = ParamsValue;
        end
        REG_WIDTH: begin
          access_view.range = RANGE_WIDTH;
          access_view.value = AXIL_DATA_BITS'(width_q);
        end
        REG_HEIGHT: begin
          access_view.range = RANGE_HEIGHT;
          access_view.value = AXIL_DATA_BITS'(height_q);
        end
        REG_OUTPUT_DELAY: begin
          access_view.fields = DelayFields;
          access_view.value  = AXIL_DATA_BITS'(output_delay_q);
        end
        REG_PENALTY: begin
          access_view.fields = '1;
          access_view.value  = penalty_q;
        end
        REG_BLEND_SHIFT: begin
          access_view.fields = BlendShiftFields;
          access_view.value[SHIFT_FIELD_BITS-1:0] = sad_shift_q;
          access_view.value[8+:SHIFT_FIELD_BITS] = activity_shift_q;
        end
        REG_REF_BASE0: begin
          access_view.fields = AddressFields;
          access_view.value  = ref_base0_q;
        end
        REG_REF_BASE1: begin
          access_view.fields = AddressFields;
          access_view.value  = ref_base1_q;
        end
        REG_REF_PITCH: begin
          access_view.fields = AddressFields;
          access_view.value  = ref_pitch_q;
        end
        REG_MV_BASE0: begin
          access_view.fields = AddressFields;
          access_view.value  = mv_base0_q;
        end
        REG_MV_BASE1: begin
          access_view.fields = AddressFields;
          access_view.value  = mv_base1_q;
        end
        REG_MV_PITCH: begin
          access_view.fields = AddressFields;
          access_view.value  = mv_pitch_q;
        end
        default: begin
          access_view.mapped   = 1'b0;
          access_view.writable = 1'b0;
        end
      endcase
    end
  end

  // merged value and range check
  always_comb begin
    for (int index = 0; index < DATA_BYTES; index++) begin
      byte_mask[8*index+:8] = {8{slave_regs_strobe[index]}};
    end
  end

  assign written_ones = slave_regs_wdata[STATUS_STICKY_BITS-1:0] &
      byte_mask[STATUS_STICKY_BITS-1:0];
  assign merged = fbd_pkg::merge_bytes(access_view.value, slave_regs_wdata, byte_mask);

  always_comb begin
    unique case (access_view.range)
      RANGE_WEIGHT: merged_legal = merged <= AXIL_DATA_BITS'(WEIGHT_ONE);
      RANGE_WIDTH:  merged_legal = size_legal(merged, WIDTH_ALIGN_BITS, WIDTH_MIN, MAX_LINE);
      RANGE_HEIGHT: merged_legal = size_legal(merged, HEIGHT_ALIGN_BITS, HEIGHT_MIN, HEIGHT_MAX);
      default:      merged_legal = (merged & ~access_view.fields) == '0;
    endcase
  end

  assign regs_slave_error = !access_view.mapped ||
      (slave_regs_write && (!access_view.writable || !merged_legal));
  assign regs_slave_rdata = access_view.value;
  assign write_accept = slave_regs_valid && slave_regs_write && access_view.mapped &&
      access_view.writable && merged_legal;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      soft_reset_q <= 1'b0;
    end else if (write_accept && word_is(access_word, REG_CTRL)) begin
      enable_q     <= merged[CTRL_ENABLE];
      soft_reset_q <= merged[CTRL_SOFT_RESET];
    end
  end

  assign regs_frame_enable_rise = write_accept && word_is(
      access_word, REG_CTRL
  ) && merged[CTRL_ENABLE] && !enable_q;

  // The units stay cleared past the bit's own clear until the memory channels have
  // drained, so that no response of the old traffic reaches a restarted unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      units_clear_q <= 1'b0;
    end else if (write_accept && word_is(access_word, REG_CTRL) && merged[CTRL_SOFT_RESET]) begin
      units_clear_q <= 1'b1;
    end else begin
      units_clear_q <= soft_reset_q || (units_clear_q &&
                                        (fetch_host_drain_busy || output_host_drain_busy));
    end
  end

  assign regs_frame_clear  = units_clear_q;
  assign regs_input_enable = enable_q && !units_clear_q;

  // sticky status, an event wins over a clear in the same cycle
  always_comb begin
    status_events = '0;
    status_events[STATUS_FRAME_DONE] = output_host_frame_done;
    status_events[STATUS_LATE_LINE] = output_host_late_line;
    status_events[STATUS_LINE_ERROR] = input_host_line_error;
    status_events[STATUS_FRAME_ERROR] = input_host_frame_error;
    status_events[STATUS_READ_ERROR] = fetch_host_read_error;
    status_events[STATUS_WRITE_ERROR] = output_host_write_error;
    status_events[STATUS_CONFIG_ERROR] = frame_regs_config_error;
    status_clear = '0;
    if (write_accept && word_is(access_word, REG_STATUS)) begin
      status_clear = written_ones;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (status_clear != '0 || status_events != '0) begin
      status_q <= (status_q & ~status_clear) | status_events;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_address_q <= '0;
    end else if (fetch_host_read_error && !status_q[STATUS_READ_ERROR]) begin
      read_error_address_q <= fetch_host_read_error_address;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_error_address_q <= '0;
    end else if (output_host_write_error && !status_q[STATUS_WRITE_ERROR]) begin
      write_error_address_q <= output_host_write_error_address;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
    end else if (output_host_frame_done) begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  assign busy = input_host_busy || fetch_host_busy || motion_host_busy || blend_host_busy ||
      output_host_busy || fetch_host_drain_busy || output_host_drain_busy;

  // interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_accept && word_is(access_word, REG_IRQ_ENABLE)) begin
      irq_enable_q <= merged[STATUS_STICKY_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // frame size and timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_q <= SIZE_BITS'(WIDTH_MIN);
    end else if (write_accept && word_is(access_word, REG_WIDTH)) begin
      width_q <= merged[SIZE_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      height_q <= SIZE_BITS'(HEIGHT_MIN);
    end else if (write_accept && word_is(access_word, REG_HEIGHT)) begin
      height_q <= merged[SIZE_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_delay_q <= '0;
    end else if (write_accept && word_is(access_word, REG_OUTPUT_DELAY)) begin
      output_delay_q <= merged[DELAY_BITS-1:0];
    end
  end

  // estimation and blend settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      penalty_q <= '0;
    end else if (write_accept && word_is(access_word, REG_PENALTY)) begin
      penalty_q <= merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sad_shift_q      <= '0;
      activity_shift_q <= '0;
    end else if (write_accept && word_is(access_word, REG_BLEND_SHIFT)) begin
      sad_shift_q      <= merged[SHIFT_FIELD_BITS-1:0];
      activity_shift_q <= merged[8+:SHIFT_FIELD_BITS];
    end
  end

  // buffer bases and pitches
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_base0_q <= '0;
      ref_base1_q <= '0;
      ref_pitch_q <= '0;
      mv_base0_q  <= '0;
      mv_base1_q  <= '0;
      mv_pitch_q  <= '0;
    end else if (write_accept) begin
      if (word_is(access_word, REG_REF_BASE0)) ref_base0_q <= merged;
      if (word_is(access_word, REG_REF_BASE1)) ref_base1_q <= merged;
      if (word_is(access_word, REG_REF_PITCH)) ref_pitch_q <= merged;
      if (word_is(access_word, REG_MV_BASE0)) mv_base0_q <= merged;
      if (word_is(access_word, REG_MV_BASE1)) mv_base1_q <= merged;
      if (word_is(access_word, REG_MV_PITCH)) mv_pitch_q <= merged;
    end
  end

  // weight and factor tables
  logic luma_write;
  logic chroma_write;
  logic sad_write;
  logic luma_clk;
  logic chroma_clk;
  logic sad_clk;

  assign luma_write   = write_accept && access_table == TABLE_LUMA;
  assign chroma_write = write_accept && access_table == TABLE_CHROMA;
  assign sad_write    = write_accept && access_table == TABLE_SAD;

  fbd_clock_gate u_clock_gate_luma (
      .clk        (clk),
      .enable     (luma_write),
      .test_enable(test_mode),
      .gated_clk  (luma_clk)
  );

  fbd_clock_gate u_clock_gate_chroma (
      .clk        (clk),
      .enable     (chroma_write),
      .test_enable(test_mode),
      .gated_clk  (chroma_clk)
  );

  fbd_clock_gate u_clock_gate_sad (
      .clk        (clk),
      .enable     (sad_write),
      .test_enable(test_mode),
      .gated_clk  (sad_clk)
  );

  always_ff @(posedge luma_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < TABLE_ENTRIES; entry++) begin
        luma_weight_q[entry] <= '0;
      end
    end else if (luma_write) begin
      luma_weight_q[access_entry] <= merged[WEIGHT_BITS-1:0];
    end
  end

  always_ff @(posedge chroma_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < TABLE_ENTRIES; entry++) begin
        chroma_weight_q[entry] <= '0;
      end
    end else if (chroma_write) begin
      chroma_weight_q[access_entry] <= merged[WEIGHT_BITS-1:0];
    end
  end

  always_ff @(posedge sad_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < TABLE_ENTRIES; entry++) begin
        sad_factor_q[entry] <= WEIGHT_BITS'(WEIGHT_ONE);
      end
    end else if (sad_write) begin
      sad_factor_q[access_entry] <= merged[WEIGHT_BITS-1:0];
    end
  end

  always_comb begin
    for (int entry = 0; entry < TABLE_ENTRIES; entry++) begin
      regs_frame_luma_weights[WEIGHT_BITS*entry+:WEIGHT_BITS]   = luma_weight_q[entry];
      regs_frame_chroma_weights[WEIGHT_BITS*entry+:WEIGHT_BITS] = chroma_weight_q[entry];
      regs_frame_sad_factors[WEIGHT_BITS*entry+:WEIGHT_BITS]    = sad_factor_q[entry];
    end
  end

  assign regs_frame_width = width_q;
  assign regs_frame_height = height_q;
  assign regs_frame_output_delay = output_delay_q;
  assign regs_frame_penalty = penalty_q;
  assign regs_frame_sad_shift = sad_shift_q;
  assign regs_frame_activity_shift = activity_shift_q;
  assign regs_frame_ref_base0 = ref_base0_q;
  assign regs_frame_ref_base1 = ref_base1_q;
  assign regs_frame_ref_pitch = ref_pitch_q;
  assign regs_frame_mv_base0 = mv_base0_q;
  assign regs_frame_mv_base1 = mv_base1_q;
  assign regs_frame_mv_pitch = mv_pitch_q;

  // byte lanes within a word carry no register selection
  assign unused_bits = ^{slave_regs_address[1:0]};

endmodule
