// APB4 driver

module szb_apb_driver
  import szb_tb_pkg::*;
#(
    parameter type apb_req_t = szb_pkg::szb_apb_req_t,
    parameter type apb_rsp_t = szb_pkg::szb_apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);

  localparam int unsigned TransferTimeout = 100_000;

  bit busy;
  int unsigned transfers;
  int unsigned errors_seen;
  bit trace;
  bit idle_gap;
  bit monitor;
  logic completed_q;
  logic [31:0] rdata_q;
  logic error_q;

  initial begin
    apb_req_o = '0;
    busy = 0;
    transfers = 0;
    errors_seen = 0;
    trace = $test$plusargs("apb_trace");
    idle_gap = arg_int("apb_idle", 0) != 0;
    monitor = $test$plusargs("apb_monitor");
  end

  // Capture each completed access at the rising edge
  always @(posedge clk_i) begin
    completed_q <= apb_req_o.psel && apb_req_o.penable && apb_rsp_i.pready;
    rdata_q <= apb_rsp_i.prdata;
    error_q <= apb_rsp_i.pslverr;
  end

  // Run one transfer. The bus changes only at falling edges, with blocking
  // assignments, so that no two updates meet at the edge where the block samples.
  task automatic transfer(input logic [17:0] addr, input bit write, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    apb_req_t req;
    int unsigned waited;
    bit ready;
    bit cut;
    while (busy) @(posedge clk_i);
    busy = 1;
    if (clk_i !== 1'b0) @(negedge clk_i);

    // Set up
    req = '0;
    req.psel = 1'b1;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = write ? wdata : '0;
    req.pstrb = write ? strb : '0;
    apb_req_o = req;
    @(negedge clk_i);

    // Access until a rising edge sees PREADY
    req.penable = 1'b1;
    apb_req_o = req;
    waited = 0;
    ready = 0;
    cut = 0;
    rdata = '0;
    error = 1'b1;
    while (!ready) begin
      @(negedge clk_i);
      waited++;
      ready = completed_q;
      rdata = rdata_q;
      error = error_q;
      if (!rst_ni) begin
        cut = 1;
        break;
      end
      if (waited > TransferTimeout) begin
        tb_error($sformatf("APB: no PREADY for %h after %0d cycles", addr, waited));
        break;
      end
    end
    if (!ready) error = 1'b1;
    if (cut) tb_info($sformatf("APB: transfer to %h cut by reset", addr));
    if (trace) begin
      tb_info($sformatf("APB: %0d %h data %h strobe %h error %0d after %0d cycles", write, addr,
                        write ? wdata : rdata, strb, error, waited));
    end

    // Leave the bus idle unless the next transfer follows at once
    apb_req_o = '0;
    if (idle_gap) @(negedge clk_i);
    transfers++;
    if (error) errors_seen++;
    busy = 0;
  endtask

  task automatic write(input logic [17:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit error;
    transfer(addr, 1'b1, data, strb, unused, error);
    if (error) tb_error($sformatf("APB: write %h to %h got PSLVERR", data, addr));
  endtask

  task automatic read(input logic [17:0] addr, output logic [31:0] data);
    bit error;
    transfer(addr, 1'b0, '0, '0, data, error);
    if (error) tb_error($sformatf("APB: read of %h got PSLVERR", addr));
  endtask

  task automatic write_refused(input logic [17:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    transfer(addr, 1'b1, data, 4'hF, unused, error);
    if (!error) tb_error($sformatf("APB: write %h to %h was not refused", data, addr));
  endtask

  task automatic read_refused(input logic [17:0] addr);
    logic [31:0] data;
    bit error;
    transfer(addr, 1'b0, '0, '0, data, error);
    if (!error) tb_error($sformatf("APB: read of %h was not refused", addr));
  endtask

  // Write and report the response instead of judging it
  task automatic write_status(input logic [17:0] addr, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, 4'hF, unused, error);
  endtask

  // Print the bus in every selected cycle
  always @(posedge clk_i) begin
    if (monitor && apb_req_o.psel) begin
      tb_info($sformatf("APB bus: penable %b pwrite %b paddr %h pready %b pslverr %b",
                        apb_req_o.penable, apb_req_o.pwrite, apb_req_o.paddr, apb_rsp_i.pready,
                        apb_rsp_i.pslverr));
    end
  end

`ifndef SYNTHESIS
  // Setup before every access
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_o.psel && apb_req_o.penable |->
      $past(apb_req_o.psel && (!apb_req_o.penable || !apb_rsp_i.pready)))
  else tb_error("APB: access without setup");
`endif

endmodule
