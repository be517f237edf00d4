// Header, channel mask and element map of the validator

module szb_valid_head #(
    parameter szb_pkg::szb_cfg_t Cfg = szb_pkg::SzbCfgFull,
    localparam int unsigned MaskBits = 32 * ((Cfg.NumChannels + 31) / 32)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                scan_valid_i,
    input  logic                map_valid_i,
    input  logic [        13:0] offset_i,
    input  logic [        31:0] word_i,
    output logic [        31:0] magic_o,
    output logic [         7:0] probe_o,
    output logic [         7:0] tx_count_o,
    output logic [         7:0] rx_count_o,
    output logic [        12:0] length_o,
    output logic [        31:0] image_crc_word_o,
    output logic [        31:0] list_crc_word_o,
    output logic                list_start_o,
    output logic [MaskBits-1:0] elem_ok_o,
    output logic                map_bad_o
);

  import szb_pkg::*;

  localparam int unsigned NumElems = Cfg.NumChannels;
  localparam int unsigned ElemWidth = $clog2(NumElems);
  localparam int unsigned MaskWords = MaskBits / 32;
  localparam int unsigned MaskIndexWidth = $clog2(MaskBits);

  logic [MaskBits-1:0] mask_q;
  logic [NumElems-1:0] channel_seen_q;
  logic                range_bad_q;

  // Capture of the header words and the mask
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magic_o          <= '0;
      probe_o          <= '0;
      tx_count_o       <= '0;
      rx_count_o       <= '0;
      length_o         <= '0;
      image_crc_word_o <= '0;
      list_crc_word_o  <= '0;
      list_start_o     <= 1'b0;
      mask_q           <= '0;
    end else begin
      list_start_o <= 1'b0;
      if (scan_valid_i) begin
        unique case (offset_i)
          14'd0:   magic_o <= word_i;
          14'd1:   probe_o <= word_i[7:0];
          14'd2: begin
            tx_count_o <= word_i[7:0];
            rx_count_o <= word_i[15:8];
          end
          14'd3: begin
            length_o     <= word_i[12:0];
            list_start_o <= 1'b1;
          end
          14'd4:   image_crc_word_o <= word_i;
          14'd5:   list_crc_word_o <= word_i;
          default: ;
        endcase
        for (int w = 0; w < MaskWords; w++) begin
          if (offset_i == 14'(ImgMaskBase + w)) begin
            mask_q[32*w+:32] <= word_i;
          end
        end
      end
    end
  end

  // Check the map and look up each element's mask bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_ok_o      <= '0;
      channel_seen_q <= '0;
      range_bad_q    <= 1'b0;
    end else if (clear_i) begin
      elem_ok_o      <= '1;
      channel_seen_q <= '0;
      range_bad_q    <= 1'b0;
    end else if (map_valid_i) begin
      for (int i = 0; i < 4; i++) begin
        if (32'(word_i[8*i+:8]) >= NumElems) begin
          range_bad_q <= 1'b1;
          elem_ok_o[MaskIndexWidth'({offset_i[ElemWidth-3:0], 2'(i)})] <= 1'b0;
        end else begin
          elem_ok_o[MaskIndexWidth'({
            offset_i[ElemWidth-3:0], 2'(i)
          })] <= mask_q[MaskIndexWidth'(word_i[8*i+:ElemWidth])];
        end
      end
      channel_seen_q <= channel_seen_q |
          (NumElems'(32'(word_i[7:0]) < NumElems) << word_i[ElemWidth-1:0]) |
          (NumElems'(32'(word_i[15:8]) < NumElems) << word_i[8+:ElemWidth]) |
          (NumElems'(32'(word_i[23:16]) < NumElems) << word_i[16+:ElemWidth]) |
          (NumElems'(32'(word_i[31:24]) < NumElems) << word_i[24+:ElemWidth]);
    end
  end

  assign map_bad_o = range_bad_q || !(&channel_seen_q);

`ifndef SYNTHESIS
  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scan_valid_i && map_valid_i))
  else $error("szb_valid_head: header and map words together");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
