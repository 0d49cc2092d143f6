// RAM wrapper for the order proof. No word is stored, and a read returns an arbitrary word in
// the next cycle. The harness ties the words it watches to their last write and constrains the
// others, so the ring contents never enter the proof.
module hrl_ram_sp #(
    parameter  int unsigned DEPTH        = 1024,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          GATE_BY_ADDR = 1'b1,
    localparam int unsigned ADDR_W       = $clog2(DEPTH)
) (
    input  logic              clk,
    // verilator lint_off UNUSEDSIGNAL
    input  logic              rst_n,
    input  logic              gate_en,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_word;

  // the free word passes through a flop so that the design and the harness see one net
  always_ff @(posedge clk) begin
    rdata <= free_word;
  end

endmodule
