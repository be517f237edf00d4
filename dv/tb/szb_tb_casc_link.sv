// Cascade link model, one direction

module szb_tb_casc_link
  import szb_tb_pkg::*;
#(
    parameter type casc_req_t = szb_pkg::szb_casc_req_t,
    parameter type casc_rsp_t = szb_pkg::szb_casc_rsp_t,
    // Direction, up from the leaf to the root or down from the root to the leaf
    parameter string Name = "up"
) (
    input  logic      clk_i,
    input  casc_req_t send_req_i,
    output casc_rsp_t send_rsp_o,
    output casc_req_t recv_req_o
);

  localparam int unsigned LinkCycles = szb_pkg::CascLinkCycles;

  typedef struct {
    logic [31:0] data;
    logic last;
    longint unsigned due;
  } word_t;

  word_t queue[$];
  longint unsigned cycle;
  longint unsigned last_due;
  szb_tb_rand rng;

  // Settings
  int unsigned latency;
  int unsigned jitter;
  longint unsigned stall_cycle;
  int unsigned stall_length;
  longint unsigned lose_cycle;
  longint unsigned break_cycle;
  longint unsigned cut_cycle;
  longint unsigned cut_length;
  longint unsigned retag_cycle;
  bit noise;

  // State of the faults
  bit frame_open;
  bit dropping;
  bit lose_done;
  bit break_done;
  bit retag_done;
  int unsigned frame_word;
  int unsigned words_sent;
  int unsigned words_lost;
  int unsigned frames_lost;
  int unsigned frames_broken;
  longint unsigned stalled_cycles;

  function automatic string key(string field);
    return {"link_", Name, "_", field};
  endfunction

  function automatic longint unsigned setting(string field, longint unsigned fallback);
    longint unsigned value;
    if ($value$plusargs({key(field), "=%d"}, value)) return value;
    if ($value$plusargs({"link_", field, "=%d"}, value)) return value;
    return fallback;
  endfunction

  initial begin
    cycle = 0;
    last_due = 0;
    latency = int'(setting("latency", 8));
    jitter = int'(setting("jitter", 0));
    stall_cycle = setting("stall_cycle", '1);
    stall_length = int'(setting("stall_length", 0));
    lose_cycle = setting("lose_cycle", '1);
    break_cycle = setting("break_cycle", '1);
    cut_cycle = setting("cut_cycle", '1);
    cut_length = setting("cut_length", '1);
    retag_cycle = setting("retag_cycle", '1);
    noise = setting("noise", 0) != 0;
    rng = new(int'(setting("seed", arg_int("seed", 1))), Name == "up" ? 41 : 42);
    frame_open = 0;
    dropping = 0;
    lose_done = 0;
    break_done = 0;
    retag_done = 0;
    frame_word = 0;
    words_sent = 0;
    words_lost = 0;
    frames_lost = 0;
    frames_broken = 0;
    stalled_cycles = 0;
    send_rsp_o = '0;
    recv_req_o = '0;
    if (latency + jitter > LinkCycles) begin
      tb_error($sformatf("link %s: latency %0d plus jitter %0d above %0d cycles", Name, latency, jitter,
                         LinkCycles));
    end
    tb_info($sformatf("link %s: latency %0d, jitter %0d", Name, latency, jitter));
  end

  function automatic bit cut_at(longint unsigned at);
    return at >= cut_cycle && at - cut_cycle < cut_length;
  endfunction

  // Take the transferred words, then deliver each in its cycle
  always @(posedge clk_i) begin
    longint unsigned due;
    bit drop;
    logic [31:0] data;
    cycle <= cycle + 1;
    if (send_req_i.tvalid && send_rsp_o.tready) begin
      drop = 0;

      // Lose a whole frame, or break one by dropping its second word
      if (!frame_open) begin
        frame_word = 0;
        dropping = 0;
        if (!lose_done && cycle >= lose_cycle) begin
          lose_done = 1;
          dropping = 1;
          frames_lost++;
          tb_info($sformatf("link %s: frame lost from cycle %0d", Name, cycle));
        end
      end
      if (dropping) drop = 1;
      if (!break_done && cycle >= break_cycle && frame_word == 1) begin
        break_done = 1;
        drop = 1;
        frames_broken++;
        tb_info($sformatf("link %s: word 1 of a frame dropped at cycle %0d", Name, cycle));
      end
      if (cut_at(cycle)) drop = 1;

      // Give the first announcement after the retag cycle a commit tag that no chip holds
      data = send_req_i.tdata;
      if (!retag_done && cycle >= retag_cycle && data[31:28] == szb_pkg::CascTypeAnnounce) begin
        retag_done = 1;
        data[23:16] = data[23:16] ^ 8'hA5;
        tb_info($sformatf("link %s: announcement tag %0d sent as %0d at cycle %0d", Name,
                          send_req_i.tdata[23:16], data[23:16], cycle));
      end
      frame_open = !send_req_i.tlast;
      frame_word++;
      if (drop) begin
        words_lost++;
      end else begin
        due = cycle + latency + rng.range(0, jitter);
        if (due <= last_due) due = last_due + 1;
        if (due > cycle + LinkCycles) begin
          tb_error($sformatf("link %s: word of cycle %0d due in cycle %0d", Name, cycle, due));
        end
        last_due = due;
        queue.push_back('{data: data, last: send_req_i.tlast, due: due});
        words_sent++;
      end
    end

    // Drive a word into the receiver's cycle due, or noise when the link carries none
    if (queue.size() != 0 && queue[0].due == cycle + 1) begin
      word_t word;
      word = queue.pop_front();
      recv_req_o.tvalid <= 1'b1;
      recv_req_o.tdata <= word.data;
      recv_req_o.tlast <= word.last;
    end else if (noise) begin
      recv_req_o.tvalid <= rng.chance(50);
      recv_req_o.tdata <= rng.next();
      recv_req_o.tlast <= rng.chance(20);
    end else begin
      recv_req_o <= '0;
    end
    if (queue.size() != 0 && queue[0].due <= cycle) begin
      tb_error($sformatf("link %s: word due in cycle %0d missed", Name, queue[0].due));
      void'(queue.pop_front());
    end

    // Hold tready low in the stall
    send_rsp_o.tready <= !(cycle >= stall_cycle && cycle - stall_cycle < stall_length);
    if (!send_rsp_o.tready) stalled_cycles++;
  end

  final begin
    tb_info($sformatf("link %s: %0d words delivered, %0d lost, %0d frames lost, %0d broken, %0d stalled cycles",
                      Name, words_sent, words_lost, frames_lost, frames_broken, stalled_cycles));
  end

endmodule
