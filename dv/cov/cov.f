dv/cov/bbl_cov_home_req.sv
dv/cov/bbl_cov_home_retry.sv
dv/cov/bbl_cov_home_walk.sv
dv/cov/bbl_cov_home_fwd.sv
dv/cov/bbl_cov_tsb.sv
dv/cov/bbl_cov_tsb_wake.sv
dv/cov/bbl_cov_errors.sv
dv/cov/bbl_cov_amo.sv
dv/cov/bbl_cov_mesi_l2.sv
dv/cov/bbl_cov_mesi_fwd.sv
dv/cov/bbl_cov_acc_op.sv
dv/cov/bbl_cov_acc_wcb.sv
dv/cov/bbl_cov_acc_escalation.sv
dv/cov/bbl_cov_acc_predict.sv
dv/cov/bbl_cov_bind.sv
