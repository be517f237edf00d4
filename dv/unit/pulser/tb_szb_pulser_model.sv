// Pulser model self-test

module tb_szb_pulser_model;
  import szb_tb_pkg::*;

  localparam int unsigned NumChannels = 4;
  localparam int unsigned Quiet = 1300;

  logic clk;
  logic rst_n;
  logic [NumChannels-1:0][1:0] pulser;
  logic [1:0] hv_sel;
  szb_pkg::szb_safe_limits_t limits;
  int level[NumChannels];
  logic transmit;
  longint unsigned transmit_cycle;
  longint unsigned cycle;
  int unsigned checks;
  localparam string UnitName = "tb_szb_pulser_model";
  localparam int UnitErrorsShown = 20;
  `include "szb_unit_check.svh"

  szb_pulser_model #(
      .NumChannels(NumChannels)
  ) u_model (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .pulser_i        (pulser),
      .hv_sel_i        (hv_sel),
      .safe_limits_i   (limits),
      .level_o         (level),
      .transmit_o      (transmit),
      .transmit_cycle_o(transmit_cycle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Drive the pins from this falling edge for a number of cycles
  task automatic drive(logic [NumChannels-1:0][1:0] codes, logic [1:0] hv, int unsigned cycles);
    pulser = codes;
    hv_sel = hv;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulses(int unsigned count, logic [1:0] hv);
    drive('0, hv, 6);
    for (int i = 0; i < count; i++) drive({NumChannels{2'b01}}, hv, 1);
    drive('0, hv, 1);
    drive('0, 2'd0, 1);
  endtask

  task automatic expect_count(string step, int unsigned baseline, int unsigned added);
    checks++;
    if (u_model.violations != baseline + added) begin
      check_fail($sformatf("%s: %0d violations, expected %0d",
                           step, u_model.violations - baseline, added));
    end else begin
      $display("tb_szb_pulser_model: %s: %0d violations as expected", step, added);
    end
  endtask

  initial begin
    int unsigned baseline;
    longint unsigned first;
    checks = 0;
    pulser = '0;
    hv_sel = '0;
    limits = '0;
    limits.burst_max = 16'd10;
    limits.duty_block_log2 = 8'd4;
    limits.duty_blocks = 4'd2;
    limits.duty_max = 24'd12;
    limits.hv_max = 2'd3;
    limits.watchdog_timeout = '1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Play a legal firing and take its transmit cycle
    baseline = u_model.violations;
    drive('0, 2'd2, 6);
    first = cycle;
    drive({2'b10, 2'b01, 2'b00, 2'b01}, 2'd2, 1);
    if (level[0] != 3 || level[1] != 0 || level[2] != 3 || level[3] != -3) begin
      check_fail($sformatf("levels %0d %0d %0d %0d", level[0], level[1], level[2], level[3]));
    end
    drive({NumChannels{2'b01}}, 2'd2, 8);
    drive('0, 2'd2, 1);
    drive('0, 2'd0, Quiet);
    expect_count("legal firing", baseline, 0);
    // A pin set after edge N, as a register at edge N sets it, has cycle N
    if (u_model.transmits != 1 || transmit_cycle != first - 1) begin
      check_fail($sformatf("%0d transmits, cycle %0d, first pulse at %0d",
                           u_model.transmits, transmit_cycle, first - 1));
    end

    // Code 11 on one channel
    baseline = u_model.violations;
    drive({2'b00, 2'b11, 2'b00, 2'b00}, 2'd0, 1);
    drive('0, 2'd0, Quiet);
    expect_count("code 11", baseline, 1);

    // HV change in a pulse cycle
    baseline = u_model.violations;
    drive('0, 2'd1, 2);
    drive({NumChannels{2'b01}}, 2'd1, 1);
    drive({NumChannels{2'b01}}, 2'd2, 1);
    drive('0, 2'd0, Quiet);
    expect_count("HV change while driving", baseline, 1);

    // Burst at the limit, then one pulse over it on every channel
    baseline = u_model.violations;
    pulses(10, 2'd1);
    drive('0, 2'd0, Quiet);
    expect_count("burst of burst_max", baseline, 0);
    baseline = u_model.violations;
    pulses(11, 2'd1);
    drive('0, 2'd0, Quiet);
    expect_count("burst of burst_max + 1", baseline, NumChannels);

    // Two bursts of the limit in one transmit, then a quiet stretch between them
    limits.duty_max = 24'd100;
    baseline = u_model.violations;
    pulses(6, 2'd1);
    drive('0, 2'd0, 1000);
    pulses(6, 2'd1);
    drive('0, 2'd0, Quiet);
    expect_count("two bursts 1,000 cycles apart", baseline, 2 * NumChannels);
    baseline = u_model.violations;
    pulses(6, 2'd1);
    drive('0, 2'd0, Quiet);
    pulses(6, 2'd1);
    drive('0, 2'd0, Quiet);
    expect_count("two bursts a quiet stretch apart", baseline, 0);

    // Duty window of 2 x 16 + 1 cycles
    limits.burst_max = 16'd100;
    limits.duty_max = 24'd12;
    baseline = u_model.violations;
    pulses(6, 2'd1);
    drive('0, 2'd0, 13);
    pulses(6, 2'd1);
    drive('0, 2'd0, Quiet);
    expect_count("12 pulse cycles in 33", baseline, 0);
    baseline = u_model.violations;
    pulses(6, 2'd1);
    drive('0, 2'd0, 12);
    pulses(7, 2'd1);
    drive('0, 2'd0, Quiet);
    expect_count("13 pulse cycles in 33", baseline, NumChannels);

    // Reset clears the counts
    limits.burst_max = 16'd10;
    baseline = u_model.violations;
    pulses(8, 2'd1);
    rst_n = 1'b0;
    drive('0, 2'd0, 2);
    rst_n = 1'b1;
    pulses(8, 2'd1);
    drive('0, 2'd0, Quiet);
    expect_count("a burst cut by reset", baseline, 0);

    check_verdict(checks);
  end

endmodule
