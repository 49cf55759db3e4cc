// Accelerator cache replacement-bit proof

module acc_plru_formal #(
    parameter PRED_EN = 1
) (
    input wire clk,
    input wire rst
);

  localparam SETS = 64;
  localparam WAYS = 4;
  localparam STATE_W = 64;
  localparam [2:0] KIND_WALK = 3'd4;
  localparam [5:0] LAST_SET = 6'd63;

  // Every other input is left open, and setundef in the proof script makes
  // each of them a free input in every cycle
  bbl_acc_cache #(
      .PRED_EN(PRED_EN)
  ) cache (
      .clk(clk),
      .rst(rst)
  );

  // Record the replacement bits written since reset
  reg  [2:0] written_reg[0:SETS-1];
  wire [5:0] p1_set;
  integer    set_index;

  assign p1_set = cache.issue.p1_line[5:0];

  always @(posedge clk) begin
    if (rst) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        written_reg[set_index] <= 3'b000;
      end
    end else if (cache.array.touch_en) begin
      written_reg[p1_set] <= written_reg[p1_set] | (cache.array.touch_way[1] ? 3'b101 : 3'b011);
    end
  end

  // Bits that a victim choice over a set's states can read: the root once a
  // way holds state, and the pair bit of a pair holding state
  function [2:0] needed;
    input [WAYS*STATE_W-1:0] states;
    reg [WAYS-1:0] used;
    integer way;
    begin
      for (way = 0; way < WAYS; way = way + 1) begin
        used[way] = (states[way*STATE_W+:STATE_W] != {STATE_W{1'b0}});
      end
      needed = {used[3] || used[2], used[1] || used[0], used != 4'b0000};
    end
  endfunction

  // Name the walk state
  wire p1_init_walk;
  wire init_walk;
  wire p1_reads;
  wire init_reg;
  wire issuing_reg;
  wire [5:0] pointer_reg;

  assign p1_init_walk = (cache.issue.p1_kind == KIND_WALK) && cache.issue.p1_init;
  assign init_reg = cache.epoch_unit.init_reg;
  assign issuing_reg = cache.epoch_unit.issuing_reg;
  assign pointer_reg = cache.epoch_unit.pointer_reg;
  assign init_walk = cache.issue.p1_valid && p1_init_walk;
  assign p1_reads = cache.issue.p1_valid && !p1_init_walk;

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) begin
      assume (rst);
    end
  end

  // Check the read of every operation after the reset walk
  always @* begin
    if (started_reg && p1_reads) begin
      assert ((needed(cache.array.rd_states) & ~written_reg[p1_set]) == 3'b000);
    end
  end

  // Keep the reset walk in order: it clears the sets below the pointer, one
  // set in P1 at a time, and nothing else runs until it ends
  always @* begin
    if (started_reg) begin
      if (init_walk) begin
        assert (init_reg);
        assert (pointer_reg == p1_set + 6'd1);
        assert (issuing_reg == (p1_set != LAST_SET));
      end
      if (init_reg && !issuing_reg) begin
        assert (init_walk && (p1_set == LAST_SET));
      end
      if (init_reg) begin
        assert (!p1_reads);
      end
    end
  end

  // Every set that the reset walk has cleared holds state only in ways whose
  // replacement bits were written
  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : set_gen
      wire cleared;

      assign cleared = !init_reg ||
          ((!issuing_reg || (set < pointer_reg)) && !(init_walk && (p1_set == set)));

      always @* begin
        if (started_reg && cleared) begin
          assert ((needed(cache.array.state_ram.flop_gen.mem[set]) & ~written_reg[set]) == 3'b000);
        end
      end
    end
  endgenerate

endmodule
