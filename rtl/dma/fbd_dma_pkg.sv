package fbd_dma_pkg;

  import fbd_pkg::*;

  // beat-granular addresses and counts
  localparam int unsigned BEAT_OFFSET_BITS = $clog2(DMA_BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_BITS = AXI_ADDR_BITS - BEAT_OFFSET_BITS;
  localparam int unsigned BEAT_COUNT_BITS = DMA_LENGTH_BITS - BEAT_OFFSET_BITS;
  localparam int unsigned BURST_BITS = $clog2(DMA_MAX_BURST) + 1;
  localparam int unsigned PAGE_BEATS = 4096 / DMA_BEAT_BYTES;
  localparam int unsigned PAGE_BITS = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_INDEX_BITS = $clog2(DMA_MAX_BURST);

  // staging buffer, sized for every read burst that may be outstanding
  localparam int unsigned BUFFER_DEPTH = DMA_MAX_READS * DMA_MAX_BURST;
  localparam int unsigned CREDIT_BITS = $clog2(BUFFER_DEPTH) + 1;

  // write bursts from AW offer to B response
  localparam int unsigned DMA_MAX_WRITES = 4;
  localparam int unsigned OUTSTANDING_BITS = $clog2(DMA_MAX_READS + 1);

  // internal memories in beats
  localparam int unsigned INTERNAL_ADDR_BITS = DMEM_ADDR_BITS - BEAT_OFFSET_BITS;
  localparam int unsigned IMEM_BEATS = IMEM_BYTES / DMA_BEAT_BYTES;
  localparam int unsigned DMEM_BEATS = DMEM_BYTES / DMA_BEAT_BYTES;
  localparam int unsigned GAMMA_BYTES = 32'(HOST_GAMMA_LIMIT) - 32'(HOST_GAMMA_BASE) + 1;
  localparam int unsigned GAMMA_BEATS = GAMMA_BYTES / DMA_BEAT_BYTES;
  localparam int unsigned GAMMA_BEAT_BITS = $clog2(GAMMA_BEATS);
  localparam int unsigned GAMMA_WORDS = DMA_BEAT_BYTES / 4;
  localparam int unsigned GAMMA_PART_BITS = $clog2(GAMMA_WORDS);

  typedef enum logic [1:0] {
    DMA_IDLE,
    DMA_CHECK,
    DMA_RUN,
    DMA_DRAIN
  } dma_state_e;

  // Bursts are as long as possible: up to DMA_MAX_BURST beats, the beats left,
  // and the beats up to the next 4 KB boundary.
  function automatic logic [BURST_BITS-1:0] burst_beats(logic [PAGE_BITS-1:0] page_beat,
                                                        logic [BEAT_COUNT_BITS-1:0] remaining);
    logic [BURST_BITS-1:0] to_boundary;

    to_boundary = BURST_BITS'(DMA_MAX_BURST);
    if (page_beat[PAGE_BITS-1:BURST_INDEX_BITS] == '1) begin
      to_boundary = BURST_BITS'(DMA_MAX_BURST) - BURST_BITS'(page_beat[BURST_INDEX_BITS-1:0]);
    end
    if (remaining < BEAT_COUNT_BITS'(to_boundary)) begin
      return BURST_BITS'(remaining);
    end
    return to_boundary;
  endfunction

endpackage
