// Pulser trace of one block

module szb_tb_pulser_trace
  import szb_tb_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter type apb_req_t = szb_pkg::szb_apb_req_t,
    parameter type apb_rsp_t = szb_pkg::szb_apb_rsp_t
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input longint unsigned                 cycle_i,
    input logic [7:0]                      probe_id_i,
    input logic [NumChannels-1:0][1:0]     pulser_i,
    input logic [1:0]                      hv_sel_i,
    input apb_req_t                        apb_req_i,
    input apb_rsp_t                        apb_rsp_i
);

  // The outputs are sampled at the falling edge, so a value registered at
  // rising edge P is logged as cycle P, the same number that register writes
  // completing at that edge get.
  int fd = 0;
  logic [NumChannels-1:0][1:0] pulser_logged;
  logic [1:0] hv_logged;
  logic rst_logged;
  logic [7:0] probe_logged;

  // Open the trace with the outputs of the current cycle
  function automatic bit open(string path);
    fd = $fopen(path, "w");
    if (fd == 0) return 0;
    $fdisplay(fd, "P %0d %h %h", cycle_i, hv_sel_i, pulser_i);
    return 1;
  endfunction

  function automatic void note(string record);
    if (fd != 0) $fdisplay(fd, "%s", record);
  endfunction

  function automatic void flush();
    if (fd != 0) $fflush(fd);
  endfunction

  function automatic void close();
    if (fd == 0) return;
    $fdisplay(fd, "END %0d", cycle_i);
    $fclose(fd);
    fd = 0;
  endfunction

  // Record resets, probe changes and output changes
  always @(negedge clk_i) begin
    if (fd != 0) begin
      if (rst_ni !== rst_logged) $fdisplay(fd, "RESET %0d %b", cycle_i, rst_ni);
      if (probe_id_i !== probe_logged) $fdisplay(fd, "PROBE %0d %0d", cycle_i, probe_id_i);
      if (pulser_i !== pulser_logged || hv_sel_i !== hv_logged) begin
        $fdisplay(fd, "P %0d %h %h", cycle_i, hv_sel_i, pulser_i);
      end
    end
    rst_logged <= rst_ni;
    probe_logged <= probe_id_i;
    pulser_logged <= pulser_i;
    hv_logged <= hv_sel_i;
  end

  // Record every register write below the bank windows with its response
  always @(posedge clk_i) begin
    if (fd != 0 && apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_req_i.pwrite &&
        apb_req_i.paddr < ImageWindowBase) begin
      $fdisplay(fd, "W %0d %h %h %0d", cycle_i + 1, apb_req_i.paddr, apb_req_i.pwdata, apb_rsp_i.pslverr);
    end
  end

endmodule
