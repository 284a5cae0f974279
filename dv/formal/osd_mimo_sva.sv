// =============================================================================
// osd_mimo_sva.sv : tap bank swap checks, bound into osd_mimo
// =============================================================================

module osd_mimo_sva (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic beat_valid,
    input logic win_valid,
    input logic win_bank,
    input logic active,
    input logic swap_pending
);

  // a beat uses the bank that was active when it entered
  a_beat_entry_bank :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid && !$past(
      clear
  ) |-> win_bank == $past(
      active
  ));

  // a pending swap ends only with an entering beat
  a_swap_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      swap_pending
  ) && !$past(
      clear
  ) |-> $past(
      beat_valid
  ));

endmodule

bind osd_mimo osd_mimo_sva u_osd_mimo_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (ctl.clear),
    .beat_valid  (rot_beat.valid),
    .win_valid   (win.valid),
    .win_bank    (win.tag.bank),
    .active      (bank_rsp.active),
    .swap_pending(bank_rsp.swap_pending)
);
