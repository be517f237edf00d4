// Validator scale and direction testbench

module tb_szb_valid_math;

  import szb_valid_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real UnitTolerance = 1.0 / 1048576.0;
  localparam int unsigned Watchdog = 64;

  localparam string UnitName = "math";
  localparam int UnitErrorsShown = 9;
  `include "szb_unit_check.svh"

  logic                         clk;
  logic                         rst_n;
  logic                         start;
  logic        [          15:0] speed;
  logic signed [          15:0] angle;
  logic                         recip_busy;
  logic                         cordic_busy;
  logic        [ScaleWidth-1:0] scale;
  logic signed [ UnitWidth-1:0] sin_value;
  logic signed [ UnitWidth-1:0] cos_value;

  szb_valid_recip u_recip (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .speed_i(speed),
      .busy_o (recip_busy),
      .scale_o(scale)
  );

  szb_valid_cordic u_cordic (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .start_i(start),
      .angle_i(angle),
      .busy_o (cordic_busy),
      .sin_o  (sin_value),
      .cos_o  (cos_value)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Start both units and wait for them
  task automatic run(output bit timed_out);
    int cycles;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 0;
    while ((recip_busy || cordic_busy) && cycles < Watchdog) begin
      @(negedge clk);
      cycles++;
    end
    timed_out = recip_busy || cordic_busy;
  endtask

  initial begin
    longint unsigned expected_scale;
    real error;
    real worst;
    longint checked;
    bit timed_out;

    rst_n   = 1'b0;
    start   = 1'b0;
    speed   = '0;
    angle   = '0;
    checked = 0;
    worst   = 0.0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Check the scale over the admitted sound speeds
    $display("math: scale for sound speeds 44800 to 52800");
    for (int value = 44800; value <= 52800; value++) begin
      speed = 16'(value);
      run(timed_out);
      expected_scale = ((64'd1360 << 31) / 64'(value) + 64'd1) >> 1;
      check(!timed_out && 64'(scale) == expected_scale, $sformatf(
            "speed %0d: scale %0d, expected %0d", value, scale, expected_scale));
      checked++;
    end

    // Check the direction over every angle
    $display("math: direction for all 65536 angles");
    speed = 16'd49280;
    for (int value = -32768; value <= 32767; value++) begin
      angle = 16'(value);
      run(timed_out);
      error = $sin(value * 2.0 * Pi / 65536.0) - real'(sin_value) / 1048576.0;
      error = error < 0.0 ? -error : error;
      worst = error > worst ? error : worst;
      check(!timed_out && error <= UnitTolerance, $sformatf("angle %0d: sin error %g", value, error
            ));
      checked++;
      error = $cos(value * 2.0 * Pi / 65536.0) - real'(cos_value) / 1048576.0;
      error = error < 0.0 ? -error : error;
      worst = error > worst ? error : worst;
      check(!timed_out && error <= UnitTolerance, $sformatf("angle %0d: cos error %g", value, error
            ));
      checked++;
    end

    $display("math: worst direction error %.3f x 2^-20, %0d errors", worst * 1048576.0, errors);
    check_verdict(checked);
  end

endmodule
