module hrl_emit_div #(
    parameter int unsigned LANES = 2,
    parameter int unsigned DIVIDEND_W = hrl_emit_pkg::DIVIDEND_W,
    parameter int unsigned DIVISOR_W = hrl_pkg::CLUSTER_CHARGE_W,
    parameter int unsigned QUOTIENT_W = hrl_emit_pkg::QUOTIENT_W,
    parameter int unsigned ISSUE_CYCLES = hrl_emit_pkg::DIV_ISSUE_CYCLES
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

  // Every stage but the first takes ISSUE_CYCLES steps, one quotient bit per step, and the first
  // takes the rest. A step writes its own stage, or the next stage after the stage's last step.
  localparam int unsigned STAGES = (QUOTIENT_W + ISSUE_CYCLES - 1) / ISSUE_CYCLES;
  localparam int unsigned FIRST_STEPS = QUOTIENT_W - (STAGES - 1) * ISSUE_CYCLES;

  typedef struct packed {
    logic [DIVISOR_W-1:0]             divisor;
    logic [LANES-1:0][DIVISOR_W-1:0]  remainder;
    logic [LANES-1:0][QUOTIENT_W-1:0] bits;
  } operand_t;

  function automatic int unsigned first_step(input int unsigned stage);
    return (stage == 0) ? 0 : FIRST_STEPS + (stage - 1) * ISSUE_CYCLES;
  endfunction

  function automatic int unsigned last_step(input int unsigned stage);
    return FIRST_STEPS + stage * ISSUE_CYCLES - 1;
  endfunction

  logic     [QUOTIENT_W-1:0] step_valid;
  logic     [QUOTIENT_W-1:1] step_valid_s;
  logic     [    STAGES-1:0] stage_step;
  logic     [    STAGES-1:0] stage_done;
  logic     [    STAGES-1:0] stage_load;
  operand_t                  stage_data    [STAGES];
  operand_t                  stage_s       [STAGES];
  operand_t                  stage_in      [STAGES];
  operand_t                  stage_next    [STAGES];
  operand_t                  input_operand;

  // operands as they enter
  always_comb begin
    input_operand.divisor = in_divisor;
    for (int lane = 0; lane < LANES; lane++) begin
      // bits above the divisor width are zero whenever the input rule holds
      /* verilator lint_off UNUSEDSIGNAL */
      logic [HEAD_W-1:0] head;
      /* verilator lint_on UNUSEDSIGNAL */
      head = in_dividend[lane][DIVIDEND_W-1:QUOTIENT_W];
      input_operand.remainder[lane] = head[DIVISOR_W-1:0];
      input_operand.bits[lane] = in_dividend[lane][QUOTIENT_W-1:0];
    end
  end

  // step tracking, one flop per quotient bit
  assign step_valid = {step_valid_s, in_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s <= '0;
      out_valid    <= 1'b0;
    end else begin
      step_valid_s <= step_valid[QUOTIENT_W-2:0];
      out_valid    <= step_valid[QUOTIENT_W-1];
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned FIRST = first_step(stage);
    localparam int unsigned LAST = last_step(stage);

    assign stage_step[stage] = |step_valid[LAST:FIRST];
    assign stage_done[stage] = step_valid[LAST];

    // the first step of the first stage works on the input directly
    if (stage == 0) begin : g_input
      assign stage_in[stage] = step_valid[0] ? input_operand : stage_s[stage];
    end else begin : g_held
      assign stage_in[stage] = stage_s[stage];
    end

    // one subtractor per lane
    always_comb begin
      stage_next[stage].divisor = stage_in[stage].divisor;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [DIVISOR_W:0] partial;
        logic [DIVISOR_W:0] trial;
        partial = {stage_in[stage].remainder[lane], stage_in[stage].bits[lane][QUOTIENT_W-1]};
        trial   = partial - {1'b0, stage_in[stage].divisor};
        if (trial[DIVISOR_W]) begin
          stage_next[stage].remainder[lane] = partial[DIVISOR_W-1:0];
          stage_next[stage].bits[lane] = {stage_in[stage].bits[lane][QUOTIENT_W-2:0], 1'b0};
        end else begin
          stage_next[stage].remainder[lane] = trial[DIVISOR_W-1:0];
          stage_next[stage].bits[lane] = {stage_in[stage].bits[lane][QUOTIENT_W-2:0], 1'b1};
        end
      end
    end

    // The issue interval keeps a stage from taking new operands before its last step, so the two
    // loads never meet.
    if (stage == 0) begin : g_first
      assign stage_load[stage] = stage_step[stage] && !stage_done[stage];
      assign stage_data[stage] = stage_next[stage];
    end else begin : g_later
      assign stage_load[stage] = stage_done[stage-1] || (stage_step[stage] && !stage_done[stage]);
      assign stage_data[stage] = stage_done[stage-1] ? stage_next[stage-1] : stage_next[stage];
    end

    always_ff @(posedge clk) begin
      if (stage_load[stage]) begin
        stage_s[stage] <= stage_data[stage];
      end
    end
  end

  // quotient
  always_ff @(posedge clk) begin
    if (stage_done[STAGES-1]) begin
      out_quotient <= stage_next[STAGES-1].bits;
    end
  end

endmodule
