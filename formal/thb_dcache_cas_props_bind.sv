// CAS properties on every thb_dcache_data instance, on the free clock of its
// response flops
bind thb_dcache_data thb_dcache_cas_props u_cas_props (
    .clk_i        (clk_free_i),
    .rst_ni       (rst_ni),
    .track_i      (1'b1),
    .issue_i      (issue_i),
    .issue_op_i   (issue_op_i),
    .s3_valid_o   (s3_valid_o),
    .s3_loc_o     (s3_loc_o),
    .s4_valid_o   (s4_valid_o),
    .s4_loc_o     (s4_loc_o),
    .inval_o      (inval_o),
    .inval_set_o  (inval_set_o),
    .inval_way_o  (inval_way_o),
    .barrier_rsp_i(barrier_rsp_i),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_o        (rsp_o)
);
