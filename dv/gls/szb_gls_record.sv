// Port trace of the top level for gate-level replay

module szb_gls_record #(
    parameter int unsigned InWidth = 1,
    parameter int unsigned OutWidth = 1,
    parameter int unsigned HalfPeriod = 1175
) (
    input logic                clk_i,
    input logic [ InWidth-1:0] in_i,
    input logic [OutWidth-1:0] out_i
);

  // Sample just before each rising edge, when every input of the cycle is
  // settled, because the testbench drives some inputs on the falling edge
  localparam int unsigned SampleDelay = HalfPeriod - 10;

  int fd;
  string path;

  initial begin
    fd = 0;
    if ($value$plusargs("gls_trace=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      $fdisplay(fd, "WIDTHS %0d %0d", InWidth, OutWidth);
    end
  end

  // Write the inputs and outputs of every cycle
  always @(negedge clk_i) begin
    if (fd != 0) begin
      #(SampleDelay);
      $fdisplay(fd, "%h %h", in_i, out_i);
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
