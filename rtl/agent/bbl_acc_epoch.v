// Valid epoch and sweep

module bbl_acc_epoch #(
    parameter EPOCH_W = 3,
    parameter SET_W   = 6
) (
    input  wire               clk,
    input  wire               rst,
    // Self-invalidation
    input  wire               acquire_req,
    output wire               acquire_grant,
    output wire [EPOCH_W-1:0] epoch,
    // Walk offered to the pipeline
    output wire               walk_valid,
    output wire               walk_init,
    output wire [  SET_W-1:0] walk_set,
    input  wire               walk_take,
    input  wire               walk_last_done,
    output wire               init_busy,
    output wire               sweep_busy
);

  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  reg  [EPOCH_W-1:0] epoch_reg;
  reg  [EPOCH_W-1:0] epoch_next;
  reg                init_reg;
  reg                init_next;
  reg                sweep_reg;
  reg                sweep_next;
  reg                issuing_reg;
  reg                issuing_next;
  reg  [  SET_W-1:0] pointer_reg;
  reg  [  SET_W-1:0] pointer_next;

  wire [EPOCH_W-1:0] epoch_step;
  wire               flip;

  assign epoch_step    = epoch_reg + 1'b1;
  assign flip          = (epoch_step[EPOCH_W-1] != epoch_reg[EPOCH_W-1]);

  // A flip reuses the other half, so it waits for the sweep that clears it
  assign acquire_grant = acquire_req && !init_reg && !(flip && sweep_reg);

  assign epoch         = epoch_reg;
  assign walk_valid    = issuing_reg;
  assign walk_init     = init_reg;
  assign walk_set      = pointer_reg;
  assign init_busy     = init_reg;
  assign sweep_busy    = sweep_reg;

  always @* begin
    epoch_next   = epoch_reg;
    init_next    = init_reg;
    sweep_next   = sweep_reg;
    issuing_next = issuing_reg;
    pointer_next = pointer_reg;

    // Advance the walk
    if (walk_take) begin
      pointer_next = pointer_reg + 1'b1;
      if (pointer_reg == LAST_SET) begin
        issuing_next = 1'b0;
      end
    end
    if (walk_last_done) begin
      init_next  = 1'b0;
      sweep_next = 1'b0;
    end

    // Step the epoch and start a sweep on a flip
    if (acquire_grant) begin
      epoch_next = epoch_step;
      if (flip) begin
        sweep_next   = 1'b1;
        issuing_next = 1'b1;
        pointer_next = {SET_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg   <= {EPOCH_W{1'b0}};
      init_reg    <= 1'b1;
      sweep_reg   <= 1'b0;
      issuing_reg <= 1'b1;
      pointer_reg <= {SET_W{1'b0}};
    end else begin
      epoch_reg   <= epoch_next;
      init_reg    <= init_next;
      sweep_reg   <= sweep_next;
      issuing_reg <= issuing_next;
      pointer_reg <= pointer_next;
    end
  end

endmodule
