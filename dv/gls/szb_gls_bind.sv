// Recorder on the top level of the testbench

bind szb_top szb_gls_record #(
    .NumInputs(9),
    .NumOutputs(8),
    .InputNames("rst_ni lane_req_i safe_limits_i probe_id_i apb_req_i axi_rsp_i casc_in_req_i casc_out_rsp_i sync_i"),
    .OutputNames("lane_rsp_o pulser_o hv_sel_o apb_rsp_o axi_req_o casc_in_rsp_o casc_out_req_o irq_o"),
    .InputWidths({
      32'($bits(rst_ni)),
      32'($bits(lane_req_i)),
      32'($bits(safe_limits_i)),
      32'($bits(probe_id_i)),
      32'($bits(apb_req_i)),
      32'($bits(axi_rsp_i)),
      32'($bits(casc_in_req_i)),
      32'($bits(casc_out_rsp_i)),
      32'($bits(sync_i))
    }),
    .OutputWidths({
      32'($bits(lane_rsp_o)),
      32'($bits(pulser_o)),
      32'($bits(hv_sel_o)),
      32'($bits(apb_rsp_o)),
      32'($bits(axi_req_o)),
      32'($bits(casc_in_rsp_o)),
      32'($bits(casc_out_req_o)),
      32'($bits(irq_o))
    }),
    .InWidth($bits(
        {
          rst_ni,
          lane_req_i,
          safe_limits_i,
          probe_id_i,
          apb_req_i,
          axi_rsp_i,
          casc_in_req_i,
          casc_out_rsp_i,
          sync_i
        }
    )),
    .OutWidth($bits(
        {lane_rsp_o, pulser_o, hv_sel_o, apb_rsp_o, axi_req_o, casc_in_rsp_o, casc_out_req_o, irq_o}
    ))
) u_gls_record (
    .clk_i(clk_i),
    .in_i({
      rst_ni,
      lane_req_i,
      safe_limits_i,
      probe_id_i,
      apb_req_i,
      axi_rsp_i,
      casc_in_req_i,
      casc_out_rsp_i,
      sync_i
    }),
    .out_i({
      lane_rsp_o, pulser_o, hv_sel_o, apb_rsp_o, axi_req_o, casc_in_rsp_o, casc_out_req_o, irq_o
    })
);
