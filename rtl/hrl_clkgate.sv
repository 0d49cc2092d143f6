module hrl_clkgate #(
    // selects the library cell only, so the simulation model ignores it
    /* verilator lint_off UNUSEDPARAM */
    parameter bit HIGH_DRIVE = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef SYNTHESIS

  // The clock tree leaves a macro row's gated clock unbuffered, so the gate itself must drive the
  // macro clock pins within the slew limit.
  if (HIGH_DRIVE) begin : g_x4
    ICGx4_ASAP7_75t_R u_icg (
        .CLK (clk),
        .ENA (en),
        .SE  (test_en),
        .GCLK(gclk)
    );
  end else begin : g_x1
    ICGx1_ASAP7_75t_R u_icg (
        .CLK (clk),
        .ENA (en),
        .SE  (test_en),
        .GCLK(gclk)
    );
  end

`else

  logic en_latch;

  // enable latch, transparent while clk is low
  always_latch begin
    if (!clk) begin
      en_latch = en || test_en;
    end
  end

  assign gclk = clk && en_latch;

`endif

endmodule
