module fbd_tnr_fetch_cover (
    input logic clk,
    input logic rst_n,
    input logic units_clear,
    input logic read_error,
    input logic read_error_vector,
    input logic tile_open,
    input logic tile_write_error,
    input logic vector_open,
    input logic vector_write_error
);

  // rows marked for pass-through by a read error of this frame
  cover_tile_row_read_error :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      read_error && !read_error_vector);

  cover_vector_row_read_error :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      read_error && read_error_vector);

  // rows marked by a write error of the previous frame
  cover_tile_row_previous_write_error :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear) tile_open && tile_write_error);

  cover_vector_row_previous_write_error :
  cover property (@(posedge clk) disable iff (!rst_n || units_clear)
      vector_open && vector_write_error);

endmodule

bind fbd_tnr_fetch fbd_tnr_fetch_cover u_fbd_tnr_fetch_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .units_clear       (units_clear),
    .read_error        (r_accept && r_error),
    .read_error_vector (tag.vector),
    .tile_open         (tile_open),
    .tile_write_error  (tile_write_error),
    .vector_open       (vector_open),
    .vector_write_error(vector_write_error)
);
