bind tvn_llr tvn_llr_checker #(
    .Z(Z)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .map_valid(map.valid),
    .map_ready(map.ready),
    .map_slot(map.slot),
    .map_col(map.col),
    .map_last(map.last),
    .map_depth(map.depth),
    .map_page_type(map.page_type),
    .map_wl_group(map.wl_group),
    .map_cells(map.cells),
    .load_valid(load.valid),
    .load_ready(load.ready),
    .load_slot(load.slot),
    .load_col(load.col),
    .load_last(load.last),
    .load_llr(load.llr)
);
