// =============================================================================
// M01_hold.v : asynchronous self-load as a clock-enable term
// =============================================================================

// An asynchronous load of the register's own output leaves it unchanged, so
// the load becomes a term of the clock enable. This holds only when AD is Q,
// which M01.eqy checks before it maps the one such cell of the mutant.
(* techmap_celltype = "$aldffe" *)
module hold_aldffe (
    CLK,
    ALOAD,
    AD,
    D,
    EN,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;
  parameter EN_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  input EN;
  output [WIDTH-1:0] Q;

  wire load_on = ALOAD == ALOAD_POLARITY;
  wire enable = (EN == EN_POLARITY) && !load_on;

  $dffe #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .EN_POLARITY(1'b1)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .EN (enable),
      .D  (D),
      .Q  (Q)
  );
endmodule
