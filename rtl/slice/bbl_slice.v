// Babbler-LLC slice

`include "bbl_defs.vh"

module bbl_slice #(
    parameter SETS           = 512,
    parameter WAYS           = 16,
    parameter SET_W          = $clog2(SETS),
    parameter WAY_W          = $clog2(WAYS),
    parameter FWD_JOBS       = 8,
    // A response place comes back a cycle after its flit has left the link
    // queue, so the seventeenth row keeps S0 from waiting on that cycle
    parameter RSP_FIFO_DEPTH = 17,
    parameter WB_SLOTS       = `BBL_AXI_WRITES,
    parameter WB_SLOT_W      = $clog2(WB_SLOTS),
    parameter AMO_EN         = 1,
    parameter ACC_EN         = 1,
    parameter PRED_EN        = 1
) (
    input wire clk,
    input wire rst,

    // Error injection, maintenance, error location and counter events
    input  wire                        inject_armed,
    input  wire [    `BBL_ARRAY_W-1:0] inject_array,
    input  wire                        inject_double,
    input  wire [  `BBL_INJ_BIT_W-1:0] inject_bit,
    input  wire [ `BBL_WORD_IDX_W-1:0] inject_word,
    output wire                        inject_applied,
    input  wire                        maint_start,
    input  wire [ `BBL_MAINT_OP_W-1:0] maint_op,
    input  wire [`BBL_LINE_ADDR_W-1:0] maint_base,
    input  wire [`BBL_LINE_ADDR_W-1:0] maint_last,
    output wire                        maint_busy,
    output wire                        maint_done,
    output wire [           SET_W-1:0] tag_err_set,
    output wire [           WAY_W-1:0] tag_err_way,
    output wire [           SET_W-1:0] dir_err_set,
    output wire [           WAY_W-1:0] dir_err_way,
    output wire [`BBL_LINE_ADDR_W-1:0] dir_err_addr,
    output wire [ `BBL_SYNDROME_W-1:0] tag_err_syndrome,
    output wire [ `BBL_SYNDROME_W-1:0] dir_err_syndrome,
    output wire [     SET_W+WAY_W-1:0] data_err_index,
    output wire                        count_lookup,
    output wire                        count_retry,
    output wire [    `BBL_AGENT_W-1:0] count_src,
    output wire                        count_hit,

    input wire [`BBL_SLICE_W-1:0] slice_id,

    // Register fields
    input wire [             2*`BBL_AGENTS-1:0] class_map,
    input wire [`BBL_CLASSES*`BBL_WEIGHT_W-1:0] weights,
    input wire [ `BBL_CLASSES*`BBL_QUOTA_W-1:0] quotas,
    input wire [                      WAYS-1:0] ways_cpu,
    input wire [                      WAYS-1:0] ways_cu,
    input wire [                      WAYS-1:0] ways_acc,

    // Request plane ejection
    input  wire                       s_req_valid,
    input  wire [`BBL_REQ_FLIT_W-1:0] s_req_flit,
    input  wire [   `BBL_CLASS_W-1:0] s_req_pool,
    input  wire                       s_req_tx_ready,
    output wire [   `BBL_CLASSES-1:0] s_req_credit,
    output wire                       s_req_rx_ready,

    // Forward plane injection
    output wire                        m_fwd_valid,
    output wire [`BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    output wire                        m_fwd_tx_ready,
    input  wire                        m_fwd_credit,
    input  wire                        m_fwd_rx_ready,

    // Response plane ejection
    input  wire                        s_rsp_valid,
    input  wire [`BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    input  wire                        s_rsp_tx_ready,
    output wire                        s_rsp_credit,
    output wire                        s_rsp_rx_ready,

    // Response plane injection, two links
    output wire [                   1:0] m_rsp_valid,
    output wire [2*`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire [                   1:0] m_rsp_tx_ready,
    input  wire [                   1:0] m_rsp_credit,
    input  wire [                   1:0] m_rsp_rx_ready,

    // AXI4 master
    output wire [    `BBL_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `BBL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [  `BBL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`BBL_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire [  `BBL_AXI_USER_W-1:0] m_axi_wuser,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [    `BBL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    output wire [    `BBL_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `BBL_ADDR_W-1:0] m_axi_araddr,
    output wire [                  7:0] m_axi_arlen,
    output wire [                  2:0] m_axi_arsize,
    output wire [                  1:0] m_axi_arburst,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [    `BBL_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `BBL_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                  1:0] m_axi_rresp,
    input  wire [  `BBL_AXI_USER_W-1:0] m_axi_ruser,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,

    // Status
    output wire [       `BBL_TSB_IDX_W:0] tsb_busy_count,
    output wire                           illegal_pulse,
    output wire                           tag_ce_pulse,
    output wire                           tag_ue_pulse,
    output wire                           dir_ce_pulse,
    output wire                           dir_ue_pulse,
    output wire                           data_ce_pulse,
    output wire                           data_ue_pulse,
    output wire [                    4:0] data_ce_count,
    output wire [                    4:0] data_ue_count,
    output wire [   `BBL_LINE_ADDR_W-1:0] data_err_addr,
    output wire [    `BBL_WORD_IDX_W-1:0] data_err_word,
    output wire [`BBL_ECC_WORD_CHECK-1:0] data_err_syndrome,
    output wire                           data_err_double,
    output wire                           sink_err_pulse,
    output wire                           axi_err_valid,
    output wire [        `BBL_ADDR_W-1:0] axi_err_addr
);

  localparam SLOT_W = $clog2(`BBL_REQ_POOL_CREDITS);
  localparam KIND_W = 3;
  localparam COUNT_W = 5;
  localparam CANDIDATES = 5;
  localparam FWD_KIND_W = 2;
  localparam TAG_W = `BBL_LINE_ADDR_W - `BBL_SLICE_W - SET_W;
  localparam [`BBL_CLASS_W-1:0] INTERNAL_CLASS = 2'd3;

  // Stop on a build that is not one of the six legal ones. Verilator takes
  // an elaboration $fatal as a warning, so the instance of a module that does
  // not exist is what stops it.
  generate
    if ((AMO_EN < 0) || (AMO_EN > 1) || (ACC_EN < 0) || (ACC_EN > 1) || (PRED_EN < 0) ||
        (PRED_EN > 1)) begin : option_range_gen
      $fatal(1, "bbl_slice: AMO_EN, ACC_EN and PRED_EN must each be 0 or 1");
      bbl_build_options_must_be_0_or_1 stop ();
    end
    if ((PRED_EN == 1) && (ACC_EN == 0)) begin : option_pred_gen
      $fatal(1, "bbl_slice: PRED_EN=1 needs ACC_EN=1 (build with PRED_EN=0 when ACC_EN=0)");
      bbl_build_pred_en_needs_acc_en stop ();
    end
  endgenerate

  // Register the reset for the glue and once more for each unit, so that no
  // unit takes the port straight to its control flops and each reset tree
  // starts at a flop of its own. The copies carry keep, because synthesis
  // would otherwise merge the equal flops into one tree across the slice.
  reg rst_reg;
  reg rst_ingress_reg;
  reg rst_dir_pipe_reg;
  reg rst_scrub_reg;
  reg rst_rsp_rx_reg;
  reg rst_tsb_reg;
  reg rst_fwd_engine_reg;
  reg rst_datapath_reg;
  reg rst_mem_unit_reg;
  reg rst_maint_walk_reg;

  always @(posedge clk) begin
    rst_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_ingress_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_dir_pipe_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_scrub_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_rsp_rx_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_tsb_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_fwd_engine_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_datapath_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_mem_unit_reg <= rst;
  end

  (* keep *)
  always @(posedge clk) begin
    rst_maint_walk_reg <= rst;
  end

  // Injection results
  wire pipe_inject_applied;
  wire data_inject_applied;

  wire inject_enable;
  reg  pipe_applied_reg;
  reg  inject_applied_reg;

  // Report a flip of every array two cycles after its write, because the
  // data path flags its flip from a flop. The pipe's flag is delayed here to
  // match, and a second flip is held off until the disarm arrives.
  assign inject_enable  = inject_armed && !pipe_applied_reg && !inject_applied_reg;
  assign inject_applied = inject_applied_reg;

  always @(posedge clk) begin
    if (rst_reg) begin
      pipe_applied_reg   <= 1'b0;
      inject_applied_reg <= 1'b0;
    end else begin
      pipe_applied_reg   <= pipe_inject_applied;
      inject_applied_reg <= pipe_applied_reg || data_inject_applied;
    end
  end

  // Register the error events that the ingress and memory unit decode, so
  // that every error port of the slice leaves from a flop
  wire                   ingress_illegal;
  wire                   mem_axi_err_valid;
  wire [`BBL_ADDR_W-1:0] mem_axi_err_addr;
  reg                    illegal_reg;
  reg                    axi_err_valid_reg;
  reg  [`BBL_ADDR_W-1:0] axi_err_addr_reg;

  always @(posedge clk) begin
    if (rst_reg) begin
      illegal_reg       <= 1'b0;
      axi_err_valid_reg <= 1'b0;
    end else begin
      illegal_reg       <= ingress_illegal;
      axi_err_valid_reg <= mem_axi_err_valid;
    end
  end

  always @(posedge clk) begin
    axi_err_addr_reg <= mem_axi_err_addr;
  end

  assign illegal_pulse = illegal_reg;
  assign axi_err_valid = axi_err_valid_reg;
  assign axi_err_addr  = axi_err_addr_reg;

  // Drive every port level from one flop that falls in the first cycle after
  // the port reset is sampled. The units enter reset one cycle later through
  // rst_reg, so their own levels fall a cycle late and are not used here. The
  // response links register their flits themselves and take the port reset
  // for their valid bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          ingress_req_rx_ready;
  wire                          rsp_rx_ready;
  wire                          fwd_tx_ready;
  wire [                   1:0] links_rsp_tx_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      `BBL_CLASSES-1:0] ingress_req_credit;
  wire                          rsp_credit;
  wire                          fwd_send;
  wire [  `BBL_HALF_FLIT_W-1:0] fwd_flit;
  wire                          tsb_sink_err_pulse;
  reg                           link_level_reg;
  reg                           fwd_valid_reg;
  reg  [  `BBL_HALF_FLIT_W-1:0] fwd_flit_reg;
  reg                           sink_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_level_reg <= 1'b0;
      fwd_valid_reg  <= 1'b0;
    end else begin
      link_level_reg <= !rst_reg;
      fwd_valid_reg  <= fwd_send;
    end
  end

  // Load the flit only when it is sent
  always @(posedge clk) begin
    if (fwd_send) begin
      fwd_flit_reg <= fwd_flit;
    end
  end

  always @(posedge clk) begin
    if (rst_reg) begin
      sink_err_reg <= 1'b0;
    end else begin
      sink_err_reg <= tsb_sink_err_pulse;
    end
  end

  assign s_req_rx_ready = link_level_reg;
  assign s_req_credit   = ingress_req_credit;
  assign s_rsp_rx_ready = link_level_reg;
  assign s_rsp_credit   = rsp_credit;
  assign m_fwd_valid    = fwd_valid_reg;
  assign m_fwd_flit     = fwd_flit_reg;
  assign m_fwd_tx_ready = link_level_reg;
  assign m_rsp_tx_ready = {2{link_level_reg}};
  assign sink_err_pulse = sink_err_reg;

  // Ingress to pipe
  wire                               s0_valid;
  wire [                 KIND_W-1:0] s0_op_kind;
  wire [             `BBL_MSG_W-1:0] s0_op_type;
  wire [           `BBL_AGENT_W-1:0] s0_op_src;
  wire [           `BBL_CLASS_W-1:0] s0_op_class;
  wire [             `BBL_TXN_W-1:0] s0_op_txn;
  wire [       `BBL_LINE_ADDR_W-1:0] s0_op_addr;
  wire [            `BBL_MASK_W-1:0] s0_op_mask;
  wire [             `BBL_AMO_W-1:0] s0_op_amo;
  wire [         `BBL_TSB_IDX_W-1:0] s0_op_tsb;
  wire [                 SLOT_W-1:0] s0_op_slot;
  wire                               s0_op_has_slot;
  wire [             `BBL_AMO_W-1:0] s0_op_illegal;
  wire [                  WAY_W-1:0] s0_op_way;
  wire [                  SET_W-1:0] s0_set;
  wire [       CANDIDATES*SET_W-1:0] cand_set;
  wire [             CANDIDATES-1:0] pipe_set_busy_mask;
  wire                               init_busy;

  // TSB operations
  wire                               tsb_op_valid;
  wire [                 KIND_W-1:0] tsb_op_kind;
  wire [             `BBL_MSG_W-1:0] tsb_op_type;
  wire [           `BBL_AGENT_W-1:0] tsb_op_src;
  wire [           `BBL_CLASS_W-1:0] tsb_op_class;
  wire [             `BBL_TXN_W-1:0] tsb_op_txn;
  wire [       `BBL_LINE_ADDR_W-1:0] tsb_op_addr;
  wire [            `BBL_MASK_W-1:0] tsb_op_mask;
  wire [             `BBL_AMO_W-1:0] tsb_op_amo;
  wire [         `BBL_TSB_IDX_W-1:0] tsb_op_tsb;
  wire [                 SLOT_W-1:0] tsb_op_slot;
  wire                               tsb_op_has_slot;
  wire [                  WAY_W-1:0] tsb_op_way;
  wire                               tsb_op_ready;

  // TSB entries offered, and walk passes
  wire                               entry_op_valid;
  wire [                 KIND_W-1:0] entry_op_kind;
  wire [             `BBL_MSG_W-1:0] entry_op_type;
  wire [           `BBL_AGENT_W-1:0] entry_op_src;
  wire [           `BBL_CLASS_W-1:0] entry_op_class;
  wire [             `BBL_TXN_W-1:0] entry_op_txn;
  wire [       `BBL_LINE_ADDR_W-1:0] entry_op_addr;
  wire [            `BBL_MASK_W-1:0] entry_op_mask;
  wire [             `BBL_AMO_W-1:0] entry_op_amo;
  wire [         `BBL_TSB_IDX_W-1:0] entry_op_tsb;
  wire [                 SLOT_W-1:0] entry_op_slot;
  wire                               entry_op_has_slot;
  wire [                  WAY_W-1:0] entry_op_way;
  wire                               entry_op_ready;
  wire                               walk_op_valid;
  wire                               walk_op_ready;
  wire [       `BBL_LINE_ADDR_W-1:0] walk_op_addr;
  wire [        `BBL_MAINT_OP_W-1:0] walk_op_code;
  wire [                  WAY_W-1:0] walk_op_way;
  wire [                  TAG_W-1:0] maint_tag_first;
  wire [                  TAG_W-1:0] maint_tag_last;
  wire                               maint_report_valid;
  wire                               maint_report_sleep;
  wire                               maint_entry_alloc;
  wire                               maint_entry_retire;
  wire                               maint_wb_alloc;
  wire                               s4_tsb_copy_victim;
  wire [               WB_SLOTS-1:0] wb_slot_live;

  // Scrub of corrected data words, and the operations offered to ingress
  wire                               scrub_req_valid;
  wire [       `BBL_LINE_ADDR_W-1:0] scrub_req_addr;
  wire [        `BBL_WORD_IDX_W-1:0] scrub_req_word;
  wire                               s4_scrub_read;
  wire                               s4_scrub_write;
  wire                               scrub_end;
  wire                               int_op_valid;
  wire [                 KIND_W-1:0] int_op_kind;
  wire [             `BBL_MSG_W-1:0] int_op_type;
  wire [           `BBL_AGENT_W-1:0] int_op_src;
  wire [           `BBL_CLASS_W-1:0] int_op_class;
  wire [             `BBL_TXN_W-1:0] int_op_txn;
  wire [       `BBL_LINE_ADDR_W-1:0] int_op_addr;
  wire [            `BBL_MASK_W-1:0] int_op_mask;
  wire [             `BBL_AMO_W-1:0] int_op_amo;
  wire [         `BBL_TSB_IDX_W-1:0] int_op_tsb;
  wire [                 SLOT_W-1:0] int_op_slot;
  wire                               int_op_has_slot;
  wire [                  WAY_W-1:0] int_op_way;
  wire                               int_op_ready;

  // Write pass of an atomic
  wire                               amo_slot_valid;
  wire [       `BBL_LINE_ADDR_W-1:0] amo_slot_addr;
  wire [            `BBL_MASK_W-1:0] amo_slot_mask;

  // Replays
  wire                               replay_valid;
  wire [                 KIND_W-1:0] replay_kind;
  wire [             `BBL_MSG_W-1:0] replay_type;
  wire [           `BBL_AGENT_W-1:0] replay_src;
  wire [           `BBL_CLASS_W-1:0] replay_class;
  wire [             `BBL_TXN_W-1:0] replay_txn;
  wire [       `BBL_LINE_ADDR_W-1:0] replay_addr;
  wire [            `BBL_MASK_W-1:0] replay_mask;
  wire [             `BBL_AMO_W-1:0] replay_amo;
  wire [         `BBL_TSB_IDX_W-1:0] replay_tsb;
  wire [                 SLOT_W-1:0] replay_slot;
  wire                               replay_has_slot;
  wire [             `BBL_AMO_W-1:0] replay_illegal;
  wire [                  WAY_W-1:0] replay_way;

  // Reservation returns
  wire                               rel_tsb_valid;
  wire [           `BBL_CLASS_W-1:0] rel_tsb_class;
  wire                               tsb_retire_valid;
  wire [           `BBL_CLASS_W-1:0] tsb_retire_class;
  wire                               rel_fwd;
  wire                               fwd_slot_free;
  wire                               rel_rsp_valid;
  wire                               rel_rsp_link;
  wire [                        1:0] rel_rsp_count;
  wire [                        1:0] rsp_flit_sent;
  wire                               rel_wb;
  wire                               wb_slot_free;
  wire                               slot_free_valid;
  wire [           `BBL_CLASS_W-1:0] slot_free_class;
  wire [                 SLOT_W-1:0] slot_free_index;
  wire                               pay_rd_en;
  wire [           `BBL_CLASS_W-1:0] pay_rd_class;
  wire [                 SLOT_W-1:0] pay_rd_slot;
  wire [            `BBL_LINE_W-1:0] pay_rd_data;
  wire [             `BBL_WORDS-1:0] pay_rd_poison;

  // Pipe to TSB
  wire [       `BBL_LINE_ADDR_W-1:0] s1_lookup_addr;
  wire [                  SET_W-1:0] s1_lookup_set;
  wire [                   WAYS-1:0] tsb_held_ways;
  wire                               tsb_match;
  wire                               tsb_match_owner;
  wire [         `BBL_TSB_IDX_W-1:0] tsb_match_idx;
  wire [         `BBL_TSB_IDX_W-1:0] tsb_free_idx;
  wire [       `BBL_TSB_ENTRIES-1:0] tsb_done_rsp;
  wire                               s4_tsb_alloc;
  wire [         `BBL_TSB_IDX_W-1:0] s4_tsb_idx;
  wire                               s4_tsb_waiter;
  wire                               s4_tsb_set_waiter;
  wire [                 KIND_W-1:0] s4_tsb_kind;
  wire [                  SET_W-1:0] s4_tsb_set;
  wire [             `BBL_MSG_W-1:0] s4_tsb_type;
  wire [           `BBL_AGENT_W-1:0] s4_tsb_src;
  wire [           `BBL_CLASS_W-1:0] s4_tsb_class;
  wire [             `BBL_TXN_W-1:0] s4_tsb_txn;
  wire [       `BBL_LINE_ADDR_W-1:0] s4_tsb_addr;
  wire [            `BBL_MASK_W-1:0] s4_tsb_mask;
  wire [             `BBL_AMO_W-1:0] s4_tsb_amo;
  wire [                 SLOT_W-1:0] s4_tsb_slot;
  wire                               s4_tsb_has_slot;
  wire [                COUNT_W-1:0] s4_tsb_count;
  wire                               s4_tsb_wait_mem;
  wire                               s4_tsb_has_victim;
  wire [       `BBL_LINE_ADDR_W-1:0] s4_tsb_victim_addr;
  wire [                  WAY_W-1:0] s4_tsb_victim_way;
  wire [                  WAY_W-1:0] s4_tsb_way;
  wire [              WB_SLOT_W-1:0] s4_tsb_wb_slot;
  wire [            `BBL_MASK_W-1:0] s4_tsb_write_mask;
  wire                               s4_tsb_rvk_class_cpu;
  wire                               s4_tsb_done_rsp;
  wire                               s4_tsb_taken;
  wire                               s4_tsb_operand_valid;
  wire [          2*`BBL_WORD_W-1:0] s4_tsb_operand;
  wire [                        1:0] s4_tsb_operand_poison;
  wire                               tsb_operand_rd_en;
  wire [         `BBL_TSB_IDX_W-1:0] tsb_operand_rd_idx;
  wire [          2*`BBL_WORD_W-1:0] tsb_operand_rd_data;
  wire [                        1:0] tsb_operand_rd_poison;
  wire                               s4_tsb_retire;
  wire [         `BBL_TSB_IDX_W-1:0] s4_tsb_retire_idx;
  wire                               s4_tsb_way_free;
  wire                               tsb_pay_rd_en;
  wire [         `BBL_TSB_IDX_W-1:0] tsb_pay_rd_idx;
  wire [            `BBL_LINE_W-1:0] tsb_pay_rd_data;
  wire [             `BBL_WORDS-1:0] tsb_pay_rd_poison;

  // Forward jobs
  wire                               fwd_job_valid;
  wire [             FWD_KIND_W-1:0] fwd_job_kind;
  wire [             `BBL_MSG_W-1:0] fwd_job_type;
  wire [       `BBL_LINE_ADDR_W-1:0] fwd_job_addr;
  wire [            `BBL_MASK_W-1:0] fwd_job_mask;
  wire [            `BBL_AGENTS-1:0] fwd_job_sharers;
  wire [`BBL_WORDS*`BBL_AGENT_W-1:0] fwd_job_owners;
  wire [           `BBL_AGENT_W-1:0] fwd_job_dst;
  wire [           `BBL_AGENT_W-1:0] fwd_job_req;
  wire [             `BBL_TXN_W-1:0] fwd_job_txn;
  wire [         `BBL_TSB_IDX_W-1:0] fwd_job_htxn;
  wire [            `BBL_LINE_W-1:0] fwd_job_data;
  wire [             `BBL_WORDS-1:0] fwd_job_poison;

  // Responses and data array
  wire                               s4_rsp_valid;
  wire [             `BBL_MSG_W-1:0] s4_rsp_type;
  wire [           `BBL_AGENT_W-1:0] s4_rsp_dst;
  wire [             `BBL_TXN_W-1:0] s4_rsp_txn;
  wire [       `BBL_LINE_ADDR_W-1:0] s4_rsp_addr;
  wire [            `BBL_MASK_W-1:0] s4_rsp_mask;
  wire [             `BBL_AMO_W-1:0] s4_rsp_code;
  wire                               s4_rsp_src_array;
  wire [            `BBL_MASK_W-1:0] s4_rsp_line_words;
  wire                               s4_amo_read;
  wire [             `BBL_AMO_W-1:0] s4_amo_code;
  wire                               s4_amo_wide;
  wire                               s4_amo_odd;
  wire [                        2:0] s4_amo_pair;
  wire [          2*`BBL_WORD_W-1:0] s4_amo_operand;
  wire [                        1:0] s4_amo_operand_poison;
  wire                               s4_amo_write;
  wire [            `BBL_LINE_W-1:0] s4_line_data;
  wire [             `BBL_WORDS-1:0] s4_line_poison;
  wire                               s4_data_en;
  wire                               s4_data_we;
  wire [            SET_W+WAY_W-1:0] s4_data_addr;
  wire [            `BBL_MASK_W-1:0] s4_data_wmask;
  wire [       `BBL_LINE_ADDR_W-1:0] s4_data_line_addr;
  wire                               s4_victim_valid;
  wire [            `BBL_MASK_W-1:0] s4_victim_mask;
  wire [              WB_SLOT_W-1:0] s4_victim_wb_slot;

  // Memory unit
  wire                               mem_rd_valid;
  wire [       `BBL_LINE_ADDR_W-1:0] mem_rd_addr;
  wire [         `BBL_TSB_IDX_W-1:0] mem_rd_tsb;
  wire [              WB_SLOT_W-1:0] wb_alloc_idx;
  wire                               s4_wb_alloc;
  wire [       `BBL_LINE_ADDR_W-1:0] s4_wb_addr;
  wire                               s4_wb_dirty;
  wire                               victim_valid;
  wire [              WB_SLOT_W-1:0] victim_slot;
  wire [             `BBL_WORDS-1:0] victim_mask;
  wire [            `BBL_LINE_W-1:0] victim_data;
  wire [             `BBL_WORDS-1:0] victim_poison;
  wire                               wbd_valid;
  wire [              WB_SLOT_W-1:0] wbd_slot;
  wire                               wbd_half;
  wire [        `BBL_HALF_WORDS-1:0] wbd_mask;
  wire [            `BBL_HALF_W-1:0] wbd_data;
  wire [        `BBL_HALF_WORDS-1:0] wbd_poison;
  wire                               wb_ready;
  wire [              WB_SLOT_W-1:0] wb_ready_slot;
  wire                               tsb_wb_ready;
  wire [              WB_SLOT_W-1:0] tsb_wb_ready_slot;
  reg                                wb_ready_reg;
  reg  [              WB_SLOT_W-1:0] wb_ready_slot_reg;
  wire                               fill_valid;
  wire [         `BBL_TSB_IDX_W-1:0] fill_tsb;
  wire                               fill_half;
  wire [            `BBL_HALF_W-1:0] fill_data;
  wire [        `BBL_HALF_WORDS-1:0] fill_poison;
  wire                               fill_ready;

  // Ingress and S0 selection
  bbl_ingress #(
      .SETS          (SETS),
      .FWD_JOBS      (FWD_JOBS),
      .RSP_FIFO_DEPTH(RSP_FIFO_DEPTH),
      .WB_SLOTS      (WB_SLOTS),
      .CANDIDATES    (CANDIDATES),
      .KIND_W        (KIND_W),
      .WAY_W         (WAY_W),
      .AMO_EN        (AMO_EN),
      .ACC_EN        (ACC_EN)
  ) ingress (
      .clk               (clk),
      .rst               (rst_ingress_reg),
      .s_req_valid       (s_req_valid),
      .s_req_flit        (s_req_flit),
      .s_req_pool        (s_req_pool),
      .s_req_tx_ready    (s_req_tx_ready),
      .s_req_credit      (ingress_req_credit),
      .s_req_rx_ready    (ingress_req_rx_ready),
      .slice_id          (slice_id),
      .class_map         (class_map),
      .weights           (weights),
      .quotas            (quotas),
      .pipe_init         (init_busy),
      .s0_valid          (s0_valid),
      .s0_op_kind        (s0_op_kind),
      .s0_op_type        (s0_op_type),
      .s0_op_src         (s0_op_src),
      .s0_op_class       (s0_op_class),
      .s0_op_txn         (s0_op_txn),
      .s0_op_addr        (s0_op_addr),
      .s0_op_mask        (s0_op_mask),
      .s0_op_amo         (s0_op_amo),
      .s0_op_tsb         (s0_op_tsb),
      .s0_op_slot        (s0_op_slot),
      .s0_op_has_slot    (s0_op_has_slot),
      .s0_op_illegal     (s0_op_illegal),
      .s0_op_way         (s0_op_way),
      .s0_set            (s0_set),
      .cand_set          (cand_set),
      .pipe_set_busy_mask(pipe_set_busy_mask),
      .tsb_op_valid      (int_op_valid),
      .tsb_op_kind       (int_op_kind),
      .tsb_op_type       (int_op_type),
      .tsb_op_src        (int_op_src),
      .tsb_op_class      (int_op_class),
      .tsb_op_txn        (int_op_txn),
      .tsb_op_addr       (int_op_addr),
      .tsb_op_mask       (int_op_mask),
      .tsb_op_amo        (int_op_amo),
      .tsb_op_tsb        (int_op_tsb),
      .tsb_op_slot       (int_op_slot),
      .tsb_op_has_slot   (int_op_has_slot),
      .tsb_op_way        (int_op_way),
      .tsb_op_ready      (int_op_ready),
      .amo_slot_valid    (amo_slot_valid),
      .amo_slot_addr     (amo_slot_addr),
      .amo_slot_mask     (amo_slot_mask),
      .replay_valid      (replay_valid),
      .replay_kind       (replay_kind),
      .replay_type       (replay_type),
      .replay_src        (replay_src),
      .replay_class      (replay_class),
      .replay_txn        (replay_txn),
      .replay_addr       (replay_addr),
      .replay_mask       (replay_mask),
      .replay_amo        (replay_amo),
      .replay_tsb        (replay_tsb),
      .replay_slot       (replay_slot),
      .replay_has_slot   (replay_has_slot),
      .replay_illegal    (replay_illegal),
      .replay_way        (replay_way),
      .rel_tsb_valid     (rel_tsb_valid),
      .rel_tsb_class     (rel_tsb_class),
      .tsb_retire_valid  (tsb_retire_valid),
      .tsb_retire_class  (tsb_retire_class),
      .rel_fwd           (rel_fwd),
      .fwd_slot_free     (fwd_slot_free),
      .rel_rsp_valid     (rel_rsp_valid),
      .rel_rsp_link      (rel_rsp_link),
      .rel_rsp_count     (rel_rsp_count),
      .rsp_flit_sent     (rsp_flit_sent),
      .rel_wb            (rel_wb),
      .wb_slot_free      (wb_slot_free),
      .slot_free_valid   (slot_free_valid),
      .slot_free_class   (slot_free_class),
      .slot_free_index   (slot_free_index),
      .pay_rd_en         (pay_rd_en),
      .pay_rd_class      (pay_rd_class),
      .pay_rd_slot       (pay_rd_slot),
      .pay_rd_data       (pay_rd_data),
      .pay_rd_poison     (pay_rd_poison),
      .illegal_pulse     (ingress_illegal)
  );

  // Directory pipeline
  bbl_dir_pipe #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .WB_SLOT_W (WB_SLOT_W),
      .KIND_W    (KIND_W),
      .COUNT_W   (COUNT_W),
      .CANDIDATES(CANDIDATES),
      .FWD_KIND_W(FWD_KIND_W),
      .AMO_EN    (AMO_EN),
      .ACC_EN    (ACC_EN),
      .PRED_EN   (PRED_EN)
  ) dir_pipe (
      .clk                 (clk),
      .rst                 (rst_dir_pipe_reg),
      .inject_tag          (inject_enable && (inject_array == `BBL_ARRAY_TAG)),
      .inject_dir          (inject_enable && (inject_array == `BBL_ARRAY_DIR)),
      .inject_double       (inject_double),
      .inject_bit          (inject_bit),
      .inject_way          (inject_word),
      .inject_applied      (pipe_inject_applied),
      .tag_err_set         (tag_err_set),
      .tag_err_way         (tag_err_way),
      .dir_err_set         (dir_err_set),
      .dir_err_way         (dir_err_way),
      .dir_err_addr        (dir_err_addr),
      .tag_err_syndrome    (tag_err_syndrome),
      .dir_err_syndrome    (dir_err_syndrome),
      .count_lookup        (count_lookup),
      .count_retry         (count_retry),
      .count_src           (count_src),
      .count_hit           (count_hit),
      .slice_id            (slice_id),
      .class_map           (class_map),
      .ways_cpu            (ways_cpu),
      .ways_cu             (ways_cu),
      .ways_acc            (ways_acc),
      .init_busy           (init_busy),
      .s0_valid            (s0_valid),
      .s0_op_kind          (s0_op_kind),
      .s0_op_type          (s0_op_type),
      .s0_op_src           (s0_op_src),
      .s0_op_class         (s0_op_class),
      .s0_op_txn           (s0_op_txn),
      .s0_op_addr          (s0_op_addr),
      .s0_op_mask          (s0_op_mask),
      .s0_op_amo           (s0_op_amo),
      .s0_op_tsb           (s0_op_tsb),
      .s0_op_slot          (s0_op_slot),
      .s0_op_has_slot      (s0_op_has_slot),
      .s0_op_illegal       (s0_op_illegal),
      .s0_op_way           (s0_op_way),
      .s0_set              (s0_set),
      .cand_set            (cand_set),
      .pipe_set_busy_mask  (pipe_set_busy_mask),
      .s1_lookup_addr      (s1_lookup_addr),
      .s1_lookup_set       (s1_lookup_set),
      .tsb_held_ways       (tsb_held_ways),
      .tsb_match           (tsb_match),
      .tsb_match_owner     (tsb_match_owner),
      .tsb_match_idx       (tsb_match_idx),
      .tsb_free_idx        (tsb_free_idx),
      .tsb_done_rsp        (tsb_done_rsp),
      .s4_tsb_alloc        (s4_tsb_alloc),
      .s4_tsb_idx          (s4_tsb_idx),
      .s4_tsb_waiter       (s4_tsb_waiter),
      .s4_tsb_set_waiter   (s4_tsb_set_waiter),
      .s4_tsb_kind         (s4_tsb_kind),
      .s4_tsb_set          (s4_tsb_set),
      .s4_tsb_type         (s4_tsb_type),
      .s4_tsb_src          (s4_tsb_src),
      .s4_tsb_class        (s4_tsb_class),
      .s4_tsb_txn          (s4_tsb_txn),
      .s4_tsb_addr         (s4_tsb_addr),
      .s4_tsb_mask         (s4_tsb_mask),
      .s4_tsb_amo          (s4_tsb_amo),
      .s4_tsb_slot         (s4_tsb_slot),
      .s4_tsb_has_slot     (s4_tsb_has_slot),
      .s4_tsb_count        (s4_tsb_count),
      .s4_tsb_wait_mem     (s4_tsb_wait_mem),
      .s4_tsb_has_victim   (s4_tsb_has_victim),
      .s4_tsb_victim_addr  (s4_tsb_victim_addr),
      .s4_tsb_victim_way   (s4_tsb_victim_way),
      .s4_tsb_way          (s4_tsb_way),
      .s4_tsb_wb_slot      (s4_tsb_wb_slot),
      .s4_tsb_write_mask   (s4_tsb_write_mask),
      .s4_tsb_rvk_class_cpu(s4_tsb_rvk_class_cpu),
      .s4_tsb_done_rsp     (s4_tsb_done_rsp),
      .s4_tsb_copy_victim  (s4_tsb_copy_victim),
      .s4_tsb_retire       (s4_tsb_retire),
      .s4_tsb_retire_idx   (s4_tsb_retire_idx),
      .s4_tsb_way_free     (s4_tsb_way_free),
      .tsb_pay_rd_en       (tsb_pay_rd_en),
      .tsb_pay_rd_idx      (tsb_pay_rd_idx),
      .tsb_pay_rd_data     (tsb_pay_rd_data),
      .tsb_pay_rd_poison   (tsb_pay_rd_poison),
      .pay_rd_en           (pay_rd_en),
      .pay_rd_class        (pay_rd_class),
      .pay_rd_slot         (pay_rd_slot),
      .pay_rd_data         (pay_rd_data),
      .pay_rd_poison       (pay_rd_poison),
      .rel_tsb_valid       (rel_tsb_valid),
      .rel_tsb_class       (rel_tsb_class),
      .rel_fwd             (rel_fwd),
      .rel_rsp_valid       (rel_rsp_valid),
      .rel_rsp_link        (rel_rsp_link),
      .rel_rsp_count       (rel_rsp_count),
      .rel_wb              (rel_wb),
      .slot_free_valid     (slot_free_valid),
      .slot_free_class     (slot_free_class),
      .slot_free_index     (slot_free_index),
      .replay_valid        (replay_valid),
      .replay_kind         (replay_kind),
      .replay_type         (replay_type),
      .replay_src          (replay_src),
      .replay_class        (replay_class),
      .replay_txn          (replay_txn),
      .replay_addr         (replay_addr),
      .replay_mask         (replay_mask),
      .replay_amo          (replay_amo),
      .replay_tsb          (replay_tsb),
      .replay_slot         (replay_slot),
      .replay_has_slot     (replay_has_slot),
      .replay_illegal      (replay_illegal),
      .replay_way          (replay_way),
      .fwd_job_valid       (fwd_job_valid),
      .fwd_job_kind        (fwd_job_kind),
      .fwd_job_type        (fwd_job_type),
      .fwd_job_addr        (fwd_job_addr),
      .fwd_job_mask        (fwd_job_mask),
      .fwd_job_sharers     (fwd_job_sharers),
      .fwd_job_owners      (fwd_job_owners),
      .fwd_job_dst         (fwd_job_dst),
      .fwd_job_req         (fwd_job_req),
      .fwd_job_txn         (fwd_job_txn),
      .fwd_job_htxn        (fwd_job_htxn),
      .fwd_job_data        (fwd_job_data),
      .s4_rsp_valid        (s4_rsp_valid),
      .s4_rsp_type         (s4_rsp_type),
      .s4_rsp_dst          (s4_rsp_dst),
      .s4_rsp_txn          (s4_rsp_txn),
      .s4_rsp_addr         (s4_rsp_addr),
      .s4_rsp_mask         (s4_rsp_mask),
      .s4_rsp_code         (s4_rsp_code),
      .s4_rsp_src_array    (s4_rsp_src_array),
      .s4_line_data        (s4_line_data),
      .s4_line_poison      (s4_line_poison),
      .s4_data_en          (s4_data_en),
      .s4_data_we          (s4_data_we),
      .s4_data_addr        (s4_data_addr),
      .s4_data_wmask       (s4_data_wmask),
      .s4_data_line_addr   (s4_data_line_addr),
      .s4_victim_valid     (s4_victim_valid),
      .s4_victim_mask      (s4_victim_mask),
      .s4_victim_wb_slot   (s4_victim_wb_slot),
      .mem_rd_valid        (mem_rd_valid),
      .mem_rd_addr         (mem_rd_addr),
      .mem_rd_tsb          (mem_rd_tsb),
      .wb_alloc_idx        (wb_alloc_idx),
      .s4_wb_alloc         (s4_wb_alloc),
      .s4_wb_addr          (s4_wb_addr),
      .s4_wb_dirty         (s4_wb_dirty),
      .tag_ce_pulse        (tag_ce_pulse),
      .tag_ue_pulse        (tag_ue_pulse),
      .dir_ce_pulse        (dir_ce_pulse),
      .dir_ue_pulse        (dir_ue_pulse),

      // Maintenance walk
      .maint_tag_first   (maint_tag_first),
      .maint_tag_last    (maint_tag_last),
      .maint_report_valid(maint_report_valid),
      .maint_report_sleep(maint_report_sleep),
      .maint_entry_alloc (maint_entry_alloc),
      .maint_entry_retire(maint_entry_retire),
      .maint_wb_alloc    (maint_wb_alloc),

      // Atomics and forwarded write data
      .amo_slot_valid(amo_slot_valid),
      .amo_slot_addr(amo_slot_addr),
      .amo_slot_mask(amo_slot_mask),
      .s4_tsb_taken(s4_tsb_taken),
      .s4_tsb_operand_valid(s4_tsb_operand_valid),
      .s4_tsb_operand(s4_tsb_operand),
      .s4_tsb_operand_poison(s4_tsb_operand_poison),
      .tsb_operand_rd_en(tsb_operand_rd_en),
      .tsb_operand_rd_idx(tsb_operand_rd_idx),
      .tsb_operand_rd_data(tsb_operand_rd_data),
      .tsb_operand_rd_poison(tsb_operand_rd_poison),
      .fwd_job_poison(fwd_job_poison),
      .s4_rsp_line_words(s4_rsp_line_words),
      .s4_amo_read(s4_amo_read),
      .s4_amo_code(s4_amo_code),
      .s4_amo_wide(s4_amo_wide),
      .s4_amo_odd(s4_amo_odd),
      .s4_amo_pair(s4_amo_pair),
      .s4_amo_operand(s4_amo_operand),
      .s4_amo_operand_poison(s4_amo_operand_poison),
      .s4_amo_write(s4_amo_write),

      // Scrub
      .s4_scrub_read (s4_scrub_read),
      .s4_scrub_write(s4_scrub_write),
      .scrub_end     (scrub_end)
  );

  // Scrub queue, offered to ingress behind the TSB and the maintenance walk
  bbl_scrub #(
      .DEPTH (`BBL_SCRUB_DEPTH),
      .KIND_W(KIND_W),
      .SLOT_W(SLOT_W),
      .WAY_W (WAY_W)
  ) scrub (
      .clk          (clk),
      .rst          (rst_scrub_reg),
      .req_valid    (scrub_req_valid),
      .req_addr     (scrub_req_addr),
      .req_word     (scrub_req_word),
      .scrub_end    (scrub_end),
      .s_op_valid   (tsb_op_valid),
      .s_op_kind    (tsb_op_kind),
      .s_op_type    (tsb_op_type),
      .s_op_src     (tsb_op_src),
      .s_op_class   (tsb_op_class),
      .s_op_txn     (tsb_op_txn),
      .s_op_addr    (tsb_op_addr),
      .s_op_mask    (tsb_op_mask),
      .s_op_amo     (tsb_op_amo),
      .s_op_tsb     (tsb_op_tsb),
      .s_op_slot    (tsb_op_slot),
      .s_op_has_slot(tsb_op_has_slot),
      .s_op_way     (tsb_op_way),
      .s_op_ready   (tsb_op_ready),
      .m_op_valid   (int_op_valid),
      .m_op_kind    (int_op_kind),
      .m_op_type    (int_op_type),
      .m_op_src     (int_op_src),
      .m_op_class   (int_op_class),
      .m_op_txn     (int_op_txn),
      .m_op_addr    (int_op_addr),
      .m_op_mask    (int_op_mask),
      .m_op_amo     (int_op_amo),
      .m_op_tsb     (int_op_tsb),
      .m_op_slot    (int_op_slot),
      .m_op_has_slot(int_op_has_slot),
      .m_op_way     (int_op_way),
      .m_op_ready   (int_op_ready)
  );

  // Response plane ejection, sunk by the TSB on arrival
  /* verilator lint_off UNUSEDSIGNAL */
  // Link state is read only by the checker
  wire rsp_link_up;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rsp_arrive;

  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(`BBL_RSP_CREDITS)
  ) rsp_rx (
      .clk        (clk),
      .rst        (rst_rsp_rx_reg),
      .s_valid    (s_rsp_valid),
      .s_pool     (1'b0),
      .s_tx_ready (s_rsp_tx_ready),
      .s_rx_ready (rsp_rx_ready),
      .s_credit   (rsp_credit),
      .entry_freed(rsp_arrive),
      .link_up    (rsp_link_up)
  );

  // Sink a response that lands while the link is down, because its place is counted
  assign rsp_arrive = s_rsp_valid;

  // Transient-state buffer
  /* verilator lint_off UNUSEDSIGNAL */
  // The pipe takes only the way from the entry read port
  wire [          KIND_W-1:0] ent_kind;
  wire [           SET_W-1:0] ent_set;
  wire                        ent_has_victim;
  wire [`BBL_LINE_ADDR_W-1:0] ent_victim_addr;
  wire [           WAY_W-1:0] ent_victim_way;
  wire [       WB_SLOT_W-1:0] ent_wb_slot;
  wire [     `BBL_MASK_W-1:0] ent_write_mask;
  wire                        ent_rvk_class_cpu;
  /* verilator lint_on UNUSEDSIGNAL */

  bbl_tsb #(
      .SET_W    (SET_W),
      .COUNT_W  (COUNT_W),
      .KIND_W   (KIND_W),
      .WAYS     (WAYS),
      .WAY_W    (WAY_W),
      .WB_SLOT_W(WB_SLOT_W),
      .SLOT_W   (SLOT_W),
      .AMO_EN   (AMO_EN)
  ) tsb (
      .clk                 (clk),
      .rst                 (rst_tsb_reg),
      .s1_lookup_addr      (s1_lookup_addr),
      .s1_lookup_set       (s1_lookup_set),
      .tsb_held_ways       (tsb_held_ways),
      .tsb_match           (tsb_match),
      .tsb_match_owner     (tsb_match_owner),
      .tsb_match_idx       (tsb_match_idx),
      .tsb_free_idx        (tsb_free_idx),
      .tsb_done_rsp        (tsb_done_rsp),
      .s4_tsb_alloc        (s4_tsb_alloc),
      .s4_tsb_idx          (s4_tsb_idx),
      .s4_tsb_waiter       (s4_tsb_waiter),
      .s4_tsb_set_waiter   (s4_tsb_set_waiter),
      .s4_tsb_kind         (s4_tsb_kind),
      .s4_tsb_type         (s4_tsb_type),
      .s4_tsb_src          (s4_tsb_src),
      .s4_tsb_class        (s4_tsb_class),
      .s4_tsb_txn          (s4_tsb_txn),
      .s4_tsb_addr         (s4_tsb_addr),
      .s4_tsb_set          (s4_tsb_set),
      .s4_tsb_mask         (s4_tsb_mask),
      .s4_tsb_amo          (s4_tsb_amo),
      .s4_tsb_slot         (s4_tsb_slot),
      .s4_tsb_has_slot     (s4_tsb_has_slot),
      .s4_tsb_count        (s4_tsb_count),
      .s4_tsb_wait_mem     (s4_tsb_wait_mem),
      .s4_tsb_has_victim   (s4_tsb_has_victim),
      .s4_tsb_victim_addr  (s4_tsb_victim_addr),
      .s4_tsb_victim_way   (s4_tsb_victim_way),
      .s4_tsb_way          (s4_tsb_way),
      .s4_tsb_wb_slot      (s4_tsb_wb_slot),
      .s4_tsb_write_mask   (s4_tsb_write_mask),
      .s4_tsb_rvk_class_cpu(s4_tsb_rvk_class_cpu),
      .s4_tsb_done_rsp     (s4_tsb_done_rsp),
      .s4_tsb_copy_victim  (s4_tsb_copy_victim),
      .s4_tsb_retire       (s4_tsb_retire),
      .s4_tsb_retire_idx   (s4_tsb_retire_idx),
      .s4_tsb_way_free     (s4_tsb_way_free),
      .tsb_pay_rd_en       (tsb_pay_rd_en),
      .tsb_pay_rd_idx      (tsb_pay_rd_idx),
      .tsb_pay_rd_data     (tsb_pay_rd_data),
      .tsb_pay_rd_poison   (tsb_pay_rd_poison),
      .ent_kind            (ent_kind),
      .ent_set             (ent_set),
      .ent_way             (entry_op_way),
      .ent_has_victim      (ent_has_victim),
      .ent_victim_addr     (ent_victim_addr),
      .ent_victim_way      (ent_victim_way),
      .ent_wb_slot         (ent_wb_slot),
      .ent_write_mask      (ent_write_mask),
      .ent_rvk_class_cpu   (ent_rvk_class_cpu),
      .rsp_valid           (rsp_arrive),
      .rsp_flit            (s_rsp_flit),
      .wbd_valid           (wbd_valid),
      .wbd_slot            (wbd_slot),
      .wbd_half            (wbd_half),
      .wbd_mask            (wbd_mask),
      .wbd_data            (wbd_data),
      .wbd_poison          (wbd_poison),
      .wb_ready            (tsb_wb_ready),
      .wb_ready_slot       (tsb_wb_ready_slot),
      .fill_valid          (fill_valid),
      .fill_tsb            (fill_tsb),
      .fill_half           (fill_half),
      .fill_data           (fill_data),
      .fill_poison         (fill_poison),
      .fill_ready          (fill_ready),
      .op_valid            (entry_op_valid),
      .op_kind             (entry_op_kind),
      .op_type             (entry_op_type),
      .op_src              (entry_op_src),
      .op_class            (entry_op_class),
      .op_txn              (entry_op_txn),
      .op_addr             (entry_op_addr),
      .op_mask             (entry_op_mask),
      .op_amo              (entry_op_amo),
      .op_tsb              (entry_op_tsb),
      .op_slot             (entry_op_slot),
      .op_has_slot         (entry_op_has_slot),
      .op_ready            (entry_op_ready),
      .retire_valid        (tsb_retire_valid),
      .retire_class        (tsb_retire_class),
      .busy_count          (tsb_busy_count),
      .sink_err_pulse      (tsb_sink_err_pulse),

      // Atomic operands
      .s4_tsb_taken(s4_tsb_taken),
      .s4_tsb_operand_valid(s4_tsb_operand_valid),
      .s4_tsb_operand(s4_tsb_operand),
      .s4_tsb_operand_poison(s4_tsb_operand_poison),
      .tsb_operand_rd_en(tsb_operand_rd_en),
      .tsb_operand_rd_idx(tsb_operand_rd_idx),
      .tsb_operand_rd_data(tsb_operand_rd_data),
      .tsb_operand_rd_poison(tsb_operand_rd_poison)
  );

  // Forward engine
  bbl_fwd_engine #(
      .FWD_JOBS(FWD_JOBS),
      .ACC_EN  (ACC_EN),
      .PRED_EN (PRED_EN)
  ) fwd_engine (
      .clk            (clk),
      .rst            (rst_fwd_engine_reg),
      .slice_id       (slice_id),
      .fwd_job_valid  (fwd_job_valid),
      .fwd_job_kind   (fwd_job_kind),
      .fwd_job_type   (fwd_job_type),
      .fwd_job_addr   (fwd_job_addr),
      .fwd_job_mask   (fwd_job_mask),
      .fwd_job_sharers(fwd_job_sharers),
      .fwd_job_owners (fwd_job_owners),
      .fwd_job_dst    (fwd_job_dst),
      .fwd_job_req    (fwd_job_req),
      .fwd_job_txn    (fwd_job_txn),
      .fwd_job_htxn   (fwd_job_htxn),
      .fwd_job_data   (fwd_job_data),
      .fwd_job_poison (fwd_job_poison),
      .fwd_slot_free  (fwd_slot_free),
      .m_fwd_valid    (fwd_send),
      .m_fwd_flit     (fwd_flit),
      .m_fwd_tx_ready (fwd_tx_ready),
      .m_fwd_credit   (m_fwd_credit),
      .m_fwd_rx_ready (m_fwd_rx_ready)
  );

  // Data path and response links
  bbl_datapath #(
      .SETS          (SETS),
      .WAYS          (WAYS),
      .RSP_FIFO_DEPTH(RSP_FIFO_DEPTH),
      .AMO_EN        (AMO_EN)
  ) datapath (
      .clk              (clk),
      .rst              (rst_datapath_reg),
      .port_rst         (rst),
      .inject_armed     (inject_enable && (inject_array == `BBL_ARRAY_DATA)),
      .inject_double    (inject_double),
      .inject_bit       (inject_bit),
      .inject_word      (inject_word),
      .inject_applied   (data_inject_applied),
      .slice_id         (slice_id),
      .s4_data_en       (s4_data_en),
      .s4_data_we       (s4_data_we),
      .s4_data_addr     (s4_data_addr),
      .s4_data_wmask    (s4_data_wmask),
      .s4_data_line_addr(s4_data_line_addr),
      .s4_line_data     (s4_line_data),
      .s4_line_poison   (s4_line_poison),
      .s4_rsp_valid     (s4_rsp_valid),
      .s4_rsp_type      (s4_rsp_type),
      .s4_rsp_dst       (s4_rsp_dst),
      .s4_rsp_txn       (s4_rsp_txn),
      .s4_rsp_addr      (s4_rsp_addr),
      .s4_rsp_mask      (s4_rsp_mask),
      .s4_rsp_code      (s4_rsp_code),
      .s4_rsp_src_array (s4_rsp_src_array),
      .s4_victim_valid  (s4_victim_valid),
      .s4_victim_mask   (s4_victim_mask),
      .s4_victim_wb_slot(s4_victim_wb_slot),
      .victim_valid     (victim_valid),
      .victim_data      (victim_data),
      .victim_poison    (victim_poison),
      .victim_mask      (victim_mask),
      .victim_slot      (victim_slot),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_flit       (m_rsp_flit),
      .m_rsp_tx_ready   (links_rsp_tx_ready),
      .m_rsp_credit     (m_rsp_credit),
      .m_rsp_rx_ready   (m_rsp_rx_ready),
      .rsp_flit_sent    (rsp_flit_sent),
      .ecc_ce_pulse     (data_ce_pulse),
      .ecc_ue_pulse     (data_ue_pulse),
      .ecc_ce_count     (data_ce_count),
      .ecc_ue_count     (data_ue_count),
      .ecc_err_index    (data_err_index),
      .ecc_err_addr     (data_err_addr),
      .ecc_err_word     (data_err_word),
      .ecc_err_syndrome (data_err_syndrome),
      .ecc_err_double   (data_err_double),

      // Atomics
      .s4_rsp_line_words(s4_rsp_line_words),
      .s4_amo_read(s4_amo_read),
      .s4_amo_code(s4_amo_code),
      .s4_amo_wide(s4_amo_wide),
      .s4_amo_odd(s4_amo_odd),
      .s4_amo_pair(s4_amo_pair),
      .s4_amo_operand(s4_amo_operand),
      .s4_amo_operand_poison(s4_amo_operand_poison),
      .s4_amo_write(s4_amo_write),

      // Scrub
      .s4_scrub_read  (s4_scrub_read),
      .s4_scrub_write (s4_scrub_write),
      .scrub_req_valid(scrub_req_valid),
      .scrub_req_addr (scrub_req_addr),
      .scrub_req_word (scrub_req_word)
  );

  // Pass wb_ready to the memory unit a cycle late. The data path registers
  // the victim at S6, so the TSB can name the slot in the cycle of its victim
  // write, and a slot must not complete before that write has landed.
  always @(posedge clk) begin
    if (rst_reg) wb_ready_reg <= 1'b0;
    else wb_ready_reg <= tsb_wb_ready;
  end

  always @(posedge clk) begin
    wb_ready_slot_reg <= tsb_wb_ready_slot;
  end

  assign wb_ready      = wb_ready_reg;
  assign wb_ready_slot = wb_ready_slot_reg;

  // Victim and memory unit
  bbl_mem_unit #(
      .WB_SLOTS (WB_SLOTS),
      .WB_SLOT_W(WB_SLOT_W)
  ) mem_unit (
      .clk          (clk),
      .rst          (rst_mem_unit_reg),
      .port_rst     (rst),
      .mem_rd_valid (mem_rd_valid),
      .mem_rd_addr  (mem_rd_addr),
      .mem_rd_tsb   (mem_rd_tsb),
      .wb_alloc_idx (wb_alloc_idx),
      .s4_wb_alloc  (s4_wb_alloc),
      .s4_wb_addr   (s4_wb_addr),
      .s4_wb_dirty  (s4_wb_dirty),
      .victim_valid (victim_valid),
      .victim_slot  (victim_slot),
      .victim_mask  (victim_mask),
      .victim_data  (victim_data),
      .victim_poison(victim_poison),
      .wbd_valid    (wbd_valid),
      .wbd_slot     (wbd_slot),
      .wbd_half     (wbd_half),
      .wbd_mask     (wbd_mask),
      .wbd_data     (wbd_data),
      .wbd_poison   (wbd_poison),
      .wb_ready     (wb_ready),
      .wb_ready_slot(wb_ready_slot),
      .wb_slot_free (wb_slot_free),
      .wb_slot_live (wb_slot_live),
      .fill_valid   (fill_valid),
      .fill_tsb     (fill_tsb),
      .fill_half    (fill_half),
      .fill_data    (fill_data),
      .fill_poison  (fill_poison),
      .fill_ready   (fill_ready),
      .axi_err_valid(mem_axi_err_valid),
      .axi_err_addr (mem_axi_err_addr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Maintenance walk
  bbl_maint_walk #(
      .SETS    (SETS),
      .WAYS    (WAYS),
      .WB_SLOTS(WB_SLOTS)
  ) maint_walk (
      .clk         (clk),
      .rst         (rst_maint_walk_reg),
      .slice_id    (slice_id),
      .maint_start (maint_start),
      .maint_op    (maint_op),
      .maint_base  (maint_base),
      .maint_last  (maint_last),
      .maint_busy  (maint_busy),
      .maint_done  (maint_done),
      .op_valid    (walk_op_valid),
      .op_ready    (walk_op_ready),
      .op_addr     (walk_op_addr),
      .op_code     (walk_op_code),
      .op_way      (walk_op_way),
      .tag_first   (maint_tag_first),
      .tag_last    (maint_tag_last),
      .report_valid(maint_report_valid),
      .report_sleep(maint_report_sleep),
      .entry_alloc (maint_entry_alloc),
      .entry_retire(maint_entry_retire),
      .wb_alloc    (maint_wb_alloc),
      .wb_alloc_idx(wb_alloc_idx),
      .wb_slot_live(wb_slot_live)
  );

  // Offer a walk pass on the TSB port when no entry is offered. The pass is
  // an internal operation with its own class code and no slot.
  assign tsb_op_valid = entry_op_valid || walk_op_valid;
  assign tsb_op_kind = entry_op_valid ? entry_op_kind : `BBL_OP_MAINT;
  assign tsb_op_type = entry_op_valid ? entry_op_type : `BBL_MSG_MAINT;
  assign tsb_op_src = entry_op_valid ? entry_op_src : {`BBL_AGENT_W{1'b0}};
  assign tsb_op_class = entry_op_valid ? entry_op_class : INTERNAL_CLASS;
  assign tsb_op_txn = entry_op_valid ? entry_op_txn : {`BBL_TXN_W{1'b0}};
  assign tsb_op_addr = entry_op_valid ? entry_op_addr : walk_op_addr;
  assign tsb_op_mask = entry_op_valid ? entry_op_mask : {`BBL_MASK_W{1'b0}};
  assign tsb_op_amo = entry_op_valid ? entry_op_amo :
      {{(`BBL_AMO_W - `BBL_MAINT_OP_W) {1'b0}}, walk_op_code};
  assign tsb_op_tsb = entry_op_valid ? entry_op_tsb : {`BBL_TSB_IDX_W{1'b0}};
  assign tsb_op_slot = entry_op_valid ? entry_op_slot : {SLOT_W{1'b0}};
  assign tsb_op_has_slot = entry_op_valid && entry_op_has_slot;
  assign tsb_op_way = entry_op_valid ? entry_op_way : walk_op_way;
  assign entry_op_ready = tsb_op_ready && entry_op_valid;
  assign walk_op_ready = tsb_op_ready && !entry_op_valid;

endmodule
