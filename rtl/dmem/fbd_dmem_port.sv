module fbd_dmem_port
  import fbd_pkg::*;
  import fbd_dmem_pkg::*;
#(
    parameter int unsigned VECTOR_WIDTH = DMEM_VECTOR_BITS,
    parameter int unsigned DATA_BITS = DMEM_VECTOR_BITS,
    parameter bit ATOMICS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    input logic requester_reset,

    input  logic     req_valid,
    input  mem_req_t req,
    output logic     req_ready,
    output logic     rsp_valid,
    output mem_rsp_t rsp,

    input logic [DMEM_MACROS*MACRO_BITS-1:0] bank_port_hold_p,
    input logic                              arbiter_port_grant_g,
    input logic                              arbiter_port_store_grant_g,

    output dmem_port_status_t                              port_arbiter_status,
    output logic                                           port_arbiter_transfer,
    output dmem_footprint_t                                port_arbiter_request_r,
    output logic              [           DMEM_MACROS-1:0] port_bank_macros_g,
    output logic              [              ROW_BITS-1:0] port_bank_row_g,
    output logic                                           port_bank_write_g,
    output logic              [DMEM_MACROS*MACRO_BITS-1:0] port_bank_wdata_g,
    output logic                                           port_idle
);

  localparam int unsigned DATA_WORDS = DATA_BITS / MACRO_BITS;
  localparam int unsigned VECTOR_MACROS = VECTOR_WIDTH / MACRO_BITS;
  localparam int unsigned BEAT_MACROS = DMEM_BEAT_BITS / MACRO_BITS;
  localparam logic [MACRO_INDEX_BITS-1:0] VectorAlign = MACRO_INDEX_BITS'(VECTOR_MACROS - 1);
  localparam logic [MACRO_INDEX_BITS-1:0] BeatAlign = MACRO_INDEX_BITS'(BEAT_MACROS - 1);

  localparam logic [DMEM_MACROS-1:0] BeatMask = DMEM_MACROS'((1 << BEAT_MACROS) - 1);
  localparam logic [DMEM_MACROS-1:0] VectorMask = DMEM_MACROS'((1 << VECTOR_MACROS) - 1);

  // macros covered by an access, as a mask over the sixteen macros
  function automatic logic [DMEM_MACROS-1:0] macro_footprint(
      mem_size_e size, logic [MACRO_INDEX_BITS-1:0] first, logic [DMEM_MACROS-1:0] beat_mask,
      logic [MACRO_INDEX_BITS-1:0] beat_align, logic [DMEM_MACROS-1:0] vector_mask,
      logic [MACRO_INDEX_BITS-1:0] vector_align);
    case (size)
      MEM_WORD: return DMEM_MACROS'(1) << first;
      MEM_BEAT: return beat_mask << (first & ~beat_align);
      default:  return vector_mask << (first & ~vector_align);
    endcase
  endfunction

  // word address bits that decide whether an access covers a word
  function automatic logic [WORD_ADDR_BITS-1:0] footprint_care(
      mem_size_e size, logic [MACRO_INDEX_BITS-1:0] beat_align,
      logic [MACRO_INDEX_BITS-1:0] vector_align);
    case (size)
      MEM_WORD: return '1;
      MEM_BEAT: return ~WORD_ADDR_BITS'(beat_align);
      default:  return ~WORD_ADDR_BITS'(vector_align);
    endcase
  endfunction

  logic unused_req;

  if (DATA_BITS < DMEM_VECTOR_BITS) begin : g_unused_data
    assign unused_req = ^{req.wdata[DMEM_VECTOR_BITS-1:DATA_BITS], req.addr[1:0]};
  end else begin : g_all_data
    assign unused_req = ^req.addr[1:0];
  end

  // handshake
  slot_state_e slot_q;
  slot_state_e slot_next;
  logic        transfer;

  assign req_ready = slot_q == SLOT_IDLE && !requester_reset;
  assign transfer  = req_valid && req_ready;

  // request register
  mem_op_e                          op_q;
  mem_size_e                        size_q;
  logic      [  WORD_ADDR_BITS-1:0] word_q;
  logic                             atomic_q;
  logic      [     DMEM_MACROS-1:0] macros_q;
  logic      [      DMEM_BANKS-1:0] banks_q;
  logic      [  WORD_ADDR_BITS-1:0] care_q;
  logic      [       DATA_BITS-1:0] data_q;
  logic      [      MACRO_BITS-1:0] old_q;
  logic                             promoted_q;

  logic      [     DMEM_MACROS-1:0] macros_r;
  logic      [      DMEM_BANKS-1:0] banks_r;
  logic      [       DATA_BITS-1:0] data_r;
  logic      [MACRO_INDEX_BITS-1:0] select_q;
  logic      [      MACRO_BITS-1:0] loaded_word_m;
  logic      [      MACRO_BITS-1:0] new_word_m;
  logic                             modify;
  logic                             data_load;
  logic                             request_clk;
  logic                             data_clk;
  logic                             old_clk;

  assign macros_r = macro_footprint(
      req.size, req.addr[2+:MACRO_INDEX_BITS], BeatMask, BeatAlign, VectorMask, VectorAlign
  );

  always_comb begin
    for (int bank = 0; bank < DMEM_BANKS; bank++) begin
      banks_r[bank] = macros_r[2*bank] || macros_r[2*bank+1];
    end
  end

  // word data is spread over every macro so that each macro takes its own slice
  assign data_r = req.size == MEM_WORD ? {DATA_WORDS{req.wdata[MACRO_BITS-1:0]}} :
      req.wdata[DATA_BITS-1:0];

  fbd_clock_gate u_clock_gate_request (
      .clk        (clk),
      .enable     (transfer),
      .test_enable(test_mode),
      .gated_clk  (request_clk)
  );

  always_ff @(posedge request_clk) begin
    if (transfer) begin
      op_q     <= req.op;
      size_q   <= req.size;
      word_q   <= req.addr[DMEM_ADDR_BITS-1:2];
      atomic_q <= ATOMICS && (req.op == MEM_TAS || req.op == MEM_FAA);
      macros_q <= macros_r;
      banks_q  <= banks_r;
      care_q   <= footprint_care(req.size, BeatAlign, VectorAlign);
    end
  end

  logic [DMEM_MACROS-1:0][MACRO_BITS-1:0] hold_words_p;

  assign hold_words_p = bank_port_hold_p;

  // the data register takes the new word once the addend has been used
  assign select_q = word_q[MACRO_INDEX_BITS-1:0];
  assign loaded_word_m = hold_words_p[select_q];
  assign new_word_m = op_q == MEM_TAS ? MACRO_BITS'(1) : loaded_word_m + data_q[MACRO_BITS-1:0];

  assign modify = slot_q == SLOT_MODIFY;
  assign data_load = transfer || modify;

  fbd_clock_gate u_clock_gate_data (
      .clk        (clk),
      .enable     (data_load),
      .test_enable(test_mode),
      .gated_clk  (data_clk)
  );

  always_ff @(posedge data_clk) begin
    if (transfer) begin
      data_q <= data_r;
    end else if (modify) begin
      data_q <= {DATA_WORDS{new_word_m}};
    end
  end

  fbd_clock_gate u_clock_gate_old (
      .clk        (clk),
      .enable     (modify),
      .test_enable(test_mode),
      .gated_clk  (old_clk)
  );

  always_ff @(posedge old_clk) begin
    if (modify) begin
      old_q <= loaded_word_m;
    end
  end

  // slot stages
  always_comb begin
    slot_next = slot_q;
    unique case (slot_q)
      SLOT_IDLE: begin
        if (transfer) slot_next = SLOT_WAIT;
      end
      SLOT_WAIT: begin
        if (arbiter_port_grant_g) begin
          if (atomic_q) slot_next = SLOT_LOAD;
          else if (op_q == MEM_WRITE) slot_next = SLOT_RESPOND;
          else slot_next = SLOT_READ;
        end
      end
      SLOT_READ: slot_next = SLOT_RESPOND;
      SLOT_LOAD: slot_next = SLOT_MODIFY;
      SLOT_MODIFY: slot_next = SLOT_STORE;
      SLOT_STORE: begin
        if (arbiter_port_store_grant_g) slot_next = SLOT_RESPOND;
      end
      SLOT_RESPOND: slot_next = SLOT_IDLE;
      default: slot_next = SLOT_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q     <= SLOT_IDLE;
      promoted_q <= 1'b0;
    end else begin
      slot_q     <= slot_next;
      promoted_q <= slot_q == SLOT_STORE && !arbiter_port_store_grant_g;
    end
  end

  // arbiter view
  always_comb begin
    port_arbiter_status.waiting = slot_q == SLOT_WAIT;
    port_arbiter_status.atomic = atomic_q;
    port_arbiter_status.loaded = slot_q == SLOT_LOAD || slot_q == SLOT_MODIFY ||
        slot_q == SLOT_STORE;
    port_arbiter_status.store_ready = slot_q == SLOT_STORE;
    port_arbiter_status.promoted = promoted_q;
    port_arbiter_status.word = word_q;
    port_arbiter_status.care = care_q;
    port_arbiter_status.banks = banks_q;
  end

  assign port_arbiter_transfer = transfer;

  assign port_arbiter_request_r.word = req.addr[DMEM_ADDR_BITS-1:2];
  assign port_arbiter_request_r.care = footprint_care(req.size, BeatAlign, VectorAlign);
  assign port_arbiter_request_r.banks = banks_r;

  // bank drive, used only in a cycle in which the arbiter grants this port
  assign port_bank_macros_g = macros_q;
  assign port_bank_row_g = word_q[WORD_ADDR_BITS-1-:ROW_BITS];
  assign port_bank_write_g = slot_q == SLOT_STORE || op_q == MEM_WRITE;
  assign port_bank_wdata_g = {(DMEM_MACROS / DATA_WORDS) {data_q}};

  // response
  localparam int unsigned DATA_SLOTS = DMEM_MACROS / DATA_WORDS;

  logic [DATA_SLOTS-1:0][DATA_BITS-1:0] hold_slots_p;
  logic [ DATA_BITS-1:0]                hold_data_p;

  assign hold_slots_p = bank_port_hold_p;

  if (DATA_SLOTS > 1) begin : g_data_select
    assign hold_data_p = hold_slots_p[select_q[MACRO_INDEX_BITS-1-:$clog2(DATA_SLOTS)]];
  end else begin : g_data_whole
    assign hold_data_p = hold_slots_p[0];
  end

  always_comb begin
    rsp.rdata = '0;
    if (atomic_q) begin
      rsp.rdata[MACRO_BITS-1:0] = old_q;
    end else if (size_q == MEM_WORD) begin
      rsp.rdata[MACRO_BITS-1:0] = hold_words_p[select_q];
    end else begin
      rsp.rdata[DATA_BITS-1:0] = hold_data_p;
    end
  end

  logic respond_p;

  assign respond_p = slot_q == SLOT_RESPOND;
  assign rsp_valid = respond_p && !requester_reset;
  assign port_idle = slot_q == SLOT_IDLE;

endmodule
