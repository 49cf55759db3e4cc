// Array error injection assertions

module bbl_inject_sva (
    input logic clk,
    input logic rst_in,
    input logic armed,
    input logic write,
    input logic applied
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // An injection is taken only by a write while armed
  applied_needs_armed_write_a :
  assert property (@(posedge clk) disable iff (rst) applied |-> armed && write);

  no_unknown_a :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(applied));

endmodule

// The data and directory arrays have no reset of their own, so their checkers
// take the reset of the enclosing datapath and directory pipeline by an
// upward reference
bind bbl_data_array bbl_inject_sva data_inject_sva (
    .clk    (clk),
    .rst_in (bbl_datapath.rst),
    .armed  (inject_armed),
    .write  (en && we),
    .applied(inject_applied)
);

bind bbl_dir_array bbl_inject_sva dir_inject_sva (
    .clk    (clk),
    .rst_in (bbl_dir_pipe.rst),
    .armed  (inject_armed),
    .write  (wr_en),
    .applied(inject_applied)
);

bind bbl_tag_array bbl_inject_sva tag_inject_sva (
    .clk    (clk),
    .rst_in (rst),
    .armed  (inject_armed),
    .write  (wr_en && !init_busy_reg),
    .applied(inject_applied)
);
