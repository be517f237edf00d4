// Validator test double for the configuration unit test

// Keep the name szb_valid so that the unit test can also run without the real
// validator. The double checks only the magic, both CRCs, the header counts,
// the list length and the probe.
/* verilator lint_off DECLFILENAME */
module szb_valid
  import szb_pkg::*;
#(
    parameter szb_cfg_t Cfg = SzbCfgFull
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_i,
    input  logic             [                       7:0] probe_id_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The limits, the duty estimate and the swap mode are not checked by the double
    input  logic                                          group_swap_i,
    input  szb_safe_limits_t                              safe_limits_i,
    input  logic             [                      23:0] duty_used_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          img_req_o,
    output logic             [$clog2(Cfg.ImageWords)-1:0] img_addr_o,
    input  logic             [                      31:0] img_rdata_i,
    output logic                                          list_req_o,
    output logic             [                      11:0] list_index_o,
    input  logic             [                      63:0] list_rdata_i,
    output logic                                          busy_o,
    output logic                                          done_o,
    output szb_val_code_e                                 code_o,
    output logic                                          swap_ok_o
);

  localparam int unsigned UsedWords = image_used_words(Cfg);

  typedef enum logic [2:0] {
    StIdle,
    StImage,
    StImageWait,
    StList,
    StListWait,
    StDone
  } state_e;

  state_e state_q;
  logic [15:0] index_q;
  logic [31:0] image_crc_q;
  logic [31:0] list_crc_q;
  logic [31:0] magic_q;
  logic [7:0] probe_q;
  logic [15:0] counts_q;
  logic [12:0] length_q;
  logic [31:0] want_image_crc_q;
  logic [31:0] want_list_crc_q;
  logic done_q;
  szb_val_code_e code_q;
  logic result_q;

  function automatic logic [31:0] crc_word(logic [31:0] crc, logic [31:0] word);
    logic [31:0] c;
    c = crc;
    for (int i = 0; i < 32; i++) begin
      c = (c[0] ^ word[i]) ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return c;
  endfunction

  function automatic szb_val_code_e pick_code(
      logic [31:0] magic, logic [31:0] image_crc, logic [31:0] want_image, logic [31:0] list_crc,
      logic [31:0] want_list, logic [15:0] counts, logic [12:0] length, logic [7:0] probe,
      logic [7:0] probe_now);
    if (magic != ImageMagic) return ValBadMagic;
    if (~image_crc != want_image) return ValBadImageCrc;
    if (~list_crc != want_list) return ValBadListCrc;
    if (counts[7:0] == 0 || 32'(counts[7:0]) > Cfg.NumTxProfiles || counts[15:8] == 0
        || 32'(counts[15:8]) > Cfg.NumRxProfiles || length == 0 || length > 13'd4096)
      return ValBadFormat;
    if (probe != probe_now) return ValBadProbe;
    return ValPass;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      index_q          <= '0;
      image_crc_q      <= '1;
      list_crc_q       <= '1;
      magic_q          <= '0;
      probe_q          <= '0;
      counts_q         <= '0;
      length_q         <= '0;
      want_image_crc_q <= '0;
      want_list_crc_q  <= '0;
      done_q           <= 1'b0;
      code_q           <= ValPass;
      result_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            result_q    <= 1'b0;
            index_q     <= '0;
            image_crc_q <= '1;
            list_crc_q  <= '1;
            state_q     <= StImage;
          end
        end
        StImage: state_q <= StImageWait;
        StImageWait: begin
          unique case (index_q)
            16'd0:   magic_q <= img_rdata_i;
            16'd1:   probe_q <= img_rdata_i[7:0];
            16'd2:   counts_q <= img_rdata_i[15:0];
            16'd3:   length_q <= img_rdata_i[12:0];
            16'd4:   want_image_crc_q <= img_rdata_i;
            16'd5:   want_list_crc_q <= img_rdata_i;
            default: ;
          endcase
          image_crc_q <= crc_word(image_crc_q, (index_q == 4 || index_q == 5) ? '0 : img_rdata_i);
          if (32'(index_q) == UsedWords - 1) begin
            index_q <= '0;
            state_q <= StList;
          end else begin
            index_q <= index_q + 1'b1;
            state_q <= StImage;
          end
        end
        StList: begin
          if (length_q == 0 || length_q > 13'd4096 || 13'(index_q) >= length_q) begin
            state_q <= StDone;
          end else begin
            state_q <= StListWait;
          end
        end
        StListWait: begin
          list_crc_q <= crc_word(crc_word(list_crc_q, list_rdata_i[31:0]), list_rdata_i[63:32]);
          index_q    <= index_q + 1'b1;
          state_q    <= StList;
        end
        StDone: begin
          done_q   <= 1'b1;
          result_q <= 1'b1;
          code_q <= pick_code(
              magic_q,
              image_crc_q,
              want_image_crc_q,
              list_crc_q,
              want_list_crc_q,
              counts_q[15:0],
              length_q,
              probe_q,
              probe_id_i
          );
          state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign img_req_o = (state_q == StImage);
  assign img_addr_o = $bits(img_addr_o)'(index_q);
  assign list_req_o = (state_q == StList) && length_q != 0 && length_q <= 13'd4096
      && 13'(index_q) < length_q;
  assign list_index_o = index_q[11:0];
  assign busy_o = (state_q != StIdle);
  assign done_o = done_q;
  assign code_o = code_q;
  // With no duty model, a pass holds its swap margin until the next start
  assign swap_ok_o = result_q && code_q == ValPass;

endmodule
