// Home protocol decision

`include "bbl_defs.vh"

module bbl_protocol #(
    parameter KIND_W  = 3,
    parameter COUNT_W = 5,
    parameter AMO_EN  = 1,
    parameter ACC_EN  = 1,
    parameter PRED_EN = 1
) (
    input wire [        KIND_W-1:0] op_kind,
    input wire [    `BBL_MSG_W-1:0] op_type,
    input wire [  `BBL_AGENT_W-1:0] op_src,
    input wire [   `BBL_MASK_W-1:0] op_mask,
    input wire [    `BBL_AMO_W-1:0] op_illegal,
    input wire [`BBL_TSB_IDX_W-1:0] op_tsb,
    input wire                      hit,
    input wire [    `BBL_DIR_W-1:0] dir,
    input wire                      victim_found,
    input wire                      victim_valid,
    input wire                      tsb_match,
    input wire                      tsb_match_owner,
    input wire [`BBL_TSB_IDX_W-1:0] tsb_match_idx,
    input wire                      entry_done_rsp,
    input wire [ 2*`BBL_AGENTS-1:0] class_map,

    // Maintenance pass: the way chosen in S1 and what it holds
    input wire maint,
    input wire maint_flush,
    input wire maint_found,
    input wire maint_held,
    input wire maint_retired,

    // Entry and lookup outcome
    output reg                   wait_line,
    output reg                   wait_set,
    output reg                   alloc_owner,
    output reg                   fetch,
    output reg                   evict,
    output reg [    COUNT_W-1:0] count,
    output reg [`BBL_MASK_W-1:0] write_mask,
    output reg                   rvk_cpu,
    output reg                   install,
    output reg                   touch,
    output reg                   tag_drop,
    output reg                   copy_victim,
    output reg                   done_rsp,

    // Directory and data array
    output reg                   dir_we,
    output reg [ `BBL_DIR_W-1:0] dir_new,
    output reg                   data_en,
    output reg                   data_we,
    output reg [`BBL_MASK_W-1:0] data_wmask,
    output reg [`BBL_MASK_W-1:0] from_ingress,
    output reg                   victim_dirty,
    output reg [`BBL_MASK_W-1:0] victim_mask,

    // Response to the requester
    output reg                    rsp_valid,
    output reg  [ `BBL_MSG_W-1:0] rsp_type,
    output reg  [`BBL_MASK_W-1:0] rsp_mask,
    output reg  [ `BBL_AMO_W-1:0] rsp_code,
    output reg                    rsp_from_array,
    output wire [`BBL_MASK_W-1:0] rsp_line_words,
    output reg                    rsp_poison_all,

    // Atomic: read the old value now, or write the ALU result
    output wire amo_read,
    output wire amo_write,

    // Scrub: read the word now, or write it back corrected
    output reg scrub_read,
    output reg scrub_write,

    // Forward job
    output reg                    fwd_valid,
    output reg [             1:0] fwd_kind,
    output reg [  `BBL_MSG_W-1:0] fwd_type,
    output reg                    fwd_on_victim,
    output reg [ `BBL_MASK_W-1:0] fwd_mask,
    output reg [ `BBL_AGENTS-1:0] fwd_sharers,
    output reg [`BBL_AGENT_W-1:0] fwd_dst
);

  localparam [KIND_W-1:0] OP_REQ = `BBL_OP_REQ;
  localparam [KIND_W-1:0] OP_DONE = `BBL_OP_DONE;
  localparam [KIND_W-1:0] OP_AMO = `BBL_OP_AMO;
  localparam [KIND_W-1:0] OP_SCRUB = `BBL_OP_SCRUB;
  localparam [1:0] FWD_MULTICAST = 2'd0;
  localparam [1:0] FWD_SPLIT = 2'd1;
  localparam [1:0] FWD_SINGLE = 2'd2;
  localparam OWNERS_W = `BBL_WORDS * `BBL_AGENT_W;

  integer word;

  function [COUNT_W-1:0] popcount;
    input [`BBL_AGENTS-1:0] bits;
    integer b;
    begin
      popcount = {COUNT_W{1'b0}};
      for (b = 0; b < `BBL_AGENTS; b = b + 1) begin
        popcount = popcount + {{(COUNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  // Split the directory entry
  wire [`BBL_LSTATE_W-1:0] dir_state;
  wire                     dir_dirty;
  wire [  `BBL_MASK_W-1:0] dir_owned;
  wire [     OWNERS_W-1:0] dir_owners;
  wire [  `BBL_AGENTS-1:0] dir_sharers;
  wire                     dir_fatal;

  assign dir_state   = dir[`BBL_DIR_STATE_MSB:`BBL_DIR_STATE_LSB];
  assign dir_dirty   = dir[`BBL_DIR_DIRTY_BIT];
  assign dir_owned   = dir[`BBL_DIR_OWNED_MSB:`BBL_DIR_OWNED_LSB];
  assign dir_owners  = dir[`BBL_DIR_OWNERS_MSB:`BBL_DIR_OWNERS_LSB];
  assign dir_sharers = dir[`BBL_DIR_SHARERS_MSB:`BBL_DIR_SHARERS_LSB];
  assign dir_fatal   = dir[`BBL_DIR_FATAL_BIT];

  // A fill is carried out on a fresh Valid line
  wire                     fill;
  wire                     first_pass;
  wire                     recall_all;
  wire [`BBL_LSTATE_W-1:0] line_state;
  wire                     line_dirty;
  wire [  `BBL_MASK_W-1:0] line_owned;
  wire [  `BBL_AGENTS-1:0] line_sharers;
  wire                     line_fatal;
  wire [  `BBL_AGENTS-1:0] src_bit;

  assign fill         = (op_kind == OP_DONE) && !hit;
  assign first_pass   = (op_kind != OP_DONE) && (op_kind != OP_AMO);
  assign recall_all   = (first_pass && !hit) || maint;
  assign line_state   = fill ? `BBL_LSTATE_V : dir_state;
  assign line_dirty   = !fill && dir_dirty;
  assign line_owned   = fill ? {`BBL_MASK_W{1'b0}} : dir_owned;
  assign line_sharers = fill ? {`BBL_AGENTS{1'b0}} : dir_sharers;
  assign line_fatal   = !fill && dir_fatal;
  assign src_bit      = {{(`BBL_AGENTS - 1) {1'b0}}, 1'b1} << op_src;

  // Decode the request type
  wire req_v;
  wire req_s;
  wire req_o;
  wire req_own;
  wire write_through;
  wire atomic;
  wire write_type;

  assign req_v         = (op_type == `BBL_REQ_V);
  assign req_s         = (op_type == `BBL_REQ_S);
  assign req_own       = req_o || (op_type == `BBL_REQ_ODATA);
  assign write_through = (op_type == `BBL_REQ_WT) || (op_type == `BBL_REQ_WTFWD);
  assign write_type    = write_through || atomic;

  // Owners of the line, from the block of the build
  wire [`BBL_MASK_W-1:0] owner_is_cpu;
  wire [`BBL_MASK_W-1:0] own_other;
  wire [`BBL_MASK_W-1:0] own_self;
  wire [`BBL_MASK_W-1:0] asked_cpu_words;
  wire [`BBL_AGENTS-1:0] cpu_owners;
  wire [    COUNT_W-1:0] recall_count;
  wire [`BBL_MASK_W-1:0] forward_words;

  // Classify the requested words
  wire [`BBL_MASK_W-1:0] others;
  wire [`BBL_MASK_W-1:0] revoke_words;
  wire [`BBL_MASK_W-1:0] keep_words;
  wire [`BBL_MASK_W-1:0] home_words;
  wire [`BBL_MASK_W-1:0] write_revoke;
  wire [`BBL_MASK_W-1:0] wb_words;
  wire [`BBL_AGENTS-1:0] sharers_other;
  wire [    COUNT_W-1:0] sharer_count;
  reg  [`BBL_MASK_W-1:0] recall_words;

  assign others = op_mask & own_other;
  assign revoke_words = others | asked_cpu_words;
  assign keep_words = asked_cpu_words & ~op_mask;
  assign home_words = op_mask & ~forward_words;
  assign write_revoke = revoke_words & ~forward_words;
  assign wb_words = op_mask & own_self;
  assign sharers_other = (line_state == `BBL_LSTATE_S) ? (line_sharers & ~src_bit) :
      {`BBL_AGENTS{1'b0}};
  assign sharer_count = popcount(recall_all ? dir_sharers : sharers_other);

  // Words whose owners must answer the home
  always @* begin
    if (recall_all) begin
      recall_words = dir_owned;
    end else if (req_s) begin
      recall_words = line_owned;
    end else if (write_type) begin
      recall_words = write_revoke;
    end else begin
      recall_words = keep_words;
    end
  end

  // Decide the action
  reg                     need_wait;
  reg [  `BBL_MASK_W-1:0] new_owned;
  reg [     OWNERS_W-1:0] new_owners;
  reg [  `BBL_AGENTS-1:0] new_sharers;
  reg [`BBL_LSTATE_W-1:0] new_state;
  reg                     new_dirty;
  reg                     waits;
  reg                     write_done;

  always @* begin
    wait_line = 1'b0;
    wait_set = 1'b0;
    alloc_owner = 1'b0;
    fetch = 1'b0;
    evict = 1'b0;
    count = {COUNT_W{1'b0}};
    write_mask = {`BBL_MASK_W{1'b0}};
    rvk_cpu = 1'b0;
    install = 1'b0;
    touch = 1'b0;
    tag_drop = 1'b0;
    copy_victim = 1'b0;
    done_rsp = 1'b0;
    dir_we = 1'b0;
    data_en = 1'b0;
    data_we = 1'b0;
    data_wmask = {`BBL_MASK_W{1'b0}};
    from_ingress = {`BBL_MASK_W{1'b0}};
    victim_dirty = 1'b0;
    victim_mask = {`BBL_MASK_W{1'b0}};
    rsp_valid = 1'b0;
    rsp_type = `BBL_RSP_ERR;
    rsp_mask = op_mask;
    rsp_code = {`BBL_AMO_W{1'b0}};
    rsp_from_array = !fill;
    rsp_poison_all = 1'b0;
    scrub_read = 1'b0;
    scrub_write = 1'b0;
    fwd_valid = 1'b0;
    fwd_kind = FWD_MULTICAST;
    fwd_type = `BBL_FWD_INV;
    fwd_on_victim = 1'b0;
    fwd_mask = op_mask;
    fwd_sharers = {`BBL_AGENTS{1'b0}};
    fwd_dst = op_src;
    need_wait = 1'b0;
    new_owned = line_owned;
    new_owners = dir_owners;
    new_sharers = line_sharers;
    new_state = line_state;
    new_dirty = line_dirty;
    write_done = 1'b0;
    waits = (op_kind == OP_REQ) ? tsb_match :
        (first_pass && tsb_match_owner && (tsb_match_idx != op_tsb));

    if (op_kind == OP_AMO) begin
      // Store the ALU result or the scrubbed word. The read pass already
      // wrote the directory.
      scrub_write = !atomic;
      data_en     = 1'b1;
      data_we     = 1'b1;
      data_wmask  = op_mask;
    end else if (op_kind == OP_SCRUB) begin
      // Scrub a word that is still at home on a line that no entry holds
      if (hit && !tsb_match && ((op_mask & ~dir_owned) != {`BBL_MASK_W{1'b0}})) begin
        scrub_read  = 1'b1;
        alloc_owner = 1'b1;
        data_en     = 1'b1;
        data_wmask  = op_mask;
      end
    end else if (op_illegal != {`BBL_AMO_W{1'b0}}) begin
      rsp_valid = 1'b1;
      rsp_code  = op_illegal;
    end else if (maint && !first_pass) begin
      // Finish a walked line once its answers and write-back are in. A flush
      // stores the recalled words, which the sink copied into the payload.
      if (hit && maint_flush && !dir_fatal) begin
        dir_we      = 1'b1;
        new_state   = `BBL_LSTATE_V;
        new_dirty   = 1'b0;
        new_owned   = {`BBL_MASK_W{1'b0}};
        new_owners  = {OWNERS_W{1'b0}};
        new_sharers = {`BBL_AGENTS{1'b0}};
        if (dir_owned != {`BBL_MASK_W{1'b0}}) begin
          data_en    = 1'b1;
          data_we    = 1'b1;
          data_wmask = dir_owned;
        end
      end else if (hit && !(maint_flush && dir_fatal)) begin
        // A line that turned fatal during a flush stays in its way poisoned
        tag_drop = 1'b1;
      end
    end else if (maint) begin
      // Walk one way. A fatal line or retired way is dropped as it stands.
      if (maint_found) begin
        if (maint_held) begin
          wait_line = 1'b1;
        end else if (maint_retired || dir_fatal) begin
          tag_drop = 1'b1;
        end else if ((dir_state == `BBL_LSTATE_V) && !dir_dirty) begin
          tag_drop = !maint_flush;
        end else begin
          alloc_owner = 1'b1;
          evict       = 1'b1;
          copy_victim = maint_flush && (dir_owned != {`BBL_MASK_W{1'b0}});
        end
      end
    end else if (waits) begin
      wait_line = 1'b1;
    end else if (first_pass && !hit) begin
      // Miss
      if (op_type == `BBL_REQ_WB) begin
        fwd_valid = 1'b1;
        fwd_kind  = FWD_SINGLE;
        fwd_type  = `BBL_FWD_WB_ACK;
      end else if (!victim_found) begin
        wait_set = 1'b1;
      end else begin
        alloc_owner = 1'b1;
        fetch       = 1'b1;
        write_mask  = write_through ? op_mask : {`BBL_MASK_W{1'b0}};
        evict       = victim_valid;
      end
    end else if (line_fatal) begin
      // A fatal line answers with its usual type and poisoned words, and
      // drops writes. No entry names its sharers or owners. A completion
      // answers only if its first pass left the whole answer to it, because
      // the home's words or the owners' words may already be on their way.
      rsp_from_array = 1'b0;
      rsp_poison_all = 1'b1;
      rsp_valid      = first_pass || entry_done_rsp;
      if (req_v) begin
        rsp_type = `BBL_RSP_V;
      end else if (req_s) begin
        rsp_type = `BBL_RSP_S;
      end else if (write_through) begin
        rsp_type = `BBL_RSP_WT;
      end else if (atomic) begin
        rsp_type = `BBL_RSP_WTDATA;
      end else if (req_own) begin
        rsp_type = req_o ? `BBL_RSP_O : `BBL_RSP_ODATA;
      end else begin
        rsp_valid = 1'b0;
        fwd_valid = first_pass;
        fwd_kind  = FWD_SINGLE;
        fwd_type  = `BBL_FWD_WB_ACK;
      end
    end else begin
      // Hit, or a completion
      touch   = first_pass || fill;
      install = fill;

      // Forwards go out on the first pass only
      if (first_pass) begin
        if (req_v) begin
          fwd_valid = ((op_mask & line_owned) != {`BBL_MASK_W{1'b0}});
          fwd_kind  = FWD_SPLIT;
          fwd_type  = `BBL_FWD_REQ_V;
          fwd_mask  = op_mask & line_owned;
        end else if (req_s) begin
          if (line_state == `BBL_LSTATE_O) begin
            fwd_valid = 1'b1;
            fwd_kind  = FWD_SPLIT;
            fwd_type  = `BBL_FWD_REQ_S;
            fwd_mask  = line_owned;
            count     = recall_count;
            rvk_cpu   = ((line_owned & owner_is_cpu) != {`BBL_MASK_W{1'b0}});
          end
        end else if (write_type) begin
          if (sharers_other != {`BBL_AGENTS{1'b0}}) begin
            fwd_valid   = 1'b1;
            fwd_kind    = FWD_MULTICAST;
            fwd_type    = `BBL_FWD_INV;
            fwd_mask    = {`BBL_MASK_W{1'b1}};
            fwd_sharers = sharers_other;
            count       = sharer_count;
          end else if (write_revoke != {`BBL_MASK_W{1'b0}}) begin
            fwd_valid = 1'b1;
            fwd_kind  = FWD_SPLIT;
            fwd_type  = `BBL_FWD_RVK_O;
            fwd_mask  = write_revoke;
            count     = recall_count;
            rvk_cpu   = (asked_cpu_words != {`BBL_MASK_W{1'b0}});
          end
        end else if (req_own) begin
          if (sharers_other != {`BBL_AGENTS{1'b0}}) begin
            fwd_valid   = 1'b1;
            fwd_kind    = FWD_MULTICAST;
            fwd_type    = `BBL_FWD_INV;
            fwd_mask    = {`BBL_MASK_W{1'b1}};
            fwd_sharers = sharers_other;
            count       = sharer_count;
          end else if (others != {`BBL_MASK_W{1'b0}}) begin
            fwd_valid = 1'b1;
            fwd_kind  = FWD_SPLIT;
            fwd_type  = req_o ? `BBL_FWD_REQ_O : `BBL_FWD_REQ_ODATA;
            fwd_mask  = others;
            count     = recall_count;
            rvk_cpu   = (keep_words != {`BBL_MASK_W{1'b0}});
          end
        end else begin
          fwd_valid = 1'b1;
          fwd_kind  = FWD_SINGLE;
          fwd_type  = `BBL_FWD_WB_ACK;
        end
        need_wait = (count != {COUNT_W{1'b0}});
      end

      if (need_wait) begin
        // Wait for acks and revoke data. A ReqS gets the home's words at once.
        // An atomic takes revoked words into the payload as its old value.
        // The entry records whether the completion will answer the request.
        alloc_owner = 1'b1;
        write_mask  = write_through ? op_mask : {`BBL_MASK_W{1'b0}};
        done_rsp    = req_own ? ((op_mask & ~others) != {`BBL_MASK_W{1'b0}}) : !req_s;
        if ((op_type == `BBL_REQ_S) && ((op_mask & ~line_owned) != {`BBL_MASK_W{1'b0}})) begin
          rsp_valid = 1'b1;
          rsp_type  = `BBL_RSP_S;
          rsp_mask  = op_mask & ~line_owned;
          data_en   = 1'b1;
        end
      end else begin
        // Carry the request out
        dir_we = 1'b1;
        if (fill) begin
          data_en      = 1'b1;
          data_we      = 1'b1;
          data_wmask   = {`BBL_MASK_W{1'b1}};
          from_ingress = write_through ? op_mask : {`BBL_MASK_W{1'b0}};
        end
        if (req_v) begin
          dir_we    = fill;
          rsp_valid = ((op_mask & ~line_owned) != {`BBL_MASK_W{1'b0}});
          rsp_type  = `BBL_RSP_V;
          rsp_mask  = op_mask & ~line_owned;
          data_en   = data_en || rsp_valid;
        end else if (req_s) begin
          if (line_state == `BBL_LSTATE_O) begin
            new_state   = `BBL_LSTATE_S;
            new_owned   = {`BBL_MASK_W{1'b0}};
            new_owners  = {OWNERS_W{1'b0}};
            new_sharers = src_bit | cpu_owners;
            new_dirty   = 1'b1;
            data_en     = 1'b1;
            data_we     = 1'b1;
            data_wmask  = line_owned;
          end else begin
            new_state   = `BBL_LSTATE_S;
            new_sharers = line_sharers | src_bit;
            rsp_valid   = 1'b1;
            rsp_type    = `BBL_RSP_S;
            data_en     = 1'b1;
          end
        end else if (write_type) begin
          new_owned = line_owned & ~home_words & ~write_revoke;
          new_sharers = ((line_state == `BBL_LSTATE_S) && ((line_sharers & src_bit) != 0)) ?
              src_bit : {`BBL_AGENTS{1'b0}};
          new_state = (new_owned != {`BBL_MASK_W{1'b0}}) ? `BBL_LSTATE_O :
              (new_sharers != {`BBL_AGENTS{1'b0}}) ? `BBL_LSTATE_S : `BBL_LSTATE_V;
          new_dirty = line_dirty || ((home_words | write_revoke) != {`BBL_MASK_W{1'b0}});
          for (word = 0; word < `BBL_WORDS; word = word + 1) begin
            if (!new_owned[word]) begin
              new_owners[word*`BBL_AGENT_W+:`BBL_AGENT_W] = {`BBL_AGENT_W{1'b0}};
            end
          end
          write_done = 1'b1;
          if (atomic) begin
            // Read the old value, revoked words from the payload. A fill
            // writes the whole line and answers from the payload.
            alloc_owner = first_pass;
            rsp_valid   = 1'b1;
            rsp_type    = `BBL_RSP_WTDATA;
            if (!fill) begin
              data_en    = 1'b1;
              data_we    = (write_revoke != {`BBL_MASK_W{1'b0}});
              data_wmask = write_revoke;
            end
          end else begin
            if (fill || ((home_words | write_revoke) != {`BBL_MASK_W{1'b0}})) begin
              data_en    = 1'b1;
              data_we    = 1'b1;
              data_wmask = fill ? {`BBL_MASK_W{1'b1}} : (home_words | write_revoke);
            end
            from_ingress = home_words;
            rsp_valid    = (home_words != {`BBL_MASK_W{1'b0}});
            rsp_type     = `BBL_RSP_WT;
            rsp_mask     = home_words;
            if (forward_words != {`BBL_MASK_W{1'b0}}) begin
              fwd_valid = 1'b1;
              fwd_kind  = FWD_SPLIT;
              fwd_type  = `BBL_FWD_WTFWD;
              fwd_mask  = forward_words;
            end
          end
        end else if (req_own) begin
          new_owned   = (line_owned | op_mask) & ~keep_words;
          new_sharers = {`BBL_AGENTS{1'b0}};
          new_state   = `BBL_LSTATE_O;
          new_dirty   = line_dirty || (keep_words != {`BBL_MASK_W{1'b0}});
          for (word = 0; word < `BBL_WORDS; word = word + 1) begin
            if (op_mask[word]) begin
              new_owners[word*`BBL_AGENT_W+:`BBL_AGENT_W] = op_src;
            end else if (!new_owned[word]) begin
              new_owners[word*`BBL_AGENT_W+:`BBL_AGENT_W] = {`BBL_AGENT_W{1'b0}};
            end
          end
          // A CPU owner holds whole lines, so returned words never meet a home read
          if (keep_words != {`BBL_MASK_W{1'b0}}) begin
            data_en    = 1'b1;
            data_we    = 1'b1;
            data_wmask = keep_words;
          end
          rsp_valid = ((op_mask & ~others) != {`BBL_MASK_W{1'b0}});
          rsp_type  = req_o ? `BBL_RSP_O : `BBL_RSP_ODATA;
          rsp_mask  = op_mask & ~others;
          data_en   = data_en || (rsp_valid && !req_o);
        end else begin
          new_owned = line_owned & ~wb_words;
          new_state = (new_owned != {`BBL_MASK_W{1'b0}}) ? `BBL_LSTATE_O :
              (line_state == `BBL_LSTATE_S) ? `BBL_LSTATE_S : `BBL_LSTATE_V;
          new_dirty = line_dirty || (wb_words != {`BBL_MASK_W{1'b0}});
          for (word = 0; word < `BBL_WORDS; word = word + 1) begin
            if (!new_owned[word]) begin
              new_owners[word*`BBL_AGENT_W+:`BBL_AGENT_W] = {`BBL_AGENT_W{1'b0}};
            end
          end
          if (wb_words != {`BBL_MASK_W{1'b0}}) begin
            data_en      = 1'b1;
            data_we      = 1'b1;
            data_wmask   = wb_words;
            from_ingress = wb_words;
          end
        end
      end
    end

    // Write back the victim and recall it from its sharers or owners. A miss
    // and a walked line select it alike through evict.
    if (evict) begin
      victim_dirty  = dir_dirty || (dir_owned != {`BBL_MASK_W{1'b0}});
      victim_mask   = ~dir_owned;
      data_en       = 1'b1;
      fwd_on_victim = 1'b1;
      if (dir_state == `BBL_LSTATE_S) begin
        fwd_valid   = 1'b1;
        fwd_kind    = FWD_MULTICAST;
        fwd_type    = `BBL_FWD_INV;
        fwd_mask    = {`BBL_MASK_W{1'b1}};
        fwd_sharers = dir_sharers;
        count       = sharer_count;
      end else if (dir_state == `BBL_LSTATE_O) begin
        fwd_valid = 1'b1;
        fwd_kind  = FWD_SPLIT;
        fwd_type  = `BBL_FWD_RVK_O;
        fwd_mask  = dir_owned;
        count     = recall_count;
        rvk_cpu   = ((dir_owned & owner_is_cpu) != {`BBL_MASK_W{1'b0}});
      end
    end

    dir_new = {line_fatal, new_sharers, new_owners, new_owned, new_dirty, new_state};
  end

  // Owners per word, where accelerator caches own words
  generate
    if (ACC_EN != 0) begin : word_owner_gen
      reg     [ `BBL_MASK_W-1:0] owner_is_src;
      reg     [ `BBL_MASK_W-1:0] word_is_cpu;
      reg     [`BBL_AGENT_W-1:0] word_owner;
      wire    [ `BBL_AGENTS-1:0] asked;
      reg     [ `BBL_MASK_W-1:0] asked_words;
      integer                    index;

      // Agents that own any word of a set
      function [`BBL_AGENTS-1:0] owner_vector;
        input [`BBL_MASK_W-1:0] words;
        input [OWNERS_W-1:0] owners;
        integer w;
        begin
          owner_vector = {`BBL_AGENTS{1'b0}};
          for (w = 0; w < `BBL_WORDS; w = w + 1) begin
            if (words[w]) begin
              owner_vector[owners[w*`BBL_AGENT_W+:`BBL_AGENT_W]] = 1'b1;
            end
          end
        end
      endfunction

      // Classify owned words
      always @* begin
        for (index = 0; index < `BBL_WORDS; index = index + 1) begin
          word_owner = dir_owners[index*`BBL_AGENT_W+:`BBL_AGENT_W];
          owner_is_src[index] = (word_owner == op_src);
          word_is_cpu[index] = (class_map[word_owner*`BBL_CLASS_W+:`BBL_CLASS_W] == `BBL_CLASS_CPU);
        end
      end

      // A CPU owner asked for any word gives up all of its words
      assign asked = owner_vector(others, dir_owners);

      always @* begin
        for (index = 0; index < `BBL_WORDS; index = index + 1) begin
          asked_words[index] = own_other[index] && word_is_cpu[index] &&
              asked[dir_owners[index*`BBL_AGENT_W+:`BBL_AGENT_W]];
        end
      end

      assign owner_is_cpu = word_is_cpu;
      assign own_other = line_owned & ~owner_is_src;
      assign own_self = line_owned & owner_is_src;
      assign asked_cpu_words = asked_words;
      assign cpu_owners = owner_vector(line_owned & word_is_cpu, dir_owners);
      assign recall_count = popcount(owner_vector(recall_words, dir_owners));
      assign req_o = (op_type == `BBL_REQ_O);
    end else begin : line_owner_gen
      wire [`BBL_AGENT_W-1:0] line_owner;
      wire                    owner_src;
      wire                    owner_cpu;

      // Take the owner of word 0, which every owned word repeats
      assign line_owner = dir_owners[`BBL_AGENT_W-1:0];
      assign owner_src = (line_owner == op_src);
      assign owner_cpu = (class_map[line_owner*`BBL_CLASS_W+:`BBL_CLASS_W] == `BBL_CLASS_CPU);

      assign owner_is_cpu = {`BBL_MASK_W{owner_cpu}};
      assign own_other = owner_src ? {`BBL_MASK_W{1'b0}} : line_owned;
      assign own_self = owner_src ? line_owned : {`BBL_MASK_W{1'b0}};
      assign asked_cpu_words = (owner_cpu && (others != {`BBL_MASK_W{1'b0}})) ? own_other :
          {`BBL_MASK_W{1'b0}};
      assign cpu_owners = (owner_cpu && (line_owned != {`BBL_MASK_W{1'b0}})) ?
          ({{(`BBL_AGENTS - 1) {1'b0}}, 1'b1} << line_owner) : {`BBL_AGENTS{1'b0}};
      assign recall_count = {{(COUNT_W - 1) {1'b0}}, (recall_words != {`BBL_MASK_W{1'b0}})};
      assign req_o = 1'b0;
    end
  endgenerate

  // Leave accelerator words with their owners for a ReqWTfwd
  generate
    if (PRED_EN != 0) begin : pred_gen
      reg     [ `BBL_MASK_W-1:0] owner_is_acc;
      reg     [`BBL_CLASS_W-1:0] owner_class;
      integer                    index;

      always @* begin
        for (index = 0; index < `BBL_WORDS; index = index + 1) begin
          owner_class = class_map[dir_owners[index*`BBL_AGENT_W+:`BBL_AGENT_W]*`BBL_CLASS_W+:
                                  `BBL_CLASS_W];
          owner_is_acc[index] = (owner_class == `BBL_CLASS_ACC) || (owner_class == 2'd3);
        end
      end

      assign forward_words = (op_type == `BBL_REQ_WTFWD) ? (others & owner_is_acc) :
          {`BBL_MASK_W{1'b0}};
    end else begin : pred_none_gen
      assign forward_words = {`BBL_MASK_W{1'b0}};
    end
  endgenerate

  // Atomic decode and its read and write passes
  generate
    if (AMO_EN != 0) begin : amo_gen
      assign atomic = (op_type == `BBL_REQ_WTDATA);
      assign amo_read = atomic && write_done;
      assign amo_write = atomic && (op_kind == OP_AMO);
      assign rsp_line_words = (atomic && write_done && !fill) ? write_revoke : {`BBL_MASK_W{1'b0}};
    end else begin : amo_none_gen
      /* verilator lint_off UNUSEDSIGNAL */
      // The write pass flag serves only the atomic outputs
      wire write_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign write_unused = write_done;
      assign atomic = 1'b0;
      assign amo_read = 1'b0;
      assign amo_write = 1'b0;
      assign rsp_line_words = {`BBL_MASK_W{1'b0}};
    end
  endgenerate

endmodule
