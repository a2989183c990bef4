package fbd_tnr_pkg;

  // build parameters and their defaults
  localparam int unsigned MAX_LINE_DEFAULT = 4096;
  localparam int unsigned RANGE_Y_DEFAULT = 4;
  localparam int unsigned RANGE_X = 64;

  // frame size limits
  localparam int unsigned WIDTH_MIN = 64;
  localparam int unsigned HEIGHT_MIN = 16;
  localparam int unsigned HEIGHT_MAX = 8192;
  localparam int unsigned SIZE_BITS = 14;
  localparam int unsigned ROW_BITS = 11;
  localparam int unsigned COLUMN_BITS = 10;
  localparam int unsigned COORD_BITS = 15;
  localparam int unsigned BEAT_BITS = 11;
  localparam int unsigned SLOT_BITS = 3;
  localparam int unsigned SLOTS_MAX = 6;

  // stream and pixel formats
  localparam int unsigned AXIS_BITS = 128;
  localparam int unsigned CONTAINER_BITS = 16;
  localparam int unsigned SAMPLE_BITS = 10;
  localparam int unsigned SAMPLE_MAX = (1 << SAMPLE_BITS) - 1;
  localparam int unsigned PIXELS_PER_BEAT = 4;
  localparam int unsigned PIXEL_BITS = 2 * SAMPLE_BITS;
  localparam int unsigned BEAT_PIXEL_BITS = PIXELS_PER_BEAT * PIXEL_BITS;

  // blocks and tiles, 8 pixels by 4 lines
  localparam int unsigned BLOCK_WIDTH = 8;
  localparam int unsigned BLOCK_HEIGHT = 4;
  localparam int unsigned BLOCK_PIXELS = BLOCK_WIDTH * BLOCK_HEIGHT;
  localparam int unsigned BLOCK_BEATS = BLOCK_WIDTH / PIXELS_PER_BEAT;
  localparam int unsigned TILE_BITS = BLOCK_PIXELS * SAMPLE_BITS;
  localparam int unsigned BLOCK_PIXEL_BITS = BLOCK_PIXELS * PIXEL_BITS;

  // motion vectors, x in the low byte and y in the high byte, two's complement
  localparam int unsigned VECTOR_BITS = 16;
  localparam int unsigned COMPONENT_BITS = 8;
  localparam int unsigned VECTORS_PER_BEAT = AXIS_BITS / VECTOR_BITS;

  // motion estimation
  localparam int unsigned CANDIDATES = 7;
  localparam int unsigned BLOCK_CYCLES = 8;
  localparam int unsigned SAD_BITS = 15;
  localparam int unsigned COST_BITS = 16;
  localparam int unsigned PENALTY_BITS = 8;
  localparam int unsigned UPDATE_ENTRIES = 16;
  localparam int unsigned CACHE_READ_LATENCY = 3;

  // blend tables
  localparam int unsigned TABLE_ENTRIES = 32;
  localparam int unsigned TABLE_INDEX_BITS = 5;
  localparam int unsigned WEIGHT_BITS = 7;
  localparam int unsigned WEIGHT_ONE = 64;
  localparam int unsigned SHIFT_FIELD_BITS = 4;

  // system bus
  localparam int unsigned AXI_ADDR_BITS = 32;
  localparam int unsigned AXI_DATA_BITS = 128;
  localparam int unsigned AXI_ID_BITS = 4;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_BITS / 8;
  localparam int unsigned BURST_BEATS_MAX = 16;
  localparam int unsigned BURST_BYTES = BURST_BEATS_MAX * AXI_BEAT_BYTES;
  localparam int unsigned BUFFER_ALIGN_BITS = 8;
  localparam int unsigned READS_OUTSTANDING_MAX = 12;
  localparam int unsigned STRIPS = 3;
  localparam int unsigned STRIP_LINES = BLOCK_HEIGHT;
  localparam int unsigned STRIP_BEATS = BURST_BEATS_MAX;
  localparam int unsigned VECTOR_ROW_SLOTS = 3;
  localparam int unsigned VECTOR_BEAT_BITS = 7;

  // global row counters between fetch, motion and output, compared modulo 2^16
  localparam int unsigned COUNT_BITS = 16;

  // output release
  localparam int unsigned TIME_BITS = 32;
  localparam int unsigned DELAY_BITS = 24;
  localparam int unsigned ARRIVAL_FIFO_DEPTH = 32;

  // frames in flight are told apart by a two-bit sequence number
  localparam int unsigned FRAME_NUMBER_BITS = 2;

  // host address map, byte addresses
  localparam int unsigned AXIL_ADDR_BITS = 20;
  localparam int unsigned AXIL_DATA_BITS = 32;

  localparam logic [AXIL_ADDR_BITS-1:0] REG_CTRL = 20'h000;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_STATUS = 20'h004;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_IRQ_ENABLE = 20'h008;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_FRAME_COUNT = 20'h00c;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_READ_ERROR_ADDRESS = 20'h010;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_WRITE_ERROR_ADDRESS = 20'h014;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_PARAMS = 20'h018;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_WIDTH = 20'h020;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_HEIGHT = 20'h024;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_OUTPUT_DELAY = 20'h028;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_PENALTY = 20'h02c;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_BLEND_SHIFT = 20'h030;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_REF_BASE0 = 20'h040;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_REF_BASE1 = 20'h044;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_REF_PITCH = 20'h048;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_MV_BASE0 = 20'h050;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_MV_BASE1 = 20'h054;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_MV_PITCH = 20'h058;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_LUMA_WEIGHT = 20'h100;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_CHROMA_WEIGHT = 20'h180;
  localparam logic [AXIL_ADDR_BITS-1:0] REG_SAD_FACTOR = 20'h200;

  // control and status fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SOFT_RESET = 1;

  localparam int unsigned STATUS_FRAME_DONE = 0;
  localparam int unsigned STATUS_LATE_LINE = 1;
  localparam int unsigned STATUS_LINE_ERROR = 2;
  localparam int unsigned STATUS_FRAME_ERROR = 3;
  localparam int unsigned STATUS_READ_ERROR = 4;
  localparam int unsigned STATUS_WRITE_ERROR = 5;
  localparam int unsigned STATUS_CONFIG_ERROR = 6;
  localparam int unsigned STATUS_STICKY_BITS = 7;
  localparam int unsigned STATUS_BUSY = 8;
  localparam int unsigned STATUS_RESET_ACTIVE = 9;
  localparam int unsigned STATUS_REFERENCE_VALID = 10;

  // penalty register fields, eight bits each from the low byte
  typedef enum logic [1:0] {
    KIND_ZERO     = 2'd0,
    KIND_TEMPORAL = 2'd1,
    KIND_SPATIAL  = 2'd2,
    KIND_UPDATE   = 2'd3
  } candidate_kind_e;

  typedef struct packed {
    logic signed [COMPONENT_BITS-1:0] y;
    logic signed [COMPONENT_BITS-1:0] x;
  } vector_t;

  // registers taken at a frame start, which travel with the frame
  typedef struct packed {
    logic [SIZE_BITS-1:0]        width;
    logic [SIZE_BITS-1:0]        height;
    logic [DELAY_BITS-1:0]       output_delay;
    logic [4*PENALTY_BITS-1:0]   penalty;
    logic [SHIFT_FIELD_BITS-1:0] sad_shift;
    logic [SHIFT_FIELD_BITS-1:0] activity_shift;
    logic [AXI_ADDR_BITS-1:0]    ref_read_base;
    logic [AXI_ADDR_BITS-1:0]    ref_write_base;
    logic [AXI_ADDR_BITS-1:0]    ref_pitch;
    logic [AXI_ADDR_BITS-1:0]    mv_read_base;
    logic [AXI_ADDR_BITS-1:0]    mv_write_base;
    logic [AXI_ADDR_BITS-1:0]    mv_pitch;
    logic                        reference_valid;
    logic                        config_error;
  } frame_set_t;

  typedef logic [TABLE_ENTRIES*WEIGHT_BITS-1:0] weight_table_t;

  // decided vectors on their way to the motion field write-back
  typedef struct packed {
    vector_t                      vector;
    logic                         last_in_row;
    logic                         write;
    logic [AXI_ADDR_BITS-1:0]     row_address;
    logic [ROW_BITS-1:0]          row;
    logic [FRAME_NUMBER_BITS-1:0] frame;
  } vector_out_t;

  // a block row handed between the stages
  typedef struct packed {
    logic [FRAME_NUMBER_BITS-1:0] frame;
    logic [ROW_BITS-1:0]          row;
    logic                         first_row;
    logic                         last_row;
  } row_info_t;

  // one window read of the tile cache
  typedef struct packed {
    logic signed [COORD_BITS-1:0] x;
    logic signed [COORD_BITS-1:0] y;
    logic signed [COORD_BITS-1:0] chroma_x;
    logic [ROW_BITS-1:0]          row;
    logic [SLOT_BITS-1:0]         row_slot;
    logic [FRAME_NUMBER_BITS-1:0] frame;
  } cache_read_t;

  // one tile written by the fill
  typedef struct packed {
    logic [SLOT_BITS-1:0]         slot;
    logic [COLUMN_BITS-1:0]       column;
    logic [ROW_BITS-1:0]          row;
    logic [FRAME_NUMBER_BITS-1:0] frame;
    logic [TILE_BITS-1:0]         luma;
    logic [TILE_BITS-1:0]         chroma;
  } cache_write_t;

  // a decided block on its way to the blend
  typedef struct packed {
    vector_t                     vector;
    logic [SAD_BITS-1:0]         sad;
    logic                        pass;
    logic                        buffer;
    logic [COLUMN_BITS-1:0]      column;
    logic                        last_block;
    row_info_t                   info;
    logic [BLOCK_PIXEL_BITS-1:0] current;
  } blend_block_t;

  // update vectors, indexed by the block count of the frame
  function automatic vector_t update_vector(input logic [3:0] index);
    case (index)
      4'd0:    return '{y: 8'sd0, x: 8'sd1};
      4'd1:    return '{y: 8'sd0, x: -8'sd1};
      4'd2:    return '{y: 8'sd1, x: 8'sd0};
      4'd3:    return '{y: -8'sd1, x: 8'sd0};
      4'd4:    return '{y: 8'sd0, x: 8'sd2};
      4'd5:    return '{y: 8'sd0, x: -8'sd2};
      4'd6:    return '{y: 8'sd0, x: 8'sd3};
      4'd7:    return '{y: 8'sd0, x: -8'sd3};
      4'd8:    return '{y: 8'sd2, x: 8'sd0};
      4'd9:    return '{y: -8'sd2, x: 8'sd0};
      4'd10:   return '{y: 8'sd1, x: 8'sd1};
      4'd11:   return '{y: -8'sd1, x: -8'sd1};
      4'd12:   return '{y: 8'sd0, x: 8'sd8};
      4'd13:   return '{y: 8'sd0, x: -8'sd8};
      4'd14:   return '{y: -8'sd1, x: 8'sd1};
      default: return '{y: 8'sd1, x: -8'sd1};
    endcase
  endfunction

  // tile rows held by the cache
  function automatic int unsigned cache_slots(input int unsigned range_y);
    return range_y / 2 + 2;
  endfunction

endpackage
