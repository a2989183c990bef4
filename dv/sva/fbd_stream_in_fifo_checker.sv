module fbd_stream_in_fifo_checker
  import fbd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           keep,
    input logic [          AXIS_BITS-1:0] s_axis_tdata,
    input logic                           s_axis_tlast,
    input logic                           s_axis_tuser,
    input logic                           read,
    input logic [          AXIS_BITS-1:0] read_data,
    input logic                           head_last,
    input logic                           head_user,
    input logic [$clog2(IN_FIFO_DEPTH):0] fifo_count
);

  localparam int unsigned IndexBits = $clog2(IN_FIFO_DEPTH);

  typedef struct packed {
    logic user;
    logic last;
    logic [AXIS_BITS-1:0] data;
  } beat_t;

  // kept beats in order, checked against what the unpacker reads
  beat_t                 shadow_q        [IN_FIFO_DEPTH];
  logic  [AXIS_BITS-1:0] expected_data_q;
  logic  [IndexBits-1:0] shadow_write_q;
  logic  [IndexBits-1:0] shadow_read_q;
  logic                  read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
      read_q         <= 1'b0;
    end else begin
      shadow_write_q <= shadow_write_q + IndexBits'(keep);
      shadow_read_q  <= shadow_read_q + IndexBits'(read);
      read_q         <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      shadow_q[shadow_write_q] <= '{user: s_axis_tuser, last: s_axis_tlast, data: s_axis_tdata};
    end
    if (read) begin
      expected_data_q <= shadow_q[shadow_read_q].data;
    end
  end

  assert_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) keep |-> fifo_count != ($clog2(
      IN_FIFO_DEPTH
  ) + 1)'(IN_FIFO_DEPTH));

  assert_no_read_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> fifo_count != '0);

  assert_flags_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read |-> head_last == shadow_q[shadow_read_q].last && head_user == shadow_q[shadow_read_q].user);

  assert_data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> read_data == expected_data_q);

endmodule

bind fbd_stream_in fbd_stream_in_fifo_checker u_fbd_stream_in_fifo_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .keep        (keep),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .read        (unpacker_fifo_read),
    .read_data   (fifo_unpacker_read_data),
    .head_last   (beat_last_q[read_pointer_q[IndexBits-1:0]]),
    .head_user   (beat_user_q[read_pointer_q[IndexBits-1:0]]),
    .fifo_count  (fifo_count)
);
