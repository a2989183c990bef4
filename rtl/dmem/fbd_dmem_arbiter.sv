module fbd_dmem_arbiter
  import fbd_pkg::*;
  import fbd_dmem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input dmem_port_status_t [REQUESTERS-1:0] port_arbiter_status,
    input logic              [REQUESTERS-1:0] port_arbiter_transfer,
    input dmem_footprint_t   [REQUESTERS-1:0] port_arbiter_request_r,

    output logic [REQUESTERS-1:0] arbiter_port_grant_g,
    output logic [REQUESTERS-1:0] arbiter_port_store_grant_g
);

  localparam logic [REQUESTERS-1:0] AtomicRequesters = REQUESTERS'((1 << REQ_SCALAR) |
                                                                   (1 << REQ_HOST));
  localparam logic [REQUESTER_BITS-1:0] Scalar = REQUESTER_BITS'(REQ_SCALAR);

  // requester at a place in the round-robin order
  function automatic logic [REQUESTER_BITS-1:0] requester_after(logic [REQUESTER_BITS-1:0] start,
                                                                logic [REQUESTER_BITS-1:0] places);
    logic [REQUESTER_BITS:0] index;

    index = {1'b0, start} + {1'b0, places};
    if (index >= (REQUESTER_BITS + 1)'(REQUESTERS)) begin
      index = index - (REQUESTER_BITS + 1)'(REQUESTERS);
    end
    return index[REQUESTER_BITS-1:0];
  endfunction

  function automatic logic covers(logic [WORD_ADDR_BITS-1:0] word, logic [WORD_ADDR_BITS-1:0] care,
                                  logic [WORD_ADDR_BITS-1:0] target);
    return ((word ^ target) & care) == '0;
  endfunction

  logic                                                   scalar_first_q;
  logic              [REQUESTER_BITS-1:0]                 pointer_q;
  logic              [    REQUESTERS-1:0]                 table_valid_q;
  logic              [    REQUESTERS-1:0][REQUESTERS-1:0] older_q;
  logic              [    REQUESTERS-1:0][REQUESTERS-1:0] overlap_q;
  logic              [    REQUESTERS-1:0][REQUESTERS-1:0] covers_q;
  logic              [    REQUESTERS-1:0][REQUESTERS-1:0] table_covers_q;

  dmem_port_status_t [    REQUESTERS-1:0]                 status;
  logic              [    REQUESTERS-1:0]                 table_hold;
  logic              [    REQUESTERS-1:0]                 age_hold;
  logic              [    REQUESTERS-1:0]                 eligible;

  logic              [    REQUESTERS-1:0]                 waiting;

  assign status = port_arbiter_status;

  always_comb begin
    for (int unsigned request = 0; request < REQUESTERS; request++) begin
      waiting[request] = status[request].waiting;
    end
  end

  // request registers as they will be in the next cycle
  dmem_footprint_t [REQUESTERS-1:0] footprint_next;

  always_comb begin
    for (int unsigned request = 0; request < REQUESTERS; request++) begin
      if (port_arbiter_transfer[request]) begin
        footprint_next[request] = port_arbiter_request_r[request];
      end else begin
        footprint_next[request].word  = status[request].word;
        footprint_next[request].care  = status[request].care;
        footprint_next[request].banks = status[request].banks;
      end
    end
  end

  // Register the bank overlaps and word matches of each pair of requests when either one is
  // transferred, to keep the compares out of the grant path. The table keeps no word of its own
  // because an atomic's word stays in its request register until its store phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_q      <= '0;
      covers_q       <= '0;
      table_covers_q <= '0;
    end else begin
      for (int unsigned first = 0; first < REQUESTERS; first++) begin
        for (int unsigned second = 0; second < REQUESTERS; second++) begin
          if (port_arbiter_transfer[first] || port_arbiter_transfer[second]) begin
            overlap_q[first][second] <=
                (footprint_next[first].banks & footprint_next[second].banks) != '0;
            covers_q[first][second] <= covers(
                footprint_next[first].word, footprint_next[first].care, footprint_next[second].word
            );
            table_covers_q[first][second] <= covers(
                footprint_next[first].word,
                footprint_next[first].care,
                {
                  SYNC_TAG, footprint_next[second].word[SYNC_WORD_BITS-1:0]
                }
            );
          end
        end
      end
    end
  end

  // holds by the pending-address table and by age
  always_comb begin
    for (int unsigned request = 0; request < REQUESTERS; request++) begin
      table_hold[request] = 1'b0;
      age_hold[request]   = 1'b0;
      for (int unsigned entry = 0; entry < REQUESTERS; entry++) begin
        if (table_valid_q[entry] && table_covers_q[request][entry]) begin
          table_hold[request] = 1'b1;
        end
      end
      for (int unsigned other = 0; other < REQUESTERS; other++) begin
        if (other != request && status[other].waiting && older_q[other][request] &&
            covers_q[other][request]) begin
          age_hold[request] = status[request].atomic;
        end
      end
      eligible[request] = status[request].waiting && !table_hold[request] && !age_hold[request];
    end
  end

  // grants: promoted store phases, waiting requests from the pointer, other store phases
  logic [REQUESTERS-1:0] granted;
  logic [REQUESTERS-1:0] store_first;

  assign store_first = REQUESTERS'(scalar_first_q ? 1 << REQ_SCALAR : 1 << REQ_HOST);

  always_comb begin
    granted = '0;
    arbiter_port_grant_g = '0;
    arbiter_port_store_grant_g = '0;

    for (int unsigned place = 0; place < 2; place++) begin
      for (int unsigned request = 0; request < REQUESTERS; request++) begin
        if (AtomicRequesters[request] && store_first[request] == (place == 0) &&
            status[request].store_ready && status[request].promoted &&
            (overlap_q[request] & granted) == '0) begin
          arbiter_port_store_grant_g[request] = 1'b1;
          granted[request] = 1'b1;
        end
      end
    end

    for (int unsigned place = 0; place < REQUESTERS; place++) begin
      for (int unsigned request = 0; request < REQUESTERS; request++) begin
        if (requester_after(
                pointer_q, REQUESTER_BITS'(place)
            ) == REQUESTER_BITS'(request) && eligible[request] &&
                (overlap_q[request] & granted) == '0) begin
          arbiter_port_grant_g[request] = 1'b1;
          granted[request] = 1'b1;
        end
      end
    end

    for (int unsigned place = 0; place < 2; place++) begin
      for (int unsigned request = 0; request < REQUESTERS; request++) begin
        if (AtomicRequesters[request] && store_first[request] == (place == 0) &&
            status[request].store_ready && !status[request].promoted &&
            (overlap_q[request] & granted) == '0) begin
          arbiter_port_store_grant_g[request] = 1'b1;
          granted[request] = 1'b1;
        end
      end
    end
  end

  // pointer: first request left waiting after the last one granted
  logic                      any_granted;
  logic [REQUESTER_BITS-1:0] last_granted;
  logic [REQUESTER_BITS-1:0] pointer_next;
  logic [    REQUESTERS-1:0] left_waiting;

  assign left_waiting = waiting & ~arbiter_port_grant_g;

  always_comb begin
    any_granted  = 1'b0;
    last_granted = pointer_q;
    for (int unsigned place = 0; place < REQUESTERS; place++) begin
      for (int unsigned request = 0; request < REQUESTERS; request++) begin
        if (requester_after(
                pointer_q, REQUESTER_BITS'(place)
            ) == REQUESTER_BITS'(request) && arbiter_port_grant_g[request]) begin
          any_granted  = 1'b1;
          last_granted = REQUESTER_BITS'(request);
        end
      end
    end

    pointer_next = requester_after(last_granted, REQUESTER_BITS'(1));
    for (int unsigned place = 2; place > 0; place--) begin
      for (int unsigned request = 0; request < REQUESTERS; request++) begin
        if (requester_after(
                last_granted, REQUESTER_BITS'(place)
            ) == REQUESTER_BITS'(request) && left_waiting[request]) begin
          pointer_next = REQUESTER_BITS'(request);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= Scalar;
    end else if (any_granted) begin
      pointer_q <= pointer_next;
    end
  end

  // load order of the two atomics in flight
  logic scalar_load;
  logic host_load;

  assign scalar_load = arbiter_port_grant_g[REQ_SCALAR] && status[REQ_SCALAR].atomic;
  assign host_load   = arbiter_port_grant_g[REQ_HOST] && status[REQ_HOST].atomic;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scalar_first_q <= 1'b1;
    end else if (scalar_load && host_load) begin
      scalar_first_q <= pointer_q == Scalar;
    end else if (scalar_load) begin
      scalar_first_q <= !status[REQ_HOST].loaded;
    end else if (host_load) begin
      scalar_first_q <= status[REQ_SCALAR].loaded;
    end
  end

  // pending-address table, one entry per atomic requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < REQUESTERS; entry++) begin
        if (!AtomicRequesters[entry] || arbiter_port_store_grant_g[entry]) begin
          table_valid_q[entry] <= 1'b0;
        end else if (arbiter_port_grant_g[entry] && status[entry].atomic) begin
          table_valid_q[entry] <= 1'b1;
        end
      end
    end
  end

  // age matrix: older_q[a][b] is set while a was transferred before b
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int unsigned first = 0; first < REQUESTERS; first++) begin
        for (int unsigned second = 0; second < REQUESTERS; second++) begin
          if (port_arbiter_transfer[second]) begin
            older_q[first][second] <= status[first].waiting;
          end else if (port_arbiter_transfer[first]) begin
            older_q[first][second] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
