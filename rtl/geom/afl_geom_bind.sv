// Checker bind for the geometry engine
bind afl_geom afl_geom_chk u_afl_geom_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_valid     (pass_in_valid),
    .pass_ready     (pass_in_ready),
    .pass_data      (pass_in_data),
    .req_valid      (fp_req_valid),
    .req_ready      (fp_req_ready),
    .req_data       (fp_req_data),
    .mesh_req_valid (mesh_req_valid),
    .mesh_req_ready (mesh_req_ready),
    .mesh_req_addr  (mesh_req_addr),
    .mesh_req_len   (mesh_req_len),
    .mesh_req_tag   (mesh_req_tag),
    .mesh_resp_valid(mesh_resp_valid),
    .mesh_resp_tag  (mesh_resp_tag),
    .mesh_resp_last (mesh_resp_last)
);
