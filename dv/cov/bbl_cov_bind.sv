// Functional coverage monitors

`ifdef BBL_FCOV

// Home decisions in S3, with the replays of S4
bind bbl_dir_pipe bbl_cov_home_req cov_home_req (
    .clk         (clk),
    .valid       (s3_valid_reg && !(s3_fix_reg || s3_dir_fatal_reg)),
    .kind        (s3_op_reg[O_KIND+:KIND_W]),
    .req_type    (s3_op_reg[O_TYPE+:`BBL_MSG_W]),
    .src         (s3_op_reg[O_SRC+:`BBL_AGENT_W]),
    .req_class   (s3_op_reg[O_CLASS+:`BBL_CLASS_W]),
    .mask        (s3_op_reg[O_MASK+:`BBL_MASK_W]),
    .illegal     (s3_op_reg[O_ILLEGAL+:`BBL_AMO_W]),
    .hit         (s3_hit_reg),
    .victim_found(s3_victim_found_reg),
    .victim_valid(s3_victim_valid_reg),
    .dir         (s3_dir_reg),
    .class_map   (class_map)
);

bind bbl_dir_pipe bbl_cov_home_retry cov_home_retry (
    .clk         (clk),
    .valid       (s3_valid_reg && !(s3_fix_reg || s3_dir_fatal_reg)),
    .kind        (s3_op_reg[O_KIND+:KIND_W]),
    .req_type    (s3_op_reg[O_TYPE+:`BBL_MSG_W]),
    .req_class   (s3_op_reg[O_CLASS+:`BBL_CLASS_W]),
    .illegal     (s3_op_reg[O_ILLEGAL+:`BBL_AMO_W]),
    .wait_line   (p_wait_line),
    .wait_set    (p_wait_set),
    .replay_valid(replay_valid),
    .replay_class(replay_class)
);

bind bbl_dir_pipe bbl_cov_home_walk cov_home_walk (
    .clk      (clk),
    .valid    (s3_valid_reg && !(s3_fix_reg || s3_dir_fatal_reg)),
    .walk     (s3_maint),
    .kind     (s3_op_reg[O_KIND+:KIND_W]),
    .operation(s3_op_reg[O_AMO+:`BBL_MAINT_OP_W]),
    .found    (s3_pick_found),
    .held     (s3_pick_held),
    .dir      (s3_dir_reg)
);

// Forward jobs at the pipeline's port
bind bbl_dir_pipe bbl_cov_home_fwd cov_home_fwd (
    .clk     (clk),
    .valid   (fwd_job_valid),
    .fwd_kind(fwd_job_kind),
    .fwd_type(fwd_job_type),
    .mask    (fwd_job_mask),
    .sharers (fwd_job_sharers),
    .owners  (fwd_job_owners)
);

// TSB occupancy against the class quotas of ingress
bind bbl_slice bbl_cov_tsb cov_tsb (
    .clk       (clk),
    .alloc     (tsb.s4_tsb_alloc),
    .busy_count(tsb.busy_count),
    .held      (ingress.held_reg),
    .quota     (ingress.quota_cap)
);

bind bbl_tsb bbl_cov_tsb_wake cov_tsb_wake (
    .clk        (clk),
    .line_wake  (|wake_line_member),
    .victim_wake((|wake_victim_member) && !victim_has_ready),
    .set_wake   (|wake_set_member)
);

// Array errors at the slice's ports
bind bbl_slice bbl_cov_errors cov_errors (
    .clk     (clk),
    .rst     (rst),
    .tag_ce  (tag_ce_pulse),
    .tag_ue  (tag_ue_pulse),
    .dir_ce  (dir_ce_pulse),
    .dir_ue  (dir_ue_pulse),
    .data_ce (data_ce_pulse),
    .data_ue (data_ue_pulse),
    .s3_dir  (dir_pipe.s3_dir_reg),
    .s4_valid(dir_pipe.s4_data_en),
    .s4_hit  (dir_pipe.s4_hit_reg),
    .s4_dir  (dir_pipe.s4_dir_old_reg)
);

bind bbl_amo_alu bbl_cov_amo cov_amo (
    .clk           (clk),
    .valid         (in_valid),
    .code          (in_code),
    .wide          (in_wide),
    .odd           (in_odd),
    .old_poison    (in_old_poison),
    .operand_poison(in_operand_poison)
);

// Translation unit
bind bbl_mesi_tu_mshr bbl_cov_mesi_l2 #(
    .ENTRIES(ENTRIES)
) cov_mesi_l2 (
    .clk    (clk),
    .valid  (s_l2req_valid && s_l2req_ready),
    .l2_type(s_l2req_type),
    .addr   (s_l2req_addr),
    .states (state_flat),
    .addrs  (addr_flat)
);

bind bbl_mesi_tu_fwd bbl_cov_mesi_fwd cov_mesi_fwd (
    .clk       (clk),
    .valid     (dec_fire && !from_replay),
    .fwd_type  (cand_type),
    .hit       (lookup_hit),
    .gets      (lookup_gets),
    .getm      (lookup_getm),
    .write_back(lookup_wb),
    .owned     (lookup_owned)
);

// Accelerator cache
bind bbl_acc_lookup bbl_cov_acc_op cov_acc_op (
    .clk        (clk),
    .valid      (p1_valid),
    .kind       (p1_kind),
    .op         (p1_op),
    .word       (p1_word),
    .hit        (hit),
    .owned      (owned),
    .valid_now  (valid_now),
    .pending    (mshr_hit),
    .buffered   (wcb_hit),
    .buffer_mask(wcb_mask)
);

bind bbl_acc_wcb bbl_cov_acc_wcb #(
    .ENTRIES(ENTRIES)
) cov_acc_wcb (
    .clk  (clk),
    .store(store_en),
    .alloc(store_alloc),
    .busy (busy_vector)
);

bind bbl_acc_mshr bbl_cov_acc_escalation #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W)
) cov_acc_escalation (
    .clk         (clk),
    .schedule    (schedule_go),
    .schedule_idx(schedule_idx),
    .escalate    (schedule_escalate),
    .limit       (schedule_limit),
    .write_kind  (write_kind)
);

// Predicted forwards and their answers at the cache's ports
bind bbl_acc_cache bbl_cov_acc_predict cov_acc_predict (
    .clk      (clk),
    .rst      (rst),
    .fwd_valid(m_fwd_valid),
    .fwd_flit (m_fwd_flit),
    .req_valid(m_req_valid),
    .req_flit (m_req_flit),
    .rsp_valid(s_rsp_valid),
    .rsp_flit (s_rsp_flit)
);

`endif
