bind mtm_top mtm_core_checker u_core_checker (
    .clk_i     (clk_i),
    .rst_ni    (rst_n),
    .wr_req_i  (wr_req),
    .wr_gnt_i  (wr_gnt),
    .wr_cmd_i  (wr_cmd),
    .rd_cmd_i  (rd_cmd),
    .rd_data_i (rd_data),
    .frontier_i(frontier),
    .rsv_ptr_i (rsv_ptr),
    .release_i (release_vpos)
);
