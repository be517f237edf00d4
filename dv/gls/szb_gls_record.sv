// Port trace of the top level for gate-level replay

module szb_gls_record #(
    parameter int unsigned NumInputs = 1,
    parameter int unsigned NumOutputs = 1,
    parameter string InputNames = "",
    parameter string OutputNames = "",
    parameter bit [NumInputs-1:0][31:0] InputWidths = '0,
    parameter bit [NumOutputs-1:0][31:0] OutputWidths = '0,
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

  // Split a list of names at its spaces
  function automatic void split_names(input string names, output string list[$]);
    string name;
    name = "";
    list = {};
    for (int index = 0; index < names.len(); index++) begin
      if (names[index] == " ") begin
        if (name.len() != 0) list.push_back(name);
        name = "";
      end else begin
        name = {name, names.substr(index, index)};
      end
    end
    if (name.len() != 0) list.push_back(name);
  endfunction

  // Name every port with its width, in the order of the trace columns. The
  // widths come as a concatenation, so the first port sits in the top word.
  function automatic string port_line(input string kind, input string names, input int count,
                                      input int unsigned widths[$], input int unsigned total);
    string list[$];
    string line;
    int unsigned sum;
    split_names(names, list);
    if (list.size() != count || widths.size() != count) begin
      $fatal(1, "%s: %0d names and %0d widths for %0d ports", kind, list.size(), widths.size(),
             count);
    end
    line = kind;
    sum  = 0;
    foreach (list[index]) begin
      line = $sformatf("%s %s:%0d", line, list[index], widths[index]);
      sum += widths[index];
    end
    if (sum != total) $fatal(1, "%s: the ports add up to %0d bits, not %0d", kind, sum, total);
    return line;
  endfunction

  // Open the trace and name its columns
  initial begin
    int unsigned input_widths [$];
    int unsigned output_widths[$];
    fd = 0;
    if ($value$plusargs("gls_trace=%s", path)) begin
      for (int index = NumInputs - 1; index >= 0; index--) begin
        input_widths.push_back(InputWidths[index]);
      end
      for (int index = NumOutputs - 1; index >= 0; index--) begin
        output_widths.push_back(OutputWidths[index]);
      end
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      $fdisplay(fd, "%s", port_line("INPUTS", InputNames, NumInputs, input_widths, InWidth));
      $fdisplay(fd, "%s", port_line("OUTPUTS", OutputNames, NumOutputs, output_widths, OutWidth));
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
