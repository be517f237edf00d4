// IQ demodulator unit testbench

module tb_szb_iqd;

  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumBeams = Cfg.NumBeams;
  localparam int TimeoutCycles = 4000000;
  localparam int DrainCycles = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  szb_firing_t firing;
  szb_load_t load;
  logic load_done;
  szb_beam_t [NumBeams-1:0] beam_in;
  logic sat_in;
  szb_beam_t [NumBeams-1:0] beam_out;
  logic sat_out;

  szb_iqd #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .firing_i   (firing),
      .load_i     (load),
      .load_done_i(load_done),
      .beam_i     (beam_in),
      .sat_i      (sat_in),
      .beam_o     (beam_out),
      .sat_o      (sat_out)
  );

  always #1 clk = ~clk;

  localparam string UnitName = "iqd tb";
  localparam int UnitErrorsShown = 20;
  `include "szb_unit_check.svh"
  int cycle = 0;
  int stim_file;
  int out_file;
  szb_tag_t tag;

  // Log the outputs of the last edge, which belong to the cycle after the one
  // driven last, then advance one cycle
  task automatic tick();
    @(negedge clk);
    for (int b = 0; b < NumBeams; b++) begin
      if (beam_out[b].valid) begin
        $fdisplay(out_file, "o %0d %0d %0d %0d %h %0d %0d %0d %0d %0d %0d %0d %0d %0d %h",
                  cycle + 1, b, beam_out[b].first, beam_out[b].last, beam_out[b].data,
                  beam_out[b].tag.firing, beam_out[b].tag.frame, beam_out[b].tag.line,
                  beam_out[b].tag.beam, beam_out[b].tag.bank, beam_out[b].tag.rx_profile,
                  beam_out[b].tag.format, beam_out[b].tag.decim, beam_out[b].tag.count,
                  beam_out[b].flags);
      end
    end
    if (sat_out) $fdisplay(out_file, "s %0d", cycle + 1);
    cycle++;
    if (cycle > TimeoutCycles) begin
      check_abort($sformatf("watchdog after %0d cycles", cycle));
    end
  endtask

  task automatic clear_inputs();
    rst_n = 1'b1;
    firing = '0;
    load = '0;
    load_done = 1'b0;
    beam_in = '0;
    sat_in = 1'b0;
  endtask

  // Play the stimulus file, one command per line
  initial begin
    string stim_name;
    string out_name;
    string command;
    int count;
    int fields;
    int mask;
    int first;
    int last;
    int flags;
    int sat;
    int addr;
    logic [31:0] data;
    int sample[4];
    int tag_fields[6];
    int commands = 0;

    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("out=%s", out_name)) begin
      check_abort("+stim= and +out= are needed");
    end
    stim_file = $fopen(stim_name, "r");
    out_file  = $fopen(out_name, "w");
    if (stim_file == 0 || out_file == 0) begin
      check_abort($sformatf("cannot open %s or %s", stim_name, out_name));
    end
    clear_inputs();
    tag   = '0;
    rst_n = 1'b0;

    forever begin
      fields = $fscanf(stim_file, "%s", command);
      if (fields != 1) begin
        check_abort("stimulus ends without an end command");
      end
      commands++;
      if (commands % 20000 == 0) $display("iqd tb: %0d commands, cycle %0d", commands, cycle);
      case (command)
        "r": begin
          fields = $fscanf(stim_file, "%d", count);
          repeat (count) begin
            tick();
            clear_inputs();
            rst_n = 1'b0;
          end
        end
        "i": begin
          fields = $fscanf(stim_file, "%d", count);
          repeat (count) begin
            tick();
            clear_inputs();
          end
        end
        "t": begin
          fields = $fscanf(
              stim_file,
              "%d %d %d %d %d %d",
              tag_fields[0],
              tag_fields[1],
              tag_fields[2],
              tag_fields[3],
              tag_fields[4],
              tag_fields[5]
          );
          tag.firing = tag_fields[0];
          tag.frame = tag_fields[1];
          tag.line = LineIndexWidth'(tag_fields[2]);
          tag.bank = tag_fields[3][0];
          tag.rx_profile = ProfileIndexWidth'(tag_fields[4]);
          tag.count = DepthWidth'(tag_fields[5]);
        end
        "f": begin
          tick();
          clear_inputs();
          firing.valid  = 1'b1;
          firing.firing = tag.firing;
        end
        "l": begin
          fields = $fscanf(stim_file, "%d %h", addr, data);
          tick();
          clear_inputs();
          load.valid = 1'b1;
          load.addr  = LoadAddrWidth'(addr);
          load.data  = data;
        end
        "d": begin
          tick();
          clear_inputs();
          load_done = 1'b1;
        end
        "p": begin
          tick();
          clear_inputs();
          sat_in = 1'b1;
        end
        "s": begin
          fields = $fscanf(
              stim_file,
              "%d %d %d %d %d %d %d %d %d",
              mask,
              first,
              last,
              flags,
              sat,
              sample[0],
              sample[1],
              sample[2],
              sample[3]
          );
          if (fields != 9) begin
            check_abort($sformatf("bad sample command %0d", commands));
          end
          tick();
          clear_inputs();
          sat_in = sat[0];
          for (int b = 0; b < NumBeams; b++) begin
            beam_in[b].valid = mask[b];
            beam_in[b].first = first[0];
            beam_in[b].last = last[0];
            beam_in[b].data = {16'h0, sample[b][15:0]};
            beam_in[b].tag = tag;
            beam_in[b].tag.beam = 2'(b);
            beam_in[b].tag.format = FmtRf;
            beam_in[b].flags = last[0] ? szb_flags_t'(flags) : '0;
          end
        end
        "e": begin
          repeat (DrainCycles) begin
            tick();
            clear_inputs();
          end
          $fdisplay(out_file, "end %0d", cycle);
          $fclose(out_file);
          $display("iqd tb: stimulus done after %0d cycles", cycle);
          $finish;
        end
        default: begin
          check_abort($sformatf("unknown command '%s'", command));
        end
      endcase
    end
  end

endmodule
