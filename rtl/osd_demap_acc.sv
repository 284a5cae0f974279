// =============================================================================
// osd_demap_acc.sv : superframe and window energy accumulators
// =============================================================================

module osd_demap_acc
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Stage 5 beat
    input logic               valid,
    input logic               sof,
    input logic               framed,
    input logic               slip,
    input logic               repaired,
    input logic               win,
    input logic               win_first,
    input logic               mod16,
    input logic [       15:0] snr_thresh,
    input logic [        7:0] hdr_thresh,
    input logic [SYM_W*2+3:0] beat_err,
    input logic [        8:0] weight,
    input logic [        7:0] hdr_count,
    input logic               sat,

    // Stage 7
    output logic [SNR_W-1:0] sf_ee_db,
    output logic [SNR_W-1:0] sf_es_db,
    output logic [SNR_W-1:0] win_ee_db,
    output logic [SNR_W-1:0] win_es_db,
    output logic [      7:0] hdr,
    output logic [      7:0] slips,
    output logic [      4:0] repairs,
    output logic             sat_any,
    output logic             sf_framed,
    output logic             sf_mod16,
    output logic [     15:0] snr_thr,
    output logic [      7:0] hdr_thr,
    output logic [     15:0] win_thr
);

  localparam int unsigned EE_W = 40;
  localparam int unsigned ES_W = 20;
  localparam int unsigned HDR_CNT_W = 8;
  localparam int unsigned ES_EXP_BIAS = 14;

  // ---------------------------------------------------------------------------
  // Stage 6: accumulators
  // ---------------------------------------------------------------------------
  logic [     EE_W-1:0] sf_ee_q;
  logic [     ES_W-1:0] sf_es_q;
  logic [HDR_CNT_W-1:0] sf_hdr_q;
  logic [          7:0] sf_slips_q;
  logic [          4:0] sf_repairs_q;
  logic                 sf_sat_q;
  logic                 sf_framed_q;
  logic                 sf_mod16_q;
  logic [         15:0] sf_snr_thr_q;
  logic [          7:0] sf_hdr_thr_q;
  logic [     EE_W-1:0] win_ee_q;
  logic [     ES_W-1:0] win_es_q;
  logic [         15:0] win_thr_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_ee_q      <= '0;
      sf_es_q      <= '0;
      sf_hdr_q     <= '0;
      sf_slips_q   <= '0;
      sf_repairs_q <= '0;
      sf_sat_q     <= 1'b0;
      sf_framed_q  <= 1'b0;
      sf_mod16_q   <= 1'b0;
      sf_snr_thr_q <= '0;
      sf_hdr_thr_q <= '0;
      win_ee_q     <= '0;
      win_es_q     <= '0;
      win_thr_q    <= '0;
    end else if (clear) begin
      sf_ee_q    <= '0;
      sf_es_q    <= '0;
      sf_hdr_q   <= '0;
      sf_slips_q   <= '0;
      sf_repairs_q <= '0;
      sf_sat_q   <= 1'b0;
      win_ee_q   <= '0;
      win_es_q   <= '0;
    end else begin
      if (valid) begin
        // framed only when every beat since the sof beat was framed
        sf_framed_q  <= framed && (sof || sf_framed_q);
        sf_mod16_q   <= mod16;
        sf_snr_thr_q <= snr_thresh;
        sf_hdr_thr_q <= hdr_thresh;
        if (sof) begin
          sf_ee_q    <= EE_W'(beat_err);
          sf_es_q    <= ES_W'(weight);
          sf_hdr_q   <= hdr_count;
          sf_slips_q   <= 8'(slip);
          sf_repairs_q <= 5'(repaired);
          sf_sat_q   <= sat;
        end else begin
          sf_ee_q  <= sf_ee_q + EE_W'(beat_err);
          sf_es_q  <= sf_es_q + ES_W'(weight);
          sf_hdr_q <= sf_hdr_q + hdr_count;
          if (slip && (sf_slips_q != '1)) begin
            sf_slips_q <= sf_slips_q + 1'b1;
          end
          if (repaired && (sf_repairs_q != '1)) begin
            sf_repairs_q <= sf_repairs_q + 1'b1;
          end
          sf_sat_q <= sf_sat_q || sat;
        end
      end
      if (win) begin
        win_thr_q <= snr_thresh;
        if (win_first) begin
          win_ee_q <= EE_W'(beat_err);
          win_es_q <= ES_W'(weight);
        end else begin
          win_ee_q <= win_ee_q + EE_W'(beat_err);
          win_es_q <= win_es_q + ES_W'(weight);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: decibels
  // ---------------------------------------------------------------------------
  osd_demap_db #(
      .CFG     (CFG),
      .VALUE_W (EE_W),
      .EXP_BIAS(0)
  ) u_sf_ee_db (
      .clk  (clk),
      .value(sf_ee_q),
      .db   (sf_ee_db)
  );

  osd_demap_db #(
      .CFG     (CFG),
      .VALUE_W (ES_W),
      .EXP_BIAS(ES_EXP_BIAS)
  ) u_sf_es_db (
      .clk  (clk),
      .value(sf_es_q),
      .db   (sf_es_db)
  );

  osd_demap_db #(
      .CFG     (CFG),
      .VALUE_W (EE_W),
      .EXP_BIAS(0)
  ) u_win_ee_db (
      .clk  (clk),
      .value(win_ee_q),
      .db   (win_ee_db)
  );

  osd_demap_db #(
      .CFG     (CFG),
      .VALUE_W (ES_W),
      .EXP_BIAS(ES_EXP_BIAS)
  ) u_win_es_db (
      .clk  (clk),
      .value(win_es_q),
      .db   (win_es_db)
  );

  // Stage 7 copies beside the decibels
  always_ff @(posedge clk) begin
    hdr       <= sf_hdr_q;
    slips     <= sf_slips_q;
    repairs   <= sf_repairs_q;
    sat_any   <= sf_sat_q;
    sf_framed <= sf_framed_q;
    sf_mod16  <= sf_mod16_q;
    snr_thr   <= sf_snr_thr_q;
    hdr_thr   <= sf_hdr_thr_q;
    win_thr   <= win_thr_q;
  end


`ifndef SYNTHESIS
  initial begin
    assert (CFG.p >= 2)
    else $fatal(1, "P must be at least 2");
  end

  // the energy accumulators never wrap within a superframe
  a_ee_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid && !sof && !clear) || ((((EE_W + 1)'(sf_ee_q) + (EE_W + 1)'(beat_err)) >> EE_W) == '0));

  a_es_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid && !sof && !clear) || ((((ES_W + 1)'(sf_es_q) + (ES_W + 1)'(weight)) >> ES_W) == '0));
`endif

endmodule
