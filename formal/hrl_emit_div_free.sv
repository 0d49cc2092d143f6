// Stand-in for the centroid divider in the emit proof: the same latency, with quotients left to
// the solver. The proof checks where records go, not the centroids in them.
module hrl_emit_div #(
    parameter int unsigned LANES = 2,
    parameter int unsigned DIVIDEND_W = hrl_emit_pkg::DIVIDEND_W,
    parameter int unsigned DIVISOR_W = hrl_pkg::CLUSTER_CHARGE_W,
    parameter int unsigned QUOTIENT_W = hrl_emit_pkg::QUOTIENT_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [    LANES-1:0][DIVIDEND_W-1:0] in_dividend,
    input  logic [DIVISOR_W-1:0]                 in_divisor,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 out_valid,
    output logic [    LANES-1:0][QUOTIENT_W-1:0] out_quotient
);

  logic [QUOTIENT_W-1:0] valid_s;
  (* anyseq *) logic [LANES-1:0][QUOTIENT_W-1:0] free_quotient;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[QUOTIENT_W-2:0], in_valid};
    end
  end

  assign out_valid    = valid_s[QUOTIENT_W-1];
  assign out_quotient = free_quotient;

endmodule
