// Allocator properties on every thb_heap instance, over chunks 1 and 2
bind thb_heap thb_heap_alloc_props #(
    .WindowChunk (1),
    .WindowChunks(2)
) u_alloc_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_i           (init_i),
    .reload_i         (reload_i),
    .alloc_req_valid_i(alloc_req_valid_i),
    .alloc_req_ready_o(alloc_req_ready_o),
    .alloc_class_i    (alloc_class_i),
    .alloc_rsp_valid_o(alloc_rsp_valid_o),
    .alloc_rsp_o      (alloc_rsp_o),
    .free_valid_i     (free_valid_i),
    .free_ready_o     (free_ready_o),
    .free_i           (free_i)
);
