module hrl_emit_div #(
    parameter int unsigned LANES = 2,
    parameter int unsigned DIVIDEND_W = hrl_emit_pkg::DIVIDEND_W,
    parameter int unsigned DIVISOR_W = hrl_pkg::CLUSTER_CHARGE_W,
    parameter int unsigned QUOTIENT_W = hrl_emit_pkg::QUOTIENT_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic [    LANES-1:0][DIVIDEND_W-1:0] in_dividend,
    input  logic [DIVISOR_W-1:0]                 in_divisor,
    output logic                                 out_valid,
    output logic [    LANES-1:0][QUOTIENT_W-1:0] out_quotient
);

  // the dividend must be below divisor * 2**QUOTIENT_W, so its bits above the quotient
  // start as a remainder that is already smaller than the divisor
  localparam int unsigned HEAD_W = DIVIDEND_W - QUOTIENT_W;

  logic [QUOTIENT_W-1:0]                                valid_s;
  logic [QUOTIENT_W-1:0][DIVISOR_W-1:0]                 divisor_s;
  logic [QUOTIENT_W-1:0][    LANES-1:0][ DIVISOR_W-1:0] remainder_s;
  logic [QUOTIENT_W-1:0][    LANES-1:0][QUOTIENT_W-1:0] bits_s;

  logic [QUOTIENT_W-1:0][    LANES-1:0][ DIVISOR_W-1:0] remainder_in;
  logic [QUOTIENT_W-1:0][    LANES-1:0][QUOTIENT_W-1:0] bits_in;
  logic [QUOTIENT_W-1:0][DIVISOR_W-1:0]                 divisor_in;
  logic [QUOTIENT_W-1:0]                                valid_in;

  // stage inputs
  always_comb begin
    for (int stage = 0; stage < QUOTIENT_W; stage++) begin
      if (stage == 0) begin
        valid_in[stage]   = in_valid;
        divisor_in[stage] = in_divisor;
        for (int lane = 0; lane < LANES; lane++) begin
          // bits above the divisor width are zero whenever the input rule holds
          /* verilator lint_off UNUSEDSIGNAL */
          logic [HEAD_W-1:0] head;
          /* verilator lint_on UNUSEDSIGNAL */
          head = in_dividend[lane][DIVIDEND_W-1:QUOTIENT_W];
          remainder_in[stage][lane] = head[DIVISOR_W-1:0];
          bits_in[stage][lane] = in_dividend[lane][QUOTIENT_W-1:0];
        end
      end else begin
        valid_in[stage]     = valid_s[stage-1];
        divisor_in[stage]   = divisor_s[stage-1];
        remainder_in[stage] = remainder_s[stage-1];
        bits_in[stage]      = bits_s[stage-1];
      end
    end
  end

  // one quotient bit per stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= valid_in;
    end
  end

  for (genvar stage = 0; stage < QUOTIENT_W; stage++) begin : g_stage
    logic [LANES-1:0][ DIVISOR_W-1:0] remainder_next;
    logic [LANES-1:0][QUOTIENT_W-1:0] bits_next;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [DIVISOR_W:0] partial;
        logic [DIVISOR_W:0] trial;
        partial = {remainder_in[stage][lane], bits_in[stage][lane][QUOTIENT_W-1]};
        trial   = partial - {1'b0, divisor_in[stage]};
        if (trial[DIVISOR_W]) begin
          remainder_next[lane] = partial[DIVISOR_W-1:0];
          bits_next[lane] = {bits_in[stage][lane][QUOTIENT_W-2:0], 1'b0};
        end else begin
          remainder_next[lane] = trial[DIVISOR_W-1:0];
          bits_next[lane] = {bits_in[stage][lane][QUOTIENT_W-2:0], 1'b1};
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_in[stage]) begin
        divisor_s[stage]   <= divisor_in[stage];
        remainder_s[stage] <= remainder_next;
        bits_s[stage]      <= bits_next;
      end
    end
  end

  assign out_valid    = valid_s[QUOTIENT_W-1];
  assign out_quotient = bits_s[QUOTIENT_W-1];

endmodule
