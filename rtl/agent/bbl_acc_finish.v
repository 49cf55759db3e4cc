// Accelerator P2 data assembly

`include "bbl_defs.vh"

module bbl_acc_finish #(
    parameter SET_W  = 6,
    parameter WAY_W  = 2,
    parameter IDX_W  = 3,
    parameter WB_W   = 2,
    parameter LANE_W = `BBL_WORD_W + 1,
    parameter ROW_W  = LANE_W * `BBL_WORDS
) (
    input  wire [    `BBL_AGENT_W-1:0] agent_id,
    // P2 registers
    input  wire                        p2_complete,
    input  wire [           IDX_W-1:0] p2_complete_idx,
    input  wire [                 1:0] p2_complete_src,
    input  wire                        p2_complete_error,
    input  wire [ `BBL_WORD_IDX_W-1:0] p2_word,
    input  wire                        p2_amo,
    input  wire                        p2_amo_from_buffer,
    input  wire [      `BBL_AMO_W-1:0] p2_amo_code,
    input  wire [     `BBL_WORD_W-1:0] p2_operand,
    input  wire                        p2_write,
    input  wire [     SET_W+WAY_W-1:0] p2_write_addr,
    input  wire [     `BBL_MASK_W-1:0] p2_write_mask,
    input  wire                        p2_write_from_wcb,
    input  wire                        p2_req,
    input  wire [      `BBL_MSG_W-1:0] p2_req_type,
    input  wire [`BBL_LINE_ADDR_W-1:0] p2_req_line,
    input  wire [     `BBL_MASK_W-1:0] p2_req_mask,
    input  wire [      `BBL_TXN_W-1:0] p2_req_txn,
    input  wire [                 1:0] p2_req_src,
    input  wire                        p2_req_fwd,
    input  wire [    `BBL_AGENT_W-1:0] p2_req_target,
    input  wire                        p2_wb,
    input  wire [            WB_W-1:0] p2_wb_idx,
    input  wire [     `BBL_MASK_W-1:0] p2_job_cache,
    input  wire [     `BBL_MASK_W-1:0] p2_job_copy,
    // Rows read in P1
    input  wire [           ROW_W-1:0] cache_row,
    input  wire [           ROW_W-1:0] buffer_row,
    input  wire [     `BBL_LINE_W-1:0] wcb_row,
    input  wire [           ROW_W-1:0] copy_row,
    // Results
    output wire                        complete_valid,
    output wire [           IDX_W-1:0] complete_idx,
    output reg  [     `BBL_WORD_W-1:0] complete_data,
    output reg                         complete_error,
    output wire                        write_en,
    output wire [     SET_W+WAY_W-1:0] write_addr,
    output wire [     `BBL_MASK_W-1:0] write_mask,
    output reg  [           ROW_W-1:0] write_row,
    output wire                        req_valid,
    output reg  [ `BBL_REQ_FLIT_W-1:0] req_flit,
    output wire                        wb_alloc_en,
    output wire [            WB_W-1:0] wb_alloc_idx,
    output wire [`BBL_LINE_ADDR_W-1:0] wb_alloc_line,
    output wire [     `BBL_MASK_W-1:0] wb_alloc_mask,
    output wire [           ROW_W-1:0] wb_alloc_row,
    output reg  [           ROW_W-1:0] job_row
);

  localparam [1:0] FROM_CACHE = 2'd1;
  localparam [1:0] FROM_WCB = 2'd2;
  localparam [1:0] FROM_AMO = 2'd3;
  localparam [1:0] REQ_FROM_WCB = 2'd1;
  localparam [1:0] REQ_FROM_VICTIM = 2'd2;

  reg     [      ROW_W-1:0] wcb_lanes;
  reg     [     LANE_W-1:0] old_lane;
  reg     [     LANE_W-1:0] cache_lane;
  reg     [     LANE_W-1:0] buffer_lane;
  reg     [`BBL_WORD_W-1:0] wcb_word;
  wire    [`BBL_WORD_W-1:0] new_value;
  wire                      illegal;
  reg     [`BBL_LINE_W-1:0] req_data;
  reg     [`BBL_MASK_W-1:0] req_poison;

  integer                   word;

  // Widen the buffer words into lanes
  always @* begin
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      wcb_lanes[word*LANE_W+:LANE_W] = {1'b0, wcb_row[word*`BBL_WORD_W+:`BBL_WORD_W]};
    end
  end

  // Pick the word of the operation from each row
  always @* begin
    cache_lane  = {LANE_W{1'b0}};
    buffer_lane = {LANE_W{1'b0}};
    wcb_word    = {`BBL_WORD_W{1'b0}};
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      if (p2_word == word[`BBL_WORD_IDX_W-1:0]) begin
        cache_lane  = cache_row[word*LANE_W+:LANE_W];
        buffer_lane = buffer_row[word*LANE_W+:LANE_W];
        wcb_word    = wcb_row[word*`BBL_WORD_W+:`BBL_WORD_W];
      end
    end
    old_lane = (p2_amo && !p2_amo_from_buffer) ? cache_lane : buffer_lane;
  end

  bbl_acc_alu alu (
      .amo      (p2_amo_code),
      .old_value(old_lane[`BBL_WORD_W-1:0]),
      .operand  (p2_operand),
      .new_value(new_value),
      .illegal  (illegal)
  );

  // Completion word
  always @* begin
    complete_data  = {`BBL_WORD_W{1'b0}};
    complete_error = p2_complete_error;
    case (p2_complete_src)
      FROM_CACHE: begin
        complete_data  = cache_lane[`BBL_WORD_W-1:0];
        complete_error = cache_lane[`BBL_WORD_W];
      end
      FROM_WCB: begin
        complete_data = wcb_word;
      end
      FROM_AMO: begin
        complete_data  = old_lane[`BBL_WORD_W-1:0];
        complete_error = p2_complete_error || old_lane[`BBL_WORD_W] || illegal;
      end
      default: begin
        complete_data = {`BBL_WORD_W{1'b0}};
      end
    endcase
  end

  assign complete_valid = p2_complete;
  assign complete_idx   = p2_complete_idx;

  // Install or atomic write. An atomic on a hit writes only its own word, so
  // the rest of the row may come from the line buffer.
  always @* begin
    write_row = p2_write_from_wcb ? wcb_lanes : buffer_row;
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      if (p2_amo && p2_word == word[`BBL_WORD_IDX_W-1:0]) begin
        write_row[word*LANE_W+:LANE_W] = illegal ? old_lane : {old_lane[`BBL_WORD_W], new_value};
      end
    end
  end

  assign write_en   = p2_write;
  assign write_addr = p2_write_addr;
  assign write_mask = p2_write_mask;

  // Request flit
  always @* begin
    req_data   = {`BBL_LINE_W{1'b0}};
    req_poison = {`BBL_MASK_W{1'b0}};
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      if (p2_req_mask[word]) begin
        if (p2_req_src == REQ_FROM_WCB) begin
          req_data[word*`BBL_WORD_W+:`BBL_WORD_W] = wcb_row[word*`BBL_WORD_W+:`BBL_WORD_W];
        end else if (p2_req_src == REQ_FROM_VICTIM) begin
          req_data[word*`BBL_WORD_W+:`BBL_WORD_W] = cache_row[word*LANE_W+:`BBL_WORD_W];
          req_poison[word]                        = cache_row[word*LANE_W+`BBL_WORD_W];
        end
      end
    end
    req_flit = {`BBL_REQ_FLIT_W{1'b0}};
    req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = p2_req_type;
    req_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = {1'b0, agent_id};
    if (p2_req_fwd) begin
      req_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {1'b0, p2_req_target};
    end else begin
      req_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {
        1'b1, {(`BBL_NODE_W - 1 - `BBL_SLICE_W) {1'b0}}, p2_req_line[`BBL_SLICE_W-1:0]
      };
    end
    req_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = p2_req_line;
    req_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = p2_req_mask;
    req_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = agent_id;
    req_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = p2_req_txn;
    req_flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB] = req_data;
    req_flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] = req_poison;
  end

  assign req_valid     = p2_req;

  assign wb_alloc_en   = p2_wb;
  assign wb_alloc_idx  = p2_wb_idx;
  assign wb_alloc_line = p2_req_line;
  assign wb_alloc_mask = p2_req_mask;
  assign wb_alloc_row  = cache_row;

  // Response words: own data, write-back copy, or poisoned when unknown
  always @* begin
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      if (p2_job_cache[word]) begin
        job_row[word*LANE_W+:LANE_W] = cache_row[word*LANE_W+:LANE_W];
      end else if (p2_job_copy[word]) begin
        job_row[word*LANE_W+:LANE_W] = copy_row[word*LANE_W+:LANE_W];
      end else begin
        job_row[word*LANE_W+:LANE_W] = {1'b1, {`BBL_WORD_W{1'b0}}};
      end
    end
  end

endmodule
