// AFE lane model

module szb_afe_model
  import szb_tb_pkg::*;
#(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    parameter type axis_req_t = szb_pkg::szb_axis_req_t,
    parameter type axis_rsp_t = szb_pkg::szb_axis_rsp_t,
    // Chip name of a two-chip testbench, which prefixes the chip's own plusargs
    parameter string Name = ""
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output axis_req_t [Cfg.NumLanes-1:0] lane_req_o,
    input  axis_rsp_t [Cfg.NumLanes-1:0] lane_rsp_i,
    input  logic                           transmit_i,
    input  longint unsigned                transmit_cycle_i,
    input  logic [Cfg.NumChannels-1:0][1:0] pulser_i
);

  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumChannels = Cfg.NumChannels;
  localparam int unsigned GroupWords = szb_pkg::ChannelsPerLane;
  localparam int unsigned FramePeriod = szb_pkg::SlotsPerFrame;
  localparam int unsigned MarkerPeriod = 64;
  localparam real SampleRate = 42.5e6;
  localparam real Pi = 3.14159265358979323846;
  localparam int unsigned MaxTargets = 64;
  localparam int SampleMin = -8192;
  localparam int SampleMax = 8191;
  // A firing's echoes start this many samples after its transmit, so that
  // every lane computes a sample after the transmit is known.
  localparam int unsigned OwnDelay = 4;
  // Envelope terms beyond this many standard deviations are below 1e-31
  localparam real EnvelopeSpan = 12.0;
  localparam int unsigned MaxWaves = 32;
  // A transmit's wave is known from the first pulse cycle of each channel
  // within this many cycles of its first pulse. That is 20 cycles before the
  // first sample that the transmit owns is due, less the lane jitter.
  localparam int unsigned PatternCycles = 20;
  localparam int WaveFocused = 0;
  localparam int WavePlane = 1;
  localparam int WaveDiverging = 2;
  localparam int WaveUnknown = -1;
  localparam int WavePending = -2;

  // Fault kinds
  typedef enum int {
    FaultNone,
    FaultDrop,
    FaultTlast,
    FaultTuser,
    FaultStop,
    FaultOverflow
  } fault_e;

  // Echo geometry of the case
  int unsigned period;
  real frequency;
  real sigma;
  real amplitude;
  real speed;
  real origin_x;
  real origin_z;
  real t0;
  int launch;
  real phase;
  int unsigned num_targets;
  real target_x[MaxTargets];
  real target_z[MaxTargets];
  real target_gain[MaxTargets];
  int channel_element[NumChannels];
  real arrival[NumChannels][MaxTargets];
  int dc[NumChannels];
  int full_scale_channel[$];
  longint full_scale_sample[$];
  int full_scale_value[$];
  real element_x[NumChannels];
  real element_z[NumChannels];

  // Waves of the transmit profiles with the pulses that identify them
  int unsigned num_waves;
  int wave_ident[MaxWaves];
  int wave_kind[MaxWaves];
  real wave_angle[MaxWaves];
  real wave_source_x[MaxWaves];
  real wave_source_z[MaxWaves];
  real wave_time[MaxWaves];
  int wave_launch[MaxWaves];
  int wave_pattern[MaxWaves][NumChannels];
  real wave_arrival[MaxWaves][NumChannels][MaxTargets];

  // First pulse cycle of each channel in the transmit being identified
  bit capturing;
  longint unsigned capture_start;
  int capture_offset[NumChannels];
  logic [NumChannels-1:0][1:0] pins_before;

  // Transmits seen by the pulser model
  longint unsigned fire_cycle[$];
  longint fire_first[$];
  int fire_wave[$];
  longint fire_ready[$];
  bit fire_aligned[$];
  longint fire_offset[$];
  longint fire_reference[$];

  // Block cycle 0 after the latest reset, and the index of AFE sample 0 from
  // the latest alignment
  bit awaiting_ready;
  longint ready_cycle;
  bit aligned;
  longint index_offset;
  longint generated_last;
  int log_fd;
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

  // Read the echo geometry, one keyword and its numbers per line
  task automatic load_geometry(string path);
    int fd;
    bit ok;
    string key;
    int channel;
    int element;
    longint sample;
    int value;
    real x;
    real z;
    real gain;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open geometry %s", path));
      return;
    end
    while (!$feof(fd)) begin
      key = "";
      if ($fscanf(fd, "%s", key) != 1) break;
      case (key)
        "period": ok = $fscanf(fd, "%d", period) == 1;
        "frequency": ok = $fscanf(fd, "%f", frequency) == 1;
        "sigma": ok = $fscanf(fd, "%f", sigma) == 1;
        "amplitude": ok = $fscanf(fd, "%f", amplitude) == 1;
        "speed": ok = $fscanf(fd, "%f", speed) == 1;
        "origin": ok = $fscanf(fd, "%f %f", origin_x, origin_z) == 2;
        "t0": ok = $fscanf(fd, "%f", t0) == 1;
        "launch": ok = $fscanf(fd, "%d", launch) == 1;
        "phase": ok = $fscanf(fd, "%f", phase) == 1;
        "target": begin
          ok = $fscanf(fd, "%f %f %f", x, z, gain) == 3 && num_targets < MaxTargets;
          if (ok) begin
            target_x[num_targets] = x;
            target_z[num_targets] = z;
            target_gain[num_targets] = gain;
            num_targets++;
          end
        end
        "element": begin
          ok = $fscanf(fd, "%d %f %f %d", element, x, z, channel) == 4 && channel >= 0 &&
              channel < NumChannels;
          if (ok) begin
            channel_element[channel] = element;
            element_x[channel] = x;
            element_z[channel] = z;
            for (int t = 0; t < num_targets; t++) arrival[channel][t] = echo_arrival(x, z, t);
          end
        end
        "wave": ok = load_wave(fd);
        "dc": begin
          ok = $fscanf(fd, "%d %d", channel, value) == 2 && channel >= 0 && channel < NumChannels;
          if (ok) dc[channel] = value;
        end
        "full_scale": begin
          ok = $fscanf(fd, "%d %d %d", channel, sample, value) == 3;
          if (ok) begin
            full_scale_channel.push_back(channel);
            full_scale_sample.push_back(sample);
            full_scale_value.push_back(value);
          end
        end
        default: ok = 0;
      endcase
      if (!ok) begin
        tb_error($sformatf("geometry %s: cannot take the line of %s", path, key));
        break;
      end
    end
    $fclose(fd);
    if (period == 0 || sigma <= 0.0 || speed <= 0.0) begin
      tb_error($sformatf("geometry %s is incomplete", path));
    end
    for (int w = 0; w < int'(num_waves); w++) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (channel_element[c] < 0) continue;
        for (int t = 0; t < num_targets; t++) wave_arrival[w][c][t] = wave_echo_arrival(w, c, t);
      end
    end
    if (num_waves != 0) tb_info($sformatf("AFE model: %0d transmit waves", num_waves));
    tb_info($sformatf("AFE model: %0d targets, period %0d, %.4f f_s, sound speed %.2f m/s from %s",
                      num_targets, period, frequency, speed, path));
  endtask

  // Round trip from the beam origin to a target and back to the element, in samples
  // The targets come before the elements in the file, so every target is known here.
  function automatic real echo_arrival(real x_um, real z_um, int unsigned target);
    real k;
    real tx;
    real tz;
    real transmit;
    real receive;
    k = SampleRate / speed;
    tx = target_x[target] * 1e-6;
    tz = target_z[target] * 1e-6;
    transmit = $sqrt((tx - origin_x * 1e-6) ** 2 + (tz - origin_z * 1e-6) ** 2);
    receive = $sqrt((x_um * 1e-6 - tx) ** 2 + (z_um * 1e-6 - tz) ** 2);
    return k * (transmit + receive) + t0;
  endfunction

  // Read one wave line: ident, kind, angle, source, t_w, then the pulse pattern
  function automatic bit load_wave(int fd);
    int count;
    int channel;
    int offset;
    int w;
    int ident;
    int kind;
    real angle;
    real source_x;
    real source_z;
    real time_offset;
    int first_pulse;
    if (num_waves >= MaxWaves) return 0;
    w = int'(num_waves);
    if ($fscanf(fd, "%d %d %f %f %f %f %d %d", ident, kind, angle, source_x, source_z, time_offset,
                first_pulse, count) != 8) begin
      return 0;
    end
    wave_ident[w] = ident;
    wave_kind[w] = kind;
    wave_angle[w] = angle;
    wave_source_x[w] = source_x;
    wave_source_z[w] = source_z;
    wave_time[w] = time_offset;
    wave_launch[w] = first_pulse;
    for (int c = 0; c < NumChannels; c++) wave_pattern[w][c] = -1;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d", channel, offset) != 2 || channel < 0 || channel >= NumChannels) begin
        return 0;
      end
      wave_pattern[w][channel] = offset;
    end
    num_waves++;
    return 1;
  endfunction

  // Arrival of a wave at a target and back to the element of a channel, in samples
  function automatic real wave_echo_arrival(int w, int unsigned channel, int unsigned target);
    real k;
    real tx;
    real tz;
    real travel;
    real receive;
    k = SampleRate / speed;
    tx = target_x[target] * 1e-6;
    tz = target_z[target] * 1e-6;
    receive = $sqrt((element_x[channel] * 1e-6 - tx) ** 2 + (element_z[channel] * 1e-6 - tz) ** 2);
    case (wave_kind[w])
      WavePlane: begin
        travel = k * (tx * $sin(wave_angle[w]) + tz * $cos(wave_angle[w]));
        return travel + wave_time[w] + k * receive;
      end
      WaveDiverging: begin
        travel = k * ($sqrt((tx - wave_source_x[w] * 1e-6) ** 2 + (tz - wave_source_z[w] * 1e-6) ** 2) -
                      $sqrt((wave_source_x[w] * 1e-6) ** 2 + (wave_source_z[w] * 1e-6) ** 2));
        return travel + wave_time[w] + k * receive;
      end
      default: return arrival[channel][target] + wave_time[w];
    endcase
  endfunction

  // Start to collect the pulses of a transmit, with the pins of its first two cycles
  function automatic void start_capture(longint unsigned first_cycle, longint unsigned now);
    if (now != first_cycle + 2) begin
      tb_error($sformatf("transmit of cycle %0d reported at cycle %0d", first_cycle, now));
    end
    capturing = 1'b1;
    capture_start = first_cycle;
    foreach (capture_offset[c]) capture_offset[c] = -1;
    note_pins(pins_before, first_cycle);
    note_pins(pulser_i, first_cycle + 1);
  endfunction

  // Record the first pulse cycle of each channel
  function automatic void note_pins(logic [NumChannels-1:0][1:0] pins, longint unsigned at_cycle);
    longint offset;
    offset = longint'(at_cycle) - longint'(capture_start);
    if (offset >= PatternCycles) return;
    for (int c = 0; c < NumChannels; c++) begin
      if ((pins[c] == 2'b01 || pins[c] == 2'b10) && capture_offset[c] < 0) capture_offset[c] = int'(offset);
    end
  endfunction

  // Name the wave of the latest transmit from its pulse pattern
  function automatic void identify_wave();
    int found;
    int last;
    bit agrees;
    found = WaveUnknown;
    last = fire_wave.size() - 1;
    if (last < 0) return;
    for (int w = 0; w < int'(num_waves); w++) begin
      agrees = 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        if (capture_offset[c] != wave_pattern[w][c]) agrees = 1'b0;
      end
      if (!agrees) continue;
      if (found == WaveUnknown) begin
        found = w;
      end else if (wave_kind[w] != wave_kind[found] || wave_angle[w] != wave_angle[found] ||
                   wave_source_x[w] != wave_source_x[found] ||
                   wave_source_z[w] != wave_source_z[found] || wave_time[w] != wave_time[found]) begin
        tb_error($sformatf("transmit at cycle %0d matches waves %0d and %0d", fire_cycle[last],
                           wave_ident[found], wave_ident[w]));
      end
    end
    fire_wave[last] = found;
    set_reference(last, found == WaveUnknown ? launch : wave_launch[found]);
    if (found == WaveUnknown) begin
      tb_info($sformatf("AFE model: transmit at cycle %0d matches no transmit profile", fire_cycle[last]));
    end
    if (generated_last >= fire_first[last]) begin
      tb_error($sformatf("wave of the transmit at cycle %0d known after sample %0d was computed",
                         fire_cycle[last], generated_last));
    end
    if (log_fd != 0) begin
      $fdisplay(log_fd, "WAVE %0d %0d", fire_cycle[last],
                found == WaveUnknown ? WaveUnknown : wave_ident[found]);
    end
  endfunction

  // Floor of a division by a positive number
  function automatic longint floor_div(longint value, longint divisor);
    return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  // Time the echoes of a transmit from the AFE sample that carries the index
  // of its firing's start frame, the frame nearest to the first pulse less
  // the launch. Before the first alignment the sample numbers stand for indices.
  function automatic void set_reference(int index, int first_pulse);
    longint frame;
    frame = floor_div(longint'(fire_cycle[index]) - fire_ready[index] - longint'(first_pulse) +
                      longint'(FramePeriod / 2), longint'(FramePeriod));
    fire_reference[index] = frame - (fire_aligned[index] ? fire_offset[index] : 0);
    if (!fire_aligned[index]) begin
      tb_info($sformatf("AFE model: transmit at cycle %0d before the first alignment",
                        fire_cycle[index]));
    end
    if (log_fd != 0) begin
      $fdisplay(log_fd, "REF %0d %0d %0d", fire_cycle[index], frame, fire_reference[index]);
    end
  endfunction

  // Take the alignment that the block reports, index minus AFE sample
  function automatic void set_alignment(longint index, longint marker);
    aligned = 1'b1;
    index_offset = index - marker;
    if (log_fd != 0) $fdisplay(log_fd, "INDEX %0d %0d", index, marker);
  endfunction

  // Take a transmit from the pulser model
  function automatic void add_transmit(longint unsigned at_cycle);
    longint offset;
    longint first;
    offset = longint'(at_cycle) - longint'(base_cycle);
    first = (offset >= 0 ? offset / FramePeriod : -((-offset + FramePeriod - 1) / FramePeriod)) +
        OwnDelay;
    if (generated_last >= first) begin
      tb_error($sformatf("transmit at cycle %0d owns sample %0d, but sample %0d is computed",
                         at_cycle, first, generated_last));
    end
    fire_cycle.push_back(at_cycle);
    fire_first.push_back(first);
    fire_wave.push_back(num_waves == 0 ? WaveUnknown : WavePending);
    fire_ready.push_back(awaiting_ready ? longint'(base_cycle) : ready_cycle);
    fire_aligned.push_back(aligned);
    fire_offset.push_back(index_offset);
    fire_reference.push_back(0);
    if (log_fd != 0) $fdisplay(log_fd, "FIRE %0d %0d", at_cycle, first);
    if (num_waves == 0) set_reference(fire_cycle.size() - 1, launch);
  endfunction

  // Echo of one channel at an AFE sample, quantized to 14 bits
  function automatic logic [15:0] echo_word(longint sample, int unsigned channel, int owner);
    real total;
    real origin;
    real offset;
    real ratio;
    int value;
    int w;
    total = 0.0;
    if (owner >= 0 && channel_element[channel] >= 0) begin
      origin = real'(fire_reference[owner]);
      w = fire_wave[owner];
      if (w == WavePending) begin
        tb_error($sformatf("sample %0d computed before the wave of its transmit is known", sample));
        w = WaveUnknown;
      end
      for (int t = 0; t < num_targets; t++) begin
        offset = real'(sample) - origin - phase -
            (w >= 0 ? wave_arrival[w][channel][t] : arrival[channel][t]);
        offset = offset - real'(period) * $floor(offset / real'(period) + 0.5);
        ratio = offset / sigma;
        if (ratio < EnvelopeSpan && ratio > -EnvelopeSpan) begin
          total += amplitude * target_gain[t] * $exp(-0.5 * ratio ** 2) *
              $cos(2.0 * Pi * frequency * offset);
        end
      end
    end
    value = (total >= 0.0) ? int'($floor(total + 0.5)) : int'($ceil(total - 0.5));
    value += dc[channel];
    if (value < SampleMin) value = SampleMin;
    if (value > SampleMax) value = SampleMax;
    foreach (full_scale_channel[i]) begin
      if (full_scale_channel[i] == int'(channel) && full_scale_sample[i] == sample) begin
        value = full_scale_value[i];
      end
    end
    return 16'(value);
  endfunction

  // Restart the time base at a sync edge, with block cycle 0 in the given cycle
  function automatic void restart_time_base(longint unsigned at_cycle);
    awaiting_ready = 1'b0;
    ready_cycle = longint'(at_cycle);
    aligned = 1'b0;
    clear_marked();
    if (log_fd != 0) $fdisplay(log_fd, "READY %0d", ready_cycle);
  endfunction

  // Plusarg of this chip, or the shared one
  function automatic string own_key(string key);
    if (Name != "" && $test$plusargs({Name, "_", key, "="})) return {Name, "_", key};
    return key;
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
    period = 0;
    frequency = 0.0;
    sigma = 0.0;
    amplitude = 0.0;
    speed = 0.0;
    origin_x = 0.0;
    origin_z = 0.0;
    t0 = 0.0;
    launch = 8;
    phase = 0.0;
    awaiting_ready = 1'b1;
    ready_cycle = 0;
    aligned = 1'b0;
    index_offset = 0;
    num_targets = 0;
    num_waves = 0;
    capturing = 1'b0;
    capture_start = 0;
    pins_before = '0;
    generated_last = -1;
    foreach (channel_element[c]) begin
      channel_element[c] = -1;
      dc[c] = 0;
    end
    seed = arg_int(own_key("seed"), 1);
    skew_max = arg_int(own_key("lane_skew"), 0);
    jitter_max = arg_int(own_key("lane_jitter"), 0);
    start_delay = arg_int(own_key("afe_start"), 0);
    kind = arg_str(own_key("fault"), "none");
    fault_sample = int'(arg_int(own_key("fault_sample"), 0));
    fault_lane = int'(arg_int(own_key("fault_lane"), 0));
    fault_len = int'(arg_int(own_key("fault_len"), 1));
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
    path = arg_str(own_key("afe_geometry"), "");
    if (path == "") tb_error("no +afe_geometry given");
    else load_geometry(path);
    path = {arg_str(Name == "" ? "run_dir" : {Name, "_dir"}, "."), "/afe.txt"};
    log_fd = $fopen(path, "w");
    if (log_fd == 0) tb_error($sformatf("cannot write %s", path));
  end

  final begin
    if (log_fd != 0) begin
      $fdisplay(log_fd, "END");
      $fclose(log_fd);
    end
  end

  // Count cycles from the first release of reset
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni && !started) begin
      started <= 1'b1;
      base_cycle <= cycle + start_delay;
      if (log_fd != 0) $fdisplay(log_fd, "BASE %0d", cycle + start_delay);
    end
    // Block cycle 0 is the first cycle with tready high after reset
    if (!rst_ni) begin
      awaiting_ready = 1'b1;
      aligned = 1'b0;
    end else if (awaiting_ready && lane_rsp_i[0].tready) begin
      awaiting_ready = 1'b0;
      ready_cycle = longint'(cycle) - 1;
      if (log_fd != 0) $fdisplay(log_fd, "READY %0d", ready_cycle);
    end
    if (transmit_i && started) add_transmit(transmit_cycle_i);

    // Identify the wave of each transmit when the case gives waves
    if (num_waves != 0) begin
      if (transmit_i && started) begin
        start_capture(transmit_cycle_i, cycle);
      end else if (capturing) begin
        note_pins(pulser_i, cycle - 1);
      end
      if (capturing && cycle - 1 >= capture_start + PatternCycles - 1) begin
        capturing = 1'b0;
        identify_wave();
      end
    end
    pins_before = pulser_i;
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
    logic [15:0] group_data[GroupWords];
    int group_sample;
    int owner;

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
      while (skip_group(sample)) begin
        if (log_fd != 0) $fdisplay(log_fd, "SKIP %0d %0d", lane, sample);
        sample++;
      end
      nominal = longint'(base_cycle) + longint'(skew) + longint'(FramePeriod) * longint'(sample) +
          longint'(rng.range(-int'(jitter_max), int'(jitter_max)));
      group_start = (nominal > longint'(earliest)) ? longint'(nominal) : earliest;
      if (overflowing(sample)) group_start = earliest;
      word = 0;
    endfunction

    // Compute the echoes of a group once, with the firing that owns its sample
    function automatic void compute_group();
      if (group_sample == sample) return;
      group_sample = sample;
      while (owner + 1 < fire_first.size() && fire_first[owner+1] <= sample) owner++;
      for (int w = 0; w < GroupWords; w++) begin
        group_data[w] = echo_word(sample, lane * GroupWords + w, owner);
      end
      if (longint'(sample) > generated_last) generated_last = sample;
    endfunction

    // Log a group that has left the lane
    function automatic void log_group();
      if (log_fd == 0) return;
      $fdisplay(log_fd, "G %0d %0d %h %h %h %h %h %h %h %h", lane, sample, group_data[0],
                group_data[1], group_data[2], group_data[3], group_data[4], group_data[5],
                group_data[6], group_data[7]);
    endfunction

    function automatic axis_req_t make_word();
      axis_req_t r;
      r = '0;
      compute_group();
      r.tvalid = 1'b1;
      r.tdata = group_data[word];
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
      group_sample = -1;
      owner = -1;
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
          log_group();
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
