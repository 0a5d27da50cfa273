// Lock-table properties on every thb_fe_lock_table instance
bind thb_fe_lock_table thb_fe_lock_props #(
    .HostIds(HostIds),
    .BgIds  (BgIds),
    .KeyW   (KeyW)
) u_lock_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .arrival_valid_i (arrival_valid_i),
    .arrival_ready_o (arrival_ready_o),
    .arrival_marker_i(arrival_marker_i),
    .arrival_tag_i   (arrival_tag_i),
    .arrival_lbn_i   (arrival_lbn_i),
    .unlock_valid_i  (unlock_valid_i),
    .unlock_ready_o  (unlock_ready_o),
    .unlock_i        (unlock_i),
    .commit_valid_i  (commit_valid_i),
    .commit_ready_o  (commit_ready_o),
    .commit_tag_i    (commit_tag_i),
    .bg_req_valid_i  (bg_req_valid_i),
    .bg_req_ready_o  (bg_req_ready_o),
    .bg_req_i        (bg_req_i),
    .excl_req_valid_i(excl_req_valid_i),
    .excl_req_ready_o(excl_req_ready_o),
    .excl_req_lbn_i  (excl_req_lbn_i),
    .excl_gnt_o      (excl_gnt_o),
    .excl_rel_valid_i(excl_rel_valid_i),
    .excl_rel_lbn_i  (excl_rel_lbn_i),
    .granted_valid_o (granted_valid_o),
    .granted_cls_o   (granted_cls_o),
    .granted_id_o    (granted_id_o),
    .marker_o        (marker_o)
);
