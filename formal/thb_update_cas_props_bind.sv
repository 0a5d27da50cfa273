// Directory CAS properties on every thb_update instance
bind thb_update thb_update_cas_props u_cas_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg_i),
    .upd_lu_valid_i   (upd_lu_valid_i),
    .upd_lu_ready_o   (upd_lu_ready_o),
    .upd_lu_i         (upd_lu_i),
    .excl_rel_valid_o (excl_rel_valid_o),
    .cache_req_valid_o(cache_req_valid_o),
    .cache_req_ready_i(cache_req_ready_i),
    .cache_req_o      (cache_req_o),
    .cache_rsp_valid_i(cache_rsp_valid_i),
    .cache_rsp_i      (cache_rsp_i)
);
