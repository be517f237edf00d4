// Cascade link frame receiver and checks

module szb_casc_recv #(
    parameter int unsigned NumBeams = 4,
    parameter type casc_req_t = szb_pkg::szb_casc_req_t,
    parameter type casc_rsp_t = szb_pkg::szb_casc_rsp_t,
    localparam int unsigned BeamWords = szb_pkg::MaxBeams
) (
    input logic clk_i,
    input logic rst_ni,

    input szb_pkg::szb_role_e role_i,
    input logic               flush_i,
    // Only the low frame bits are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input szb_pkg::szb_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               synced_i,
    input logic               running_i,
    input logic               restart_i,

    input  casc_req_t casc_in_req_i,
    output casc_rsp_t casc_in_rsp_o,

    output szb_pkg::szb_casc_leaf_status_t peer_leaf_o,
    output szb_pkg::szb_casc_root_status_t peer_root_o,
    output szb_pkg::szb_casc_announce_t    announce_o,
    output logic                           link_up_o,
    output szb_pkg::szb_casc_cause_t       cause_o,

    // Sample and beam words of a whole leaf frame
    output logic                                               entry_valid_o,
    output logic [szb_pkg::CascWordWidth-1:0]                  entry_sample_o,
    output logic [BeamWords-1:0][szb_pkg::CascWordWidth-1:0]   entry_beams_o
);

  import szb_pkg::*;

  localparam int unsigned LeafLastWord = 1 + NumBeams;
  localparam int unsigned RootLastWord = AnnounceWords;
  localparam int unsigned WordIndexWidth = $clog2(RootLastWord + 2);
  localparam int unsigned LossWidth = $clog2(CascLossCycles + 1);

  logic ready_q;

  // Frame parser
  logic [WordIndexWidth-1:0] index_q;
  logic skip_q;
  logic [CascWordWidth-1:0] status_q;
  logic [AnnounceWords-1:0][CascWordWidth-1:0] words_q;

  // Decoded state
  szb_casc_leaf_status_t peer_leaf_q;
  szb_casc_root_status_t peer_root_q;
  szb_casc_announce_t announce_q;
  logic [LossWidth-1:0] silence_q;
  logic [LossWidth-1:0] settle_q;
  szb_casc_cause_t cause_q;
  logic entry_valid_q;

  // Word checks
  logic beat;
  logic [3:0] word_type;
  logic is_leaf;
  logic is_root;
  logic [WordIndexWidth-1:0] last_word;
  logic word_ok;
  logic frame_end;
  logic status_word;
  logic [CascFrameBits-1:0] frame_distance;
  logic [AnnounceWords-1:0][CascWordWidth-1:0] words;
  // The type and frame count of a status word are checked on arrival
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CascWordWidth-1:0] status;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept a word in every cycle out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign casc_in_rsp_o.tready = ready_q;

  assign is_leaf = (role_i == RoleLeaf);
  assign is_root = (role_i == RoleRoot);
  assign beat = casc_in_req_i.tvalid && ready_q && (is_leaf || is_root) && !flush_i;
  assign word_type = casc_in_req_i.tdata[31:28];
  assign last_word = WordIndexWidth'(is_root ? LeafLastWord : RootLastWord);

  // Check the word against its place in the frame
  always_comb begin
    word_ok = 1'b0;
    frame_end = 1'b0;
    if (index_q == '0) begin
      if (is_root) begin
        word_ok = (word_type == CascTypeLeafStatus) && !casc_in_req_i.tlast;
      end else begin
        word_ok = (word_type == CascTypeRootStatus);
        frame_end = casc_in_req_i.tlast;
      end
    end else begin
      word_ok = (casc_in_req_i.tlast == (index_q == last_word));
      if (index_q == 1) begin
        word_ok = word_ok && (word_type == (is_root ? CascTypeLeafSample : CascTypeAnnounce));
      end
      frame_end = casc_in_req_i.tlast;
    end
  end

  assign status_word = beat && !skip_q && (index_q == '0) && (word_type == (is_root ?
      CascTypeLeafStatus : CascTypeRootStatus));

  // Gather the words of the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      skip_q <= 1'b0;
      status_q <= '0;
      words_q <= '0;
    end else if (flush_i || !(is_leaf || is_root)) begin
      // Follow the frames on the link while the parser rests, so that a role change skips the
      // rest of a frame in progress as a restart, not as a malformed frame
      index_q <= '0;
      if (casc_in_req_i.tvalid && ready_q) begin
        skip_q <= !casc_in_req_i.tlast;
      end else begin
        skip_q <= skip_q || (index_q != '0);
      end
    end else if (beat) begin
      if (skip_q) begin
        skip_q <= !casc_in_req_i.tlast;
      end else if (!word_ok) begin
        index_q <= '0;
        skip_q <= !casc_in_req_i.tlast;
      end else if (frame_end) begin
        index_q <= '0;
      end else begin
        index_q <= index_q + 1'b1;
      end
      if (!skip_q && index_q == '0) status_q <= casc_in_req_i.tdata;
      if (!skip_q && index_q != '0) words_q[index_q-1] <= casc_in_req_i.tdata;
    end
  end

  // See the frame's last word together with the words before it
  always_comb begin
    status = (index_q == '0) ? casc_in_req_i.tdata : status_q;
    words = words_q;
    if (index_q != '0) words[index_q-1] = casc_in_req_i.tdata;
  end

  // Decode a whole frame
  logic commit;
  assign commit = beat && !skip_q && word_ok && frame_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_leaf_q <= '0;
      peer_root_q <= '0;
      announce_q <= '0;
      entry_valid_q <= 1'b0;
      entry_sample_o <= '0;
      entry_beams_o <= '0;
    end else if (flush_i || !(is_leaf || is_root)) begin
      peer_leaf_q <= '0;
      peer_root_q <= '0;
      announce_q <= '0;
      entry_valid_q <= 1'b0;
    end else begin
      announce_q.valid <= 1'b0;
      entry_valid_q <= 1'b0;
      if (commit && is_root) begin
        peer_leaf_q.synced <= status[27];
        peer_leaf_q.fault <= status[26];
        peer_leaf_q.holdoff <= status[25];
        peer_leaf_q.casc_error <= status[24];
        peer_leaf_q.start_ready <= status[23];
        peer_leaf_q.pending_valid <= status[22];
        peer_leaf_q.active_valid <= status[21];
        peer_leaf_q.pending_tag <= status[15:8];
        peer_leaf_q.active_tag <= status[7:0];
        entry_valid_q <= (words[0][16+:NumBeams] != '0);
        entry_sample_o <= words[0];
        for (int b = 0; b < BeamWords; b++) begin
          entry_beams_o[b] <= (b < NumBeams) ? words[1+b] : '0;
        end
      end
      if (commit && is_leaf) begin
        peer_root_q.synced <= status[27];
        peer_root_q.running <= status[26];
        if (index_q == WordIndexWidth'(RootLastWord)) begin
          announce_q.valid <= 1'b1;
          announce_q.bank <= words[0][24];
          announce_q.tag <= words[0][23:16];
          announce_q.index <= words[0][11:0];
          announce_q.firing <= words[1];
          announce_q.start_frame <= words[2];
          announce_q.entry <= {words[4], words[3]};
        end
      end
    end
  end

  // Count the cycles since the last status word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_q <= LossWidth'(CascLossCycles);
    end else if (flush_i || !(is_leaf || is_root)) begin
      silence_q <= LossWidth'(CascLossCycles);
    end else if (status_word) begin
      silence_q <= '0;
    end else if (silence_q != LossWidth'(CascLossCycles)) begin
      silence_q <= silence_q + 1'b1;
    end
  end

  assign link_up_o = (silence_q != LossWidth'(CascLossCycles));

  // Rest the window check after a restart of the time base while status words sent before it can
  // still arrive, because they carry frame counts of the old time base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (restart_i) begin
      settle_q <= LossWidth'(CascLossCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  // Raise the link causes
  assign frame_distance = time_i.frame[CascFrameBits-1:0] - casc_in_req_i.tdata[20:16];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
    end else begin
      cause_q <= '0;
      if (!flush_i && (is_leaf || is_root)) begin
        cause_q.link_loss <= running_i && !status_word
            && silence_q == LossWidth'(CascLossCycles - 1);
        cause_q.frame_window <= status_word && synced_i && settle_q == '0
            && casc_in_req_i.tdata[27] && frame_distance > CascFrameBits'(CascWindowFrames);
        cause_q.leaf_drop <= is_root && beat && !skip_q && !word_ok;
      end
    end
  end

  assign peer_leaf_o = peer_leaf_q;
  assign peer_root_o = peer_root_q;
  assign announce_o = announce_q;
  assign cause_o = cause_q;
  assign entry_valid_o = entry_valid_q;

`ifndef SYNTHESIS
  // Assertions sample the reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The parser never runs past the last word of a frame
  assert property (@(posedge clk_i) disable iff (!rst_ni) index_q <= last_word);

  // A role change in the middle of a frame skips its rest without a cause
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i && ((casc_in_req_i.tvalid && ready_q) ? !casc_in_req_i.tlast : index_q != '0)
          |=> skip_q);

  // A single chip decodes nothing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      role_i == RoleSingle |=> !announce_o.valid && !entry_valid_o && cause_o == '0);

  // Only the link causes come from here
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cause_o.peer_unhealthy && !cause_o.sync_error && !cause_o.announce_late
          && !cause_o.announce_entry && !cause_o.announce_tag);

  // No window error from a status word of the old time base after a restart
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |=> !cause_o.frame_window [* CascLossCycles]);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
