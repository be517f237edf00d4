// Szolnok-BF lane DC removal and saturation counts

module szb_rxin_dc #(
    localparam int unsigned Channels = szb_pkg::ChannelsPerLane,
    localparam int unsigned SampleWidth = szb_pkg::SampleWidth,
    localparam int unsigned ChannelWidth = $clog2(Channels),
    localparam int unsigned EstWidth = 31,
    localparam int unsigned FractionWidth = 16,
    localparam int unsigned WideWidth = 32,
    localparam int unsigned RawWidth = SampleWidth + 2,
    localparam int unsigned SatCountWidth = 16,
    localparam int unsigned ShiftWidth = 4
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             start_i,
    input  logic                                             stop_i,
    input  logic                                             bank_i,
    input  logic                                             group_valid_i,
    input  logic        [     Channels-1:0][SampleWidth-1:0] group_i,
    input  logic                                             track_i,
    input  logic        [   ShiftWidth-1:0]                  shift_i,
    input  logic                                             dc_write_i,
    input  logic        [ ChannelWidth-1:0]                  dc_channel_i,
    input  logic signed [  SampleWidth-1:0]                  dc_value_i,
    input  logic                                             sat_clear_i,
    input  logic        [ ChannelWidth-1:0]                  read_channel_i,
    output logic        [  SampleWidth-1:0]                  read_est_o,
    output logic        [SatCountWidth-1:0]                  read_sat_o,
    output logic                                             out_valid_o,
    output logic        [ ChannelWidth-1:0]                  out_channel_o,
    output logic                                             out_bank_o,
    output logic signed [  SampleWidth-1:0]                  out_sample_o
);

  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  logic signed [Channels-1:0][EstWidth-1:0] est_q;
  logic [Channels-1:0][SatCountWidth-1:0] sat_q;

  // Step through the channels. A stop ends the pass, so the channels it has not
  // read keep their estimates and counts. The channels already read still
  // update theirs, but stay out of the channel vector because their slots are gone.
  logic running_q;
  logic [ChannelWidth-1:0] channel_q;
  logic bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      channel_q <= '0;
      bank_q <= 1'b0;
    end else if (stop_i) begin
      running_q <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
      channel_q <= '0;
      bank_q <= bank_i;
    end else if (running_q) begin
      channel_q <= channel_q + 1'b1;
      if (channel_q == ChannelWidth'(Channels - 1)) begin
        running_q <= 1'b0;
      end
    end
  end

  // Read sample, estimate and count
  logic s1_valid_q;
  logic s1_active_q;
  logic s1_est_we_q;
  logic s1_sat_we_q;
  logic s1_bank_q;
  logic [ChannelWidth-1:0] s1_channel_q;
  logic signed [SampleWidth-1:0] s1_sample_q;
  logic signed [EstWidth-1:0] s1_est_q;
  logic [SatCountWidth-1:0] s1_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_active_q <= 1'b0;
      s1_est_we_q <= 1'b0;
      s1_sat_we_q <= 1'b0;
      s1_bank_q <= 1'b0;
      s1_channel_q <= '0;
      s1_sample_q <= '0;
      s1_est_q <= '0;
      s1_sat_q <= '0;
    end else begin
      s1_valid_q <= running_q && !stop_i;
      s1_active_q <= running_q && !stop_i && group_valid_i;
      s1_est_we_q <= running_q && !stop_i && group_valid_i &&
          !(dc_write_i && (dc_channel_i == channel_q));
      s1_sat_we_q <= running_q && !stop_i && group_valid_i && !sat_clear_i;
      s1_bank_q <= bank_q;
      s1_channel_q <= channel_q;
      s1_sample_q <= group_i[channel_q];
      s1_est_q <= est_q[channel_q];
      s1_sat_q <= sat_q[channel_q];
    end
  end

  // Subtract estimate, count full scale
  logic s2_valid_q;
  logic s2_active_q;
  logic s2_est_we_q;
  logic s2_sat_we_q;
  logic s2_bank_q;
  logic [ChannelWidth-1:0] s2_channel_q;
  logic signed [RawWidth-1:0] s2_raw_q;
  logic signed [WideWidth-1:0] s2_diff_q;
  logic signed [EstWidth-1:0] s2_est_q;
  logic [SatCountWidth-1:0] s2_sat_q;
  logic full_scale;
  logic signed [RawWidth-1:0] est_integer;
  logic signed [WideWidth-1:0] sample_scaled;

  assign full_scale = (s1_sample_q == SampleMax) || (s1_sample_q == SampleMin);
  assign est_integer = RawWidth'(s1_est_q >>> FractionWidth);
  assign sample_scaled = WideWidth'(s1_sample_q) <<< FractionWidth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_active_q <= 1'b0;
      s2_est_we_q <= 1'b0;
      s2_sat_we_q <= 1'b0;
      s2_bank_q <= 1'b0;
      s2_channel_q <= '0;
      s2_raw_q <= '0;
      s2_diff_q <= '0;
      s2_est_q <= '0;
      s2_sat_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !stop_i;
      s2_active_q <= s1_active_q;
      s2_est_we_q <= s1_est_we_q && !(dc_write_i && (dc_channel_i == s1_channel_q));
      s2_sat_we_q <= s1_sat_we_q && full_scale && (s1_sat_q != '1) && !sat_clear_i;
      s2_bank_q <= s1_bank_q;
      s2_channel_q <= s1_channel_q;
      s2_raw_q <= RawWidth'(s1_sample_q) - est_integer;
      s2_diff_q <= sample_scaled - WideWidth'(s1_est_q);
      s2_est_q <= s1_est_q;
      s2_sat_q <= s1_sat_q + 1'b1;
    end
  end

  // Clip output, scale the error
  logic s3_est_we_q;
  logic [ChannelWidth-1:0] s3_channel_q;
  logic signed [EstWidth-1:0] s3_est_q;
  logic signed [WideWidth-1:0] s3_delta_q;

  always_comb begin
    out_valid_o = s2_valid_q && !stop_i;
    out_channel_o = s2_channel_q;
    out_bank_o = s2_bank_q;
    if (!s2_active_q) begin
      out_sample_o = '0;
    end else if (s2_raw_q > RawWidth'(SampleMax)) begin
      out_sample_o = SampleMax;
    end else if (s2_raw_q < RawWidth'(SampleMin)) begin
      out_sample_o = SampleMin;
    end else begin
      out_sample_o = s2_raw_q[SampleWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_est_we_q <= 1'b0;
      s3_channel_q <= '0;
      s3_est_q <= '0;
      s3_delta_q <= '0;
    end else begin
      s3_est_we_q <= s2_est_we_q && track_i && !(dc_write_i && (dc_channel_i == s2_channel_q));
      s3_channel_q <= s2_channel_q;
      s3_est_q <= s2_est_q;
      s3_delta_q <= s2_diff_q >>> shift_i;
    end
  end

  // Update estimates, a register write wins on its own channel
  logic signed [EstWidth-1:0] est_written;
  logic signed [EstWidth-1:0] est_tracked;

  assign est_written = {dc_value_i[SampleWidth-1], dc_value_i, {FractionWidth{1'b0}}};
  assign est_tracked = EstWidth'(WideWidth'(s3_est_q) + s3_delta_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_q <= '0;
    end else begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (dc_write_i && (int'(dc_channel_i) == channel)) begin
          est_q[channel] <= est_written;
        end else if (s3_est_we_q && (int'(s3_channel_q) == channel)) begin
          est_q[channel] <= est_tracked;
        end
      end
    end
  end

  // Count full scale, clear first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else if (sat_clear_i) begin
      sat_q <= '0;
    end else if (s2_sat_we_q) begin
      sat_q[s2_channel_q] <= s2_sat_q;
    end
  end

  // Read for the register bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_est_o <= '0;
      read_sat_o <= '0;
    end else begin
      read_est_o <= est_q[read_channel_i][FractionWidth+:SampleWidth];
      read_sat_o <= sat_q[read_channel_i];
    end
  end

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q;
  endproperty
  property p_estimate_in_range;
    @(posedge clk_i) disable iff (!rst_ni)
        s3_est_we_q |-> (s3_est_q[EstWidth-1] == s3_est_q[EstWidth-2]);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);
  a_estimate_in_range :
  assert property (p_estimate_in_range);
`endif

endmodule
