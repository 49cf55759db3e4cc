// Same-set hazard of the S0 candidates

module bbl_dir_set_hazard #(
    parameter SETS       = 512,
    parameter CANDIDATES = 5,
    parameter STAGES     = 4,
    parameter SET_W      = $clog2(SETS)
) (
    // Operations now in S0 to S3, in S1 to S4 when a candidate reaches S0
    input wire [      STAGES-1:0] busy_valid,
    input wire [STAGES*SET_W-1:0] busy_set,

    input  wire [CANDIDATES*SET_W-1:0] cand_set,
    output reg  [      CANDIDATES-1:0] busy_mask
);

  integer index;
  integer stage;

  // Hold candidates whose set is in flight
  always @* begin
    for (index = 0; index < CANDIDATES; index = index + 1) begin
      busy_mask[index] = 1'b0;
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        if (busy_valid[stage] &&
            (busy_set[stage*SET_W+:SET_W] == cand_set[index*SET_W+:SET_W])) begin
          busy_mask[index] = 1'b1;
        end
      end
    end
  end

endmodule
