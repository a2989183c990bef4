module fbd_power_window (
    input logic clk,
    input logic rst_n,
    input logic scalar_host_line_start,
    input logic wfl_waiting_q
);

  import "DPI-C" function void fbd_power_window_open(input int window);
  import "DPI-C" function void fbd_power_window_close(input int window);

  localparam int ACTIVE = 0;
  localparam int BLANKING = 1;

  typedef enum logic [2:0] {
    WAIT_LINE,
    WAIT_OFFSET,
    IN_ACTIVE,
    WAIT_BLANKING,
    IN_BLANKING,
    DONE
  } window_state_e;

  // placement as plusargs, so that one build serves every choice
  int line_number;
  int active_offset;
  int active_cycles;
  int blanking_cycles;

  initial begin
    if (!$value$plusargs("fbd_power_line=%d", line_number)) line_number = 4;
    if (!$value$plusargs("fbd_power_offset=%d", active_offset)) active_offset = 200;
    if (!$value$plusargs("fbd_power_active=%d", active_cycles)) active_cycles = 1000;
    if (!$value$plusargs("fbd_power_blanking=%d", blanking_cycles)) blanking_cycles = 1000;
  end

  window_state_e state_q;
  int lines_q;
  int count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WAIT_LINE;
      lines_q <= 0;
      count_q <= 0;
    end else begin
      count_q <= count_q + 1;

      case (state_q)
        WAIT_LINE: begin
          if (scalar_host_line_start) begin
            lines_q <= lines_q + 1;
            if (lines_q + 1 == line_number) begin
              state_q <= WAIT_OFFSET;
              count_q <= 0;
            end
          end
        end

        WAIT_OFFSET: begin
          if (count_q + 1 >= active_offset) begin
            fbd_power_window_open(ACTIVE);
            state_q <= IN_ACTIVE;
            count_q <= 0;
          end
        end

        IN_ACTIVE: begin
          if (count_q + 1 >= active_cycles || wfl_waiting_q) begin
            fbd_power_window_close(ACTIVE);
            state_q <= WAIT_BLANKING;
          end
        end

        WAIT_BLANKING: begin
          if (wfl_waiting_q) begin
            fbd_power_window_open(BLANKING);
            state_q <= IN_BLANKING;
            count_q <= 0;
          end
        end

        IN_BLANKING: begin
          if (count_q + 1 >= blanking_cycles || !wfl_waiting_q) begin
            fbd_power_window_close(BLANKING);
            state_q <= DONE;
          end
        end

        default: ;
      endcase
    end
  end

endmodule

bind fbd_scalar fbd_power_window u_power_window (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .scalar_host_line_start(scalar_host_line_start),
    .wfl_waiting_q         (wfl_waiting_q)
);
