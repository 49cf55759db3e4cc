// Accelerator write-back copies

`include "bbl_defs.vh"

module bbl_acc_wb #(
    parameter ENTRIES = 4,
    parameter IDX_W   = 2,
    parameter LANE_W  = `BBL_WORD_W + 1,
    parameter ROW_W   = LANE_W * `BBL_WORDS,
    parameter COUNT_W = $clog2(ENTRIES + 1)
) (
    input  wire                        clk,
    input  wire                        rst,
    // Line lookup in P1
    input  wire [`BBL_LINE_ADDR_W-1:0] lookup_line,
    output reg  [     `BBL_MASK_W-1:0] lookup_mask,
    output reg                         free_any,
    output reg  [           IDX_W-1:0] free_idx,
    output reg  [         COUNT_W-1:0] free_count,
    // Words that left with an owner forward
    input  wire                        clear_en,
    input  wire [     `BBL_MASK_W-1:0] clear_mask,
    // Acknowledged write-back
    input  wire                        ack_en,
    input  wire [           IDX_W-1:0] ack_idx,
    // Write-back refused with RspErr
    input  wire                        fail_en,
    input  wire [           IDX_W-1:0] fail_idx,
    // New copy in P2
    input  wire                        alloc_en,
    input  wire [           IDX_W-1:0] alloc_idx,
    input  wire [`BBL_LINE_ADDR_W-1:0] alloc_line,
    input  wire [     `BBL_MASK_W-1:0] alloc_mask,
    input  wire [           ROW_W-1:0] alloc_row,
    // Copy data in P2 for the line looked up in P1
    output wire [           ROW_W-1:0] read_row,
    // Whole copy for a queued ReqWB, one cycle later
    input  wire [           IDX_W-1:0] send_read_idx,
    output wire [           ROW_W-1:0] send_read_row,
    output wire                        empty
);

  reg     [         ENTRIES-1:0] valid_reg;
  reg     [IDX_W*`BBL_WORDS-1:0] lookup_select;
  reg     [`BBL_LINE_ADDR_W-1:0] line_reg      [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] mask_reg      [0:ENTRIES-1];
  reg     [         ENTRIES-1:0] line_match;
  reg     [         ENTRIES-1:0] alloc_match;

  integer                        entry;
  integer                        word;

  assign empty = (valid_reg == {ENTRIES{1'b0}});

  // Find the copy of every word and the free entries
  always @* begin
    lookup_mask   = {`BBL_MASK_W{1'b0}};
    lookup_select = {IDX_W * `BBL_WORDS{1'b0}};
    free_any      = 1'b0;
    free_idx      = {IDX_W{1'b0}};
    free_count    = {COUNT_W{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      line_match[entry]  = valid_reg[entry] && (line_reg[entry] == lookup_line);
      alloc_match[entry] = valid_reg[entry] && (line_reg[entry] == alloc_line);
      if (line_match[entry]) begin
        for (word = 0; word < `BBL_WORDS; word = word + 1) begin
          if (mask_reg[entry][word]) begin
            lookup_mask[word] = 1'b1;
            lookup_select[word*IDX_W+:IDX_W] = entry[IDX_W-1:0];
          end
        end
      end
      if (!valid_reg[entry]) begin
        free_any   = 1'b1;
        free_idx   = entry[IDX_W-1:0];
        free_count = free_count + 1'b1;
      end
    end
  end

  // Keep each word of the copies in its own bank, so that every word of a row
  // can come from a different copy. A copy is written only in P2 of an
  // operation that leaves P1 empty, so no lookup read meets the write.
  genvar bank;
  generate
    for (bank = 0; bank < `BBL_WORDS; bank = bank + 1) begin : bank_gen
      bbl_ram_2r1w #(
          .WIDTH  (LANE_W),
          .DEPTH  (ENTRIES),
          .WMASK_W(1)
      ) word_ram (
          .clk     (clk),
          .rd_en   (1'b1),
          .rd_addr (lookup_select[bank*IDX_W+:IDX_W]),
          .rd_data (read_row[bank*LANE_W+:LANE_W]),
          .rd2_en  (1'b1),
          .rd2_addr(send_read_idx),
          .rd2_data(send_read_row[bank*LANE_W+:LANE_W]),
          .wr_en   (alloc_en),
          .wr_addr (alloc_idx),
          .wr_data (alloc_row[bank*LANE_W+:LANE_W]),
          .wr_mask (1'b1)
      );
    end
  endgenerate

  // Words of a newer copy of the same line leave the older one
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (clear_en && line_match[entry]) begin
          mask_reg[entry] <= mask_reg[entry] & ~clear_mask;
        end
        if (alloc_en && alloc_match[entry]) begin
          mask_reg[entry] <= mask_reg[entry] & ~alloc_mask;
        end
      end
      if (ack_en) begin
        valid_reg[ack_idx] <= 1'b0;
      end
      if (fail_en) begin
        valid_reg[fail_idx] <= 1'b0;
      end
      if (alloc_en) begin
        valid_reg[alloc_idx] <= 1'b1;
        mask_reg[alloc_idx]  <= alloc_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_en) begin
      line_reg[alloc_idx] <= alloc_line;
    end
  end

endmodule
