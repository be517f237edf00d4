// Commit logic under test

// A testbench includes this after tb_unit_common.svh. It declares rst_n, run_req and the
// sequencer side (seq_idle, swap_ack, seq_boundary, group_open) and drives commit_tag,
// commit_length, loader_busy and valid_code.
logic push;
logic group;
logic [7:0] commit_tag;
logic [12:0] commit_length;
logic loader_busy;
logic valid_done;
szb_val_code_e valid_code;

// Commit logic outputs
logic full;
logic busy;
logic waiting;
logic swap_req;
logic swap_pending;
logic active_bank;
logic bank_valid;
logic holdoff;
logic [12:0] list_length;
szb_fetch_req_t fetch_req;
logic fetch_beat_ready;
logic image_req;
logic image_we;
logic [$clog2(Cfg.ImageWords)-1:0] image_addr;
logic [31:0] image_wdata;
logic list_req;
logic list_we;
logic [$clog2(Cfg.ListDepth)-1:0] list_index;
logic [63:0] list_wdata;
logic valid_start;
logic validating;
logic valid_group_swap;
logic [7:0] result_tag;
logic [4:0] result_code;
logic result_valid;
logic [7:0] result_count;
logic done;
logic fail;
logic probe_change;

// Commit logic with no table fetch
szb_cfg_commit #(
    .Cfg(Cfg)
) u_commit (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .push_i            (push),
    .fetch_image_i     (1'b0),
    .fetch_list_i      (1'b0),
    .group_i           (group),
    .tag_i             (commit_tag),
    .image_addr_i      ('0),
    .image_words_i     ('0),
    .list_addr_i       ('0),
    .list_entries_i    ('0),
    .full_o            (full),
    .busy_o            (busy),
    .waiting_o         (waiting),
    .probe_id_i        (8'h5A),
    .run_req_i         (run_req),
    .seq_idle_i        (seq_idle),
    .swap_ack_i        (swap_ack),
    .boundary_i        (seq_boundary),
    .group_open_i      (group_open),
    .loader_busy_i     (loader_busy),
    .swap_req_o        (swap_req),
    .swap_pending_o    (swap_pending),
    .active_bank_o     (active_bank),
    .bank_valid_o      (bank_valid),
    .holdoff_o         (holdoff),
    .list_length_o     (list_length),
    .fetch_req_o       (fetch_req),
    .fetch_ack_i       (1'b0),
    .fetch_beat_valid_i(1'b0),
    .fetch_beat_data_i ('0),
    .fetch_beat_ready_o(fetch_beat_ready),
    .fetch_done_i      (1'b0),
    .fetch_error_i     (1'b0),
    .image_req_o       (image_req),
    .image_we_o        (image_we),
    .image_addr_o      (image_addr),
    .image_wdata_o     (image_wdata),
    .length_i          (commit_length),
    .list_req_o        (list_req),
    .list_we_o         (list_we),
    .list_index_o      (list_index),
    .list_wdata_o      (list_wdata),
    .valid_start_o     (valid_start),
    .validating_o      (validating),
    .valid_group_swap_o(valid_group_swap),
    .valid_done_i      (valid_done),
    .valid_code_i      (valid_code),
    // Only a leaf reads the swap bound
    .valid_swap_ok_i   (1'b1),
    .result_tag_o      (result_tag),
    .result_code_o     (result_code),
    .result_valid_o    (result_valid),
    .result_count_o    (result_count),
    .done_o            (done),
    .fail_o            (fail),
    .probe_change_o    (probe_change),
    .role_i            (RoleSingle),
    .role_write_i      (1'b0),
    .peer_leaf_i       ('0),
    .active_tag_o      (),
    .active_valid_o    (),
    .pending_tag_o     (),
    .pending_valid_o   (),
    .pending_length_o  ()
);
