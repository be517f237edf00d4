// Validator shared types

package szb_valid_pkg;

  // Fixed-point formats
  localparam int unsigned ScaleWidth = 26;
  localparam int unsigned ScaleFrac = 30;
  localparam int unsigned UnitWidth = 22;
  localparam int unsigned UnitFrac = 20;
  localparam int unsigned SampleFrac = 8;
  localparam int unsigned RangeWidth = 22;
  localparam int unsigned LimitWidth = 28;
  localparam int unsigned SourceWidth = 20;

  // Cycles per pair and beam of the transmit terms, and per element and beam of the ring check
  localparam int unsigned PairPhases = 7;
  localparam int unsigned GeomPhases = 4;

  // Cycles from a read request of a part to its data: the request register of the validator's
  // own logic, the bank RAM and the register that takes the word
  localparam int unsigned ReadLatency = 3;

  // Duty totals in burst cycles
  localparam int unsigned DutyWidth = 37;

  // Profile constants of the ring check
  typedef struct packed {
    logic [ScaleWidth-1:0] scale;
    logic [7:0]            fnumber;
    logic [RangeWidth-1:0] start_half;
    logic [LimitWidth-1:0] skip_limit;
  } szb_valid_prof_t;

  // Beam constants of the ring check
  typedef struct packed {
    logic signed [15:0]           origin_x;
    logic signed [15:0]           origin_z;
    logic signed [UnitWidth-1:0]  sin;
    logic signed [UnitWidth-1:0]  cos;
    logic signed [LimitWidth-1:0] oldest_limit;
    logic signed [LimitWidth-1:0] newest_base;
  } szb_valid_beam_t;

  // Wave table row of a transmit profile: direction of a plane wave or position of a virtual
  // source, source distance and time offset
  typedef struct packed {
    logic [1:0]                   kind;
    logic signed [UnitWidth-1:0]  a;
    logic signed [UnitWidth-1:0]  b;
    logic [SourceWidth-1:0]       mag;
    logic signed [LimitWidth-1:0] offset;
  } szb_valid_wave_t;

  // Range of a 32-bit offset word
  localparam logic signed [31:0] OffsetMax = 32'sd33554431;
  localparam logic signed [31:0] OffsetMin = -32'sd33554432;

  // Saturate an offset word to the limit width
  function automatic logic [LimitWidth-1:0] offset_clamped(logic [31:0] offset);
    if (signed'(offset) > OffsetMax) begin
      return LimitWidth'(OffsetMax);
    end else if (signed'(offset) < OffsetMin) begin
      return LimitWidth'(OffsetMin);
    end
    return LimitWidth'(signed'(offset));
  endfunction

endpackage
