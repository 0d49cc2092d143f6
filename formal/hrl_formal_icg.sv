// Stand-in for the library clock gate under SYNTHESIS. The formal model has one global clock,
// so every flop behind the gate loads on every step, as with the enable held high.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic unused_enable;

  assign unused_enable = ENA | SE;
  assign GCLK = CLK;

endmodule
