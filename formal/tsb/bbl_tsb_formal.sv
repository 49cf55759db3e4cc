// TSB formal harness

`include "bbl_defs.vh"

module bbl_tsb_formal #(
    // Four entries for the proof, 32 for the bounded check
    parameter int ENTRIES = 4,
    parameter int IDX_W   = 2,
    // Check the proof helpers as well
    parameter bit HELPERS = 1'b1
) (
    input logic             clk,
    input logic             any_req,
    input logic [      1:0] any_req_addr,
    input logic             any_take,
    input logic             any_own,
    input logic [      1:0] any_count,
    input logic             any_rsp,
    input logic [IDX_W-1:0] any_rsp_idx,
    input logic             any_rsp_rvk,
    input logic             any_rsp_low,
    input logic             any_rsp_high,
    input logic             any_rsp_victim,
    input logic             any_fill,
    input logic [IDX_W-1:0] any_fill_idx,
    input logic             any_fill_half,
    input logic             any_amo,
    input logic             any_amo_retire,
    input logic [IDX_W-1:0] any_amo_idx,
    input logic             any_walk,
    input logic             any_walk_clean,
    input logic             any_walk_inval
);

  // Four lines in two sets of one way
  localparam int LINE_W = 2;
  localparam int SET_W = 1;
  localparam int COUNT_W = 4;
  localparam int DONE_BOUND = 6;

  localparam logic [2:0] OP_WAKE = 3'd1;
  localparam logic [2:0] OP_DONE = 3'd2;

  // Shadow entry kinds
  localparam logic [1:0] SH_OWNER = 2'd0;
  localparam logic [1:0] SH_LINE = 2'd1;
  localparam logic [1:0] SH_SET = 2'd2;

  // Decisions of the modelled pipe
  localparam logic [2:0] ACT_NONE = 3'd0;
  localparam logic [2:0] ACT_OWNER = 3'd1;
  localparam logic [2:0] ACT_LINE = 3'd2;
  localparam logic [2:0] ACT_SET = 3'd3;
  localparam logic [2:0] ACT_RETIRE = 3'd4;
  localparam logic [2:0] ACT_TAKEN = 3'd5;
  localparam logic [2:0] ACT_KEEP = 3'd6;
  localparam logic [2:0] ACT_WALK = 3'd7;

  // Reset in the first cycle only
  logic init_reg = 1'b1;
  logic rst;

  always_ff @(posedge clk) init_reg <= 1'b0;

  assign rst = init_reg;

  // DUT ports
  logic [          LINE_W-1:0] s1_lookup_addr;
  logic [           SET_W-1:0] s1_lookup_set;
  logic [                 1:0] tsb_held_ways;
  logic                        tsb_match;
  logic                        tsb_match_owner;
  logic [           IDX_W-1:0] tsb_match_idx;
  logic [           IDX_W-1:0] tsb_free_idx;
  logic                        s4_tsb_alloc;
  logic [           IDX_W-1:0] s4_tsb_idx;
  logic                        s4_tsb_waiter;
  logic                        s4_tsb_set_waiter;
  logic [         COUNT_W-1:0] s4_tsb_count;
  logic                        s4_tsb_wait_mem;
  logic                        s4_tsb_has_victim;
  logic [          LINE_W-1:0] s4_tsb_victim_addr;
  logic                        s4_tsb_retire;
  logic                        s4_tsb_way_free;
  logic                        s4_tsb_taken;
  logic [           IDX_W-1:0] s4_tsb_retire_idx;
  logic [          LINE_W-1:0] s4_tsb_addr;
  logic                        rsp_valid;
  logic [`BBL_HALF_FLIT_W-1:0] rsp_flit;
  logic                        fill_valid;
  logic                        fill_ready;
  logic                        op_valid;
  logic [                 2:0] op_kind;
  logic [          LINE_W-1:0] op_addr;
  logic [           IDX_W-1:0] op_tsb;
  logic                        sink_err_pulse;
  logic                        take;

  bbl_tsb #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W),
      .LINE_W (LINE_W),
      .SET_W  (SET_W),
      .SET_LSB(0),
      .COUNT_W(COUNT_W),
      .WAYS   (2),
      .WAY_W  (1)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .s1_lookup_addr       (s1_lookup_addr),
      .s1_lookup_set        (s1_lookup_set),
      .tsb_held_ways        (tsb_held_ways),
      .tsb_match            (tsb_match),
      .tsb_match_owner      (tsb_match_owner),
      .tsb_match_idx        (tsb_match_idx),
      .tsb_free_idx         (tsb_free_idx),
      .s4_tsb_alloc         (s4_tsb_alloc),
      .s4_tsb_idx           (s4_tsb_idx),
      .s4_tsb_waiter        (s4_tsb_waiter),
      .s4_tsb_set_waiter    (s4_tsb_set_waiter),
      .s4_tsb_kind          (3'd0),
      .s4_tsb_type          (5'd0),
      .s4_tsb_src           (4'd0),
      .s4_tsb_class         (2'd0),
      .s4_tsb_txn           (5'd0),
      .s4_tsb_addr          (s4_tsb_addr),
      .s4_tsb_set           (s4_tsb_addr[0]),
      .s4_tsb_mask          (16'd0),
      .s4_tsb_amo           (4'd0),
      .s4_tsb_slot          (3'd0),
      .s4_tsb_has_slot      (1'b0),
      .s4_tsb_count         (s4_tsb_count),
      .s4_tsb_wait_mem      (s4_tsb_wait_mem),
      .s4_tsb_has_victim    (s4_tsb_has_victim),
      .s4_tsb_victim_addr   (s4_tsb_victim_addr),
      .s4_tsb_victim_way    (1'b0),
      .s4_tsb_way           (1'b0),
      .s4_tsb_wb_slot       (3'd0),
      .s4_tsb_write_mask    (16'd0),
      .s4_tsb_rvk_class_cpu (1'b0),
      .s4_tsb_done_rsp      (1'b0),
      .s4_tsb_copy_victim   (1'b0),
      .s4_tsb_taken         (s4_tsb_taken),
      .s4_tsb_operand_valid (1'b0),
      .s4_tsb_operand       (64'd0),
      .s4_tsb_operand_poison(2'd0),
      .s4_tsb_retire        (s4_tsb_retire),
      .s4_tsb_retire_idx    (s4_tsb_retire_idx),
      .s4_tsb_way_free      (s4_tsb_way_free),
      .tsb_done_rsp         (),
      .tsb_pay_rd_en        (1'b0),
      .tsb_pay_rd_idx       ('0),
      .tsb_pay_rd_data      (),
      .tsb_pay_rd_poison    (),
      .tsb_operand_rd_en    (1'b0),
      .tsb_operand_rd_idx   ('0),
      .tsb_operand_rd_data  (),
      .tsb_operand_rd_poison(),
      .ent_kind             (),
      .ent_set              (),
      .ent_way              (),
      .ent_has_victim       (),
      .ent_victim_addr      (),
      .ent_victim_way       (),
      .ent_wb_slot          (),
      .ent_write_mask       (),
      .ent_rvk_class_cpu    (),
      .rsp_valid            (rsp_valid),
      .rsp_flit             (rsp_flit),
      .wbd_valid            (),
      .wbd_slot             (),
      .wbd_half             (),
      .wbd_mask             (),
      .wbd_data             (),
      .wbd_poison           (),
      .wb_ready             (),
      .wb_ready_slot        (),
      .fill_valid           (fill_valid),
      .fill_tsb             (any_fill_idx),
      .fill_half            (any_fill_half),
      .fill_data            (256'd0),
      .fill_poison          (8'd0),
      .fill_ready           (fill_ready),
      .op_valid             (op_valid),
      .op_kind              (op_kind),
      .op_type              (),
      .op_src               (),
      .op_class             (),
      .op_txn               (),
      .op_addr              (op_addr),
      .op_mask              (),
      .op_amo               (),
      .op_tsb               (op_tsb),
      .op_slot              (),
      .op_has_slot          (),
      .op_ready             (take),
      .retire_valid         (),
      .retire_class         (),
      .busy_count           (),
      .sink_err_pulse       (sink_err_pulse)
  );

  // Shadow of what the pipe has written, kept by the harness alone
  logic [ENTRIES-1:0]              sh_valid;
  logic [ENTRIES-1:0][        1:0] sh_kind;
  logic [ENTRIES-1:0]              sh_taken;
  logic [ENTRIES-1:0]              sh_amo;
  logic [ENTRIES-1:0]              sh_walk;
  logic [ENTRIES-1:0][ LINE_W-1:0] sh_line;
  logic [ENTRIES-1:0]              sh_has_victim;
  logic [ENTRIES-1:0][ LINE_W-1:0] sh_victim;
  logic [ENTRIES-1:0][COUNT_W-1:0] sh_count;
  logic [ENTRIES-1:0]              sh_open;
  logic [ENTRIES-1:0]              sh_open_victim;
  logic [ENTRIES-1:0][        1:0] sh_fill_need;
  logic [ENTRIES-1:0][        2:0] sh_idle_done;
  logic [ENTRIES-1:0][ENTRIES-1:0] sh_older;

  // Shadow of the entry retired last cycle
  logic                            sh_wake_valid;
  logic [ LINE_W-1:0]              sh_wake_line;
  logic                            sh_wake_has_victim;
  logic [ LINE_W-1:0]              sh_wake_victim;
  logic                            sh_wake_walk;

  // Cache tags, one way per set
  logic [        1:0]              tag_valid;
  logic [        1:0]              tag_high;

  // The one operation between lookup and write
  logic                            pend_valid;
  logic [        2:0]              pend_act;
  logic                            pend_fresh;
  logic [  IDX_W-1:0]              pend_tsb;
  logic [ LINE_W-1:0]              pend_addr;
  logic [COUNT_W-1:0]              pend_count;
  logic                            pend_wait_mem;
  logic                            pend_has_victim;
  logic [ LINE_W-1:0]              pend_victim;
  logic                            pend_free;

  // Issue a taken TSB operation, else a new request or walk pass, else the
  // write pass of an atomic, while nothing is pending
  logic                            issue_req;
  logic                            issue_walk;
  logic                            walk_clear;
  logic [ LINE_W-1:0]              way_line;
  logic                            amo_retire;
  logic                            any_free;
  logic [        2:0]              act;
  logic [ LINE_W-1:0]              look_addr;
  logic                            hit;
  logic                            set_held;
  logic                            shadow_match;
  logic                            shadow_owner;
  logic [  IDX_W-1:0]              shadow_owner_idx;

  assign any_free = !(&sh_valid);
  assign take = !rst && !pend_valid && op_valid && any_take;
  assign issue_req = !rst && !pend_valid && !take && any_req && any_free;
  assign amo_retire = !rst && !pend_valid && !take && !issue_req && any_amo_retire &&
      sh_valid[any_amo_idx] && sh_amo[any_amo_idx];
  assign issue_walk = issue_req && any_walk;
  assign way_line = {tag_high[any_req_addr[0]], any_req_addr[0]};
  assign look_addr = take ? op_addr : any_walk ? way_line : any_req_addr;
  assign s1_lookup_addr = look_addr;
  assign s1_lookup_set = look_addr[0];
  assign hit = tag_valid[look_addr[0]] && (tag_high[look_addr[0]] == look_addr[1]);
  assign set_held = tsb_held_ways[0];

  // Decide as the directory pipeline does, from the shadow lookup, because the
  // TSB answers a cycle later. An atomic that hits with nothing to wait for
  // takes its entry at once, an atomic's DONE keeps its entry, and both are
  // retired later by the write pass.
  //
  // A walk pass takes the line in its set's way unless an owner holds the
  // way, and it does not wait for other entries of that line. The pipe parks
  // a pass on a held way as a line waiter behind the holder, which is the same
  // TSB write as a request to the held line, so the harness drops that pass.
  // Any replayed waiter may take its line as a pass, which covers the replay
  // of a parked pass.
  always_comb begin
    act = ACT_NONE;
    if (take && op_kind == OP_DONE) act = (any_amo && !sh_walk[op_tsb]) ? ACT_KEEP : ACT_RETIRE;
    else if (amo_retire) act = ACT_RETIRE;
    else if (issue_walk) act = (hit && !set_held && !any_walk_clean) ? ACT_WALK : ACT_NONE;
    else if (issue_req && shadow_match) act = ACT_LINE;
    else if (take && shadow_owner) act = ACT_LINE;
    else if (take && any_walk && hit && !set_held) act = ACT_WALK;
    else if (hit) act = any_own ? ACT_OWNER : any_amo ? ACT_TAKEN : (take ? ACT_RETIRE : ACT_NONE);
    else if (set_held) act = ACT_SET;
    else act = ACT_OWNER;
  end

  // Clear the way for a clean line under INVALIDATE and for the DONE of an
  // INVALIDATE entry
  assign walk_clear = hit && any_walk_inval &&
      ((issue_walk && !set_held && any_walk_clean) ||
       (take && op_kind == OP_DONE && sh_walk[op_tsb]));

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_valid <= 1'b0;
      pend_free  <= 1'b0;
      tag_valid  <= 2'b00;
    end else begin
      pend_valid <= take || issue_req || amo_retire;
      pend_free  <= walk_clear;
      if (walk_clear) tag_valid[look_addr[0]] <= 1'b0;
      if (take || issue_req || amo_retire) begin
        pend_act <= act;
        pend_fresh <= issue_req;
        pend_tsb <= amo_retire ? any_amo_idx : op_tsb;
        pend_addr <= look_addr;
        pend_wait_mem <= !hit;
        pend_has_victim <= !hit && tag_valid[look_addr[0]];
        pend_victim <= {tag_high[look_addr[0]], look_addr[0]};
        pend_count <= (hit || tag_valid[look_addr[0]]) ? COUNT_W'(any_count) : '0;
        if (!hit && act == ACT_OWNER) begin
          tag_valid[look_addr[0]] <= 1'b1;
          tag_high[look_addr[0]]  <= look_addr[1];
        end
      end
    end
  end

  // Write the TSB one cycle after the lookup
  logic [IDX_W-1:0] write_idx;

  assign write_idx = pend_fresh ? tsb_free_idx : pend_tsb;
  assign s4_tsb_alloc = pend_valid && (pend_act == ACT_OWNER || pend_act == ACT_LINE ||
                                       pend_act == ACT_SET || pend_act == ACT_TAKEN ||
                                       pend_act == ACT_WALK);
  assign s4_tsb_retire = pend_valid && pend_act == ACT_RETIRE;
  assign s4_tsb_way_free = pend_valid && pend_free;
  assign s4_tsb_idx = write_idx;
  assign s4_tsb_retire_idx = pend_tsb;
  assign s4_tsb_waiter = (pend_act != ACT_OWNER) && (pend_act != ACT_TAKEN) &&
      (pend_act != ACT_WALK);
  assign s4_tsb_taken = pend_act == ACT_TAKEN;
  assign s4_tsb_set_waiter = pend_act == ACT_SET;
  assign s4_tsb_addr = pend_addr;
  assign s4_tsb_count = (pend_act == ACT_OWNER || pend_act == ACT_WALK) ? pend_count : '0;
  assign s4_tsb_wait_mem = (pend_act == ACT_OWNER) && pend_wait_mem;

  // A walked line is its own victim
  assign s4_tsb_has_victim = ((pend_act == ACT_OWNER) && pend_has_victim) || (pend_act == ACT_WALK);
  assign s4_tsb_victim_addr = pend_victim;

  // Build a legal response flit
  logic [IDX_W-1:0] rsp_idx;
  logic rsp_legal;
  logic rsp_closes;
  logic rsp_opens;
  logic rsp_to_victim;
  logic rsp_half;
  logic [15:0] rsp_mask;
  logic [4:0] rsp_type;

  assign rsp_idx = any_rsp_idx;
  assign rsp_closes = sh_open[rsp_idx];
  assign rsp_to_victim = rsp_closes ? sh_open_victim[rsp_idx] : any_rsp_victim;
  assign rsp_opens = !rsp_closes && any_rsp_rvk && any_rsp_low && any_rsp_high;
  assign rsp_type = (rsp_closes || any_rsp_rvk) ? `BBL_RSP_RVK_O : `BBL_RSP_INV_ACK;
  assign rsp_mask = rsp_closes ? 16'h0101 : {7'd0, any_rsp_high, 7'd0, any_rsp_low};
  assign rsp_half = rsp_closes || (any_rsp_rvk && !any_rsp_low);
  assign rsp_legal = sh_valid[rsp_idx] && sh_kind[rsp_idx] == SH_OWNER &&
      (!rsp_to_victim || sh_has_victim[rsp_idx]) &&
      (rsp_closes || (sh_count[rsp_idx] != '0 && (!any_rsp_rvk || any_rsp_low || any_rsp_high)));

  assign rsp_valid = !rst && any_rsp && rsp_legal;

  always_comb begin
    rsp_flit = '0;
    rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = rsp_type;
    rsp_flit[`BBL_HDR_ADDR_LSB+:LINE_W] = rsp_to_victim ? sh_victim[rsp_idx] : sh_line[rsp_idx];
    rsp_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = rsp_mask;
    rsp_flit[`BBL_HDR_HTXN_LSB+:IDX_W] = rsp_idx;
    rsp_flit[`BBL_HDR_HALF_BIT] = rsp_half;
  end

  // Fill beats only for halves still missing
  logic fill_taken;

  assign fill_valid = !rst && any_fill && sh_valid[any_fill_idx] &&
      sh_kind[any_fill_idx] == SH_OWNER && sh_fill_need[any_fill_idx][any_fill_half];
  assign fill_taken = fill_valid && fill_ready;

  // Track every entry
  always_ff @(posedge clk) begin
    if (rst) begin
      sh_valid <= '0;
      sh_taken <= '0;
      sh_amo <= '0;
      sh_walk <= '0;
      sh_wake_valid <= 1'b0;
      sh_open <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        sh_idle_done[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        // Count cycles an entry waits with everything in
        if (sh_valid[entry] && sh_kind[entry] == SH_OWNER && sh_count[entry] == '0 &&
            !sh_open[entry] && sh_fill_need[entry] == 2'b00 && !sh_taken[entry]) begin
          if (sh_idle_done[entry] != 3'd7) sh_idle_done[entry] <= sh_idle_done[entry] + 1'b1;
        end else begin
          sh_idle_done[entry] <= '0;
        end
      end

      // Responses
      if (rsp_valid) begin
        if (rsp_opens) begin
          sh_open[rsp_idx] <= 1'b1;
          sh_open_victim[rsp_idx] <= any_rsp_victim;
        end else begin
          sh_open[rsp_idx]  <= 1'b0;
          sh_count[rsp_idx] <= sh_count[rsp_idx] - 1'b1;
        end
      end

      // Fills
      if (fill_taken) sh_fill_need[any_fill_idx][any_fill_half] <= 1'b0;

      // Offers taken
      if (take) sh_taken[op_tsb] <= 1'b1;

      // Writes
      sh_wake_valid <= s4_tsb_retire;
      if (pend_valid && pend_act == ACT_KEEP) sh_amo[pend_tsb] <= 1'b1;
      if (s4_tsb_retire) begin
        sh_valid[pend_tsb] <= 1'b0;
        sh_amo[pend_tsb] <= 1'b0;
        sh_walk[pend_tsb] <= 1'b0;
        sh_wake_walk <= sh_walk[pend_tsb];
        sh_wake_line <= sh_line[pend_tsb];
        sh_wake_has_victim <= sh_kind[pend_tsb] == SH_OWNER && sh_has_victim[pend_tsb];
        sh_wake_victim <= sh_victim[pend_tsb];
      end
      if (s4_tsb_alloc) begin
        sh_valid[write_idx] <= 1'b1;
        sh_kind[write_idx] <= (pend_act == ACT_OWNER || pend_act == ACT_TAKEN ||
                               pend_act == ACT_WALK) ? SH_OWNER :
            (pend_act == ACT_SET) ? SH_SET : SH_LINE;
        sh_taken[write_idx] <= (pend_act == ACT_TAKEN);
        sh_amo[write_idx] <= (pend_act == ACT_TAKEN);
        sh_walk[write_idx] <= (pend_act == ACT_WALK);
        sh_line[write_idx] <= pend_addr;
        sh_has_victim[write_idx] <= s4_tsb_has_victim;
        sh_victim[write_idx] <= pend_victim;
        sh_count[write_idx] <= s4_tsb_count;
        sh_open[write_idx] <= 1'b0;
        sh_fill_need[write_idx] <= s4_tsb_wait_mem ? 2'b11 : 2'b00;
        sh_idle_done[write_idx] <= '0;
        if (pend_fresh) begin
          for (int other = 0; other < ENTRIES; other++) begin
            sh_older[other][write_idx] <= sh_valid[other] && other != int'(write_idx);
            sh_older[write_idx][other] <= 1'b0;
          end
        end
      end
    end
  end

  // Owners of one line or victim, as the harness wrote them
  function automatic logic holds(input int entry, input logic [LINE_W-1:0] addr);
    return sh_line[entry] == addr || (sh_has_victim[entry] && sh_victim[entry] == addr);
  endfunction

  logic two_owners;
  logic shadow_set_held;

  always_comb begin
    two_owners = 1'b0;
    shadow_match = 1'b0;
    shadow_owner = 1'b0;
    shadow_owner_idx = '0;
    shadow_set_held = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      if (sh_valid[first] && sh_kind[first] == SH_OWNER) begin
        if (sh_has_victim[first] && sh_victim[first] == sh_line[first] && !sh_walk[first])
          two_owners = 1'b1;
        for (int second = first + 1; second < ENTRIES; second++) begin
          if (sh_valid[second] && sh_kind[second] == SH_OWNER && (holds(
                  second, sh_line[first]
              ) || (sh_has_victim[first] && holds(
                  second, sh_victim[first]
              ))))
            two_owners = 1'b1;
        end
        if (holds(first, look_addr)) begin
          shadow_owner = 1'b1;
          shadow_owner_idx = IDX_W'(first);
        end
        if (sh_line[first][0] == look_addr[0]) shadow_set_held = 1'b1;
      end
      if (sh_valid[first] && sh_line[first] == look_addr) shadow_match = 1'b1;
    end
    shadow_match = shadow_match || shadow_owner;
  end

  // Shadow lookup of last cycle, which the TSB answers now. The lookup in
  // the reset cycle sees arbitrary entries, so it is not compared.
  logic             look_rst_reg = 1'b1;
  logic             look_match_reg;
  logic             look_owner_reg;
  logic [IDX_W-1:0] look_owner_idx_reg;

  always_ff @(posedge clk) begin
    look_rst_reg       <= rst;
    look_match_reg     <= shadow_match;
    look_owner_reg     <= shadow_owner;
    look_owner_idx_reg <= shadow_owner_idx;
  end

  // Serialization by address
  always_comb begin
    if (!look_rst_reg) begin
      assert (tsb_match == look_match_reg);
      assert (tsb_match_owner == look_owner_reg);
      assert (!look_owner_reg || tsb_match_idx == look_owner_idx_reg);
    end
    if (!rst) begin
      assert (!two_owners);
      assert (tsb_held_ways[0] == shadow_set_held);
      assert (!(s4_tsb_alloc && pend_fresh) || !sh_valid[tsb_free_idx]);
    end
  end

  // Exact ack counting
  logic done_waiting;

  always_comb begin
    done_waiting = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (sh_idle_done[entry] >= DONE_BOUND && !sh_taken[entry]) done_waiting = 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      assert (!(op_valid && op_kind == OP_DONE) || (sh_valid[op_tsb] &&
          sh_kind[op_tsb] == SH_OWNER && sh_count[op_tsb] == '0 && !sh_open[op_tsb] &&
          sh_fill_need[op_tsb] == 2'b00 && !sh_taken[op_tsb]));
      assert (!(op_valid && op_kind == OP_DONE) || (!dut.sink_dec[op_tsb] &&
          !(dut.sink_wr_en && dut.sink_wr_idx == op_tsb)));
      assert (!sink_err_pulse);
    end
  end

  // A finished entry is offered within the bound
  always_comb begin
    if (!rst) begin
      assert (!done_waiting || (op_valid && op_kind == OP_DONE));
    end
  end

  // Waiters of one line replay oldest first, whatever they wait for
  logic order_fault;

  always_comb begin
    order_fault = 1'b0;
    if (op_valid && op_kind == OP_WAKE) begin
      for (int other = 0; other < ENTRIES; other++) begin
        if (sh_valid[other] && sh_kind[other] != SH_OWNER && !sh_taken[other] &&
            sh_older[other][op_tsb] && sh_line[other] == sh_line[op_tsb])
          order_fault = 1'b1;
      end
    end
  end

  // A wake pick turns ready in the next cycle, so it must still name a waiter
  logic pend_fault;

  always_comb begin
    pend_fault = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (dut.wake_pend_reg[entry] && !(dut.state_reg[entry*3+:3] == 3'd2 ||
                                        dut.state_reg[entry*3+:3] == 3'd3))
        pend_fault = 1'b1;
    end
  end

  // A line has at most one ready or picked entry, so that its waiters replay
  // in order even when a walk takes the line in between
  logic ready_fault;

  always_comb begin
    ready_fault = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      for (int second = first + 1; second < ENTRIES; second++) begin
        if ((dut.state_reg[first*3+:3] == 3'd4 || dut.wake_pend_reg[first]) &&
            (dut.state_reg[second*3+:3] == 3'd4 || dut.wake_pend_reg[second]) &&
            dut.line_reg[first*LINE_W+:LINE_W] == dut.line_reg[second*LINE_W+:LINE_W])
          ready_fault = 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assert (!(op_valid && op_kind == OP_WAKE) || (sh_valid[op_tsb] &&
          sh_kind[op_tsb] != SH_OWNER && !sh_taken[op_tsb]));
      assert (!order_fault);
      assert (!pend_fault);
      assert (!ready_fault);
    end
  end

  // Leave the helpers out of the bounded check, whose size they would
  // multiply
  generate
    if (HELPERS) begin : g_helpers
      // Proof helpers: the entries match the shadow, ages form a total order,
      // a ready entry is the oldest waiter on its line, and a set waiter is the
      // oldest waiter on its line. An entry picked by the wake stage counts as
      // ready.
      function automatic logic [2:0] dut_state(input int entry);
        return dut.wake_pend_reg[entry] ? 3'd4 : dut.state_reg[entry*3+:3];
      endfunction

      function automatic logic dut_older(input int first, input int second);
        int low;
        int high;
        int pair;
        low  = (first < second) ? first : second;
        high = (first < second) ? second : first;
        pair = low * (2 * ENTRIES - low - 1) / 2 + high - low - 1;
        return (first < second) ? dut.u_age.pair_reg[pair] : !dut.u_age.pair_reg[pair];
      endfunction

      // Line field of the offer register file, above the class and request fields
      localparam int ADDR_LSB = `BBL_MSG_W + `BBL_AGENT_W + `BBL_TXN_W + `BBL_MASK_W + `BBL_AMO_W + 3 +
        1 + `BBL_CLASS_W;

      function automatic logic [LINE_W-1:0] ram_line(input int entry);
        return dut.u_fields.flop_gen.mem[entry][ADDR_LSB+:LINE_W];
      endfunction

      // Line and victim tag in the retire register file
      function automatic logic [LINE_W-1:0] retire_line(input int entry);
        return dut.u_retire.flop_gen.mem[entry][3+:LINE_W];
      endfunction

      function automatic logic retire_tag(input int entry);
        return dut.u_retire.flop_gen.mem[entry][2];
      endfunction

      logic helper_fault;

      always_comb begin
        helper_fault = 1'b0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if ((dut_state(entry) == 3'd0) != !sh_valid[entry]) helper_fault = 1'b1;
          if (dut_state(entry) > 3'd4) helper_fault = 1'b1;
          if (sh_valid[entry]) begin
            if ((dut_state(entry) == 3'd1) != (sh_kind[entry] == SH_OWNER)) helper_fault = 1'b1;
            if (sh_kind[entry] == SH_LINE && dut_state(entry) == 3'd3) helper_fault = 1'b1;
            if (sh_kind[entry] == SH_SET && dut_state(entry) == 3'd2) helper_fault = 1'b1;
            if (sh_kind[entry] == 2'd3) helper_fault = 1'b1;
            if (dut.offered_reg[entry] != sh_taken[entry]) helper_fault = 1'b1;
            if (sh_taken[entry] && (dut_state(entry) == 3'd2 || dut_state(entry) == 3'd3))
              helper_fault = 1'b1;
            if (dut.line_reg[entry*LINE_W+:LINE_W] != sh_line[entry]) helper_fault = 1'b1;
            if (ram_line(entry) != sh_line[entry]) helper_fault = 1'b1;
            if (retire_line(entry) != sh_line[entry]) helper_fault = 1'b1;
            if (sh_victim[entry][0] != sh_line[entry][0]) helper_fault = 1'b1;
            if (retire_tag(entry) != sh_victim[entry][1]) helper_fault = 1'b1;
            if (sh_kind[entry] == SH_OWNER) begin
              if (dut.has_victim_reg[entry] != sh_has_victim[entry]) helper_fault = 1'b1;
              if (sh_has_victim[entry] && dut.victim_tag_reg[entry] != sh_victim[entry][1])
                helper_fault = 1'b1;
              if (dut.count_reg[entry*COUNT_W+:COUNT_W] - COUNT_W'(dut.sink_dec[entry]) !=
                sh_count[entry])
                helper_fault = 1'b1;
              if (dut.wait_mem_reg[entry] != (sh_fill_need[entry] != 2'b00)) helper_fault = 1'b1;
              if (sh_fill_need[entry] != 2'b00 && dut.fill_seen_reg[entry*2+:2] != ~sh_fill_need[entry])
                helper_fault = 1'b1;
              if (sh_open[entry] && sh_count[entry] == '0) helper_fault = 1'b1;
              if (sh_count[entry] > COUNT_W'(3)) helper_fault = 1'b1;
            end else begin
              if (sh_open[entry] || sh_fill_need[entry] != 2'b00) helper_fault = 1'b1;
            end
            if (dut.wb_pend_reg[entry] && !(sh_kind[entry] == SH_OWNER && sh_has_victim[entry]))
              helper_fault = 1'b1;
          end
          if (dut.sink_dec[entry] &&
            !(sh_valid[entry] && sh_kind[entry] == SH_OWNER && !sh_taken[entry]))
            helper_fault = 1'b1;
          for (int other = 0; other < ENTRIES; other++) begin
            if (other != entry && sh_valid[entry] && sh_valid[other]) begin
              if (sh_older[entry][other] == sh_older[other][entry]) helper_fault = 1'b1;
              if (dut_older(entry, other) != sh_older[entry][other]) helper_fault = 1'b1;
              for (int third = 0; third < ENTRIES; third++) begin
                if (third != entry && third != other && sh_valid[third] && sh_older[entry][other] &&
                  sh_older[other][third] && !sh_older[entry][third])
                  helper_fault = 1'b1;
              end
              if (sh_line[other] == sh_line[entry] && sh_older[other][entry] &&
                sh_kind[other] != SH_OWNER && !sh_taken[other] &&
                (dut_state(
                      entry
                  ) == 3'd4 || dut_state(
                      entry
                  ) == 3'd3))
                helper_fault = 1'b1;
              if (sh_line[other] == sh_line[entry] && dut_state(
                      entry
                  ) == 3'd3 && dut_state(
                      other
                  ) == 3'd4)
                helper_fault = 1'b1;
            end
          end
        end

        // Wake stage
        if (dut.wake_valid_reg != sh_wake_valid) helper_fault = 1'b1;
        if (sh_wake_valid) begin
          if (dut.wake_line != sh_wake_line) helper_fault = 1'b1;
          if (dut.wake_has_victim_reg != sh_wake_has_victim) helper_fault = 1'b1;
          if (sh_wake_walk && !sh_wake_has_victim) helper_fault = 1'b1;
          if (sh_wake_has_victim && (dut.wake_victim_tag != sh_wake_victim[1] ||
                                   sh_wake_victim[0] != sh_wake_line[0] ||
                                   (sh_wake_victim == sh_wake_line) != sh_wake_walk))
            helper_fault = 1'b1;
        end

        // Flit in the sink's check stage: a live owner still counting, whose
        // fields were read with the flit
        if (dut.u_sink.valid_reg) begin
          if (!(sh_valid[dut.u_sink.idx_reg] && sh_kind[dut.u_sink.idx_reg] == SH_OWNER &&
                !sh_taken[dut.u_sink.idx_reg]))
            helper_fault = 1'b1;
          if (dut.u_sink.fields_rd_data != dut.u_sink.u_fields.flop_gen.mem[dut.u_sink.idx_reg])
            helper_fault = 1'b1;
          if (dut.count_reg[dut.u_sink.idx_reg*COUNT_W+:COUNT_W] == '0) helper_fault = 1'b1;
          if (!dut.u_sink.accept) helper_fault = 1'b1;
        end

        // Offered line, read a cycle ahead
        if (op_valid && op_addr != sh_line[op_tsb]) helper_fault = 1'b1;

        // Operation in flight
        if (pend_valid && !pend_fresh && !(sh_valid[pend_tsb] && sh_taken[pend_tsb]))
          helper_fault = 1'b1;

        // An atomic's entry owns its line, is taken and waits for nothing
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (sh_amo[entry] && !(sh_valid[entry] && sh_kind[entry] == SH_OWNER && sh_taken[entry] &&
                               sh_count[entry] == '0 && !sh_open[entry] &&
                               sh_fill_need[entry] == 2'b00))
            helper_fault = 1'b1;
        end

        // A walk entry owns its line as its own victim and is never an atomic
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (sh_walk[entry] && !(sh_valid[entry] && sh_kind[entry] == SH_OWNER &&
                                sh_has_victim[entry] && sh_victim[entry] == sh_line[entry] &&
                                !sh_amo[entry] && sh_fill_need[entry] == 2'b00))
            helper_fault = 1'b1;
        end
      end

      always_comb begin
        if (!rst) assert (!helper_fault);
      end
    end
  endgenerate

endmodule
