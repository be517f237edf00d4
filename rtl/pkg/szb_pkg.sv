// Szolnok-BF shared definitions

package szb_pkg;

  // Not every unit uses every constant of the package
  /* verilator lint_off UNUSEDPARAM */

  // Build configuration
  typedef struct packed {
    int unsigned NumChannels;
    int unsigned NumLanes;
    int unsigned NumBeams;
    int unsigned RingDepth;
    int unsigned NumTxProfiles;
    int unsigned NumRxProfiles;
    int unsigned ImageWords;
    int unsigned ListDepth;
    int unsigned AxiAddrWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
    int unsigned OutBufBeats;
    int unsigned ApbAddrWidth;
    int unsigned AccDepth;
  } szb_cfg_t;

  localparam szb_cfg_t SzbCfgFull = '{
    NumChannels:   128,
    NumLanes:      16,
    NumBeams:      4,
    RingDepth:     1024,
    NumTxProfiles: 64,
    NumRxProfiles: 64,
    ImageWords:    16384,
    ListDepth:     4096,
    AxiAddrWidth:  40,
    AxiDataWidth:  128,
    AxiIdWidth:    4,
    OutBufBeats:   1024,
    ApbAddrWidth:  18,
    AccDepth:      16384
  };

  localparam szb_cfg_t SzbCfgReduced = '{
    NumChannels:   16,
    NumLanes:      2,
    NumBeams:      2,
    RingDepth:     1024,
    NumTxProfiles: 16,
    NumRxProfiles: 16,
    ImageWords:    4096,
    ListDepth:     4096,
    AxiAddrWidth:  40,
    AxiDataWidth:  128,
    AxiIdWidth:    4,
    OutBufBeats:   512,
    ApbAddrWidth:  18,
    AccDepth:      4096
  };

  // Fixed sizes
  localparam int unsigned ChannelsPerLane = 8;
  localparam int unsigned ElemsPerSlice = 8;
  localparam int unsigned SlotsPerFrame = 10;
  localparam int unsigned SegmentFrames = 16;
  localparam int unsigned SetupFrames = 128;
  localparam int unsigned MaxBeams = 4;
  localparam int unsigned WindowEntries = 64;
  localparam int unsigned TxSegments = 64;
  localparam int unsigned GainPoints = 64;
  localparam int unsigned FirTaps = 32;

  localparam int unsigned SampleWidth = 14;
  localparam int unsigned LaneWordWidth = 16;
  localparam int unsigned DelayWidth = 16;
  localparam int unsigned PhaseWidth = 6;
  localparam int unsigned WindowTaps = 8;
  localparam int unsigned CoefSets = 33;
  localparam int unsigned PrimeFrames = 4;
  localparam int unsigned WeightWidth = 16;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned InterpWidth = 16;
  localparam int unsigned ContribWidth = 16;
  localparam int unsigned PartialWidth = 20;
  localparam int unsigned BeamSumWidth = 20;
  localparam int unsigned GainWidth = 16;
  localparam int unsigned RfWidth = 16;
  localparam int unsigned DepthWidth = 16;
  localparam int unsigned FrameWidth = 32;
  localparam int unsigned SlotWidth = 4;
  localparam int unsigned WordWidth = 32;
  localparam int unsigned ProfileIndexWidth = 8;
  localparam int unsigned LineIndexWidth = 16;
  localparam int unsigned ProbeIdWidth = 8;
  localparam int unsigned PriWidth = 20;
  localparam int unsigned GroupMax = 16;
  localparam int unsigned GroupSizeWidth = 5;
  localparam int unsigned ShiftWidth = 3;
  localparam int unsigned ShiftMax = 4;
  localparam int unsigned AccWidth = 20;

  // Bank image layout, in 32-bit words
  localparam int unsigned ImgHeaderBase = 0;
  localparam int unsigned ImgMapBase = 16;
  localparam int unsigned ImgMaskBase = 48;
  localparam int unsigned ImgWindowBase = 64;
  localparam int unsigned ImgPositionBase = 128;
  localparam int unsigned ImgTxBase = 256;
  localparam int unsigned TxProfileWords = 128;
  localparam int unsigned RxProfileWords = 64;
  localparam logic [31:0] ImageMagic = 32'h535A_4246;
  localparam logic [31:0] BlockId = 32'h535A_0001;

  // Load bus address space: words 0 to 255 mirror the image, then the
  // selected transmit and receive profiles
  localparam int unsigned LoadTxBase = 256;
  localparam int unsigned LoadRxBase = 384;
  localparam int unsigned LoadAddrWidth = 9;

  // Receive profile word offsets
  localparam int unsigned RxWordSpeed = 0;
  localparam int unsigned RxWordDepth = 1;
  localparam int unsigned RxWordLatency = 2;
  localparam int unsigned RxWordNco = 3;
  localparam int unsigned RxWordBeam = 4;
  localparam int unsigned RxWordsPerBeam = 3;
  localparam int unsigned RxWordAperture = 16;
  localparam int unsigned RxWordFir = 20;
  localparam int unsigned RxWordGain = 28;
  localparam int unsigned RxShiftLsb = 20;

  // Transmit profile word offsets
  localparam int unsigned TxWordDelay = 0;
  localparam int unsigned TxWordEnable = 64;
  localparam int unsigned TxWordWave = 68;
  localparam int unsigned TxWordControl = 100;
  localparam int unsigned TxWordKind = 101;
  localparam int unsigned TxWordAngle = 102;
  localparam int unsigned TxWordSource = 103;
  localparam int unsigned TxWordOffset = 104;

  // Transmit wave kinds
  typedef enum logic [1:0] {
    WaveFocused   = 2'd0,
    WavePlane     = 2'd1,
    WaveDiverging = 2'd2
  } szb_wave_e;

  // Compound position of a list entry
  typedef enum logic [1:0] {
    PosSingle = 2'd0,
    PosFirst  = 2'd1,
    PosMiddle = 2'd2,
    PosLast   = 2'd3
  } szb_cpos_e;

  // Firing-list entry, word 1 in bits 63:32
  typedef struct packed {
    logic [6:0]                   reserved;
    szb_cpos_e                    cpos;
    logic [2:0]                   beam_count;
    logic [PriWidth-1:0]          pri;
    logic [LineIndexWidth-1:0]    line;
    logic [ProfileIndexWidth-1:0] rx_profile;
    logic [ProfileIndexWidth-1:0] tx_profile;
  } szb_list_entry_t;

  // Output formats
  typedef enum logic [1:0] {
    FmtRf = 2'd0,
    FmtIq = 2'd1
  } szb_format_e;

  // Time base, driven by the sequencer
  typedef struct packed {
    logic [SlotWidth-1:0]  slot;
    logic [FrameWidth-1:0] frame;
  } szb_time_t;

  // Firing announced at the boundary, held through the firing
  typedef struct packed {
    logic                         valid;
    logic [31:0]                  firing;
    logic [FrameWidth-1:0]        start_frame;
    logic [LineIndexWidth-1:0]    line;
    logic [2:0]                   beam_count;
    logic [ProfileIndexWidth-1:0] tx_profile;
    logic [ProfileIndexWidth-1:0] rx_profile;
    logic                         bank;
    szb_cpos_e                    cpos;
  } szb_firing_t;

  // Setup load bus from the configuration loader
  typedef struct packed {
    logic                     valid;
    logic [LoadAddrWidth-1:0] addr;
    logic [WordWidth-1:0]     data;
  } szb_load_t;

  // Line header fields carried with the first sample of each beam line
  typedef struct packed {
    logic [31:0]                  firing;
    logic [FrameWidth-1:0]        frame;
    logic [LineIndexWidth-1:0]    line;
    logic [1:0]                   beam;
    logic                         bank;
    logic [ProfileIndexWidth-1:0] rx_profile;
    szb_format_e                  format;
    logic [1:0]                   decim;
    logic [DepthWidth-1:0]        count;
    szb_cpos_e                    cpos;
    logic [ShiftWidth-1:0]        shift;
    logic [GroupSizeWidth-1:0]    group_size;
  } szb_tag_t;

  // Line status flags, valid with the last sample
  typedef struct packed {
    logic       cascaded;
    logic       casc_error;
    logic       cmp_sat;
    logic       tx_aborted;
    logic       tx_fault;
    logic       sum_sat;
    logic       delay_range;
    logic       rx_error;
  } szb_flags_t;

  // Line control, one record per frame along the receive chain
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [DepthWidth-1:0] depth;
    logic [FrameWidth-1:0] newest;
  } szb_line_t;

  // Record kinds from the delay generator
  typedef enum logic [2:0] {
    RecIdle   = 3'd0,
    RecPrime0 = 3'd1,
    RecPrime1 = 3'd2,
    RecPrime2 = 3'd3,
    RecPrime3 = 3'd4,
    RecSample = 3'd5
  } szb_rec_e;

  // Per element and beam tap command from the delay generator
  typedef struct packed {
    logic signed [DelayWidth-1:0] delay;
    logic [PhaseWidth-1:0]        phase;
    logic [WeightWidth-1:0]       weight;
  } szb_tap_t;

  // Per element and beam window from the coarse delay to the interpolators
  typedef struct packed {
    logic signed [WindowTaps-1:0][SampleWidth-1:0] samples;
    logic [PhaseWidth-1:0]               phase;
    logic [WeightWidth-1:0]              weight;
  } szb_win_t;

  // Beam sample stream from summation through demodulation to the DMA
  typedef struct packed {
    logic       valid;
    logic       first;
    logic       last;
    logic [31:0] data;
    szb_tag_t   tag;
    szb_flags_t flags;
  } szb_beam_t;

  // Unit register bus behind the APB decoder
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } szb_reg_req_t;

  typedef struct packed {
    logic        ready;
    logic        error;
    logic [31:0] rdata;
  } szb_reg_rsp_t;

  // Safety limits from fuses or straps
  typedef struct packed {
    logic [15:0] burst_max;
    logic [7:0]  duty_block_log2;
    logic [3:0]  duty_blocks;
    logic [23:0] duty_max;
    logic [1:0]  hv_max;
    logic [23:0] watchdog_timeout;
  } szb_safe_limits_t;

  // Safety fault causes
  typedef struct packed {
    logic watchdog;
    logic code;
    logic hv;
    logic duty;
    logic burst;
  } szb_safe_cause_t;

  // Transmit timing: cycles from slot 0 of frame T_k to the first code of a
  // channel with zero delay at pulser_o
  localparam int unsigned TxLatency = 8;
  localparam int unsigned TxDelayWidth = 14;
  localparam int unsigned TxSegmentMin = 8;

  // Pulser codes
  localparam logic [1:0] PulseClamp = 2'b00;
  localparam logic [1:0] PulsePos = 2'b01;
  localparam logic [1:0] PulseNeg = 2'b10;

  // AXI4-Stream lane
  typedef struct packed {
    logic                     tvalid;
    logic [LaneWordWidth-1:0] tdata;
    logic                     tuser;
    logic                     tlast;
  } szb_axis_req_t;

  typedef struct packed {
    logic tready;
  } szb_axis_rsp_t;

  // APB4 subordinate
  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [17:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } szb_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } szb_apb_rsp_t;

  // AXI4 manager, 128-bit data, 40-bit address
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiIdW = 4;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } szb_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0]   data;
    logic [AxiDataW/8-1:0] strb;
    logic                  last;
  } szb_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } szb_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } szb_axi_r_t;

  typedef struct packed {
    logic        aw_valid;
    szb_axi_ax_t aw;
    logic        w_valid;
    szb_axi_w_t  w;
    logic        b_ready;
    logic        ar_valid;
    szb_axi_ax_t ar;
    logic        r_ready;
  } szb_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    szb_axi_b_t b;
    logic       ar_ready;
    logic       r_valid;
    szb_axi_r_t r;
  } szb_axi_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // Table fetch from the configuration unit to the DMA
  typedef struct packed {
    logic                valid;
    logic [AxiAddrW-1:0] addr;
    logic [15:0]         beats;
    logic                to_list;
  } szb_fetch_req_t;

  // Firing-list read port of the sequencer
  typedef struct packed {
    logic        valid;
    logic [11:0] index;
  } szb_list_req_t;

  typedef struct packed {
    logic            valid;
    szb_list_entry_t entry;
  } szb_list_rsp_t;

  // Validation result codes
  typedef enum logic [4:0] {
    ValPass          = 5'd0,
    ValFetchError    = 5'd1,
    ValBadMagic      = 5'd2,
    ValBadImageCrc   = 5'd3,
    ValBadListCrc    = 5'd4,
    ValBadFormat     = 5'd5,
    ValBadMap        = 5'd6,
    ValMaskedElement = 5'd7,
    ValBadSpeed      = 5'd8,
    ValBadFnumber    = 5'd9,
    ValRingRange     = 5'd10,
    ValBadPri        = 5'd11,
    ValBadProbe      = 5'd12,
    ValUnsupported   = 5'd13,
    ValTxLimit       = 5'd14,
    ValDuty          = 5'd15,
    ValBadGroup      = 5'd16,
    ValBadWave       = 5'd17
  } szb_val_code_e;


  // Cascade role of the chip
  typedef enum logic [1:0] {
    RoleSingle = 2'd0,
    RoleRoot   = 2'd1,
    RoleLeaf   = 2'd2
  } szb_role_e;

  // Cascade link sizes and timing
  localparam int unsigned CascWordWidth = 32;
  localparam int unsigned CascSumWidth = 24;
  localparam int unsigned CascFifoFrames = 16;
  localparam int unsigned CascLinkCycles = 64;
  localparam int unsigned CascLossCycles = 2 * SlotsPerFrame + CascLinkCycles;
  localparam int unsigned CascFrameBits = 5;
  localparam int unsigned CascWindowFrames = 8;
  localparam int unsigned CascLeadMin = 9;
  localparam int unsigned CascLeadMax = 15;
  localparam int unsigned CascOutWords = 16;
  localparam int unsigned AnnounceWords = 5;
  localparam int unsigned AnnounceDeadlineFrames = 16;
  localparam int unsigned SyncLatency = 4;
  localparam int unsigned SyncPeriodFrames = 64;
  localparam int unsigned CommitTagWidth = 8;
  localparam int unsigned CascMatchLatency = 2;

  // Link word types, bits 31:28 of the first word of each kind
  localparam logic [3:0] CascTypeLeafStatus = 4'hA;
  localparam logic [3:0] CascTypeLeafSample = 4'hB;
  localparam logic [3:0] CascTypeRootStatus = 4'hC;
  localparam logic [3:0] CascTypeAnnounce = 4'hD;

  // Cascade link, 32-bit AXI4-Stream, never back-pressured by a receiver
  typedef struct packed {
    logic                     tvalid;
    logic [CascWordWidth-1:0] tdata;
    logic                     tlast;
  } szb_casc_req_t;

  typedef struct packed {
    logic tready;
  } szb_casc_rsp_t;

  // Health and commit state of a leaf, carried in its status word
  typedef struct packed {
    logic                      synced;
    logic                      fault;
    logic                      holdoff;
    logic                      casc_error;
    logic                      start_ready;
    logic                      pending_valid;
    logic                      active_valid;
    logic [CommitTagWidth-1:0] pending_tag;
    logic [CommitTagWidth-1:0] active_tag;
  } szb_casc_leaf_status_t;

  // State of a root, carried in its status word
  typedef struct packed {
    logic synced;
    logic running;
  } szb_casc_root_status_t;

  // Firing announced by the root at its boundary
  typedef struct packed {
    logic                      valid;
    logic [31:0]               firing;
    logic [11:0]               index;
    szb_list_entry_t           entry;
    logic                      bank;
    logic [CommitTagWidth-1:0] tag;
    logic [FrameWidth-1:0]     start_frame;
  } szb_casc_announce_t;

  // Beam sums of one depth sample, before saturation and gain
  typedef struct packed {
    logic                                          valid;
    logic                                          first;
    logic                                          last;
    logic [DepthWidth-1:0]                         depth;
    logic [31:0]                                   firing;
    logic                                          bank;
    logic [MaxBeams-1:0]                           beam_valid;
    logic signed [MaxBeams-1:0][CascSumWidth-1:0]  sum;
    szb_flags_t [MaxBeams-1:0]                     flags;
  } szb_casc_sum_t;

  // Leaf sums handed to the root's summation, one match bit per beam
  typedef struct packed {
    logic [MaxBeams-1:0]                          match;
    logic signed [MaxBeams-1:0][CascSumWidth-1:0] sum;
    szb_flags_t [MaxBeams-1:0]                    flags;
  } szb_casc_leaf_t;

  // Cascade error causes, bits of CASC_CAUSE
  typedef struct packed {
    logic leaf_drop;
    logic announce_tag;
    logic announce_entry;
    logic announce_late;
    logic sync_error;
    logic frame_window;
    logic peer_unhealthy;
    logic link_loss;
  } szb_casc_cause_t;

  // Derived sizes, each reading one or two fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned num_slices(szb_cfg_t cfg);
    return cfg.NumChannels / ElemsPerSlice;
  endfunction

  function automatic int unsigned rx_base(szb_cfg_t cfg);
    return ImgTxBase + TxProfileWords * cfg.NumTxProfiles;
  endfunction

  function automatic int unsigned image_used_words(szb_cfg_t cfg);
    return rx_base(cfg) + RxProfileWords * cfg.NumRxProfiles;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
