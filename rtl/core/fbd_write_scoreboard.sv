module fbd_write_scoreboard
  import fbd_pkg::*;
  import fbd_scalar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic core_advance,

    input logic                       vector_write_e,
    input logic                       vector_write_late_e,
    input logic [VREG_INDEX_BITS-1:0] vector_index_e,
    input logic                       vector_insert_e,

    input logic                       pixel_write_e,
    input logic                       pixel_gamma_e,
    input logic                       pixel_chroma_e,
    input logic [VREG_INDEX_BITS-1:0] pixel_index_e,
    input logic                       pixel_insert_e,

    input logic                       pop_write_e,
    input logic [VREG_INDEX_BITS-1:0] pop_index_e,

    input logic                       srf_write_a_e,
    input logic [SREG_INDEX_BITS-1:0] srf_index_a_e,

    input logic                       load_pending,
    input logic                       load_vector,
    input logic [VREG_INDEX_BITS-1:0] load_index,
    input logic [PORT_COUNT_BITS-1:0] port_count,

    output logic scalar_conflict_e,
    output logic vector_conflict_e,
    output logic pixel_conflict_e
);

  // port v schedule, slot k writes at the end of the k-th unstalled cycle from now
  localparam int unsigned SLOTS = L_DOT - 1;
  localparam int unsigned EARLY_SLOT = L_VALU - 1;
  localparam int unsigned LATE_SLOT = L_DOT - 1;

  // port p schedule, same convention
  localparam int unsigned PIXEL_SLOTS = L_GAMMA - 1;
  localparam int unsigned PACK_SLOT = L_PACK - 1;
  localparam int unsigned CHROMA_SLOT = L_CHROMA - 1;
  localparam int unsigned GAMMA_SLOT = L_GAMMA - 1;

  typedef struct packed {
    logic                       valid;
    logic [VREG_INDEX_BITS-1:0] index;
  } slot_t;

  slot_t slot_q[SLOTS];
  slot_t pixel_slot_q[PIXEL_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_q[slot] <= '0;
      end
    end else if (core_advance) begin
      for (int slot = 0; slot < SLOTS - 1; slot++) begin
        slot_q[slot] <= slot_q[slot+1];
      end
      slot_q[SLOTS-1] <= '0;
      if (vector_insert_e && !vector_write_late_e) begin
        slot_q[EARLY_SLOT-1] <= '{valid: 1'b1, index: vector_index_e};
      end
      if (vector_insert_e && vector_write_late_e) begin
        slot_q[LATE_SLOT-1] <= '{valid: 1'b1, index: vector_index_e};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < PIXEL_SLOTS; slot++) begin
        pixel_slot_q[slot] <= '0;
      end
    end else if (core_advance) begin
      for (int slot = 0; slot < PIXEL_SLOTS - 1; slot++) begin
        pixel_slot_q[slot] <= pixel_slot_q[slot+1];
      end
      pixel_slot_q[PIXEL_SLOTS-1] <= '0;
      if (pixel_insert_e && pixel_gamma_e) begin
        pixel_slot_q[GAMMA_SLOT-1] <= '{valid: 1'b1, index: pixel_index_e};
      end
      if (pixel_insert_e && pixel_chroma_e) begin
        pixel_slot_q[CHROMA_SLOT-1] <= '{valid: 1'b1, index: pixel_index_e};
      end
      if (pixel_insert_e && !pixel_gamma_e && !pixel_chroma_e) begin
        pixel_slot_q[PACK_SLOT-1] <= '{valid: 1'b1, index: pixel_index_e};
      end
    end
  end

  // load write landing at a given distance, assuming no further stall
  logic load_now;
  logic load_early;
  logic load_chroma;
  logic load_late;
  logic load_gamma;

  assign load_now    = load_pending && port_count == PORT_COUNT_BITS'(1);
  assign load_early  = load_pending && port_count == PORT_COUNT_BITS'(EARLY_SLOT + 1);
  assign load_chroma = load_pending && port_count == PORT_COUNT_BITS'(CHROMA_SLOT + 1);
  assign load_late   = load_pending && port_count == PORT_COUNT_BITS'(LATE_SLOT + 1);
  assign load_gamma  = load_pending && port_count == PORT_COUNT_BITS'(GAMMA_SLOT + 1);

  // scalar slot writes land in the issue cycle
  logic pop_conflict_e;
  logic srf_conflict_e;

  assign pop_conflict_e = pop_write_e && ((load_now && load_vector)
      || (slot_q[0].valid && slot_q[0].index == pop_index_e)
      || (pixel_slot_q[0].valid && pixel_slot_q[0].index == pop_index_e));
  assign srf_conflict_e = srf_write_a_e && load_now && !load_vector
      && load_index[SREG_INDEX_BITS-1:0] == srf_index_a_e;
  assign scalar_conflict_e = pop_conflict_e || srf_conflict_e;

  // vector slot writes land one or four cycles on
  logic early_conflict_e;
  logic late_conflict_e;

  assign early_conflict_e = slot_q[EARLY_SLOT].valid
      || (load_early && load_vector && load_index == vector_index_e)
      || (pixel_slot_q[EARLY_SLOT].valid && pixel_slot_q[EARLY_SLOT].index == vector_index_e);
  assign late_conflict_e = (load_late && load_vector && load_index == vector_index_e)
      || (pixel_slot_q[LATE_SLOT].valid && pixel_slot_q[LATE_SLOT].index == vector_index_e);
  assign vector_conflict_e = vector_write_e
      && (vector_write_late_e ? late_conflict_e : early_conflict_e);

  // pixel slot writes land one, two or five cycles on, and the vector slot of
  // the same bundle is kept over them
  logic pack_conflict_e;
  logic chroma_conflict_e;
  logic gamma_conflict_e;
  logic bundle_conflict_e;

  assign bundle_conflict_e = vector_insert_e && !vector_write_late_e
      && vector_index_e == pixel_index_e;
  assign pack_conflict_e = pixel_slot_q[PACK_SLOT].valid
      || (slot_q[PACK_SLOT].valid && slot_q[PACK_SLOT].index == pixel_index_e)
      || (load_early && load_vector && load_index == pixel_index_e) || bundle_conflict_e;
  assign chroma_conflict_e = pixel_slot_q[CHROMA_SLOT].valid
      || (slot_q[CHROMA_SLOT].valid && slot_q[CHROMA_SLOT].index == pixel_index_e)
      || (load_chroma && load_vector && load_index == pixel_index_e);
  assign gamma_conflict_e = load_gamma && load_vector && load_index == pixel_index_e;

  always_comb begin
    if (!pixel_write_e) pixel_conflict_e = 1'b0;
    else if (pixel_gamma_e) pixel_conflict_e = gamma_conflict_e;
    else if (pixel_chroma_e) pixel_conflict_e = chroma_conflict_e;
    else pixel_conflict_e = pack_conflict_e;
  end

endmodule
