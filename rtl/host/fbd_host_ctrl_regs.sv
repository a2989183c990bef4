module fbd_host_ctrl_regs
  import fbd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic core_rst_n,

    input logic                      regs_ctrl_write,
    input logic [              11:0] regs_ctrl_word,
    input logic [AXIL_DATA_BITS-1:0] regs_ctrl_wdata,
    input logic [AXIL_DATA_BITS-1:0] regs_ctrl_mask,
    input logic                      regs_ctrl_cycle_read,

    output logic                    ctrl_regs_core_reset,
    output logic                    ctrl_regs_dma_reset,
    output cause_e                  ctrl_regs_cause,
    output logic   [   PC_BITS-1:0] ctrl_regs_error_pc,
    output logic   [          31:0] ctrl_regs_cycle_low,
    output logic   [          31:0] ctrl_regs_cycle_high,
    output logic   [          31:0] ctrl_regs_cycle_high_latch,
    output logic   [          31:0] ctrl_regs_line_cycles,
    output logic   [  IRQ_BITS-1:0] ctrl_regs_irq_status,
    output logic   [  IRQ_BITS-1:0] ctrl_regs_irq_enable,
    output logic   [ERROR_BITS-1:0] ctrl_regs_error_status,

    input  logic imem_regs_access_error,
    output logic regs_imem_allowed,
    input  logic channel_ctrl_imem_busy,

    output logic               irq,
    output logic               host_scalar_run,
    output logic               host_scalar_halt,
    output logic [PC_BITS-1:0] host_scalar_start_pc,

    input logic                     scalar_host_halted,
    input logic                     scalar_host_error,
    input cause_e                   scalar_host_cause,
    input logic       [PC_BITS-1:0] scalar_host_error_pc,
    input logic                     scalar_host_halt_event,
    input logic                     scalar_host_line_start,
    input logic                     scalar_host_line_stop,
    input logic                     stream_in_host_line_short,
    input logic                     stream_in_host_line_long,
    input logic                     pixel_host_gamma_swap,
    input logic                     dma_host_finish,
    input dma_error_e               dma_host_error_kind
);

  logic                        ctrl_core_reset_q;
  logic                        ctrl_dma_reset_q;
  logic   [       PC_BITS-1:0] start_pc_q;
  cause_e                      cause_q;
  logic   [       PC_BITS-1:0] error_pc_q;
  logic   [              31:0] cycle_low_q;
  logic   [              31:0] cycle_high_q;
  logic   [              31:0] cycle_high_latch_q;
  logic                        line_active_q;
  logic   [              31:0] line_counter_q;
  logic   [              31:0] line_cycles_q;
  logic   [      IRQ_BITS-1:0] irq_status_q;
  logic   [      IRQ_BITS-1:0] irq_enable_q;
  logic   [    ERROR_BITS-1:0] error_status_q;
  logic                        run_q;
  logic                        halt_q;
  logic                        irq_q;

  logic                        host_write;
  logic   [              11:0] host_word;
  logic   [AXIL_DATA_BITS-1:0] host_ones;
  logic   [AXIL_DATA_BITS-1:0] ctrl_merged;
  logic                        run_request;
  logic                        halt_request;
  logic                        run_fire;
  logic                        dma_failed;
  logic   [      IRQ_BITS-1:0] irq_events;
  logic   [    ERROR_BITS-1:0] error_events;

  assign host_write = regs_ctrl_write;
  assign host_word = regs_ctrl_word;
  assign host_ones = regs_ctrl_wdata & regs_ctrl_mask;
  assign dma_failed = dma_host_error_kind != DMA_ERROR_NONE;

  // run, halt and the soft resets
  assign ctrl_merged = merge_bytes(
      32'({ctrl_dma_reset_q, ctrl_core_reset_q}) << CTRL_CORE_RESET, regs_ctrl_wdata, regs_ctrl_mask
  );
  assign run_request = host_write && host_word == CSR_CTRL && host_ones[CTRL_RUN];
  assign halt_request = host_write && host_word == CSR_CTRL && host_ones[CTRL_HALT];
  assign run_fire = run_request && !halt_request && scalar_host_halted && core_rst_n &&
      !ctrl_core_reset_q && !ctrl_merged[CTRL_CORE_RESET] && !channel_ctrl_imem_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_core_reset_q <= 1'b0;
      ctrl_dma_reset_q  <= 1'b0;
    end else if (host_write && host_word == CSR_CTRL) begin
      ctrl_core_reset_q <= ctrl_merged[CTRL_CORE_RESET];
      ctrl_dma_reset_q  <= ctrl_merged[CTRL_DMA_RESET];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      run_q  <= run_fire;
      halt_q <= halt_request;
    end
  end

  // an instruction memory access is refused in the cycle of a run pulse,
  // because the core may start fetching before it drops its halted status
  assign regs_imem_allowed = scalar_host_halted && core_rst_n && !ctrl_core_reset_q && !run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pc_q <= '0;
    end else if (host_write && host_word == CSR_START_PC) begin
      start_pc_q <= PC_BITS'(merge_bytes(32'(start_pc_q), regs_ctrl_wdata, regs_ctrl_mask));
    end
  end

  // first error of a run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= CAUSE_NONE;
      error_pc_q <= '0;
    end else if (scalar_host_error) begin
      cause_q <= scalar_host_cause;
      error_pc_q <= scalar_host_error_pc;
    end else if (run_fire) begin
      cause_q <= CAUSE_NONE;
      error_pc_q <= '0;
    end
  end

  // cycle counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_low_q <= '0;
    end else begin
      cycle_low_q <= cycle_low_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_high_q <= '0;
    end else if (&cycle_low_q) begin
      cycle_high_q <= cycle_high_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_high_latch_q <= '0;
    end else if (regs_ctrl_cycle_read) begin
      cycle_high_latch_q <= cycle_high_q;
    end
  end

  // line cycle count, from the wfl release to the next stop
  // Every end of a run leaves the core halted, a core soft reset included, so
  // the halted status drops an open count and the next run's first wfl stores nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_active_q  <= 1'b0;
      line_counter_q <= '0;
      line_cycles_q  <= '0;
    end else begin
      if (scalar_host_line_stop && line_active_q) begin
        line_cycles_q <= line_counter_q;
      end
      if (scalar_host_line_start) begin
        line_active_q  <= 1'b1;
        line_counter_q <= 32'd1;
      end else if (scalar_host_line_stop || scalar_host_halted) begin
        line_active_q <= 1'b0;
      end else if (line_active_q) begin
        line_counter_q <= line_counter_q + 1'b1;
      end
    end
  end

  // interrupt and error status, an event wins over a clear
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_HALTED] = scalar_host_halt_event;
    irq_events[IRQ_PROGRAM_ERROR] = scalar_host_error;
    irq_events[IRQ_STREAM_ERROR] = stream_in_host_line_short || stream_in_host_line_long;
    irq_events[IRQ_IMEM_ERROR] = imem_regs_access_error;
    irq_events[IRQ_DMA_DONE] = dma_host_finish && !dma_failed;
    irq_events[IRQ_DMA_ERROR] = dma_host_finish && dma_failed;
    irq_events[IRQ_LINE] = scalar_host_line_start;
    irq_events[IRQ_GAMMA_SWAP] = pixel_host_gamma_swap;

    error_events = '0;
    error_events[ERROR_LINE_SHORT] = stream_in_host_line_short;
    error_events[ERROR_LINE_LONG] = stream_in_host_line_long;
    error_events[ERROR_IMEM_WRITE] = imem_regs_access_error;
    error_events[ERROR_DMA_RESPONSE] = dma_host_finish && dma_host_error_kind == DMA_ERROR_RESPONSE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (host_write && host_word == CSR_IRQ_STATUS) begin
      irq_status_q <= (irq_status_q & ~host_ones[IRQ_BITS-1:0]) | irq_events;
    end else if (irq_events != '0) begin
      irq_status_q <= irq_status_q | irq_events;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_status_q <= '0;
    end else if (host_write && host_word == CSR_ERROR_STATUS) begin
      error_status_q <= (error_status_q & ~host_ones[ERROR_BITS-1:0]) | error_events;
    end else if (error_events != '0) begin
      error_status_q <= error_status_q | error_events;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (host_write && host_word == CSR_IRQ_ENABLE) begin
      irq_enable_q <= IRQ_BITS'(merge_bytes(32'(irq_enable_q), regs_ctrl_wdata, regs_ctrl_mask));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;
  assign host_scalar_run = run_q;
  assign host_scalar_halt = halt_q;
  assign host_scalar_start_pc = start_pc_q;

  assign ctrl_regs_core_reset = ctrl_core_reset_q;
  assign ctrl_regs_dma_reset = ctrl_dma_reset_q;
  assign ctrl_regs_cause = cause_q;
  assign ctrl_regs_error_pc = error_pc_q;
  assign ctrl_regs_cycle_low = cycle_low_q;
  assign ctrl_regs_cycle_high = cycle_high_q;
  assign ctrl_regs_cycle_high_latch = cycle_high_latch_q;
  assign ctrl_regs_line_cycles = line_cycles_q;
  assign ctrl_regs_irq_status = irq_status_q;
  assign ctrl_regs_irq_enable = irq_enable_q;
  assign ctrl_regs_error_status = error_status_q;

endmodule
