// Formal model of the RAM wrapper for the emit proof. Contents start arbitrary, a read shows the
// word in the next cycle and holds it until the next access, and a write leaves rdata arbitrary,
// as the wrapper defines it.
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
    // verilator lint_on UNUSEDSIGNAL
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  (* anyseq *) logic [WIDTH-1:0] undefined_word;

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= we ? undefined_word : mem[addr];
    end
  end

endmodule
