// Sequencer under test and its list model

// A testbench includes this after tb_unit_common.svh and sets MaxEntries and ListLatency. It
// declares rst_n, the sequencer's inputs and the signals to the commit logic (swap_ack,
// seq_boundary, seq_idle, group_open).
szb_time_t now;
szb_list_req_t list_rd_req;
szb_list_rsp_t list_rd_rsp;
szb_firing_t firing;
logic running;
logic [31:0] firing_count;
logic [1:0] tx_flags;
logic group_cut;

szb_seq #(
    .Cfg(Cfg)
) u_seq (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .time_o        (now),
    .run_req_i     (run_req),
    .stop_req_i    (stop_req),
    .holdoff_i     (holdoff),
    .tx_fault_i    (tx_fault),
    .safe_limits_i (limits),
    .bank_valid_i  (bank_valid),
    .active_bank_i (active_bank),
    .list_length_i (list_length),
    .list_rd_req_o (list_rd_req),
    .list_rd_rsp_i (list_rd_rsp),
    .swap_req_i    (swap_req),
    .swap_ack_o    (swap_ack),
    .firing_o      (firing),
    .boundary_o    (seq_boundary),
    .seq_idle_o    (seq_idle),
    .running_o     (running),
    .firing_count_o(firing_count),
    .tx_flags_o    (tx_flags),
    .group_open_o  (group_open),
    .group_cut_o   (group_cut),
    .role_i           (RoleSingle),
    .role_write_i     (1'b0),
    .sync_i           (1'b0),
    .synced_o         (),
    .restart_o        (),
    .restart_req_o    (),
    .cause_o          (),
    .announce_o       (),
    .announce_i       ('0),
    .peer_running_i   (1'b0),
    .active_tag_i     ('0),
    .active_valid_i   (1'b0),
    .pending_tag_i    ('0),
    .pending_valid_i  (1'b0),
    .pending_length_i ('0),
    .list_rd_pending_o(),
    .casc_stop_i      (1'b0),
    .casc_abort_i     (1'b0),
    .casc_fault_i     (1'b0),
    .casc_flag_o      (),
    .casc_running_o   (),
    .quiet_o          ()
);

// Lists of both banks
logic [63:0] list_model[2][MaxEntries];
int unsigned length_model[2];

// Answer list reads after the read latency from the active bank
logic [ListLatency-1:0] read_pipe;
logic [11:0] read_index;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    read_pipe   <= '0;
    list_rd_rsp <= '0;
  end else begin
    read_pipe <= {read_pipe[ListLatency-2:0], list_rd_req.valid};
    read_index <= list_rd_req.index;
    list_rd_rsp.valid <= read_pipe[ListLatency-2];
    list_rd_rsp.entry <= list_model[active_bank][read_index];
  end
end
