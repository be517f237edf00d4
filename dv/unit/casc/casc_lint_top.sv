// Lint wrapper of the cascade link in both builds

module casc_lint_top (
    input logic clk_i,
    input logic rst_ni,

    input szb_pkg::szb_role_e [1:0] role_i,
    input szb_pkg::szb_time_t time_i,
    input logic               synced_i,
    input logic               running_i,

    input  szb_pkg::szb_casc_req_t [1:0] casc_in_req_i,
    output szb_pkg::szb_casc_rsp_t [1:0] casc_in_rsp_o,
    output szb_pkg::szb_casc_req_t [1:0] casc_out_req_o,
    input  szb_pkg::szb_casc_rsp_t [1:0] casc_out_rsp_i,

    input szb_pkg::szb_casc_leaf_status_t leaf_status_i,
    input szb_pkg::szb_casc_root_status_t root_status_i,
    input szb_pkg::szb_casc_announce_t    announce_i,
    input szb_pkg::szb_casc_sum_t         leaf_sum_i,
    input szb_pkg::szb_casc_sum_t         key_i,

    output szb_pkg::szb_casc_leaf_t        [1:0] leaf_o,
    output szb_pkg::szb_casc_announce_t    [1:0] announce_o,
    output szb_pkg::szb_casc_leaf_status_t [1:0] peer_leaf_o,
    output szb_pkg::szb_casc_root_status_t [1:0] peer_root_o,
    output logic                           [1:0] link_up_o,
    output szb_pkg::szb_casc_cause_t       [1:0] cause_o,
    output logic [1:0][szb_pkg::MaxBeams-1:0]    miss_o,
    output logic                           [1:0] drop_o
);

  localparam szb_pkg::szb_cfg_t Configs[2] = '{szb_pkg::SzbCfgFull, szb_pkg::SzbCfgReduced};

  for (genvar c = 0; c < 2; c++) begin : g_build
    szb_casc #(
        .Cfg(Configs[c])
    ) u_casc (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .role_i        (role_i[c]),
        .time_i        (time_i),
        .synced_i      (synced_i),
        .running_i     (running_i),
        .restart_i     (1'b0),
        .casc_in_req_i (casc_in_req_i[c]),
        .casc_in_rsp_o (casc_in_rsp_o[c]),
        .casc_out_req_o(casc_out_req_o[c]),
        .casc_out_rsp_i(casc_out_rsp_i[c]),
        .leaf_status_i (leaf_status_i),
        .root_status_i (root_status_i),
        .announce_i    (announce_i),
        .leaf_sum_i    (leaf_sum_i),
        .key_i         (key_i),
        .leaf_o        (leaf_o[c]),
        .announce_o    (announce_o[c]),
        .peer_leaf_o   (peer_leaf_o[c]),
        .peer_root_o   (peer_root_o[c]),
        .link_up_o     (link_up_o[c]),
        .cause_o       (cause_o[c]),
        .miss_o        (miss_o[c]),
        .drop_o        (drop_o[c])
    );
  end

endmodule
