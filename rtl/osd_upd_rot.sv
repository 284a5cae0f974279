// =============================================================================
// osd_upd_rot.sv : frequency-step rotation of one tap index
// =============================================================================

module osd_upd_rot
  import osd_pkg::*;
  import osd_upd_pkg::*;
(
    input logic clk,
    // Assertions on, every stage filled since time zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic settled,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table index of the tap, registered in T + 1
    input logic [7:0] idx,

    // Taps of the four filters visible in T + 3
    input osd_mtap_t [3:0] taps,

    // Rotated taps, written at the end of T + 4
    output osd_mtap_t [3:0] rotated
);

  localparam int unsigned ROT_W = 2 * 16 + 1;

  typedef logic signed [15:0] trig_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  // ---------------------------------------------------------------------------
  // Rotation table
  // ---------------------------------------------------------------------------
  function automatic trig_t [255:0] trig_table(input bit sine);
    trig_t [255:0] table_out;
    real           angle;
    for (int i = 0; i < 256; i++) begin
      angle = 6.283185307179586 * real'(i) / 256.0;
      if (sine) begin
        table_out[i] = trig_t'($rtoi($floor(16384.0 * $sin(angle) + 0.5)));
      end else begin
        table_out[i] = trig_t'($rtoi($floor(16384.0 * $cos(angle) + 0.5)));
      end
    end
    return table_out;
  endfunction

  localparam trig_t [255:0] COS_TABLE = trig_table(1'b0);
  localparam trig_t [255:0] SIN_TABLE = trig_table(1'b1);

  // ---------------------------------------------------------------------------
  // Table read, then three products per tap and their sums
  // ---------------------------------------------------------------------------
  // With the tap a + jb, cos c and sin s, the rotated tap is
  // (a + b) c - b (c - s) + j ((a + b) c - a (c + s)), exact like the four
  // products it replaces. |c + s| and |c - s| stay below 2^15.
  trig_t       cos_q;
  trig_t       sum_q;
  trig_t       dif_q;
  rot_t  [3:0] re_q;
  rot_t  [3:0] im_q;

  always_ff @(posedge clk) begin
    trig_t cosine;
    trig_t sine;
    cosine = COS_TABLE[idx];
    sine   = SIN_TABLE[idx];
    cos_q <= cosine;
    sum_q <= cosine + sine;
    dif_q <= cosine - sine;
    for (int unsigned f = 0; f < 4; f++) begin
      trig_t tap_re;
      trig_t tap_im;
      rot_t  common;
      tap_re = trig_t'(taps[f].re >>> 8);
      tap_im = trig_t'(taps[f].im >>> 8);
      common = (rot_t'(tap_re) + rot_t'(tap_im)) * rot_t'(cos_q);
      re_q[f] <= common - rot_t'(tap_im) * rot_t'(dif_q);
      im_q[f] <= common - rot_t'(tap_re) * rot_t'(sum_q);
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < 4; f++) begin
      rotated[f].re = sat24_from(40'(re_q[f]) >>> 6);
      rotated[f].im = sat24_from(40'(im_q[f]) >>> 6);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic      [7:0] idx_d_q;
  osd_mtap_t [3:0] plain;

  always_ff @(posedge clk) begin
    idx_d_q <= idx;
  end

  // Rotation by the four-product form, table read one cycle before the taps
  always_comb begin
    trig_t cosine;
    trig_t sine;
    cosine = COS_TABLE[idx_d_q];
    sine   = SIN_TABLE[idx_d_q];
    for (int unsigned f = 0; f < 4; f++) begin
      logic signed [39:0] tap_re;
      logic signed [39:0] tap_im;
      tap_re = 40'(taps[f].re >>> 8);
      tap_im = 40'(taps[f].im >>> 8);
      plain[f].re = sat24_from((tap_re * 40'(cosine) + tap_im * 40'(sine)) >>> 6);
      plain[f].im = sat24_from((tap_im * 40'(cosine) - tap_re * 40'(sine)) >>> 6);
    end
  end

  a_rot_plain :
  assert property (@(posedge clk) disable iff (!settled) (rotated == $past(plain)));
`endif

endmodule
