// AFE lane model

module szb_afe_model
  import szb_tb_pkg::*;
#(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter type axis_req_t = szb_pkg::szb_axis_req_t,
    parameter type axis_rsp_t = szb_pkg::szb_axis_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output axis_req_t [Cfg.NumLanes-1:0] lane_req_o,
    input  axis_rsp_t [Cfg.NumLanes-1:0] lane_rsp_i
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned GroupWords = szb_pkg::ChannelsPerLane;
  localparam int unsigned FramePeriod = szb_pkg::SlotsPerFrame;
  localparam int unsigned MarkerPeriod = 64;

  // Fault kinds
  typedef enum int {
    FaultNone,
    FaultDrop,
    FaultTlast,
    FaultTuser,
    FaultStop,
    FaultOverflow
  } fault_e;

  logic [15:0] stim[];
  int unsigned num_samples;
  int unsigned seed;
  int unsigned skew_max;
  int unsigned jitter_max;
  int unsigned start_delay;
  fault_e fault_kind;
  int fault_sample;
  int fault_lane;
  int fault_len;
  longint unsigned cycle;
  bit started;
  longint unsigned base_cycle;

  // First marked sample accepted per lane since the last clear
  int first_marked[NumLanes];
  longint unsigned words_sent[NumLanes];
  int unsigned skews[NumLanes];

  function automatic int unsigned lane_skew(int unsigned lane);
    return skews[lane];
  endfunction

  // Read the stimulus, four hex digits per word with any separators
  task automatic load_stimulus(string path);
    int fd;
    string line;
    logic [15:0] row[$];
    logic [15:0] words[$];
    int digits;
    logic [15:0] value;
    int nibble;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open stimulus %s", path));
      stim = new[0];
      num_samples = 0;
      return;
    end
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      row.delete();
      digits = 0;
      value = 0;
      for (int i = 0; i < line.len(); i++) begin
        nibble = -1;
        if (line[i] >= "0" && line[i] <= "9") nibble = line[i] - "0";
        else if (line[i] >= "a" && line[i] <= "f") nibble = line[i] - "a" + 10;
        else if (line[i] >= "A" && line[i] <= "F") nibble = line[i] - "A" + 10;
        if (nibble >= 0) begin
          value = {value[11:0], 4'(nibble)};
          digits++;
          if (digits == 4) begin
            row.push_back(value);
            digits = 0;
            value = 0;
          end
        end
      end
      if (row.size() == 0 && digits == 0) continue;
      if (row.size() != NumChannels || digits != 0) begin
        tb_error($sformatf("stimulus line %0d has %0d words, expected %0d", num_samples,
                           row.size(), NumChannels));
        break;
      end
      foreach (row[i]) words.push_back(row[i]);
      num_samples++;
    end
    $fclose(fd);
    stim = new[words.size()];
    foreach (words[i]) stim[i] = words[i];
    tb_info($sformatf("AFE model: %0d samples of %0d channels from %s", num_samples, NumChannels,
                      path));
  endtask

  function automatic logic [15:0] sample_word(int unsigned sample, int unsigned channel);
    if (sample >= num_samples) return '0;
    return stim[sample*NumChannels+channel];
  endfunction

  // Clear the record of marked groups, after a reset of the block
  function automatic void clear_marked();
    foreach (first_marked[l]) first_marked[l] = -1;
  endfunction

  // Largest first marked sample over the lanes, -1 if a lane sent none
  function automatic int aligning_marker();
    int result = -1;
    foreach (first_marked[l]) begin
      if (first_marked[l] < 0) return -1;
      if (first_marked[l] > result) result = first_marked[l];
    end
    return result;
  endfunction

  initial begin
    string path;
    string kind;
    num_samples = 0;
    seed = arg_int("seed", 1);
    skew_max = arg_int("lane_skew", 0);
    jitter_max = arg_int("lane_jitter", 0);
    start_delay = arg_int("afe_start", 0);
    kind = arg_str("fault", "none");
    fault_sample = int'(arg_int("fault_sample", 0));
    fault_lane = int'(arg_int("fault_lane", 0));
    fault_len = int'(arg_int("fault_len", 1));
    case (kind)
      "none": fault_kind = FaultNone;
      "drop": fault_kind = FaultDrop;
      "tlast": fault_kind = FaultTlast;
      "tuser": fault_kind = FaultTuser;
      "stop": fault_kind = FaultStop;
      "overflow": fault_kind = FaultOverflow;
      default: begin
        tb_error($sformatf("unknown +fault=%s", kind));
        fault_kind = FaultNone;
      end
    endcase
    if (skew_max > 2 * FramePeriod) tb_error("+lane_skew is above two groups");
    clear_marked();
    path = arg_str("stim", "");
    if (path == "") begin
      tb_error("no +stim given");
      stim = new[0];
    end else begin
      load_stimulus(path);
    end
  end

  // Count cycles from the first release of reset
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni && !started) begin
      started <= 1'b1;
      base_cycle <= cycle + start_delay;
    end
  end

  initial begin
    cycle = 0;
    started = 0;
    base_cycle = 0;
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_lane
    axis_req_t req_q;
    szb_tb_rand rng;
    int unsigned skew;
    int sample;
    int word;
    longint unsigned group_start;
    longint unsigned earliest;
    bit scheduled;

    assign lane_req_o[lane] = req_q;

    function automatic bit lane_faulted(int unsigned at_sample);
      return (fault_lane < 0 || fault_lane == lane) && int'(at_sample) == fault_sample;
    endfunction

    function automatic bit skip_group(int at_sample);
      if (fault_kind == FaultStop) begin
        return at_sample >= fault_sample && at_sample < fault_sample + fault_len;
      end
      return fault_kind == FaultDrop && lane_faulted(at_sample);
    endfunction

    function automatic bit overflowing(int at_sample);
      return fault_kind == FaultOverflow && (fault_lane < 0 || fault_lane == lane) &&
          at_sample >= fault_sample && at_sample < fault_sample + fault_len;
    endfunction

    // Schedule the next group that is sent at all
    function automatic void schedule(int from_sample);
      longint signed nominal;
      sample = from_sample;
      while (skip_group(sample)) sample++;
      nominal = longint'(base_cycle) + longint'(skew) + longint'(FramePeriod) * longint'(sample) +
          longint'(rng.range(-int'(jitter_max), int'(jitter_max)));
      group_start = (nominal > longint'(earliest)) ? longint'(nominal) : earliest;
      if (overflowing(sample)) group_start = earliest;
      word = 0;
    endfunction

    function automatic axis_req_t make_word();
      axis_req_t r;
      r = '0;
      r.tvalid = 1'b1;
      r.tdata = sample_word(sample, lane * GroupWords + word);
      r.tlast = (word == GroupWords - 1);
      r.tuser = (word == 0) && (sample % MarkerPeriod == 0);
      if (fault_kind == FaultTlast && lane_faulted(sample)) r.tlast = (word == GroupWords - 2);
      if (fault_kind == FaultTuser && lane_faulted(sample) && word == 3) r.tuser = 1'b1;
      return r;
    endfunction

    initial begin
      req_q = '0;
      skew = 0;
      sample = 0;
      word = 0;
      group_start = 0;
      earliest = 0;
      scheduled = 0;
      words_sent[lane] = 0;
    end

    always @(posedge clk_i) begin
      bit accepted;

      // Take the handshake of this edge
      accepted = req_q.tvalid && (lane_rsp_i[lane].tready || overflowing(sample));
      if (accepted) begin
        words_sent[lane]++;
        if (req_q.tuser && word == 0 && lane_rsp_i[lane].tready && first_marked[lane] < 0) begin
          first_marked[lane] = sample;
        end
        if (word == GroupWords - 1) begin
          earliest = cycle + 1;
          schedule(sample + 1);
        end else begin
          word++;
        end
      end

      // Start the first group when the schedule is known
      if (started && !scheduled) begin
        rng = new(seed, 100 + lane);
        skew = rng.range(0, int'(skew_max));
        skews[lane] = skew;
        scheduled = 1'b1;
        earliest = base_cycle;
        schedule(0);
      end

      // Drive the next word once its group is due
      if (scheduled && cycle + 1 >= group_start) req_q <= make_word();
      else req_q <= '0;
    end
  end

endmodule
