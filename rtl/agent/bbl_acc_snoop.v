// Accelerator forward answer

`include "bbl_defs.vh"

module bbl_acc_snoop #(
    parameter STATE_W = 4 * `BBL_WORDS,
    parameter WB_W    = 2,
    parameter WB_N    = 4
) (
    // Forward in P1 and the words it meets
    input  wire                    forward,
    input  wire [  `BBL_MSG_W-1:0] type_code,
    input  wire [ `BBL_NODE_W-1:0] src,
    input  wire [ `BBL_MASK_W-1:0] mask,
    input  wire [`BBL_AGENT_W-1:0] req,
    input  wire [  `BBL_TXN_W-1:0] txn,
    input  wire                    half,
    input  wire                    defer_ok,
    input  wire [ `BBL_MASK_W-1:0] own_words,
    input  wire [ `BBL_MASK_W-1:0] copy_words,
    input  wire [ `BBL_MASK_W-1:0] pending,
    input  wire [     STATE_W-1:0] hit_state,
    input  wire [             3:0] valid_code,
    input  wire                    rsp_space,
    // Answer
    output reg                     accept,
    output reg                     defer,
    output reg                     read_en,
    output reg                     write_en,
    output reg  [ `BBL_MASK_W-1:0] write_mask,
    output reg                     state_write,
    output reg  [     STATE_W-1:0] new_state,
    output reg                     clear_en,
    output reg  [ `BBL_MASK_W-1:0] clear_mask,
    output reg                     ack_en,
    output reg  [        WB_W-1:0] ack_idx,
    // Response job
    output reg                     job,
    output reg                     job_a_valid,
    output reg  [  `BBL_MSG_W-1:0] job_a_type,
    output reg  [ `BBL_NODE_W-1:0] job_a_dst,
    output reg  [ `BBL_MASK_W-1:0] job_a_mask,
    output reg                     job_a_data,
    output reg                     job_b_valid,
    output reg  [  `BBL_MSG_W-1:0] job_b_type,
    output reg  [ `BBL_NODE_W-1:0] job_b_dst,
    output reg  [ `BBL_MASK_W-1:0] job_b_mask,
    output reg                     job_b_data,
    output reg  [ `BBL_MASK_W-1:0] job_cache,
    output reg  [ `BBL_MASK_W-1:0] job_copy
);

  localparam [3:0] WORD_INVALID = 4'b0000;
  localparam [`BBL_MASK_W-1:0] LOW_HALF = {{`BBL_HALF_WORDS{1'b0}}, {`BBL_HALF_WORDS{1'b1}}};
  localparam [`BBL_TXN_W-1:0] WB_TXN_BASE = 5'd8;

  wire    [`BBL_NODE_W-1:0] requester_node;
  wire    [ `BBL_TXN_W-1:0] ack_txn;
  reg     [`BBL_MASK_W-1:0] give;
  reg     [`BBL_MASK_W-1:0] refuse;

  integer                   word;

  assign requester_node = {1'b0, req};
  assign ack_txn = txn - WB_TXN_BASE;

  // Answer the forward from the words this agent owns or still copies
  always @* begin
    accept      = 1'b0;
    defer       = 1'b0;
    read_en     = 1'b0;
    write_en    = 1'b0;
    write_mask  = {`BBL_MASK_W{1'b0}};
    state_write = 1'b0;
    new_state   = hit_state;
    clear_en    = 1'b0;
    clear_mask  = {`BBL_MASK_W{1'b0}};
    ack_en      = 1'b0;
    ack_idx     = {WB_W{1'b0}};
    job         = 1'b0;
    job_a_valid = 1'b0;
    job_a_type  = `BBL_RSP_INV_ACK;
    job_a_dst   = src;
    job_a_mask  = mask;
    job_a_data  = 1'b0;
    job_b_valid = 1'b0;
    job_b_type  = `BBL_RSP_NACK;
    job_b_dst   = requester_node;
    job_b_mask  = {`BBL_MASK_W{1'b0}};
    job_b_data  = 1'b0;
    job_cache   = {`BBL_MASK_W{1'b0}};
    job_copy    = {`BBL_MASK_W{1'b0}};
    give        = {`BBL_MASK_W{1'b0}};
    refuse      = {`BBL_MASK_W{1'b0}};

    if (forward) begin
      case (type_code)
        `BBL_FWD_INV: begin
          if (rsp_space) begin
            accept      = 1'b1;
            job         = 1'b1;
            job_a_valid = 1'b1;
            job_a_type  = `BBL_RSP_INV_ACK;
            job_a_dst   = src;
          end
        end
        `BBL_FWD_WB_ACK: begin
          accept = 1'b1;
          if (ack_txn < WB_N) begin
            ack_en  = 1'b1;
            ack_idx = ack_txn[WB_W-1:0];
          end
        end
        `BBL_FWD_REQ_V: begin
          if (rsp_space) begin
            // An owner-predicted valid-read is refused in the write-back window
            give = mask & (own_words |
                               (src[`BBL_NODE_SLICE_BIT] ? copy_words : {`BBL_MASK_W{1'b0}}));
            refuse = mask & ~give;
            accept = 1'b1;
            job = 1'b1;
            job_a_valid = (give != {`BBL_MASK_W{1'b0}});
            job_a_type = `BBL_RSP_V;
            job_a_dst = requester_node;
            job_a_mask = give;
            job_a_data = 1'b1;
            job_b_valid = (refuse != {`BBL_MASK_W{1'b0}});
            job_b_mask = refuse;
            job_cache = give & own_words;
            job_copy = give & copy_words;
            read_en = 1'b1;
          end
        end
        `BBL_FWD_REQ_O, `BBL_FWD_REQ_ODATA, `BBL_FWD_RVK_O, `BBL_FWD_REQ_S: begin
          if ((mask & pending) != {`BBL_MASK_W{1'b0}}) begin
            defer = defer_ok;
          end else if (rsp_space) begin
            accept      = 1'b1;
            job         = 1'b1;
            job_a_valid = 1'b1;
            job_a_dst   = requester_node;
            job_a_data  = 1'b1;
            job_cache   = mask & own_words;
            job_copy    = mask & copy_words;
            read_en     = 1'b1;
            clear_en    = ((mask & copy_words) != {`BBL_MASK_W{1'b0}});
            clear_mask  = mask & copy_words;
            case (type_code)
              `BBL_FWD_REQ_O: begin
                job_a_type = `BBL_RSP_O;
                job_a_data = 1'b0;
              end
              `BBL_FWD_REQ_ODATA: begin
                job_a_type = `BBL_RSP_ODATA;
              end
              `BBL_FWD_RVK_O: begin
                job_a_type = `BBL_RSP_RVK_O;
                job_a_dst  = src;
              end
              default: begin
                job_a_type  = `BBL_RSP_S;
                job_b_valid = 1'b1;
                job_b_type  = `BBL_RSP_RVK_O;
                job_b_dst   = src;
                job_b_mask  = mask;
                job_b_data  = 1'b1;
              end
            endcase
            for (word = 0; word < `BBL_WORDS; word = word + 1) begin
              if (mask[word] && own_words[word]) begin
                if (type_code == `BBL_FWD_REQ_O || type_code == `BBL_FWD_REQ_ODATA) begin
                  new_state[word*4+:4] = WORD_INVALID;
                end else begin
                  new_state[word*4+:4] = valid_code;
                end
              end
            end
            if ((mask & own_words) != {`BBL_MASK_W{1'b0}}) begin
              state_write = 1'b1;
            end
          end
        end
        `BBL_FWD_WTFWD: begin
          if (rsp_space) begin
            give        = mask & (half ? ~LOW_HALF : LOW_HALF) & own_words;
            refuse      = mask & (half ? ~LOW_HALF : LOW_HALF) & ~give;
            accept      = 1'b1;
            job         = 1'b1;
            job_a_valid = (give != {`BBL_MASK_W{1'b0}});
            job_a_type  = `BBL_RSP_WT;
            job_a_dst   = requester_node;
            job_a_mask  = give;
            job_b_valid = (refuse != {`BBL_MASK_W{1'b0}});
            job_b_mask  = refuse;
            write_en    = (give != {`BBL_MASK_W{1'b0}});
            write_mask  = give;
          end
        end
        default: begin
          accept = 1'b1;
        end
      endcase
    end
  end

endmodule
