// TSB wake coverage

`ifdef BBL_FCOV
module bbl_cov_tsb_wake (
    input logic clk,
    input logic line_wake,
    input logic victim_wake,
    input logic set_wake
);

  typedef enum logic [1:0] {
    WAKE_LINE,
    WAKE_VICTIM,
    WAKE_SET
  } wake_t;

  covergroup cg_tsb_wake with function sample (wake_t wake);
    cp_wake: coverpoint wake {
      bins line = {WAKE_LINE}; bins victim = {WAKE_VICTIM}; bins set = {WAKE_SET};
    }
  endgroup

  cg_tsb_wake wake_cov = new();

  // Sample each kind of waiter woken by a retirement
  always @(posedge clk) begin
    if (line_wake) wake_cov.sample(WAKE_LINE);
    if (victim_wake) wake_cov.sample(WAKE_VICTIM);
    if (set_wake) wake_cov.sample(WAKE_SET);
  end

endmodule
`endif
