// Recorder on the top level of the testbench

bind szb_top szb_gls_record #(
    .InWidth ($bits({rst_ni, lane_req_i, safe_limits_i, probe_id_i, apb_req_i, axi_rsp_i})),
    .OutWidth($bits({lane_rsp_o, pulser_o, hv_sel_o, apb_rsp_o, axi_req_o, irq_o}))
) u_gls_record (
    .clk_i(clk_i),
    .in_i ({rst_ni, lane_req_i, safe_limits_i, probe_id_i, apb_req_i, axi_rsp_i}),
    .out_i({lane_rsp_o, pulser_o, hv_sel_o, apb_rsp_o, axi_req_o, irq_o})
);
