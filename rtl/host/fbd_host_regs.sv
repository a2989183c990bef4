module fbd_host_regs
  import fbd_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned WIN_ROWS = WIN_ROWS_DEFAULT,
    parameter int unsigned MAX_LINE = MAX_LINE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

    input  logic                        slave_regs_valid,
    input  logic                        slave_regs_write,
    input  logic [                11:0] slave_regs_offset,
    input  logic [  AXIL_DATA_BITS-1:0] slave_regs_wdata,
    input  logic [AXIL_DATA_BITS/8-1:0] slave_regs_strobe,
    output logic                        regs_slave_done,
    output logic                        regs_slave_error,
    output logic [  AXIL_DATA_BITS-1:0] regs_slave_rdata,

    input  logic imem_regs_access_error,
    output logic regs_imem_allowed,

    output logic [AXIL_DATA_BITS-1:0] regs_dmem_faa_addend,

    output logic                                   irq,
    output logic                                   host_core_reset,
    output logic                                   host_dma_reset,
    output logic                                   host_scalar_run,
    output logic                                   host_scalar_halt,
    output logic [                    PC_BITS-1:0] host_scalar_start_pc,
    output logic [                  SREG_BITS-1:0] host_scalar_mod_base,
    output logic [                  SREG_BITS-1:0] host_scalar_mod_size,
    output logic [                  SREG_BITS-1:0] host_scalar_csr_rdata,
    output logic [COEF_SETS*$bits(coef_set_t)-1:0] host_vector_coef,
    output logic [                           13:0] host_window_line_width,
    output logic [                            2:0] host_stream_in_components,
    output logic [                           13:0] host_stream_in_line_width,
    output logic [                            6:0] host_stream_in_wfl_threshold,
    output logic [                           15:0] host_stream_out_width,

    output logic        regs_gamma_zero_write,
    output logic [ 1:0] regs_gamma_zero_table,
    output logic        host_pixel_gamma_arm_write,
    output logic        host_pixel_gamma_arm,
    input  logic        pixel_host_gamma_armed,
    input  logic        pixel_host_gamma_bank,
    input  logic        pixel_host_gamma_swap,
    output logic [31:0] host_pixel_chroma_down,
    output logic [19:0] host_pixel_chroma_up,
    output logic [13:0] host_pixel_line_width,

    input logic   [         11:0] scalar_host_csr_raddr,
    input logic                   scalar_host_csr_write,
    input logic   [         11:0] scalar_host_csr_waddr,
    input logic   [SREG_BITS-1:0] scalar_host_csr_wdata,
    input logic                   scalar_host_running,
    input logic                   scalar_host_halted,
    input logic                   scalar_host_waiting,
    input logic   [  PC_BITS-1:0] scalar_host_pc,
    input logic                   scalar_host_error,
    input cause_e                 scalar_host_cause,
    input logic   [  PC_BITS-1:0] scalar_host_error_pc,
    input logic                   scalar_host_halt_event,
    input logic                   scalar_host_line_start,
    input logic                   scalar_host_line_stop,
    input logic                   stream_in_host_line_short,
    input logic                   stream_in_host_line_long,
    input logic   [          6:0] stream_in_host_fifo_count,
    input logic   [          4:0] stream_out_host_fifo_count,

    output logic         host_dma_start,
    output dma_command_t host_dma_command,
    output logic         host_dma_core_halted,
    input  logic         dma_host_busy,
    input  logic         dma_host_draining,
    input  logic         dma_host_finish,
    input  dma_result_t  dma_host_result
);

  localparam int unsigned CoefWords = 5;
  localparam int unsigned CoefSetBits = $bits(coef_set_t);
  localparam logic [31:0] ParamsValue = {16'(MAX_LINE / 16), 4'd0, 4'(WIN_ROWS), 8'(LANES)};
  localparam logic [11:0] GammaZero1 = CSR_GAMMA_ZERO0 + 12'h004;
  localparam logic [11:0] GammaZero2 = CSR_GAMMA_ZERO0 + 12'h008;
  localparam logic [11:0] GammaZero3 = CSR_GAMMA_ZERO0 + 12'h00c;

  typedef struct packed {
    logic mapped;
    logic writable;
    logic [AXIL_DATA_BITS-1:0] value;
  } register_read_t;

  typedef struct packed {
    dma_error_e kind;
    logic error_write;
    logic error;
    logic done;
    logic busy;
  } dma_status_t;

  // everything a register read can return, passed to the read function as one argument
  typedef struct packed {
    logic ctrl_core_reset_q;
    logic ctrl_dma_reset_q;
    logic scalar_host_running;
    logic scalar_host_halted;
    logic core_in_reset;
    logic dma_in_reset;
    logic scalar_host_waiting;
    cause_e cause_q;
    logic [PC_BITS-1:0] start_pc_q;
    logic [PC_BITS-1:0] scalar_host_pc;
    logic [PC_BITS-1:0] error_pc_q;
    logic [31:0] cycle_low_q;
    logic [31:0] cycle_high_q;
    logic [31:0] cycle_high_latch_q;
    logic [31:0] line_cycles_q;
    logic [IRQ_BITS-1:0] irq_status_q;
    logic [IRQ_BITS-1:0] irq_enable_q;
    logic [ERROR_BITS-1:0] error_status_q;
    logic [31:0] scratch_q;
    logic [2:0] in_format_q;
    logic [13:0] line_width_q;
    logic [6:0] wfl_threshold_q;
    logic [15:0] out_width_q;
    logic [16:0] mod_base_q;
    logic [17:0] mod_size_q;
    logic [AXI_ADDR_BITS-1:0] dma_source_q;
    logic [AXI_ADDR_BITS-1:0] dma_destination_q;
    logic [DMA_LENGTH_BITS-1:0] dma_length_q;
    dma_direction_e dma_direction_q;
    dma_status_t dma_status;
    logic [AXI_ADDR_BITS-1:0] dma_error_address_q;
    logic gamma_armed;
    logic gamma_bank;
    logic [31:0] chroma_down_q;
    logic [19:0] chroma_up_q;
    logic [31:0] faa_addend_q;
    logic [4:0] stream_out_host_fifo_count;
    logic [6:0] stream_in_host_fifo_count;
    logic [COEF_SETS*CoefSetBits-1:0] coef;
  } register_state_t;

  // register state
  logic           [                31:0] scratch_q;
  logic           [                 2:0] in_format_q;
  logic           [                13:0] line_width_q;
  logic           [                 6:0] wfl_threshold_q;
  logic           [                15:0] out_width_q;
  logic           [                16:0] mod_base_q;
  logic           [                17:0] mod_size_q;
  logic           [                31:0] chroma_down_q;
  logic           [                19:0] chroma_up_q;
  logic           [                31:0] faa_addend_q;
  coef_set_t                             coef_q                     [COEF_SETS];

  // control, status and dma channel
  logic                                  ctrl_regs_core_reset;
  logic                                  ctrl_regs_dma_reset;
  cause_e                                ctrl_regs_cause;
  logic           [         PC_BITS-1:0] ctrl_regs_error_pc;
  logic           [                31:0] ctrl_regs_cycle_low;
  logic           [                31:0] ctrl_regs_cycle_high;
  logic           [                31:0] ctrl_regs_cycle_high_latch;
  logic           [                31:0] ctrl_regs_line_cycles;
  logic           [        IRQ_BITS-1:0] ctrl_regs_irq_status;
  logic           [        IRQ_BITS-1:0] ctrl_regs_irq_enable;
  logic           [      ERROR_BITS-1:0] ctrl_regs_error_status;
  logic           [   AXI_ADDR_BITS-1:0] channel_regs_source;
  logic           [   AXI_ADDR_BITS-1:0] channel_regs_destination;
  logic           [ DMA_LENGTH_BITS-1:0] channel_regs_length;
  dma_direction_e                        channel_regs_direction;
  logic                                  channel_regs_busy;
  logic                                  channel_regs_done;
  logic                                  channel_regs_error;
  logic                                  channel_regs_error_write;
  dma_error_e                            channel_regs_error_kind;
  logic           [   AXI_ADDR_BITS-1:0] channel_regs_error_address;
  logic                                  channel_ctrl_imem_busy;

  // register write stage
  logic                                  write_apply_q;
  logic                                  write_enable_q;
  logic           [                11:2] write_word_q;
  logic           [  AXIL_DATA_BITS-1:0] write_data_q;
  logic           [AXIL_DATA_BITS/8-1:0] write_strobe_q;

  // access decode
  register_read_t                        host_access;
  register_read_t                        core_access;
  logic                                  zero_offset;
  logic                                  write_capture;
  logic                                  host_write;
  logic                                  host_read;
  logic           [                11:0] host_word;
  logic           [                11:0] core_word;
  logic           [  AXIL_DATA_BITS-1:0] byte_mask;
  logic                                  core_in_reset;
  logic                                  unused_bits;

  function automatic logic [AXIL_DATA_BITS-1:0] coef_word(input coef_set_t set,
                                                          input logic [2:0] word);
    unique case (word)
      3'd0: return {4'd0, set.c1, 4'd0, set.c0};
      3'd1: return {4'd0, set.c3, 4'd0, set.c2};
      3'd2: return {11'd0, set.shift, 4'd0, set.c4};
      3'd3: return set.bias;
      3'd4: return {set.sat_hi, set.sat_lo};
      default: return '0;
    endcase
  endfunction

  // one read view serves the host and the core, except that the core reads
  // the live upper cycle count and the host the value its CYCLE_LO read latched
  function automatic register_read_t read_register(
      input register_state_t state, input logic [11:2] offset, input logic core_view);
    register_read_t result;
    result.mapped = 1'b1;
    result.writable = 1'b0;
    result.value = '0;
    if (offset[11:9] == CSR_COEF_BASE[11:9]) begin
      result.writable = 1'b1;
      result.value = coef_word(state.coef[offset[8:5]*CoefSetBits+:CoefSetBits], offset[4:2]);
    end else begin
      unique case ({
        offset, 2'b00
      })
        CSR_ID: result.value = FBD_ID_VALUE;
        CSR_PARAMS: result.value = ParamsValue;
        CSR_CTRL: begin
          result.writable = 1'b1;
          result.value[CTRL_CORE_RESET] = state.ctrl_core_reset_q;
          result.value[CTRL_DMA_RESET] = state.ctrl_dma_reset_q;
        end
        CSR_STATUS: begin
          result.value[STATUS_RUNNING] = state.scalar_host_running;
          result.value[STATUS_HALTED] = state.scalar_host_halted;
          result.value[STATUS_CORE_RESET] = state.core_in_reset;
          result.value[STATUS_DMA_RESET] = state.dma_in_reset;
          result.value[STATUS_WAITING] = state.scalar_host_waiting;
          result.value[STATUS_ERROR] = state.cause_q != CAUSE_NONE;
        end
        CSR_START_PC: begin
          result.writable = 1'b1;
          result.value = 32'(state.start_pc_q);
        end
        CSR_PC: result.value = 32'(state.scalar_host_pc);
        CSR_CAUSE: result.value = 32'(state.cause_q);
        CSR_ERROR_PC: result.value = 32'(state.error_pc_q);
        CSR_CYCLE_LO: result.value = state.cycle_low_q;
        CSR_CYCLE_HI: result.value = core_view ? state.cycle_high_q : state.cycle_high_latch_q;
        CSR_LINE_CYCLES: result.value = state.line_cycles_q;
        CSR_IRQ_STATUS: begin
          result.writable = 1'b1;
          result.value = 32'(state.irq_status_q);
        end
        CSR_IRQ_ENABLE: begin
          result.writable = 1'b1;
          result.value = 32'(state.irq_enable_q);
        end
        CSR_ERROR_STATUS: begin
          result.writable = 1'b1;
          result.value = 32'(state.error_status_q);
        end
        CSR_SCRATCH: begin
          result.writable = 1'b1;
          result.value = state.scratch_q;
        end
        CSR_IN_FORMAT: begin
          result.writable = 1'b1;
          result.value = 32'(state.in_format_q);
        end
        CSR_LINE_WIDTH: begin
          result.writable = 1'b1;
          result.value = 32'(state.line_width_q);
        end
        CSR_WFL_THRESHOLD: begin
          result.writable = 1'b1;
          result.value = 32'(state.wfl_threshold_q);
        end
        CSR_OUT_WIDTH: begin
          result.writable = 1'b1;
          result.value = 32'(state.out_width_q);
        end
        CSR_MOD_BASE: begin
          result.writable = 1'b1;
          result.value = 32'(state.mod_base_q);
        end
        CSR_MOD_SIZE: begin
          result.writable = 1'b1;
          result.value = 32'(state.mod_size_q);
        end
        CSR_DMA_SRC: begin
          result.writable = 1'b1;
          result.value = state.dma_source_q;
        end
        CSR_DMA_DST: begin
          result.writable = 1'b1;
          result.value = state.dma_destination_q;
        end
        CSR_DMA_LENGTH: begin
          result.writable = 1'b1;
          result.value = 32'(state.dma_length_q);
        end
        CSR_DMA_CTRL: begin
          result.writable = 1'b1;
          result.value[DMA_CTRL_DIRECTION_LSB+:2] = state.dma_direction_q;
        end
        CSR_DMA_STATUS: result.value = 32'(state.dma_status);
        CSR_DMA_ERROR_ADDR: result.value = state.dma_error_address_q;
        CSR_GAMMA_CTRL: begin
          result.writable = 1'b1;
          result.value[0] = state.gamma_armed;
        end
        CSR_GAMMA_STATUS: result.value[0] = state.gamma_bank;
        CSR_GAMMA_ZERO0, GammaZero1, GammaZero2, GammaZero3: result.writable = 1'b1;
        CSR_CHROMA_DOWN: begin
          result.writable = 1'b1;
          result.value = state.chroma_down_q;
        end
        CSR_CHROMA_UP: begin
          result.writable = 1'b1;
          result.value = 32'(state.chroma_up_q);
        end
        CSR_HOST_FAA_ADDEND: begin
          result.writable = 1'b1;
          result.value = state.faa_addend_q;
        end
        CSR_STREAM_STATUS: begin
          result.value = {
            19'd0, state.stream_out_host_fifo_count, 1'b0, state.stream_in_host_fifo_count
          };
        end
        default: result.mapped = 1'b0;
      endcase
    end
    return result;
  endfunction

  assign core_in_reset = !core_rst_n || ctrl_regs_core_reset;

  register_state_t read_state;

  assign read_state.ctrl_core_reset_q = ctrl_regs_core_reset;
  assign read_state.ctrl_dma_reset_q = ctrl_regs_dma_reset;
  assign read_state.scalar_host_running = scalar_host_running;
  assign read_state.scalar_host_halted = scalar_host_halted;
  assign read_state.core_in_reset = core_in_reset;
  assign read_state.dma_in_reset = ctrl_regs_dma_reset || dma_host_draining;
  assign read_state.scalar_host_waiting = scalar_host_waiting;
  assign read_state.cause_q = ctrl_regs_cause;
  assign read_state.start_pc_q = host_scalar_start_pc;
  assign read_state.scalar_host_pc = scalar_host_pc;
  assign read_state.error_pc_q = ctrl_regs_error_pc;
  assign read_state.cycle_low_q = ctrl_regs_cycle_low;
  assign read_state.cycle_high_q = ctrl_regs_cycle_high;
  assign read_state.cycle_high_latch_q = ctrl_regs_cycle_high_latch;
  assign read_state.line_cycles_q = ctrl_regs_line_cycles;
  assign read_state.irq_status_q = ctrl_regs_irq_status;
  assign read_state.irq_enable_q = ctrl_regs_irq_enable;
  assign read_state.error_status_q = ctrl_regs_error_status;
  assign read_state.scratch_q = scratch_q;
  assign read_state.in_format_q = in_format_q;
  assign read_state.line_width_q = line_width_q;
  assign read_state.wfl_threshold_q = wfl_threshold_q;
  assign read_state.out_width_q = out_width_q;
  assign read_state.mod_base_q = mod_base_q;
  assign read_state.mod_size_q = mod_size_q;
  assign read_state.dma_source_q = channel_regs_source;
  assign read_state.dma_destination_q = channel_regs_destination;
  assign read_state.dma_length_q = channel_regs_length;
  assign read_state.dma_direction_q = channel_regs_direction;
  assign read_state.dma_status.error_write = channel_regs_error_write;
  assign read_state.dma_status.kind = channel_regs_error_kind;
  assign read_state.dma_status.error = channel_regs_error;
  assign read_state.dma_status.done = channel_regs_done;
  assign read_state.dma_status.busy = channel_regs_busy;
  assign read_state.dma_error_address_q = channel_regs_error_address;
  assign read_state.gamma_armed = pixel_host_gamma_armed;
  assign read_state.gamma_bank = pixel_host_gamma_bank;
  assign read_state.chroma_down_q = chroma_down_q;
  assign read_state.chroma_up_q = chroma_up_q;
  assign read_state.faa_addend_q = faa_addend_q;
  assign read_state.stream_out_host_fifo_count = stream_out_host_fifo_count;
  assign read_state.stream_in_host_fifo_count = stream_in_host_fifo_count;
  assign read_state.coef = host_vector_coef;

  assign host_access = read_register(read_state, slave_regs_offset[11:2], 1'b0);
  assign core_access = read_register(read_state, scalar_host_csr_raddr[11:2], 1'b1);

  // byte lanes within a word and the core's mapped flags are not needed
  assign unused_bits = ^{slave_regs_offset[1:0], scalar_host_csr_raddr[1:0],
                         scalar_host_csr_waddr[1:0], core_access.mapped, core_access.writable};

  assign regs_slave_error = !host_access.mapped || (slave_regs_write && !host_access.writable);
  assign regs_slave_rdata = host_access.value;
  assign host_scalar_csr_rdata = core_access.value;

  // zero values go straight to the shadow write stage and ignore the strobes
  assign zero_offset = {slave_regs_offset[11:2], 2'b00} inside {CSR_GAMMA_ZERO0, GammaZero1,
      GammaZero2, GammaZero3};
  assign regs_gamma_zero_write = slave_regs_valid && slave_regs_write && zero_offset;
  assign regs_gamma_zero_table = 2'(slave_regs_offset[4:2] - 3'(CSR_GAMMA_ZERO0[4:2]));

  // Every other write is captured here and applied in the next cycle, in which the
  // slave also answers it. The registers then see only flops on their write path.
  assign write_capture = slave_regs_valid && slave_regs_write && !zero_offset && !write_apply_q;
  assign regs_slave_done = !slave_regs_write || write_apply_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_apply_q  <= 1'b0;
      write_enable_q <= 1'b0;
    end else begin
      write_apply_q  <= write_capture;
      write_enable_q <= write_capture && host_access.mapped && host_access.writable;
    end
  end

  always_ff @(posedge clk) begin
    if (write_capture) begin
      write_word_q   <= slave_regs_offset[11:2];
      write_data_q   <= slave_regs_wdata;
      write_strobe_q <= slave_regs_strobe;
    end
  end

  always_comb begin
    for (int index = 0; index < AXIL_DATA_BITS / 8; index++) begin
      byte_mask[index*8+:8] = {8{write_strobe_q[index]}};
    end
  end

  assign host_write = write_enable_q;
  assign host_read  = slave_regs_valid && !slave_regs_write;
  assign host_word  = {write_word_q, 2'b00};
  assign core_word  = {scalar_host_csr_waddr[11:2], 2'b00};

  fbd_host_ctrl_regs u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .core_rst_n                (core_rst_n),
      .regs_ctrl_write           (host_write),
      .regs_ctrl_word            (host_word),
      .regs_ctrl_wdata           (write_data_q),
      .regs_ctrl_mask            (byte_mask),
      .regs_ctrl_cycle_read      (host_read && {slave_regs_offset[11:2], 2'b00} == CSR_CYCLE_LO),
      .ctrl_regs_core_reset      (ctrl_regs_core_reset),
      .ctrl_regs_dma_reset       (ctrl_regs_dma_reset),
      .ctrl_regs_cause           (ctrl_regs_cause),
      .ctrl_regs_error_pc        (ctrl_regs_error_pc),
      .ctrl_regs_cycle_low       (ctrl_regs_cycle_low),
      .ctrl_regs_cycle_high      (ctrl_regs_cycle_high),
      .ctrl_regs_cycle_high_latch(ctrl_regs_cycle_high_latch),
      .ctrl_regs_line_cycles     (ctrl_regs_line_cycles),
      .ctrl_regs_irq_status      (ctrl_regs_irq_status),
      .ctrl_regs_irq_enable      (ctrl_regs_irq_enable),
      .ctrl_regs_error_status    (ctrl_regs_error_status),
      .imem_regs_access_error    (imem_regs_access_error),
      .regs_imem_allowed         (regs_imem_allowed),
      .channel_ctrl_imem_busy    (channel_ctrl_imem_busy),
      .irq                       (irq),
      .host_scalar_run           (host_scalar_run),
      .host_scalar_halt          (host_scalar_halt),
      .host_scalar_start_pc      (host_scalar_start_pc),
      .scalar_host_halted        (scalar_host_halted),
      .scalar_host_error         (scalar_host_error),
      .scalar_host_cause         (scalar_host_cause),
      .scalar_host_error_pc      (scalar_host_error_pc),
      .scalar_host_halt_event    (scalar_host_halt_event),
      .scalar_host_line_start    (scalar_host_line_start),
      .scalar_host_line_stop     (scalar_host_line_stop),
      .stream_in_host_line_short (stream_in_host_line_short),
      .stream_in_host_line_long  (stream_in_host_line_long),
      .pixel_host_gamma_swap     (pixel_host_gamma_swap),
      .dma_host_finish           (dma_host_finish),
      .dma_host_error_kind       (dma_host_result.kind)
  );

  fbd_host_dma_regs u_dma_channel (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_channel_write        (host_write),
      .regs_channel_word         (host_word),
      .regs_channel_wdata        (write_data_q),
      .regs_channel_mask         (byte_mask),
      .ctrl_channel_dma_reset    (ctrl_regs_dma_reset),
      .channel_regs_source       (channel_regs_source),
      .channel_regs_destination  (channel_regs_destination),
      .channel_regs_length       (channel_regs_length),
      .channel_regs_direction    (channel_regs_direction),
      .channel_regs_busy         (channel_regs_busy),
      .channel_regs_done         (channel_regs_done),
      .channel_regs_error        (channel_regs_error),
      .channel_regs_error_write  (channel_regs_error_write),
      .channel_regs_error_kind   (channel_regs_error_kind),
      .channel_regs_error_address(channel_regs_error_address),
      .channel_ctrl_imem_busy    (channel_ctrl_imem_busy),
      .host_dma_start            (host_dma_start),
      .host_dma_command          (host_dma_command),
      .dma_host_busy             (dma_host_busy),
      .dma_host_draining         (dma_host_draining),
      .dma_host_finish           (dma_host_finish),
      .dma_host_result           (dma_host_result)
  );

  assign host_dma_core_halted = regs_imem_allowed;

  // stream formats, host only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_format_q  <= 3'd1;
      line_width_q <= 14'(MAX_LINE);
    end else begin
      if (host_write && host_word == CSR_IN_FORMAT) begin
        in_format_q <= 3'(merge_bytes(32'(in_format_q), write_data_q, byte_mask));
      end
      if (host_write && host_word == CSR_LINE_WIDTH) begin
        line_width_q <= 14'(merge_bytes(32'(line_width_q), write_data_q, byte_mask));
      end
    end
  end

  // fetch-and-add addend, host only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faa_addend_q <= '0;
    end else if (host_write && host_word == CSR_HOST_FAA_ADDEND) begin
      faa_addend_q <= merge_bytes(faa_addend_q, write_data_q, byte_mask);
    end
  end

  // registers the core may also write, the core wins a same-cycle write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
      wfl_threshold_q <= '0;
      out_width_q <= 16'(MAX_LINE);
      mod_base_q <= '0;
      mod_size_q <= '0;
      chroma_down_q <= '0;
      chroma_up_q <= '0;
    end else begin
      if (scalar_host_csr_write && core_word == CSR_SCRATCH) begin
        scratch_q <= scalar_host_csr_wdata;
      end else if (host_write && host_word == CSR_SCRATCH) begin
        scratch_q <= merge_bytes(scratch_q, write_data_q, byte_mask);
      end

      if (scalar_host_csr_write && core_word == CSR_WFL_THRESHOLD) begin
        wfl_threshold_q <= scalar_host_csr_wdata[6:0];
      end else if (host_write && host_word == CSR_WFL_THRESHOLD) begin
        wfl_threshold_q <= 7'(merge_bytes(32'(wfl_threshold_q), write_data_q, byte_mask));
      end

      if (scalar_host_csr_write && core_word == CSR_OUT_WIDTH) begin
        out_width_q <= scalar_host_csr_wdata[15:0];
      end else if (host_write && host_word == CSR_OUT_WIDTH) begin
        out_width_q <= 16'(merge_bytes(32'(out_width_q), write_data_q, byte_mask));
      end

      if (scalar_host_csr_write && core_word == CSR_MOD_BASE) begin
        mod_base_q <= scalar_host_csr_wdata[16:0];
      end else if (host_write && host_word == CSR_MOD_BASE) begin
        mod_base_q <= 17'(merge_bytes(32'(mod_base_q), write_data_q, byte_mask));
      end

      if (scalar_host_csr_write && core_word == CSR_MOD_SIZE) begin
        mod_size_q <= scalar_host_csr_wdata[17:0];
      end else if (host_write && host_word == CSR_MOD_SIZE) begin
        mod_size_q <= 18'(merge_bytes(32'(mod_size_q), write_data_q, byte_mask));
      end

      if (scalar_host_csr_write && core_word == CSR_CHROMA_DOWN) begin
        chroma_down_q <= scalar_host_csr_wdata;
      end else if (host_write && host_word == CSR_CHROMA_DOWN) begin
        chroma_down_q <= merge_bytes(chroma_down_q, write_data_q, byte_mask);
      end

      if (scalar_host_csr_write && core_word == CSR_CHROMA_UP) begin
        chroma_up_q <= scalar_host_csr_wdata[19:0];
      end else if (host_write && host_word == CSR_CHROMA_UP) begin
        chroma_up_q <= 20'(merge_bytes(32'(chroma_up_q), write_data_q, byte_mask));
      end
    end
  end

  // pixel slot, the arm itself is held in the table unit
  assign host_pixel_gamma_arm_write = (scalar_host_csr_write && core_word == CSR_GAMMA_CTRL)
      || (host_write && host_word == CSR_GAMMA_CTRL && write_strobe_q[0]);
  assign host_pixel_gamma_arm = scalar_host_csr_write && core_word == CSR_GAMMA_CTRL ?
      scalar_host_csr_wdata[0] : write_data_q[0];

  // coefficient sets
  //
  // Each word has its own enable and data select, decoded from the offsets of this cycle, so that
  // the core's late csrw write reaches only the fields of the word it names.
  for (genvar set = 0; set < COEF_SETS; set++) begin : g_coef
    logic [CoefWords-1:0]                     core_write;
    logic [CoefWords-1:0]                     word_write;
    logic [CoefWords-1:0][AXIL_DATA_BITS-1:0] word_value;

    for (genvar word = 0; word < CoefWords; word++) begin : g_word
      localparam logic [11:0] Offset = 12'(int'(CSR_COEF_BASE) + set * COEF_SET_STRIDE + word * 4);

      assign core_write[word] = scalar_host_csr_write && core_word == Offset;
      assign word_write[word] = core_write[word] || (host_write && host_word == Offset);
      assign word_value[word] = core_write[word] ? scalar_host_csr_wdata : merge_bytes(
          coef_word(coef_q[set], 3'(word)), write_data_q, byte_mask
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coef_q[set] <= '0;
      end else begin
        if (word_write[0]) begin
          coef_q[set].c0 <= word_value[0][11:0];
          coef_q[set].c1 <= word_value[0][27:16];
        end
        if (word_write[1]) begin
          coef_q[set].c2 <= word_value[1][11:0];
          coef_q[set].c3 <= word_value[1][27:16];
        end
        if (word_write[2]) begin
          coef_q[set].c4 <= word_value[2][11:0];
          coef_q[set].shift <= word_value[2][20:16];
        end
        if (word_write[3]) begin
          coef_q[set].bias <= word_value[3];
        end
        if (word_write[4]) begin
          coef_q[set].sat_lo <= word_value[4][15:0];
          coef_q[set].sat_hi <= word_value[4][31:16];
        end
      end
    end

    assign host_vector_coef[set*CoefSetBits+:CoefSetBits] = coef_q[set];
  end

  // outputs to the core and streams
  assign host_core_reset = ctrl_regs_core_reset;
  assign host_dma_reset = ctrl_regs_dma_reset;
  assign regs_dmem_faa_addend = faa_addend_q;
  assign host_scalar_mod_base = 32'(mod_base_q);
  assign host_scalar_mod_size = 32'(mod_size_q);
  assign host_window_line_width = line_width_q;
  assign host_stream_in_components = in_format_q;
  assign host_stream_in_line_width = line_width_q;
  assign host_stream_in_wfl_threshold = wfl_threshold_q;
  assign host_stream_out_width = out_width_q;
  assign host_pixel_chroma_down = chroma_down_q;
  assign host_pixel_chroma_up = chroma_up_q;
  assign host_pixel_line_width = line_width_q;

endmodule
