// Commit swap boundary testbench

module tb_cfg_commit;

  import szb_pkg::*;

  localparam szb_cfg_t Cfg = SzbCfgReduced;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned CheckCycles = 12;

  logic clk;
  logic rst_n;
  logic push;
  logic full;
  logic busy;
  logic waiting;
  logic seq_idle;
  logic swap_ack;
  logic seq_boundary;
  logic loader_busy;
  logic swap_req;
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
  logic valid_done;
  szb_val_code_e valid_code;
  szb_val_code_e next_code;
  logic [7:0] result_tag;
  logic [3:0] result_code;
  logic result_valid;
  logic [7:0] result_count;
  logic done;
  logic fail;
  logic probe_change;

  int starts;
  int pass_boundary_lead;
  int failures;
  int cycle;

  szb_cfg_commit #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .push_i            (push),
      .fetch_image_i     (1'b0),
      .fetch_list_i      (1'b0),
      .tag_i             (8'(starts + 8'h40)),
      .image_addr_i      ('0),
      .image_words_i     ('0),
      .list_addr_i       ('0),
      .list_entries_i    ('0),
      .full_o            (full),
      .busy_o            (busy),
      .waiting_o         (waiting),
      .probe_id_i        (8'h5A),
      .run_req_i         (1'b0),
      .seq_idle_i        (seq_idle),
      .swap_ack_i        (swap_ack),
      .boundary_i        (seq_boundary),
      .loader_busy_i     (loader_busy),
      .swap_req_o        (swap_req),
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
      .length_i          (13'd5),
      .list_req_o        (list_req),
      .list_we_o         (list_we),
      .list_index_o      (list_index),
      .list_wdata_o      (list_wdata),
      .valid_start_o     (valid_start),
      .validating_o      (validating),
      .valid_done_i      (valid_done),
      .valid_code_i      (valid_code),
      .result_tag_o      (result_tag),
      .result_code_o     (result_code),
      .result_valid_o    (result_valid),
      .result_count_o    (result_count),
      .done_o            (done),
      .fail_o            (fail),
      .probe_change_o    (probe_change)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Answer every validation start after a fixed time with the planned code, and place a
  // boundary the planned number of cycles before the answer
  always @(posedge clk) begin
    cycle <= cycle + 1;
    valid_done <= 1'b0;
    if (valid_start) begin
      starts <= starts + 1;
      fork
        begin
          repeat (CheckCycles) @(posedge clk);
          valid_code <= next_code;
          valid_done <= 1'b1;
        end
        if (pass_boundary_lead >= 0) begin
          repeat (CheckCycles - pass_boundary_lead) @(posedge clk);
          @(negedge clk);
          seq_boundary = 1'b1;
          @(negedge clk);
          seq_boundary = 1'b0;
        end
      join_none
    end
  end

  // Watch for a cycle limit
  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Make one boundary: a load starts and runs for a few cycles
  task automatic boundary(input bit acknowledge);
    @(negedge clk);
    swap_ack = acknowledge && swap_req;
    seq_boundary = 1'b1;
    @(negedge clk);
    swap_ack = 1'b0;
    seq_boundary = 1'b0;
    repeat (3) @(negedge clk);
    loader_busy = 1'b1;
    repeat (20) @(negedge clk);
    loader_busy = 1'b0;
    repeat (40) @(negedge clk);
  endtask

  task automatic commit();
    @(negedge clk);
    push = 1'b1;
    @(negedge clk);
    push = 1'b0;
  endtask

  task automatic wait_swap_request();
    while (!swap_req) @(negedge clk);
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (condition) begin
      $display("ok   %s", what);
    end else begin
      $display("FAIL %s", what);
      failures++;
    end
  endtask

  initial begin
    logic bank_before;
    rst_n = 1'b0;
    push = 1'b0;
    seq_idle = 1'b0;
    swap_ack = 1'b0;
    seq_boundary = 1'b0;
    loader_busy = 1'b0;
    valid_done = 1'b0;
    valid_code = ValPass;
    next_code = ValPass;
    starts = 0;
    pass_boundary_lead = -1;
    failures = 0;
    cycle = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Swap at the first boundary after the request
    $display("commit: swap at the first boundary");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    boundary(1'b1);
    expect_true(active_bank != bank_before && starts == 1 && result_code == 4'(ValPass),
                "swap at the first boundary after one check");

    // A boundary passes unacknowledged, the swap at the next one still counts as in time
    $display("commit: one boundary passes before the swap");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    boundary(1'b0);
    expect_true(swap_req && starts == 2, "swap still requested after one missed boundary");
    boundary(1'b1);
    expect_true(active_bank != bank_before && starts == 2, "swap at the second boundary, no check");

    // Two boundaries pass unacknowledged: the check runs again before the swap
    $display("commit: the swap slips past the second boundary");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    boundary(1'b0);
    boundary(1'b0);
    expect_true(starts == 4, "validation started again after the slip");
    wait_swap_request();
    boundary(1'b1);
    expect_true(active_bank != bank_before && starts == 4 && result_code == 4'(ValPass),
                "swap after the second check");

    // The second check fails on duty: the bank stays and the code is posted
    $display("commit: the second check fails");
    commit();
    wait_swap_request();
    bank_before = active_bank;
    next_code   = ValDuty;
    boundary(1'b0);
    boundary(1'b0);
    repeat (2 * CheckCycles) @(negedge clk);
    expect_true(active_bank == bank_before && !busy && result_code == 4'(ValDuty) && starts == 6,
                "DUTY posted and bank kept after a failed second check");
    next_code = ValPass;

    // A boundary four cycles before the pass follows the checked duty estimate, so one more
    // unacknowledged boundary forces a check
    $display("commit: a boundary four cycles before the pass");
    pass_boundary_lead = 4;
    commit();
    wait_swap_request();
    pass_boundary_lead = -1;
    bank_before = active_bank;
    repeat (40) @(negedge clk);
    expect_true(swap_req && starts == 7, "swap requested after a boundary in the check");
    boundary(1'b0);
    expect_true(starts == 8, "validation started again at the second boundary after the estimate");
    wait_swap_request();
    boundary(1'b1);
    expect_true(active_bank != bank_before && starts == 8, "swap after the second check");

    // A boundary five cycles before the pass comes before the checked estimate and does not count
    $display("commit: a boundary five cycles before the pass");
    pass_boundary_lead = 5;
    commit();
    wait_swap_request();
    pass_boundary_lead = -1;
    bank_before = active_bank;
    repeat (40) @(negedge clk);
    boundary(1'b0);
    expect_true(swap_req && starts == 9,
                "swap still requested after one boundary past the estimate");
    boundary(1'b1);
    expect_true(active_bank != bank_before && starts == 9, "swap at the second boundary, no check");

    // An idle sequencer swaps at once
    $display("commit: idle swap");
    seq_idle = 1'b1;
    bank_before = active_bank;
    commit();
    repeat (3 * CheckCycles) @(negedge clk);
    expect_true(active_bank != bank_before && starts == 10 && !busy, "idle swap after one check");

    $display("commit: %0d failures", failures);
    if (failures != 0) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
