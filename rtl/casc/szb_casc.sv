// Cascade link

module szb_casc #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter type casc_req_t = szb_pkg::szb_casc_req_t,
    parameter type casc_rsp_t = szb_pkg::szb_casc_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input szb_pkg::szb_role_e role_i,
    input szb_pkg::szb_time_t time_i,
    input logic               synced_i,
    input logic               running_i,
    input logic               restart_i,

    input  casc_req_t casc_in_req_i,
    output casc_rsp_t casc_in_rsp_o,
    output casc_req_t casc_out_req_o,
    input  casc_rsp_t casc_out_rsp_i,

    input szb_pkg::szb_casc_leaf_status_t leaf_status_i,
    input szb_pkg::szb_casc_root_status_t root_status_i,
    input szb_pkg::szb_casc_announce_t    announce_i,
    input szb_pkg::szb_casc_sum_t         leaf_sum_i,
    input szb_pkg::szb_casc_sum_t         key_i,

    output szb_pkg::szb_casc_leaf_t          leaf_o,
    output szb_pkg::szb_casc_announce_t      announce_o,
    output szb_pkg::szb_casc_leaf_status_t   peer_leaf_o,
    output szb_pkg::szb_casc_root_status_t   peer_root_o,
    output logic                             link_up_o,
    output szb_pkg::szb_casc_cause_t         cause_o,
    output logic [szb_pkg::MaxBeams-1:0]     miss_o,
    output logic                             drop_o
);

  import szb_pkg::*;

  localparam int unsigned NumBeams = Cfg.NumBeams;

  szb_role_e role_q;
  logic started_q;
  logic flush;
  logic entry_valid;
  logic [CascWordWidth-1:0] entry_sample;
  logic [MaxBeams-1:0][CascWordWidth-1:0] entry_beams;

  // Restart the link on a role change, but not on the role that reset leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q <= RoleSingle;
      started_q <= 1'b0;
    end else begin
      role_q <= role_i;
      started_q <= 1'b1;
    end
  end

  assign flush = started_q && (role_i != role_q);

  szb_casc_send #(
      .NumBeams  (NumBeams),
      .casc_req_t(casc_req_t),
      .casc_rsp_t(casc_rsp_t)
  ) u_send (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .role_i        (role_i),
      .flush_i       (flush),
      .time_i        (time_i),
      .leaf_status_i (leaf_status_i),
      .root_status_i (root_status_i),
      .announce_i    (announce_i),
      .leaf_sum_i    (leaf_sum_i),
      .casc_out_req_o(casc_out_req_o),
      .casc_out_rsp_i(casc_out_rsp_i),
      .drop_o        (drop_o)
  );

  szb_casc_recv #(
      .NumBeams  (NumBeams),
      .casc_req_t(casc_req_t),
      .casc_rsp_t(casc_rsp_t)
  ) u_recv (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .role_i        (role_i),
      .flush_i       (flush),
      .time_i        (time_i),
      .synced_i      (synced_i),
      .running_i     (running_i),
      .restart_i     (restart_i),
      .casc_in_req_i (casc_in_req_i),
      .casc_in_rsp_o (casc_in_rsp_o),
      .peer_leaf_o   (peer_leaf_o),
      .peer_root_o   (peer_root_o),
      .announce_o    (announce_o),
      .link_up_o     (link_up_o),
      .cause_o       (cause_o),
      .entry_valid_o (entry_valid),
      .entry_sample_o(entry_sample),
      .entry_beams_o (entry_beams)
  );

  szb_casc_align #(
      .NumBeams(NumBeams)
  ) u_align (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush || role_i != RoleRoot),
      .entry_valid_i (entry_valid),
      .entry_sample_i(entry_sample),
      .entry_beams_i (entry_beams),
      .key_i         (key_i),
      .leaf_o        (leaf_o),
      .miss_o        (miss_o)
  );

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // A single chip is idle on the link
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      role_i == RoleSingle && role_q == RoleSingle |->
          !casc_out_req_o.tvalid && !announce_o.valid && leaf_o.match == '0 && miss_o == '0
              && !link_up_o && cause_o == '0 && !drop_o);

  // The root's sums come only with a key, and only on a root
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_o.match != '0 || miss_o != '0 |-> role_i == RoleRoot);

  // The receiver takes every word out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q |-> casc_in_rsp_o.tready);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
