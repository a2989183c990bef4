package fbd_pkg;

  // build parameters and their defaults
  localparam int unsigned LANES_DEFAULT = 32;
  localparam int unsigned WIN_ROWS_DEFAULT = 5;
  localparam int unsigned MAX_LINE_DEFAULT = 4096;

  // bundle and slots
  localparam int unsigned BUNDLE_BITS = 128;
  localparam int unsigned SCALAR_BITS = 48;
  localparam int unsigned VECTOR_BITS = 48;
  localparam int unsigned PIXEL_BITS = 32;

  // instruction memory and fetch
  localparam int unsigned IMEM_BYTES = 32768;
  localparam int unsigned IMEM_DEPTH = IMEM_BYTES / (BUNDLE_BITS / 8);
  localparam int unsigned PC_BITS = $clog2(IMEM_DEPTH);
  localparam int unsigned LOOP_LEVELS = 3;
  localparam int unsigned LOOP_BUFFER_DEPTH = 64;
  localparam int unsigned LOOP_COUNT_BITS = 16;
  localparam int unsigned BRANCH_DELAY_SLOTS = 2;

  // register files
  localparam int unsigned SREG_COUNT = 16;
  localparam int unsigned SREG_BITS = 32;
  localparam int unsigned SREG_INDEX_BITS = $clog2(SREG_COUNT);
  localparam int unsigned VREG_COUNT = 32;
  localparam int unsigned VREG_INDEX_BITS = $clog2(VREG_COUNT);
  localparam int unsigned LANE_BITS = 16;

  // multiply-accumulate
  localparam int unsigned DOT_TERMS_MAX = 5;
  localparam int unsigned COEF_BITS = 12;
  localparam int unsigned COEF_SETS = 16;
  localparam int unsigned COEF_SET_INDEX_BITS = $clog2(COEF_SETS);
  localparam int unsigned ACC_COUNT = 4;
  localparam int unsigned ACC_INDEX_BITS = $clog2(ACC_COUNT);
  localparam int unsigned ACC_BITS = 40;
  localparam int unsigned BIAS_BITS = 32;
  localparam int unsigned SHIFT_BITS = 5;

  // data memory
  localparam int unsigned DMEM_BYTES = 131072;
  localparam int unsigned DMEM_ADDR_BITS = $clog2(DMEM_BYTES);
  localparam int unsigned SYNC_BYTES = 4096;
  localparam int unsigned SYNC_BASE = DMEM_BYTES - SYNC_BYTES;
  localparam int unsigned DMEM_BANKS = 8;
  localparam int unsigned DMEM_BANK_BITS = 64;
  localparam int unsigned DMEM_VECTOR_BITS = 512;
  localparam int unsigned DMEM_BEAT_BITS = 128;

  // fixed latencies of the load-store port, provisional until the arbiter bounds are derived
  localparam int unsigned L_LD = 8;
  localparam int unsigned L_ST = 7;
  localparam int unsigned L_LDS = 18;
  localparam int unsigned L_STS = 17;
  localparam int unsigned L_AT = 20;

  // slot latencies (result usable by a bundle issued this many cycles later)
  localparam int unsigned L_ALU = 1;
  localparam int unsigned L_POP = 1;
  localparam int unsigned L_VALU = 2;
  localparam int unsigned L_DOT = 5;
  localparam int unsigned L_GAMMA = 6;
  localparam int unsigned L_CHROMA = 3;
  localparam int unsigned L_PACK = 2;

  // streams
  localparam int unsigned AXIS_BITS = 128;
  localparam int unsigned AXIS_LANES = AXIS_BITS / LANE_BITS;
  localparam int unsigned IN_FIFO_DEPTH = 64;
  localparam int unsigned OUT_FIFO_DEPTH = 16;
  localparam int unsigned COMPONENTS_MAX = 4;

  // host and system bus
  localparam int unsigned AXIL_ADDR_BITS = 20;
  localparam int unsigned AXIL_DATA_BITS = 32;
  localparam int unsigned AXI_ADDR_BITS = 32;
  localparam int unsigned AXI_DATA_BITS = 128;
  localparam int unsigned AXI_ID_BITS = 4;

  // slot opcodes
  typedef enum logic [5:0] {
    SOP_NOP   = 6'h00,
    SOP_ADD   = 6'h01,
    SOP_SUB   = 6'h02,
    SOP_AND   = 6'h03,
    SOP_OR    = 6'h04,
    SOP_XOR   = 6'h05,
    SOP_SLL   = 6'h06,
    SOP_SRL   = 6'h07,
    SOP_SRA   = 6'h08,
    SOP_SLT   = 6'h09,
    SOP_SLTU  = 6'h0a,
    SOP_MIN   = 6'h0b,
    SOP_MAX   = 6'h0c,
    SOP_ADDI  = 6'h10,
    SOP_ANDI  = 6'h11,
    SOP_ORI   = 6'h12,
    SOP_XORI  = 6'h13,
    SOP_SLLI  = 6'h14,
    SOP_SRLI  = 6'h15,
    SOP_SRAI  = 6'h16,
    SOP_SLTI  = 6'h17,
    SOP_LI    = 6'h18,
    SOP_LUI   = 6'h19,
    SOP_CSRR  = 6'h1c,
    SOP_CSRW  = 6'h1d,
    SOP_BEQ   = 6'h20,
    SOP_BNE   = 6'h21,
    SOP_BLT   = 6'h22,
    SOP_BGE   = 6'h23,
    SOP_BLTU  = 6'h24,
    SOP_BGEU  = 6'h25,
    SOP_J     = 6'h26,
    SOP_LOOP  = 6'h28,
    SOP_LOOPR = 6'h29,
    SOP_HALT  = 6'h2a,
    SOP_WFL   = 6'h2b,
    SOP_WFF   = 6'h2c,
    SOP_POP   = 6'h2d,
    SOP_PUSH  = 6'h2e,
    SOP_ADV   = 6'h2f,
    SOP_LW    = 6'h30,
    SOP_SW    = 6'h31,
    SOP_VLD   = 6'h32,
    SOP_VST   = 6'h33,
    SOP_LWS   = 6'h34,
    SOP_SWS   = 6'h35,
    SOP_TAS   = 6'h36,
    SOP_FAA   = 6'h37
  } scalar_op_e;

  typedef enum logic [4:0] {
    VOP_NOP     = 5'h00,
    VOP_DOTH    = 5'h01,
    VOP_DOTV    = 5'h02,
    VOP_DOTR    = 5'h03,
    VOP_VADD    = 5'h04,
    VOP_VSUB    = 5'h05,
    VOP_VMIN    = 5'h06,
    VOP_VMAX    = 5'h07,
    VOP_VAND    = 5'h08,
    VOP_VOR     = 5'h09,
    VOP_VXOR    = 5'h0a,
    VOP_VSHL    = 5'h0b,
    VOP_VSRA    = 5'h0c,
    VOP_VSRL    = 5'h0d,
    VOP_VSEL    = 5'h0e,
    VOP_VMOV    = 5'h0f,
    VOP_VBCAST  = 5'h10,
    VOP_VBCASTI = 5'h11,
    VOP_VSLIDE  = 5'h12,
    VOP_VADDS   = 5'h13,
    VOP_VSUBS   = 5'h14
  } vector_op_e;

  typedef enum logic [4:0] {
    POP_NOP     = 5'h00,
    POP_GAMMA   = 5'h01,
    POP_DOWN    = 5'h02,
    POP_UP      = 5'h03,
    POP_PACKLO  = 5'h04,
    POP_PACKHI  = 5'h05,
    POP_UNPACKY = 5'h06,
    POP_UNPACKC = 5'h07
  } pixel_op_e;

  // address modes of loads and stores
  typedef enum logic [1:0] {
    AMODE_OFFSET  = 2'd0,
    AMODE_POSTINC = 2'd1,
    AMODE_MODULO  = 2'd2,
    AMODE_RSVD    = 2'd3
  } addr_mode_e;

  // window advance modes
  typedef enum logic [1:0] {
    ADV_NORMAL = 2'd0,
    ADV_FIRST  = 2'd1,
    ADV_FLUSH  = 2'd2,
    ADV_RSVD   = 2'd3
  } adv_mode_e;

  // dot-product accumulator base
  typedef enum logic [1:0] {
    DOT_BASE_ZERO = 2'd0,
    DOT_BASE_BIAS = 2'd1,
    DOT_BASE_ACC  = 2'd2,
    DOT_BASE_RSVD = 2'd3
  } dot_base_e;

  // slot formats; an all-zero field is a NOP in every slot
  typedef struct packed {
    scalar_op_e op;
    logic [4:0] rd;
    logic [SREG_INDEX_BITS-1:0] ra;
    logic [SREG_INDEX_BITS-1:0] rb;
    addr_mode_e amode;
    logic [PC_BITS-1:0] target;
    logic [15:0] imm;
  } scalar_instr_t;

  typedef struct packed {
    logic [COEF_SET_INDEX_BITS-1:0] set;
    logic terms5;
    dot_base_e base;
    logic [ACC_INDEX_BITS-1:0] acc;
    logic acc_write;
    logic write_back;
    logic [3:0] row;
    logic [3:0] column;
    logic [3:0] reserved;
  } dot_fields_t;

  typedef struct packed {
    vector_op_e op;
    logic [VREG_INDEX_BITS-1:0] vd;
    logic [VREG_INDEX_BITS-1:0] va;
    logic [VREG_INDEX_BITS-1:0] vb;
    logic [VREG_INDEX_BITS-1:0] vc;
    logic [22:0] fields;
  } vector_instr_t;

  typedef struct packed {
    pixel_op_e op;
    logic [VREG_INDEX_BITS-1:0] vd;
    logic [VREG_INDEX_BITS-1:0] va;
    logic [VREG_INDEX_BITS-1:0] vb;
    logic [1:0] table_index;
    logic line_start;
    logic component;
    logic [7:0] reserved;
  } pixel_instr_t;

  typedef struct packed {
    scalar_instr_t scalar;
    vector_instr_t vector;
    pixel_instr_t  pixel;
  } bundle_t;

  typedef struct packed {
    logic signed [LANE_BITS-1:0] sat_hi;
    logic signed [LANE_BITS-1:0] sat_lo;
    logic [SHIFT_BITS-1:0] shift;
    logic signed [BIAS_BITS-1:0] bias;
    logic signed [COEF_BITS-1:0] c4;
    logic signed [COEF_BITS-1:0] c3;
    logic signed [COEF_BITS-1:0] c2;
    logic signed [COEF_BITS-1:0] c1;
    logic signed [COEF_BITS-1:0] c0;
  } coef_set_t;

  // stall classes seen by the trace
  typedef enum logic [1:0] {
    STALL_NONE   = 2'd0,
    STALL_PORT   = 2'd1,
    STALL_STREAM = 2'd2,
    STALL_IDLE   = 2'd3
  } stall_e;

  // error causes
  typedef enum logic [3:0] {
    CAUSE_NONE           = 4'h0,
    CAUSE_ILLEGAL        = 4'h1,
    CAUSE_LOOP_OVERFLOW  = 4'h2,
    CAUSE_LOOP_NEST      = 4'h3,
    CAUSE_MISALIGNED     = 4'h4,
    CAUSE_ADDR_RANGE     = 4'h5,
    CAUSE_ADDR_REGION    = 4'h6,
    CAUSE_ADV_INTERVAL   = 4'h7,
    CAUSE_WRITE_CONFLICT = 4'h8,
    CAUSE_FETCH_RANGE    = 4'h9,
    CAUSE_BOUND          = 4'ha
  } cause_e;

  // data memory requests
  typedef enum logic [1:0] {
    MEM_READ  = 2'd0,
    MEM_WRITE = 2'd1,
    MEM_TAS   = 2'd2,
    MEM_FAA   = 2'd3
  } mem_op_e;

  typedef enum logic [1:0] {
    MEM_WORD   = 2'd0,
    MEM_BEAT   = 2'd1,
    MEM_VECTOR = 2'd2,
    MEM_RSVD   = 2'd3
  } mem_size_e;

  typedef struct packed {
    mem_op_e op;
    mem_size_e size;
    logic [DMEM_ADDR_BITS-1:0] addr;
    logic [DMEM_VECTOR_BITS-1:0] wdata;
  } mem_req_t;

  typedef struct packed {logic [DMEM_VECTOR_BITS-1:0] rdata;} mem_rsp_t;

  // core control register file, byte offsets in the host map
  localparam logic [11:0] CSR_ID = 12'h000;
  localparam logic [11:0] CSR_PARAMS = 12'h004;
  localparam logic [11:0] CSR_CTRL = 12'h008;
  localparam logic [11:0] CSR_STATUS = 12'h00c;
  localparam logic [11:0] CSR_START_PC = 12'h010;
  localparam logic [11:0] CSR_PC = 12'h014;
  localparam logic [11:0] CSR_CAUSE = 12'h018;
  localparam logic [11:0] CSR_ERROR_PC = 12'h01c;
  localparam logic [11:0] CSR_CYCLE_LO = 12'h020;
  localparam logic [11:0] CSR_CYCLE_HI = 12'h024;
  localparam logic [11:0] CSR_LINE_CYCLES = 12'h028;
  localparam logic [11:0] CSR_IRQ_STATUS = 12'h02c;
  localparam logic [11:0] CSR_IRQ_ENABLE = 12'h030;
  localparam logic [11:0] CSR_ERROR_STATUS = 12'h034;
  localparam logic [11:0] CSR_SCRATCH = 12'h038;
  localparam logic [11:0] CSR_IN_FORMAT = 12'h040;
  localparam logic [11:0] CSR_LINE_WIDTH = 12'h044;
  localparam logic [11:0] CSR_WFL_THRESHOLD = 12'h048;
  localparam logic [11:0] CSR_OUT_WIDTH = 12'h04c;
  localparam logic [11:0] CSR_MOD_BASE = 12'h050;
  localparam logic [11:0] CSR_MOD_SIZE = 12'h054;
  localparam logic [11:0] CSR_STREAM_STATUS = 12'h058;
  localparam logic [11:0] CSR_DMA_SRC = 12'h080;
  localparam logic [11:0] CSR_DMA_DST = 12'h084;
  localparam logic [11:0] CSR_DMA_LENGTH = 12'h088;
  localparam logic [11:0] CSR_DMA_CTRL = 12'h08c;
  localparam logic [11:0] CSR_DMA_STATUS = 12'h090;
  localparam logic [11:0] CSR_DMA_ERROR_ADDR = 12'h094;
  localparam logic [11:0] CSR_GAMMA_CTRL = 12'h0c0;
  localparam logic [11:0] CSR_GAMMA_STATUS = 12'h0c4;
  localparam logic [11:0] CSR_GAMMA_ZERO0 = 12'h0c8;
  localparam logic [11:0] CSR_CHROMA_DOWN = 12'h0e0;
  localparam logic [11:0] CSR_CHROMA_UP = 12'h0e4;
  localparam logic [11:0] CSR_HOST_FAA_ADDEND = 12'h0f0;
  localparam logic [11:0] CSR_COEF_BASE = 12'h400;
  localparam int unsigned COEF_SET_STRIDE = 32;

  localparam logic [31:0] FBD_ID_VALUE = 32'hfbd0_0100;

  // control bits
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_HALT = 1;
  localparam int unsigned CTRL_CORE_RESET = 2;
  localparam int unsigned CTRL_DMA_RESET = 3;

  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_HALTED = 1;
  localparam int unsigned STATUS_CORE_RESET = 2;
  localparam int unsigned STATUS_DMA_RESET = 3;
  localparam int unsigned STATUS_WAITING = 4;
  localparam int unsigned STATUS_ERROR = 5;

  localparam int unsigned IRQ_HALTED = 0;
  localparam int unsigned IRQ_PROGRAM_ERROR = 1;
  localparam int unsigned IRQ_STREAM_ERROR = 2;
  localparam int unsigned IRQ_IMEM_ERROR = 3;
  localparam int unsigned IRQ_DMA_DONE = 4;
  localparam int unsigned IRQ_DMA_ERROR = 5;
  localparam int unsigned IRQ_LINE = 6;
  localparam int unsigned IRQ_GAMMA_SWAP = 7;
  localparam int unsigned IRQ_BITS = 8;

  localparam int unsigned ERROR_LINE_SHORT = 0;
  localparam int unsigned ERROR_LINE_LONG = 1;
  localparam int unsigned ERROR_IMEM_WRITE = 2;
  localparam int unsigned ERROR_DMA_RESPONSE = 3;
  localparam int unsigned ERROR_BITS = 4;

  // host address map, byte addresses
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_CSR_BASE = 20'h0_0000;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_CSR_LIMIT = 20'h0_0fff;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_IMEM_BASE = 20'h1_0000;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_IMEM_LIMIT = 20'h1_7fff;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_DMEM_BASE = 20'h2_0000;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_DMEM_LIMIT = 20'h3_ffff;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_TAS_BASE = 20'h4_0000;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_TAS_LIMIT = 20'h4_0fff;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_FAA_BASE = 20'h4_1000;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_FAA_LIMIT = 20'h4_1fff;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_GAMMA_BASE = 20'h5_0000;
  localparam logic [AXIL_ADDR_BITS-1:0] HOST_GAMMA_LIMIT = 20'h5_07ff;

  // dma channel
  localparam int unsigned DMA_LENGTH_BITS = 21;
  localparam int unsigned DMA_BEAT_BYTES = AXI_DATA_BITS / 8;
  localparam int unsigned DMA_MAX_BURST = 16;
  localparam int unsigned DMA_MAX_READS = 4;

  localparam int unsigned DMA_CTRL_START = 0;
  localparam int unsigned DMA_CTRL_DIRECTION_LSB = 1;

  localparam int unsigned DMA_STATUS_BUSY = 0;
  localparam int unsigned DMA_STATUS_DONE = 1;
  localparam int unsigned DMA_STATUS_ERROR = 2;
  localparam int unsigned DMA_STATUS_ERROR_WRITE = 3;
  localparam int unsigned DMA_STATUS_KIND_LSB = 4;

  typedef enum logic [1:0] {
    DMA_TO_IMEM   = 2'd0,
    DMA_TO_DMEM   = 2'd1,
    DMA_TO_GAMMA  = 2'd2,
    DMA_FROM_DMEM = 2'd3
  } dma_direction_e;

  typedef enum logic [1:0] {
    DMA_ERROR_NONE     = 2'd0,
    DMA_ERROR_RESPONSE = 2'd1,
    DMA_ERROR_HALT     = 2'd2,
    DMA_ERROR_RANGE    = 2'd3
  } dma_error_e;

  typedef struct packed {
    logic [AXI_ADDR_BITS-1:0] source;
    logic [AXI_ADDR_BITS-1:0] destination;
    logic [DMA_LENGTH_BITS-1:0] length;
    dma_direction_e direction;
  } dma_command_t;

  typedef struct packed {
    logic error_write;
    dma_error_e kind;
    logic [AXI_ADDR_BITS-1:0] error_address;
  } dma_result_t;

  // axi responses
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // register write with a byte mask
  function automatic logic [AXIL_DATA_BITS-1:0] merge_bytes(
      input logic [AXIL_DATA_BITS-1:0] current, input logic [AXIL_DATA_BITS-1:0] data,
      input logic [AXIL_DATA_BITS-1:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

endpackage
