// DMA local definitions

package szb_dma_pkg;

  // Drop causes, in counter order
  localparam int unsigned NumCauses = 5;
  localparam int unsigned CauseNobuf = 0;
  localparam int unsigned CauseOverflow = 1;
  localparam int unsigned CauseBresp = 2;
  localparam int unsigned CauseHalted = 3;
  localparam int unsigned CauseSize = 4;

  // Compound drops of one cycle, one per beam at most
  localparam int unsigned CmpDropWidth = $clog2(szb_pkg::MaxBeams + 1);

  // Per-beam line records (header FIFO)
  localparam int unsigned RecDepth = 4;
  localparam int unsigned RecWidth = $clog2(RecDepth);
  localparam int unsigned HeldWidth = $clog2(szb_pkg::MaxBeams * RecDepth + 1);

  // Free buffer pool, sized so that eight free buffers fit beside every held one
  localparam int unsigned MinFreeBuffers = 8;
  localparam int unsigned MaxPoolDepth = MinFreeBuffers + szb_pkg::MaxBeams * RecDepth;
  localparam int unsigned PoolCountWidth = $clog2(MaxPoolDepth + 1);

  // Beats of one line, up to 65,535 samples of 4 bytes
  localparam int unsigned LineBeatWidth = 15;

  // Outstanding bursts per direction
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned OutCountWidth = $clog2(MaxOutstanding + 1);

  // AXI constants
  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [3:0] AxiCacheNormal = 4'b0010;
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned BeatWidth = 128;

  // Free buffer as fetched from a descriptor
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [31:0]          capacity;
  } buffer_t;

  // Beats of a burst address up to the next 4 KB boundary, at most 16
  function automatic logic [4:0] beats_to_boundary(logic [11:4] page_beat);
    if (page_beat[11:8] == 4'hF) begin
      return 5'd16 - {1'b0, page_beat[7:4]};
    end
    return 5'd16;
  endfunction

endpackage
