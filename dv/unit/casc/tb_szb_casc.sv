// Cascade link unit test

module tb_szb_casc;

  import szb_pkg::*;

`ifdef CFG_REDUCED
  localparam szb_cfg_t Cfg = SzbCfgReduced;
`else
  localparam szb_cfg_t Cfg = SzbCfgFull;
`endif
  localparam int NumBeams = Cfg.NumBeams;
  localparam int Leaf = 0;
  localparam int Root = 1;
  localparam int LeafWords = 2 + NumBeams;
  localparam int RootLastWord = AnnounceWords;
  localparam int LeafLastWord = 1 + NumBeams;
  localparam int TimeoutCycles = 200000;

  // Frame decisions of the link model
  localparam int Pass = 0;
  localparam int Lose = 1;
  localparam int BadStatusType = 2;
  localparam int BadSecondType = 3;
  localparam int NoLast = 4;
  localparam int EarlyLast = 5;
  localparam int MissingWord = 6;

  typedef struct packed {
    logic        last;
    logic [31:0] data;
  } word_t;

  typedef struct packed {
    word_t   word;
    longint  arrive;
  } flight_t;

  typedef struct packed {
    logic [3:0]                            firing;
    logic                                  bank;
    logic [NumBeams-1:0]                   valid;
    logic [15:0]                           depth;
    logic [NumBeams-1:0][CascSumWidth-1:0] sum;
    logic [NumBeams-1:0][7:0]              flags;
  } entry_t;

  typedef struct packed {
    longint          cycle;
    szb_casc_leaf_t  leaf;
    logic [MaxBeams-1:0] miss;
  } result_t;

  typedef struct packed {
    longint        frame;
    logic [3:0]    slot;
    szb_casc_sum_t sum;
  } planned_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  // Inputs of both chips
  szb_time_t time_base;
  int leaf_offset = 0;
  szb_time_t chip_time[2];
  szb_role_e role[2];
  logic synced[2];
  logic running[2];
  szb_casc_req_t in_req[2];
  szb_casc_rsp_t in_rsp[2];
  szb_casc_req_t out_req[2];
  szb_casc_rsp_t out_rsp[2];
  szb_casc_leaf_status_t leaf_status;
  szb_casc_root_status_t root_status;
  szb_casc_announce_t announce_in[2];
  szb_casc_sum_t sum_in[2];
  szb_casc_sum_t key_in[2];

  // Outputs of both chips
  szb_casc_leaf_t leaf_out[2];
  szb_casc_announce_t announce_out[2];
  szb_casc_leaf_status_t peer_leaf[2];
  szb_casc_root_status_t peer_root[2];
  logic link_up[2];
  szb_casc_cause_t cause[2];
  logic [MaxBeams-1:0] miss[2];
  logic drop[2];

  for (genvar c = 0; c < 2; c++) begin : g_chip
    szb_casc #(
        .Cfg(Cfg)
    ) dut (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .role_i        (role[c]),
        .time_i        (chip_time[c]),
        .synced_i      (synced[c]),
        .running_i     (running[c]),
        .restart_i     (1'b0),
        .casc_in_req_i (in_req[c]),
        .casc_in_rsp_o (in_rsp[c]),
        .casc_out_req_o(out_req[c]),
        .casc_out_rsp_i(out_rsp[c]),
        .leaf_status_i (leaf_status),
        .root_status_i (root_status),
        .announce_i    (announce_in[c]),
        .leaf_sum_i    (sum_in[c]),
        .key_i         (key_in[c]),
        .leaf_o        (leaf_out[c]),
        .announce_o    (announce_out[c]),
        .peer_leaf_o   (peer_leaf[c]),
        .peer_root_o   (peer_root[c]),
        .link_up_o     (link_up[c]),
        .cause_o       (cause[c]),
        .miss_o        (miss[c]),
        .drop_o        (drop[c])
    );
  end

  always #1 clk = ~clk;

  localparam string UnitName = "casc";
  localparam int UnitErrorsShown = 20;
  `include "szb_unit_check.svh"
  int seed = 5;
  bit reset_seen = 0;

  // Link model, one direction per sending chip
  flight_t flight[2][$];
  longint last_arrive[2];
  int latency_max[2];
  int stall_percent[2];
  int lose_percent[2];
  int bad_percent[2];
  bit mute[2];
  bit frame_open[2];
  int frame_action[2];
  int frame_word[2];
  bit stalled[2];

  // Sender reference
  word_t sent[2][$];
  szb_casc_sum_t pend_sum;
  szb_casc_announce_t pend_announce;
  bit exp_drop[2];
  bit exp_ready[2];

  // Receiver reference
  int parse_index[2];
  bit parse_skip[2];
  word_t parse_words[2][6];
  szb_casc_leaf_status_t exp_peer_leaf;
  szb_casc_root_status_t exp_peer_root;
  szb_casc_announce_t exp_announce;
  int silence[2];
  bit heard[2];
  szb_casc_cause_t exp_cause[2];
  szb_role_e last_role[2];

  // Link FIFO reference of the root
  entry_t fifo[$];
  bit write_pending;
  entry_t write_entry;
  int pops_pending;
  longint pops_cycle;
  result_t results[$];

  // Plans of the leaf's samples and the root's keys
  planned_t leaf_plan[$];
  planned_t key_plan[$];
  szb_casc_announce_t announce_plan;
  int announce_gap = 0;
  logic [31:0] next_firing = 32'h1234_5670;

  // Counts of what was seen
  int count_matches = 0;
  int count_misses = 0;
  int count_stale = 0;
  int count_fifo_drops = 0;
  int count_send_drops = 0;
  int count_lost = 0;
  int count_bad = 0;
  int count_window = 0;
  int count_loss = 0;
  int count_announce = 0;
  int count_status = 0;
  int count_burst = 0;
  int count_reset_words = 0;
  int count_received = 0;
  int misses_of[logic [31:0]];

  function automatic int next_random(int range);
    seed = seed * 1103515245 + 12345;
    return int'((unsigned'(seed) >> 8) % unsigned'(range));
  endfunction

  function automatic logic [31:0] random_word();
    return {16'(next_random(65536)), 16'(next_random(65536))};
  endfunction

  // Words of a frame composed at slot 0
  function automatic void compose(int chip, ref word_t words[$]);
    word_t word;
    words.delete();
    if (role[chip] == RoleLeaf) begin
      word.last = 1'b0;
      word.data = {4'hA, leaf_status.synced, leaf_status.fault, leaf_status.holdoff,
                   leaf_status.casc_error, leaf_status.start_ready, leaf_status.pending_valid,
                   leaf_status.active_valid, chip_time[chip].frame[4:0],
                   leaf_status.pending_tag, leaf_status.active_tag};
      words.push_back(word);
      word.data = 32'hB000_0000;
      if (pend_sum.valid) begin
        word.data[27:24] = pend_sum.firing[3:0];
        word.data[23] = pend_sum.bank;
        word.data[22] = pend_sum.first;
        word.data[21] = pend_sum.last;
        word.data[19:16] = 4'(pend_sum.beam_valid);
        word.data[15:0] = pend_sum.depth;
      end
      words.push_back(word);
      for (int b = 0; b < NumBeams; b++) begin
        word.data = '0;
        if (pend_sum.valid && pend_sum.beam_valid[b]) begin
          word.data[23:0] = pend_sum.sum[b];
          if (pend_sum.last) word.data[31:24] = pend_sum.flags[b];
        end
        word.last = (b == NumBeams - 1);
        words.push_back(word);
      end
    end else begin
      word.data = {4'hC, root_status.synced, root_status.running, 5'd0,
                   chip_time[chip].frame[4:0], 16'd0};
      word.last = !pend_announce.valid;
      words.push_back(word);
      if (pend_announce.valid) begin
        word.last = 1'b0;
        word.data = {4'hD, 3'd0, pend_announce.bank, pend_announce.tag, 4'd0,
                     pend_announce.index};
        words.push_back(word);
        word.data = pend_announce.firing;
        words.push_back(word);
        word.data = pend_announce.start_frame;
        words.push_back(word);
        word.data = pend_announce.entry[31:0];
        words.push_back(word);
        word.data = pend_announce.entry[63:32];
        word.last = 1'b1;
        words.push_back(word);
      end
    end
  endfunction

  // Reset every reference state
  task automatic reset_reference();
    for (int c = 0; c < 2; c++) begin
      sent[c].delete();
      exp_drop[c] = 0;
      exp_ready[c] = 0;
      parse_index[c] = 0;
      parse_skip[c] = 0;
      silence[c] = CascLossCycles;
      exp_cause[c] = '0;
      last_role[c] = role[c];
    end
    pend_sum = '0;
    pend_announce = '0;
    exp_peer_leaf = '0;
    exp_peer_root = '0;
    exp_announce = '0;
    fifo.delete();
    write_pending = 0;
    pops_pending = 0;
    results.delete();
  endtask

  // Compare every output with the reference
  task automatic check_outputs();
    for (int c = 0; c < 2; c++) begin
      result_t expect_result;
      check(in_rsp[c].tready == exp_ready[c], $sformatf("cycle %0d chip %0d: tready %b", cycle, c,
                                                         in_rsp[c].tready));
      check(out_req[c].tvalid == (sent[c].size() > 0),
            $sformatf("cycle %0d chip %0d: tvalid %b, %0d words expected", cycle, c,
                      out_req[c].tvalid, sent[c].size()));
      if (out_req[c].tvalid && sent[c].size() > 0) begin
        check(out_req[c].tdata == sent[c][0].data && out_req[c].tlast == sent[c][0].last,
              $sformatf("cycle %0d chip %0d: word %h last %b, expected %h %b", cycle, c,
                        out_req[c].tdata, out_req[c].tlast, sent[c][0].data, sent[c][0].last));
      end
      check(drop[c] == exp_drop[c], $sformatf("cycle %0d chip %0d: drop %b", cycle, c, drop[c]));
      check(cause[c] == exp_cause[c], $sformatf("cycle %0d chip %0d: causes %b, expected %b",
                                                 cycle, c, cause[c], exp_cause[c]));
      check(link_up[c] == (silence[c] < CascLossCycles),
            $sformatf("cycle %0d chip %0d: link up %b", cycle, c, link_up[c]));
      check(peer_leaf[c] == ((c == Root) ? exp_peer_leaf : '0),
            $sformatf("cycle %0d chip %0d: leaf status %h, expected %h", cycle, c, peer_leaf[c],
                      exp_peer_leaf));
      check(peer_root[c] == ((c == Leaf) ? exp_peer_root : '0),
            $sformatf("cycle %0d chip %0d: root status %b", cycle, c, peer_root[c]));
      if (c == Leaf && exp_announce.valid) begin
        check(announce_out[c] == exp_announce,
              $sformatf("cycle %0d chip %0d: announcement %h, expected %h", cycle, c,
                        announce_out[c], exp_announce));
      end else begin
        check(!announce_out[c].valid, $sformatf("cycle %0d chip %0d: stray announcement", cycle, c));
      end
      expect_result = '0;
      if (c == Root && results.size() > 0 && results[0].cycle == cycle) begin
        expect_result = results.pop_front();
      end
      check(leaf_out[c] == expect_result.leaf && miss[c] == expect_result.miss,
            $sformatf("cycle %0d chip %0d: match %b miss %b, expected %b %b", cycle, c,
                      leaf_out[c].match, miss[c], expect_result.leaf.match, expect_result.miss));
      if (leaf_out[c] != expect_result.leaf && leaf_out[c].match == expect_result.leaf.match) begin
        $display("  sums %h, expected %h", leaf_out[c].sum, expect_result.leaf.sum);
      end
    end
    if (results.size() > 0 && results[0].cycle <= cycle) begin
      check_fail($sformatf("cycle %0d: result of cycle %0d not compared", cycle, results[0].cycle));
      void'(results.pop_front());
    end
  endtask

  // Decide what the link does with a frame that starts now
  function automatic int frame_decision(int chip);
    int pick;
    if (mute[chip]) return Lose;
    pick = next_random(1000);
    if (pick < lose_percent[chip] * 10) return Lose;
    if (pick < (lose_percent[chip] + bad_percent[chip]) * 10) return BadStatusType + next_random(5);
    return Pass;
  endfunction

  // Carry a word that the sender gave away
  task automatic carry(int chip, word_t word);
    longint arrive;
    bit keep;
    bit ends;
    ends = word.last;
    if (!frame_open[chip]) begin
      frame_action[chip] = frame_decision(chip);
      frame_word[chip] = 0;
      frame_open[chip] = 1;
      if (frame_action[chip] == Lose) count_lost++;
      else if (frame_action[chip] != Pass) count_bad++;
    end
    keep = (frame_action[chip] != Lose);
    unique case (frame_action[chip])
      BadStatusType: if (frame_word[chip] == 0) word.data[31:28] = 4'h7;
      BadSecondType: if (frame_word[chip] == 1) word.data[31:28] = 4'h5;
      NoLast: word.last = 1'b0;
      EarlyLast: if (frame_word[chip] == 1) word.last = 1'b1;
      MissingWord: if (frame_word[chip] == 2) keep = 0;
      default: ;
    endcase
    // A root frame of one word has no second word to spoil
    if (frame_action[chip] == BadSecondType && word.last && frame_word[chip] == 0) begin
      word.data[31:28] = 4'h6;
    end
    if (frame_action[chip] == MissingWord && word.last && frame_word[chip] < 2) keep = 0;
    frame_word[chip]++;
    if (ends) frame_open[chip] = 0;
    if (!keep) return;
    arrive = cycle + 1 + longint'(next_random(latency_max[chip]));
    if (arrive <= last_arrive[chip]) arrive = last_arrive[chip] + 1;
    last_arrive[chip] = arrive;
    flight[chip].push_back('{word: word, arrive: arrive});
  endtask

  // Check a word that reached a receiver, as the frame rules say
  task automatic receive(int chip, word_t word);
    bit is_root;
    bit ok;
    bit ends;
    bit status_word;
    logic [4:0] distance;
    int last_index;
    is_root = (role[chip] == RoleRoot);
    last_index = is_root ? LeafLastWord : RootLastWord;
    status_word = !parse_skip[chip] && parse_index[chip] == 0
        && word.data[31:28] == (is_root ? 4'hA : 4'hC);
    if (status_word) begin
      count_status++;
      heard[chip] = 1;
      distance = chip_time[chip].frame[4:0] - word.data[20:16];
      if (synced[chip] && word.data[27] && distance > 5'(CascWindowFrames)) begin
        exp_cause[chip].frame_window = 1'b1;
        count_window++;
      end
    end
    if (parse_skip[chip]) begin
      parse_skip[chip] = !word.last;
      return;
    end
    if (parse_index[chip] == 0) begin
      ok = status_word && (is_root ? !word.last : 1'b1);
    end else begin
      ok = (word.last == (parse_index[chip] == last_index));
      if (parse_index[chip] == 1) ok = ok && word.data[31:28] == (is_root ? 4'hB : 4'hD);
    end
    ends = word.last;
    if (!ok) begin
      if (is_root) exp_cause[chip].leaf_drop = 1'b1;
      parse_index[chip] = 0;
      parse_skip[chip] = !word.last;
      return;
    end
    parse_words[chip][parse_index[chip]] = word;
    if (!ends) begin
      parse_index[chip]++;
      return;
    end

    // Decode the whole frame
    if (is_root) begin
      logic [31:0] status;
      logic [31:0] sample;
      status = parse_words[chip][0].data;
      sample = parse_words[chip][1].data;
      exp_peer_leaf = '{synced: status[27], fault: status[26], holdoff: status[25],
                        casc_error: status[24], start_ready: status[23],
                        pending_valid: status[22], active_valid: status[21],
                        pending_tag: status[15:8], active_tag: status[7:0]};
      if (sample[16+:NumBeams] != '0) begin
        write_pending = 1;
        write_entry.firing = sample[27:24];
        write_entry.bank = sample[23];
        write_entry.valid = sample[16+:NumBeams];
        write_entry.depth = sample[15:0];
        for (int b = 0; b < NumBeams; b++) begin
          write_entry.sum[b] = parse_words[chip][2+b].data[23:0];
          write_entry.flags[b] = parse_words[chip][2+b].data[31:24];
        end
      end
    end else begin
      exp_peer_root = '{synced: parse_words[chip][0].data[27],
                        running: parse_words[chip][0].data[26]};
      if (parse_index[chip] == RootLastWord) begin
        exp_announce.valid = 1'b1;
        exp_announce.bank = parse_words[chip][1].data[24];
        exp_announce.tag = parse_words[chip][1].data[23:16];
        exp_announce.index = parse_words[chip][1].data[11:0];
        exp_announce.firing = parse_words[chip][2].data;
        exp_announce.start_frame = parse_words[chip][3].data;
        exp_announce.entry = {parse_words[chip][5].data, parse_words[chip][4].data};
        count_announce++;
      end
    end
    parse_index[chip] = 0;
  endtask

  // Look up the root's own sample in the FIFO reference
  task automatic look_up(szb_casc_sum_t key);
    result_t result;
    int skip;
    bit hit;
    skip = 0;
    while (skip < fifo.size()) begin
      entry_t entry;
      logic [3:0] behind;
      entry = fifo[skip];
      behind = key.firing[3:0] - entry.firing;
      // An entry of the key's firing at or past its depth, or of a later firing, stops the skip
      if (behind == 0 && entry.bank == key.bank && entry.depth >= key.depth) break;
      if (behind > 4'd7) break;
      skip++;
    end
    hit = (skip < fifo.size()) && fifo[skip].firing == key.firing[3:0]
        && fifo[skip].bank == key.bank && fifo[skip].depth == key.depth;
    if (skip > 1) count_burst++;
    count_stale += skip;
    result = '0;
    result.cycle = cycle + CascMatchLatency;
    for (int b = 0; b < NumBeams; b++) begin
      if (key.beam_valid[b] && !(hit && fifo[skip].valid[b])) misses_of[key.firing]++;
      if (key.beam_valid[b]) begin
        if (hit && fifo[skip].valid[b]) begin
          result.leaf.match[b] = 1'b1;
          result.leaf.sum[b] = fifo[skip].sum[b];
          result.leaf.flags[b] = fifo[skip].flags[b];
          count_matches++;
        end else begin
          result.miss[b] = 1'b1;
          count_misses++;
        end
      end
    end
    results.push_back(result);
    pops_pending = skip + int'(hit);
    pops_cycle = cycle + 1;
  endtask

  // Advance the reference by the events of this cycle
  task automatic model_cycle();
    bit flush[2];
    for (int c = 0; c < 2; c++) begin
      exp_drop[c] = 0;
      exp_cause[c] = '0;
      flush[c] = (role[c] != last_role[c]);
      last_role[c] = role[c];
    end
    exp_announce.valid = 1'b0;
    if (!rst_n) begin
      reset_reference();
      return;
    end

    // Root FIFO: look up, then the write and the pops of this cycle
    if (role[Root] != RoleRoot || flush[Root]) begin
      fifo.delete();
      write_pending = 0;
      pops_pending = 0;
    end else begin
      if (key_in[Root].valid) look_up(key_in[Root]);
      if (write_pending) begin
        if (fifo.size() == CascFifoFrames) count_fifo_drops++;
        else fifo.push_back(write_entry);
        write_pending = 0;
      end
      if (pops_pending > 0 && pops_cycle == cycle) begin
        repeat (pops_pending) void'(fifo.pop_front());
        pops_pending = 0;
      end
    end

    for (int c = 0; c < 2; c++) begin
      bit active;
      bit pop;
      active = (role[c] != RoleSingle) && !flush[c];
      if (!active) begin
        sent[c].delete();
        // The resting receiver follows the frames, and a role change skips the rest of one
        if (exp_ready[c] && in_req[c].tvalid) begin
          parse_skip[c] = !in_req[c].tlast;
          void'(flight[1-c].pop_front());
        end else begin
          parse_skip[c] = parse_skip[c] || (parse_index[c] != 0);
        end
        parse_index[c] = 0;
        silence[c] = CascLossCycles;
        if (c == Leaf) begin
          pend_sum = '0;
          exp_peer_root = '0;
        end else begin
          pend_announce = '0;
          exp_peer_leaf = '0;
        end
        exp_ready[c] = 1;
        continue;
      end

      // Words that reach the receiver, and the silence since the last status word
      heard[c] = 0;
      if (exp_ready[c] && in_req[c].tvalid) begin
        receive(c, '{last: in_req[c].tlast, data: in_req[c].tdata});
        void'(flight[1-c].pop_front());
        count_received++;
      end
      if (running[c] && !heard[c] && silence[c] == CascLossCycles - 1) begin
        exp_cause[c].link_loss = 1'b1;
        count_loss++;
      end
      if (heard[c]) silence[c] = 0;
      else if (silence[c] < CascLossCycles) silence[c]++;

      // Words that leave the sender
      pop = (sent[c].size() > 0) && out_rsp[c].tready;
      if (pop) carry(c, sent[c][0]);
      if (time_base.slot == 0) begin
        word_t words[$];
        compose(c, words);
        if (words.size() <= CascOutWords - sent[c].size()) begin
          if (pop) void'(sent[c].pop_front());
          pop = 0;
          foreach (words[i]) sent[c].push_back(words[i]);
        end else begin
          exp_drop[c] = 1;
          count_send_drops++;
        end
        if (role[c] == RoleLeaf) pend_sum.valid = 1'b0;
        if (role[c] == RoleRoot) pend_announce.valid = 1'b0;
      end
      if (pop) void'(sent[c].pop_front());
      exp_ready[c] = 1;
    end

    // Pending sample and announcement
    if (role[Leaf] == RoleLeaf && !flush[Leaf] && sum_in[Leaf].valid) pend_sum = sum_in[Leaf];
    if (role[Root] == RoleRoot && !flush[Root] && announce_in[Root].valid) begin
      pend_announce = announce_in[Root];
    end
  endtask

  // Present the words that have arrived and the senders' tready
  task automatic drive_link();
    for (int c = 0; c < 2; c++) begin
      int receiver;
      receiver = 1 - c;
      in_req[receiver] = '0;
      if (flight[c].size() > 0 && flight[c][0].arrive <= cycle) begin
        in_req[receiver].tvalid = 1'b1;
        in_req[receiver].tdata = flight[c][0].word.data;
        in_req[receiver].tlast = flight[c][0].word.last;
      end
      if (stalled[c]) stalled[c] = next_random(100) >= 10;
      else stalled[c] = next_random(100) < stall_percent[c];
      out_rsp[c].tready = !stalled[c];
    end
  endtask

  // Drive the plans of this cycle
  task automatic drive_plans();
    sum_in[Leaf] = '0;
    key_in[Root] = '0;
    announce_in[Root] = '0;
    // The other chip's inputs are ignored, so they carry noise
    sum_in[Root] = '0;
    sum_in[Root].valid = next_random(8) == 0;
    sum_in[Root].firing = random_word();
    key_in[Leaf] = '0;
    key_in[Leaf].valid = next_random(8) == 0;
    key_in[Leaf].depth = 16'(next_random(65536));
    announce_in[Leaf] = '0;
    announce_in[Leaf].valid = next_random(8) == 0;
    announce_in[Leaf].firing = random_word();
    while (leaf_plan.size() > 0 && leaf_plan[0].frame < longint'(time_base.frame)) begin
      void'(leaf_plan.pop_front());
    end
    if (leaf_plan.size() > 0 && leaf_plan[0].frame == longint'(time_base.frame)
        && leaf_plan[0].slot == time_base.slot) begin
      sum_in[Leaf] = leaf_plan.pop_front().sum;
    end
    while (key_plan.size() > 0 && key_plan[0].frame < longint'(time_base.frame)) begin
      void'(key_plan.pop_front());
    end
    if (key_plan.size() > 0 && key_plan[0].frame == longint'(time_base.frame)
        && key_plan[0].slot == time_base.slot) begin
      key_in[Root] = key_plan.pop_front().sum;
    end
    if (announce_gap > 0) begin
      announce_gap--;
    end else if (time_base.slot == 4'(next_random(10))) begin
      announce_in[Root].valid = 1'b1;
      announce_in[Root].firing = random_word();
      announce_in[Root].index = 12'(next_random(4096));
      announce_in[Root].entry = {random_word(), random_word()};
      announce_in[Root].bank = next_random(2) == 1;
      announce_in[Root].tag = 8'(next_random(256));
      announce_in[Root].start_frame = random_word();
      announce_gap = 100 + next_random(200);
    end
    if (time_base.slot == 4'd3 && next_random(20) == 0) begin
      leaf_status = szb_casc_leaf_status_t'(next_random(1 << 23));
      root_status = szb_casc_root_status_t'(next_random(4));
    end
  endtask

  // One clock cycle
  task automatic step();
    // The cycle in which reset falls shows the reset flops only after it
    if (!rst_n) begin
      reset_reference();
      for (int c = 0; c < 2; c++) frame_open[c] = 0;
    end
    if (rst_n || reset_seen) check_outputs();
    reset_seen = !rst_n;
    drive_plans();
    drive_link();
    chip_time[Root] = time_base;
    chip_time[Leaf] = time_base;
    chip_time[Leaf].frame = time_base.frame + FrameWidth'(leaf_offset);
    #0;
    model_cycle();
    @(negedge clk);
    cycle++;
    time_base.slot = (time_base.slot == 4'd9) ? 4'd0 : time_base.slot + 4'd1;
    if (time_base.slot == 0) time_base.frame++;
    if (cycle > TimeoutCycles) check_abort($sformatf("watchdog after %0d cycles", cycle));
  endtask

  // Run the cycles from one process, so that the scenario waits without a
  // copy of the cycle at every wait
  int requested = 0;
  int completed = 0;

  initial begin
    forever begin
      wait (completed < requested);
      step();
      completed++;
    end
  end

  task automatic tick(int cycles = 1);
    requested += cycles;
    wait (completed == requested);
  endtask

  // Plan one firing: the leaf's samples, and the root's keys a lead later
  task automatic plan_firing(int start, int lead, int count, int first_key, bit keys,
                             bit partial_valid, int key_change = 0);
    logic bank;
    int beams;
    logic [3:0] key_slot;
    beams = 1 + next_random(NumBeams);
    key_slot = 4'(next_random(10));
    bank = next_random(2) == 1;
    for (int m = 0; m < count; m++) begin
      planned_t item;
      item = '0;
      item.frame = longint'(start + m);
      item.slot = 4'(next_random(10));
      item.sum.valid = 1'b1;
      item.sum.first = (m == 0);
      item.sum.last = (m == count - 1);
      item.sum.depth = 16'(100 + m);
      item.sum.firing = next_firing;
      item.sum.bank = bank;
      for (int b = 0; b < NumBeams; b++) begin
        item.sum.beam_valid[b] = (b < beams) && (!partial_valid || next_random(3) != 0);
        if (item.sum.beam_valid[b]) begin
          item.sum.sum[b] = 24'(next_random(1 << 24));
          if (item.sum.last) item.sum.flags[b] = szb_flags_t'(next_random(256));
        end
      end
      leaf_plan.push_back(item);
      if (keys && m >= first_key) begin
        item.frame = longint'(start + m + lead);
        item.slot = key_slot;
        item.sum.sum = '0;
        item.sum.flags = '0;
        // Another bank, high firing bits that the link does not carry, or another firing
        unique case (key_change)
          1: item.sum.bank = !bank;
          2: item.sum.firing = next_firing + 32'd16;
          3: item.sum.firing = next_firing + 32'd1;
          default: ;
        endcase
        for (int b = 0; b < NumBeams; b++) item.sum.beam_valid[b] = (b < beams);
        key_plan.push_back(item);
      end
    end
    next_firing++;
  endtask

  // Run a number of firings with one lead and wait for them to finish
  task automatic run_firings(string name, int firings, int lead_low, int lead_high,
                             int first_key, bit partial_valid, int key_change = 0);
    int start;
    int match_base;
    int miss_base;
    match_base = count_matches;
    miss_base = count_misses;
    start = int'(time_base.frame) + 2;
    for (int i = 0; i < firings; i++) begin
      int count;
      int lead;
      count = 4 + next_random(30);
      lead = lead_low + next_random(lead_high - lead_low + 1);
      plan_firing(start, lead, count, first_key, 1, partial_valid, key_change);
      start += count + lead + 1;
    end
    while (leaf_plan.size() > 0 || key_plan.size() > 0) tick();
    tick(40);
    $display("%s: %0d beam matches, %0d misses, %0d errors so far", name,
             count_matches - match_base, count_misses - miss_base, errors);
  endtask

  // Set the link behaviour of both directions
  task automatic set_link(int latency, int stall, int lose, int bad);
    for (int c = 0; c < 2; c++) begin
      latency_max[c] = latency;
      stall_percent[c] = stall;
      lose_percent[c] = lose;
      bad_percent[c] = bad;
    end
  endtask

  initial begin
    int fifo_drops;
    int send_drops;
    int windows;
    int losses;
    int bursts;
    time_base = '0;
    for (int c = 0; c < 2; c++) begin
      role[c] = RoleSingle;
      synced[c] = 1'b1;
      running[c] = 1'b1;
      in_req[c] = '0;
      out_rsp[c] = '0;
      mute[c] = 0;
      frame_open[c] = 0;
      stalled[c] = 0;
      last_arrive[c] = 0;
      chip_time[c] = '0;
    end
    leaf_status = '0;
    root_status = '0;
    set_link(CascLinkCycles, 0, 0, 0);
    reset_reference();
    $display("casc test: %0d beams", NumBeams);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Single chips send nothing and ignore their inputs
    for (int i = 0; i < 300; i++) begin
      for (int c = 0; c < 2; c++) begin
        flight[c].push_back('{word: '{last: next_random(4) == 0, data: random_word()},
                              arrive: cycle});
      end
      tick();
    end
    for (int c = 0; c < 2; c++) flight[c].delete();
    tick(5);
    $display("single role: %0d errors so far", errors);

    // Take the roles
    while (time_base.slot != 4'd4) tick();
    role[Leaf] = RoleLeaf;
    role[Root] = RoleRoot;
    tick(30);

    // Clean link, then jitter, stalls, lost and malformed frames
    set_link(CascLinkCycles, 0, 0, 0);
    run_firings("clean link", 12, CascLeadMin, CascLeadMax, 0, 0);
    set_link(CascLinkCycles, 3, 0, 0);
    run_firings("jitter and stalls", 20, CascLeadMin, CascLeadMax, 0, 1);
    set_link(CascLinkCycles, 2, 3, 3);
    run_firings("lost and malformed frames", 30, CascLeadMin, CascLeadMax, 0, 1);

    // A short lead misses, a late start discards a burst of stale samples
    set_link(CascLinkCycles, 0, 0, 0);
    run_firings("short lead", 8, 1, 4, 0, 0);
    bursts = count_burst;
    run_firings("late root start", 8, CascLeadMin, CascLeadMax, 7, 0);
    check(count_burst > bursts, "no burst of stale samples was discarded");

    // Keys that differ from the leaf's samples in the bank or the firing
    begin
      int match_base;
      match_base = count_matches;
      run_firings("other bank", 3, CascLeadMin, CascLeadMax, 0, 0, 1);
      check(count_matches == match_base, "a sample of another bank matched");
      run_firings("same low firing bits", 3, CascLeadMin, CascLeadMax, 0, 0, 2);
      check(count_matches > match_base, "a sample with the same low firing bits missed");
      match_base = count_matches;
      run_firings("other firing", 3, CascLeadMin, CascLeadMax, 0, 0, 3);
      check(count_matches == match_base, "a sample of another firing matched");
    end

    // The last samples of a firing are lost, and the next firing's samples reach the FIFO
    // before the root's keys of the lost ones, which must not discard them
    begin
      logic [31:0] first;
      int start;
      int match_base;
      match_base = count_matches;
      first = next_firing;
      start = int'(time_base.frame) + 2;
      plan_firing(start, 12, 10, 0, 1, 0);
      repeat (3) void'(leaf_plan.pop_back());
      plan_firing(start + 10, 12, 10, 0, 1, 0);
      while (leaf_plan.size() > 0 || key_plan.size() > 0) tick();
      tick(40);
      check(misses_of.exists(first) && misses_of[first] > 0,
            "the keys of the lost samples did not miss");
      check(!misses_of.exists(first + 1), $sformatf("%0d beams of the next firing missed",
                                                    misses_of.exists(first + 1) ? misses_of[first + 1] : 0));
      check(count_matches > match_base, "nothing matched across the lost samples");
      $display("lost tail: %0d errors so far", errors);
    end

    // Leaf samples that the root never asks for, beyond the FIFO
    fifo_drops = count_fifo_drops;
    plan_firing(int'(time_base.frame) + 2, 0, 30, 0, 0, 0);
    while (leaf_plan.size() > 0) tick();
    tick(80);
    run_firings("after an overflow", 4, CascLeadMin, CascLeadMax, 0, 0);
    check(count_fifo_drops > fifo_drops, "the FIFO never overflowed");

    // A backed-up sender drops whole frames
    send_drops = count_send_drops;
    set_link(CascLinkCycles, 60, 0, 0);
    run_firings("backed-up sender", 10, CascLeadMin, CascLeadMax, 0, 1);
    check(count_send_drops > send_drops, "no frame was dropped by a sender");

    // The leaf's frame count off the window
    set_link(CascLinkCycles, 0, 0, 0);
    windows = count_window;
    leaf_offset = 12;
    tick(400);
    leaf_offset = 0;
    tick(200);
    check(count_window > windows, "no frame window error");
    synced[Root] = 1'b0;
    synced[Leaf] = 1'b0;
    leaf_offset = 20;
    windows = count_window;
    tick(200);
    check(count_window == windows, "window error while not synced");
    leaf_offset = 0;
    synced[Root] = 1'b1;
    synced[Leaf] = 1'b1;
    tick(200);

    // The link falls silent in both directions, then comes back
    losses = count_loss;
    for (int c = 0; c < 2; c++) mute[c] = 1;
    tick(300);
    for (int c = 0; c < 2; c++) mute[c] = 0;
    tick(200);
    running[Leaf] = 1'b0;
    running[Root] = 1'b0;
    for (int c = 0; c < 2; c++) mute[c] = 1;
    tick(300);
    for (int c = 0; c < 2; c++) mute[c] = 0;
    tick(200);
    running[Leaf] = 1'b1;
    running[Root] = 1'b1;
    check(count_loss == losses + 2, $sformatf("%0d link losses, expected 2", count_loss - losses));
    $display("link loss: %0d errors so far", errors);

    // The root's role changes in the middle of a leaf frame, whose rest is skipped without a cause
    role[Root] = RoleSingle;
    running[Leaf] = 1'b0;
    tick(100);
    while (!(in_req[Root].tvalid && !in_req[Root].tlast && in_req[Root].tdata[31:28] == 4'hA)) tick();
    role[Root] = RoleRoot;
    tick(1);
    check(parse_skip[Root], "the role change did not come in the middle of a leaf frame");
    tick(200);
    running[Leaf] = 1'b1;
    run_firings("after a role change", 4, CascLeadMin, CascLeadMax, 0, 0);

    // Reset in mid-traffic, with words on the link and a frame in the first cycle after it
    set_link(CascLinkCycles, 2, 0, 0);
    plan_firing(int'(time_base.frame) + 2, 12, 40, 0, 1, 0);
    tick(250);
    while (flight[Leaf].size() < 3 || flight[Root].size() < 1) tick();
    rst_n = 1'b0;
    leaf_plan.delete();
    key_plan.delete();
    tick(4);
    while (time_base.slot != 4'd0) tick();
    rst_n = 1'b1;
    // The words that were on the link at the reset are the first to arrive after it
    begin
      int received;
      received = count_received;
      tick(100);
      count_reset_words = count_received - received;
    end
    check(count_reset_words > 0, "no word crossed the link after the reset");
    run_firings("after reset", 10, CascLeadMin, CascLeadMax, 0, 1);

    // Change the root to LEAF and back while its receiver holds part of a leaf frame
    // The stop keeps the role writes legal, and no slot 0 falls in the LEAF cycles, so
    // the root composes no leaf frame.
    begin
      int match_base;
      set_link(CascLinkCycles, 0, 0, 0);
      running[Root] = 1'b0;
      tick(20);
      while (parse_skip[Root] || parse_index[Root] == 0 || time_base.slot == 4'd9) tick();
      role[Root] = RoleLeaf;
      tick(2);
      role[Root] = RoleRoot;
      tick();
      running[Root] = 1'b1;
      match_base = count_matches;
      run_firings("direct role change", 4, CascLeadMin, CascLeadMax, 0, 0);
      check(count_matches > match_base, "no match after a direct role change");
    end

    // Back to a single chip
    role[Leaf] = RoleSingle;
    role[Root] = RoleSingle;
    tick(200);

    $display("%0d matches, %0d misses, %0d stale discarded in %0d bursts", count_matches,
             count_misses, count_stale, count_burst);
    $display("%0d status words, %0d announcements, %0d window errors, %0d link losses",
             count_status, count_announce, count_window, count_loss);
    $display("%0d frames lost, %0d malformed, %0d sender drops, %0d FIFO drops", count_lost,
             count_bad, count_send_drops, count_fifo_drops);
    check(count_matches > 0 && count_misses > 0 && count_announce > 0 && count_lost > 0
          && count_bad > 0, "a case was not reached");
    check_verdict(checks_made);
  end

endmodule
