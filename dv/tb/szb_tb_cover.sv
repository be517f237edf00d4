// Top-level functional coverage

module szb_tb_cover
  import szb_tb_pkg::*;
#(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgReduced
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input szb_pkg::szb_axis_req_t [Cfg.NumLanes-1:0] lane_req_i,
    input szb_pkg::szb_axis_rsp_t [Cfg.NumLanes-1:0] lane_rsp_i,
    input szb_pkg::szb_apb_req_t                   apb_req_i,
    input szb_pkg::szb_apb_rsp_t                   apb_rsp_i,
    input szb_pkg::szb_axi_req_t                   axi_req_i,
    input szb_pkg::szb_axi_rsp_t                   axi_rsp_i
);

  localparam int unsigned SetupCycles = 10 * 128;
  localparam int unsigned LineEndWindow = 16;
  localparam int unsigned LostGroupCycles = 15;
  localparam int unsigned StoppedCycles = 64;
  localparam int unsigned ResetSyncCycles = 8;
  localparam int unsigned MarkerSpacing = 64;
  localparam int unsigned GroupWords = 8;

  typedef enum int {
    PosIdle,
    PosBefore,
    PosLineEnd,
    PosSetup,
    PosAfter
  } position_e;

  typedef enum int {
    SwapFirst,
    SwapLater,
    SwapNone
  } swap_e;

  typedef enum int {
    ClearAccepted,
    ClearRefused,
    ClearWrongKey,
    ClearNoFault
  } clear_e;

  typedef enum int {
    LaneLostGroup,
    LaneTlast,
    LaneTuser,
    LaneStrayMarker,
    LaneOverflow,
    LaneAllStopped,
    LaneCounted,
    LaneOutOfSync,
    LaneRealigned
  } lane_e;

  typedef enum int {
    DropNobuf,
    DropOverflow,
    DropBresp,
    DropHalted,
    DropSize
  } drop_e;

  typedef enum int {
    RingSlotWrap,
    RingCountWrap,
    RingFetchError,
    RingWritebackError
  } ring_e;

  // Commit write against the firing timeline, and the boundary of its swap
  covergroup cg_commit with function sample (position_e position, swap_e swap);
    cp_position: coverpoint position {
      bins idle = {PosIdle};
      bins before_window = {PosBefore};
      bins line_end = {PosLineEnd};
      bins setup_window = {PosSetup};
      bins after_last_firing = {PosAfter};
    }
    cp_swap: coverpoint swap {
      bins first = {SwapFirst};
      bins later = {SwapLater};
      bins none = {SwapNone};
    }
    x_position_swap: cross cp_position, cp_swap;
  endgroup

  // Validator result codes from COMMIT_RESULT
  covergroup cg_result with function sample (int code);
    cp_code: coverpoint code {
      bins pass = {0};
      bins fetch_error = {1};
      bins bad_magic = {2};
      bins bad_image_crc = {3};
      bins bad_list_crc = {4};
      bins bad_format = {5};
      bins bad_map = {6};
      bins masked_element = {7};
      bins bad_speed = {8};
      bins bad_fnumber = {9};
      bins ring_range = {10};
      bins bad_pri = {11};
      bins bad_probe = {12};
      bins unsupported = {13};
      bins tx_limit = {14};
      bins duty = {15};
    }
  endgroup

  // Fault causes from TX_STATUS and outcomes of TX_CLEAR writes
  covergroup cg_fault with function sample (int cause);
    cp_cause: coverpoint cause {
      bins burst = {0};
      bins duty = {1};
      bins hv = {2};
      bins code = {3};
      bins watchdog = {4};
    }
  endgroup

  covergroup cg_clear with function sample (clear_e outcome);
    cp_outcome: coverpoint outcome {
      bins accepted = {ClearAccepted};
      bins refused_violation = {ClearRefused};
      bins wrong_key = {ClearWrongKey};
      bins no_fault = {ClearNoFault};
    }
  endgroup

  // Line format and decimation by the beam count of the firing
  covergroup cg_format with function sample (int shape, int beams);
    cp_shape: coverpoint shape {
      bins rf = {0};
      bins iq_d1 = {1};
      bins iq_d2 = {2};
      bins iq_d4 = {3};
      bins iq_d8 = {4};
    }
    cp_beams: coverpoint beams {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    x_shape_beams: cross cp_shape, cp_beams;
  endgroup

  // DMA drop reasons from the drop counters, ring wrap and halt causes
  covergroup cg_drop with function sample (drop_e reason);
    cp_reason: coverpoint reason {
      bins nobuf = {DropNobuf};
      bins overflow = {DropOverflow};
      bins bresp = {DropBresp};
      bins halted = {DropHalted};
      bins size = {DropSize};
    }
  endgroup

  covergroup cg_ring with function sample (ring_e event_kind);
    cp_event: coverpoint event_kind {
      bins slot_wrap = {RingSlotWrap};
      bins count_wrap = {RingCountWrap};
      bins fetch_error = {RingFetchError};
      bins writeback_error = {RingWritebackError};
    }
  endgroup

  // Lane faults seen at the lane ports, and how the status shows them
  covergroup cg_lane with function sample (lane_e event_kind);
    cp_event: coverpoint event_kind {
      bins lost_group = {LaneLostGroup};
      bins tlast_misplaced = {LaneTlast};
      bins tuser_misplaced = {LaneTuser};
      bins stray_marker = {LaneStrayMarker};
      bins overflow = {LaneOverflow};
      bins all_stopped = {LaneAllStopped};
      bins error_counted = {LaneCounted};
      bins lane_out_of_sync = {LaneOutOfSync};
      bins realigned = {LaneRealigned};
    }
  endgroup

  // Doppler ensembles: runs of firings with one line index
  covergroup cg_ensemble with function sample (int length, int iq);
    cp_length: coverpoint length {
      bins single = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
      bins five_to_eight = {[5 : 8]};
      bins nine_to_sixteen = {[9 : 16]};
      bins longer = {[17 : 4096]};
    }
    cp_format: coverpoint iq {
      bins rf = {0};
      bins iq = {1};
    }
    x_length_format: cross cp_length, cp_format;
  endgroup

  cg_commit commit_cov = new();
  cg_result result_cov = new();
  cg_fault fault_cov = new();
  cg_clear clear_cov = new();
  cg_format format_cov = new();
  cg_drop drop_cov = new();
  cg_ring ring_cov = new();
  cg_lane lane_cov = new();
  cg_ensemble ensemble_cov = new();

  // Cycles since the release of reset, and resets seen
  longint unsigned now;
  int unsigned epoch;
  logic rst_q;

  always @(posedge clk_i) begin
    rst_q <= rst_ni;
    if (!rst_ni) now <= 0;
    else now <= now + 1;
    if (rst_ni && !rst_q) epoch <= epoch + 1;
  end

  initial begin
    epoch = 0;
    now = 0;
  end

  // Registers as the host last saw them
  logic [39:0] ring_base;
  int unsigned ring_slots;
  logic [7:0] result_count;
  bit result_seen;
  bit fault_latched;
  logic [4:0] causes_seen;
  logic [31:0] drop_last[5];
  logic [31:0] lane_errors_last;
  bit locked_seen;
  bit ring_halt_seen[2];

  // Timeline of the run, kept to classify the commits at the end
  typedef struct {
    int unsigned epoch;
    longint unsigned cycle;
  } commit_t;

  typedef struct {
    int unsigned epoch;
    longint unsigned start;
    int unsigned line;
    int unsigned bank;
    int unsigned shape;
    int unsigned beams;
  } firing_t;

  commit_t commits[$];
  firing_t firings[longint unsigned];
  longint unsigned line_ends[$];
  int unsigned line_end_epochs[$];
  longint unsigned burst_end[logic [39:0]];
  int last_slot;
  int unsigned written_back;

  function automatic void clear_registers();
    result_seen = 0;
    fault_latched = 0;
    causes_seen = '0;
    foreach (drop_last[i]) drop_last[i] = '0;
    lane_errors_last = '0;
    locked_seen = 0;
    ring_halt_seen = '{0, 0};
    last_slot = -1;
    written_back = 0;
  endfunction

  initial begin
    ring_base = '0;
    ring_slots = 1;
    clear_registers();
  end

  // Follow every completed APB access
  function automatic void apb_access(logic [17:0] addr, bit write, logic [31:0] wdata,
                                     logic [31:0] rdata, bit error);
    if (write) begin
      case (addr)
        RegRingBaseLo: if (!error) ring_base[31:0] = wdata;
        RegRingBaseHi: if (!error) ring_base[39:32] = wdata[7:0];
        RegRingSizeLog2: if (!error) ring_slots = 1 << wdata[3:0];
        RegDmaCtrl: if (!error && wdata[DmaRestart]) begin
          last_slot = -1;
          written_back = 0;
          ring_halt_seen = '{0, 0};
        end
        RegCommit: if (!error) commits.push_back('{epoch, now});
        RegTxClear: begin
          if (wdata != TxClearKey) clear_cov.sample(ClearWrongKey);
          else if (error) clear_cov.sample(ClearRefused);
          else if (fault_latched) clear_cov.sample(ClearAccepted);
          else clear_cov.sample(ClearNoFault);
          if (!error) begin
            fault_latched = 0;
            causes_seen = '0;
          end
        end
        RegDropNobuf, RegDropOverflow, RegDropBresp, RegDropHalted, RegDropSize:
        drop_last[(addr-RegDropNobuf)>>2] = '0;
        RegLaneErrorCount: lane_errors_last = '0;
        default: ;
      endcase
      return;
    end
    if (error) return;
    case (addr)
      RegCommitResult: begin
        if (rdata[ResultValid] && (!result_seen || rdata[31:24] != result_count)) begin
          result_cov.sample(int'(rdata[15:8]));
        end
        result_seen = rdata[ResultValid];
        result_count = rdata[31:24];
      end
      RegStatus: fault_latched = rdata[StatusTxFault];
      RegTxStatus: begin
        fault_latched = rdata[TxFault];
        if (rdata[TxFault]) begin
          for (int cause = 0; cause < 5; cause++) begin
            if (rdata[cause] && !causes_seen[cause]) fault_cov.sample(cause);
          end
          causes_seen = rdata[4:0];
        end else begin
          causes_seen = '0;
        end
      end
      RegDropNobuf, RegDropOverflow, RegDropBresp, RegDropHalted, RegDropSize: begin
        if (rdata > drop_last[(addr-RegDropNobuf)>>2]) drop_cov.sample(drop_e'((addr - RegDropNobuf) >> 2));
        drop_last[(addr-RegDropNobuf)>>2] = rdata;
      end
      RegDmaStatus: begin
        if (rdata[2] && !ring_halt_seen[0]) ring_cov.sample(RingFetchError);
        if (rdata[3] && !ring_halt_seen[1]) ring_cov.sample(RingWritebackError);
        ring_halt_seen = '{rdata[2], rdata[3]};
      end
      RegRxStatus: begin
        if (locked_seen && !rdata[RxLocked]) lane_cov.sample(LaneRealigned);
        if (rdata[RxLocked] && rdata[31:16] != 16'((1 << Cfg.NumLanes) - 1)) lane_cov.sample(LaneOutOfSync);
        locked_seen = rdata[RxLocked];
      end
      RegLaneErrorCount: begin
        if (rdata > lane_errors_last) lane_cov.sample(LaneCounted);
        lane_errors_last = rdata;
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) clear_registers();
    else if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready) begin
      apb_access(apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata, apb_rsp_i.prdata,
                 apb_rsp_i.pslverr);
    end
  end

  // Pair write addresses with their data, in order
  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
  } aw_t;

  typedef struct {
    longint unsigned last_cycle;
    logic [255:0] data;
  } w_t;

  aw_t aw_queue[$];
  w_t w_queue[$];
  int unsigned w_beat;
  logic [255:0] w_data;

  // Record one written-back descriptor
  function automatic void descriptor(logic [39:0] addr, logic [255:0] data);
    logic [31:0] word[8];
    longint unsigned key;
    int slot;
    int unsigned shape;
    for (int i = 0; i < 8; i++) word[i] = data[32*i+:32];
    slot = int'((addr - ring_base) >> 5);
    if (slot <= last_slot) ring_cov.sample(RingSlotWrap);
    last_slot = slot;
    written_back++;
    if (written_back == 65537) ring_cov.sample(RingCountWrap);

    // Line end from the data burst that reached the end of the bytes written
    if (burst_end.exists({word[1][7:0], word[0]} + 40'(word[2]))) begin
      line_ends.push_back(burst_end[{word[1][7:0], word[0]}+40'(word[2])]);
      line_end_epochs.push_back(epoch);
    end

    // Firing of the line, with its widest beam
    shape = word[6][29:28] == 2'd1 ? 1 + int'(word[6][31:30]) : 0;
    key = {32'(epoch), word[4]};
    if (!firings.exists(key)) begin
      firings[key] = '{epoch, 10 * longint'(word[5]), int'(word[6][15:0]), int'(word[6][18]), shape,
                       0};
    end
    if (int'(word[6][17:16]) + 1 > firings[key].beams) firings[key].beams = int'(word[6][17:16]) + 1;
  endfunction

  function automatic void pair_bursts();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      aw_t aw;
      w_t w;
      aw = aw_queue.pop_front();
      w = w_queue.pop_front();
      if (aw.beats == 2 && aw.addr >= ring_base && aw.addr < ring_base + 40'(32 * ring_slots)) begin
        descriptor(aw.addr, w.data);
      end else begin
        burst_end[aw.addr+40'(16*aw.beats)] = w.last_cycle;
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      w_beat = 0;
      burst_end.delete();
    end else begin
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        aw_queue.push_back('{axi_req_i.aw.addr, int'(axi_req_i.aw.len) + 1});
      end
      if (axi_req_i.w_valid && axi_rsp_i.w_ready) begin
        if (w_beat < 2) w_data[128*w_beat+:128] = axi_req_i.w.data;
        w_beat++;
        if (axi_req_i.w.last) begin
          w_queue.push_back('{now, w_data});
          w_beat = 0;
        end
      end
      pair_bursts();
    end
  end

  // Lane framing as the block receives it
  int unsigned word_index[Cfg.NumLanes];
  int unsigned groups_since_marker[Cfg.NumLanes];
  bit marker_seen[Cfg.NumLanes];
  longint unsigned last_end[Cfg.NumLanes];
  bit lane_started[Cfg.NumLanes];
  bit stopped;

  always @(posedge clk_i) begin
    bit all_quiet;
    if (!rst_ni) begin
      for (int lane = 0; lane < Cfg.NumLanes; lane++) begin
        word_index[lane] = 0;
        groups_since_marker[lane] = 0;
        marker_seen[lane] = 0;
        lane_started[lane] = 0;
      end
      stopped = 0;
    end else if (now >= ResetSyncCycles) begin
      all_quiet = 1;
      for (int lane = 0; lane < Cfg.NumLanes; lane++) begin
        if (lane_req_i[lane].tvalid && !lane_rsp_i[lane].tready) lane_cov.sample(LaneOverflow);
        if (lane_req_i[lane].tvalid && lane_rsp_i[lane].tready) begin
          // Judge the framing only from the first group end, because reset may cut a group
          if (lane_started[lane] && lane_req_i[lane].tuser && word_index[lane] != 0) begin
            lane_cov.sample(LaneTuser);
          end
          if (lane_req_i[lane].tuser && word_index[lane] == 0) begin
            if (marker_seen[lane] && groups_since_marker[lane] != MarkerSpacing) begin
              lane_cov.sample(LaneStrayMarker);
            end
            marker_seen[lane] = 1;
            groups_since_marker[lane] = 0;
          end
          if (lane_started[lane] && lane_req_i[lane].tlast != (word_index[lane] == GroupWords - 1)) begin
            lane_cov.sample(LaneTlast);
          end
          if (lane_req_i[lane].tlast) begin
            if (lane_started[lane] && now - last_end[lane] > LostGroupCycles) begin
              lane_cov.sample(LaneLostGroup);
            end
            lane_started[lane] = 1;
            last_end[lane] = now;
            groups_since_marker[lane]++;
            word_index[lane] = 0;
          end else begin
            word_index[lane] = (word_index[lane] + 1) % GroupWords;
          end
        end
        if (!lane_started[lane] || now - last_end[lane] <= StoppedCycles) all_quiet = 0;
      end
      if (all_quiet && !stopped) lane_cov.sample(LaneAllStopped);
      stopped = all_quiet;
    end
  end

  // Classify every commit write against the firings published around it
  function automatic position_e commit_position(commit_t commit, longint unsigned starts[$]);
    foreach (line_ends[i]) begin
      if (line_end_epochs[i] == commit.epoch && commit.cycle >= line_ends[i] &&
          commit.cycle - line_ends[i] <= LineEndWindow) begin
        return PosLineEnd;
      end
    end
    if (starts.size() == 0 || commit.cycle + SetupCycles < starts[0]) return PosIdle;
    for (int i = 0; i < starts.size(); i++) begin
      if (commit.cycle < starts[i]) return commit.cycle + SetupCycles >= starts[i] ? PosSetup : PosBefore;
    end
    return PosAfter;
  endfunction

  function automatic swap_e commit_swap(commit_t commit, firing_t run[$]);
    int current;
    int next_boundary;
    current = -1;
    next_boundary = -1;
    foreach (run[i]) begin
      if (run[i].start <= commit.cycle) current = i;
      if (next_boundary < 0 && run[i].start > commit.cycle + SetupCycles) next_boundary = i;
    end
    if (current < 0 || next_boundary < 0) return SwapNone;
    for (int i = current + 1; i < run.size(); i++) begin
      if (run[i].bank != run[current].bank) begin
        if (i == next_boundary) return SwapFirst;
        return i > next_boundary ? SwapLater : SwapNone;
      end
    end
    return SwapNone;
  endfunction

  final begin
    firing_t run[$];
    longint unsigned starts[$];
    int unsigned length;

    foreach (commits[i]) begin
      run.delete();
      starts.delete();
      foreach (firings[key]) begin
        if (firings[key].epoch == commits[i].epoch) begin
          run.push_back(firings[key]);
          starts.push_back(firings[key].start);
        end
      end
      commit_cov.sample(commit_position(commits[i], starts), commit_swap(commits[i], run));
    end

    // Ensembles end where the line index changes, and the last run of an epoch is cut
    run.delete();
    foreach (firings[key]) run.push_back(firings[key]);
    length = 0;
    foreach (run[i]) begin
      format_cov.sample(int'(run[i].shape), int'(run[i].beams));
      length++;
      if (i + 1 < run.size() && (run[i+1].epoch != run[i].epoch || run[i+1].line != run[i].line)) begin
        if (run[i+1].epoch == run[i].epoch) ensemble_cov.sample(int'(length), int'(run[i].shape != 0));
        length = 0;
      end
    end
  end

endmodule

bind szb_tb_top szb_tb_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .lane_req_i(lane_req),
    .lane_rsp_i(lane_rsp),
    .apb_req_i (apb_req),
    .apb_rsp_i (apb_rsp),
    .axi_req_i (axi_req),
    .axi_rsp_i (axi_rsp)
);
