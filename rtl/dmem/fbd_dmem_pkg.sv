package fbd_dmem_pkg;

  import fbd_pkg::*;

  // requesters, in round-robin order
  localparam int unsigned REQUESTERS = 3;
  localparam int unsigned REQUESTER_BITS = 2;
  localparam int unsigned REQ_SCALAR = 0;
  localparam int unsigned REQ_DMA = 1;
  localparam int unsigned REQ_HOST = 2;

  // bank organisation
  localparam int unsigned MACRO_BITS = 32;
  localparam int unsigned DMEM_MACROS = DMEM_BANKS * DMEM_BANK_BITS / MACRO_BITS;
  localparam int unsigned MACRO_INDEX_BITS = $clog2(DMEM_MACROS);
  localparam int unsigned DMEM_ROWS = DMEM_BYTES / (DMEM_BANKS * DMEM_BANK_BITS / 8);
  localparam int unsigned ROW_BITS = $clog2(DMEM_ROWS);
  localparam int unsigned WORD_ADDR_BITS = DMEM_ADDR_BITS - 2;
  localparam int unsigned SYNC_WORD_BITS = $clog2(SYNC_BYTES / 4);
  localparam int unsigned SYNC_TAG_BITS = DMEM_ADDR_BITS - $clog2(SYNC_BYTES);
  localparam logic [SYNC_TAG_BITS-1:0] SYNC_TAG = SYNC_TAG_BITS'(SYNC_BASE >> $clog2(SYNC_BYTES));

  typedef enum logic [2:0] {
    SLOT_IDLE,
    SLOT_WAIT,
    SLOT_READ,
    SLOT_LOAD,
    SLOT_MODIFY,
    SLOT_STORE,
    SLOT_RESPOND
  } slot_state_e;

  // what the arbiter sees of one requester at the start of a cycle
  typedef struct packed {
    logic waiting;
    logic atomic;
    logic loaded;
    logic store_ready;
    logic promoted;
    logic [WORD_ADDR_BITS-1:0] word;
    logic [WORD_ADDR_BITS-1:0] care;
    logic [DMEM_BANKS-1:0] banks;
  } dmem_port_status_t;

  // words and banks of a request as it enters its request register
  typedef struct packed {
    logic [WORD_ADDR_BITS-1:0] word;
    logic [WORD_ADDR_BITS-1:0] care;
    logic [DMEM_BANKS-1:0] banks;
  } dmem_footprint_t;

endpackage
