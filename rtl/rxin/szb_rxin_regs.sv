// Szolnok-BF receiver registers

module szb_rxin_regs #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned NumChannels = Cfg.NumChannels,
    localparam int unsigned NumLanes = Cfg.NumLanes,
    localparam int unsigned LaneWidth = (NumLanes > 1) ? $clog2(NumLanes) : 1,
    localparam int unsigned LaneChannelWidth = $clog2(szb_pkg::ChannelsPerLane),
    localparam int unsigned SampleWidth = szb_pkg::SampleWidth,
    localparam int unsigned SatCountWidth = 16,
    localparam int unsigned ShiftWidth = 4,
    localparam int unsigned CountWidth = 32,
    localparam int unsigned ErrorSumWidth = $clog2(NumLanes + 1)
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  szb_pkg::szb_reg_req_t                                              reg_req_i,
    output szb_pkg::szb_reg_rsp_t                                              reg_rsp_o,
    input  logic                                                               locked_i,
    input  logic                  [           NumLanes-1:0]                    sync_i,
    input  logic                  [szb_pkg::FrameWidth-1:0]                    lock_index_i,
    input  logic                  [           NumLanes-1:0]                    lane_error_i,
    output logic                                                               track_o,
    output logic                  [         ShiftWidth-1:0]                    shift_o,
    output logic                  [           NumLanes-1:0]                    dc_write_o,
    output logic                  [   LaneChannelWidth-1:0]                    dc_channel_o,
    output logic signed           [        SampleWidth-1:0]                    dc_value_o,
    output logic                                                               sat_clear_o,
    output logic                  [   LaneChannelWidth-1:0]                    read_channel_o,
    input  logic                  [           NumLanes-1:0][  SampleWidth-1:0] read_est_i,
    input  logic                  [           NumLanes-1:0][SatCountWidth-1:0] read_sat_i,
    output logic                                                               lane_error_o
);

  localparam logic [11:0] AddrCtrl = 12'h800;
  localparam logic [11:0] AddrStatus = 12'h804;
  localparam logic [11:0] AddrLockIndex = 12'h808;
  localparam logic [11:0] AddrLaneErrorCount = 12'h80C;
  localparam logic [11:0] AddrSatClear = 12'h810;
  localparam logic [2:0] PageDc = 3'b101;
  localparam logic [2:0] PageSat = 3'b110;

  typedef enum logic [2:0] {
    RegIdle,
    RegFetch,
    RegSelect,
    RegRespond,
    RegDone
  } reg_state_e;

  reg_state_e state_q;
  logic [11:0] addr_q;
  logic write_q;
  logic [SampleWidth-1:0] wdata_q;

  // Decode the address
  logic [6:0] channel_field;
  logic channel_in_range;
  logic is_dc;
  logic is_sat;
  logic is_plain;
  logic decode_error;

  assign channel_field = addr_q[8:2];
  assign channel_in_range = (int'(channel_field) < NumChannels);
  assign is_dc = (addr_q[11:9] == PageDc) && channel_in_range;
  assign is_sat = (addr_q[11:9] == PageSat) && channel_in_range;
  assign is_plain = (addr_q == AddrCtrl) || (addr_q == AddrStatus) ||
      (addr_q == AddrLockIndex) || (addr_q == AddrLaneErrorCount) || (addr_q == AddrSatClear);
  assign decode_error = (addr_q[1:0] != 2'b00) || !(is_plain || is_dc || is_sat) ||
      (write_q && (is_sat || (addr_q == AddrStatus) || (addr_q == AddrLockIndex)));

  logic [LaneWidth-1:0] lane_field;
  assign lane_field = LaneWidth'(channel_field >> LaneChannelWidth);

  // Sequence one access
  logic accept;
  logic do_write;

  assign accept   = (state_q == RegIdle) && reg_req_i.valid;
  assign do_write = (state_q == RegFetch) && write_q && !decode_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RegIdle;
      addr_q  <= '0;
      write_q <= 1'b0;
      wdata_q <= '0;
    end else begin
      case (state_q)
        RegIdle: begin
          if (reg_req_i.valid) begin
            state_q <= RegFetch;
            addr_q  <= reg_req_i.addr;
            write_q <= reg_req_i.write;
            wdata_q <= reg_req_i.wdata[SampleWidth-1:0];
          end
        end
        RegFetch: state_q <= RegSelect;
        RegSelect: state_q <= RegRespond;
        RegRespond: state_q <= RegDone;
        default: state_q <= RegIdle;
      endcase
    end
  end

  // Write control fields
  logic [CountWidth-1:0] error_count_q;
  logic [ErrorSumWidth-1:0] error_sum_q;
  logic [NumLanes-1:0] lane_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_o <= 1'b0;
      shift_o <= '0;
      dc_write_o <= '0;
      dc_channel_o <= '0;
      dc_value_o <= '0;
      sat_clear_o <= 1'b0;
      read_channel_o <= '0;
    end else begin
      dc_write_o  <= '0;
      sat_clear_o <= 1'b0;
      if (accept) begin
        read_channel_o <= reg_req_i.addr[2+:LaneChannelWidth];
      end
      if (do_write) begin
        if (addr_q == AddrCtrl) begin
          track_o <= wdata_q[0];
          shift_o <= wdata_q[7:4];
        end
        if (addr_q == AddrSatClear) begin
          sat_clear_o <= 1'b1;
        end
        if (is_dc) begin
          dc_write_o[lane_field] <= 1'b1;
          dc_channel_o <= channel_field[LaneChannelWidth-1:0];
          dc_value_o <= wdata_q;
        end
      end
    end
  end

  // Count lane errors
  logic [ErrorSumWidth-1:0] error_sum;

  always_comb begin
    error_sum = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      error_sum = error_sum + ErrorSumWidth'(lane_error_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_error_q  <= '0;
      error_sum_q   <= '0;
      error_count_q <= '0;
      lane_error_o  <= 1'b0;
    end else begin
      lane_error_q <= lane_error_i;
      error_sum_q  <= error_sum;
      lane_error_o <= |lane_error_q;
      if (do_write && (addr_q == AddrLaneErrorCount)) begin
        error_count_q <= CountWidth'(error_sum_q);
      end else begin
        error_count_q <= error_count_q + CountWidth'(error_sum_q);
      end
    end
  end

  // Select read data
  logic [SampleWidth-1:0] est_lane_q;
  logic [SatCountWidth-1:0] sat_lane_q;
  logic [31:0] read_data;
  logic [15:0] sync_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_lane_q <= '0;
      sat_lane_q <= '0;
    end else if (state_q == RegSelect) begin
      est_lane_q <= read_est_i[lane_field];
      sat_lane_q <= read_sat_i[lane_field];
    end
  end

  always_comb begin
    sync_bits = '0;
    sync_bits[NumLanes-1:0] = sync_i;
    read_data = '0;
    if (write_q || decode_error) begin
      read_data = '0;
    end else if (addr_q == AddrCtrl) begin
      read_data = {24'd0, shift_o, 3'd0, track_o};
    end else if (addr_q == AddrStatus) begin
      read_data = {sync_bits, 15'd0, locked_i};
    end else if (addr_q == AddrLockIndex) begin
      read_data = lock_index_i;
    end else if (addr_q == AddrLaneErrorCount) begin
      read_data = error_count_q;
    end else if (is_dc) begin
      read_data = {18'd0, est_lane_q};
    end else if (is_sat) begin
      read_data = {16'd0, sat_lane_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o <= '0;
      if (state_q == RegRespond) begin
        reg_rsp_o.ready <= 1'b1;
        reg_rsp_o.error <= decode_error;
        reg_rsp_o.rdata <= read_data;
      end
    end
  end

`ifndef SYNTHESIS
  property p_ready_one_cycle;
    @(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ready |=> !reg_rsp_o.ready;
  endproperty
  property p_single_dc_write;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        dc_write_o
    );
  endproperty
  a_ready_one_cycle :
  assert property (p_ready_one_cycle);
  a_single_dc_write :
  assert property (p_single_dc_write);
  initial begin
    assert (NumLanes <= 16);
  end
`endif

endmodule
