`timescale 1ns / 1ps

module fakeram7_64x25 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [24:0] wd_in,
    output reg  [24:0] rd_out
);

  localparam integer DEPTH = 64;

  reg [24:0] mem[0:DEPTH-1];
  integer word;

  // contents and output start unknown
  initial begin
    for (word = 0; word < DEPTH; word = word + 1) mem[word] = {25{1'bx}};
    rd_out = {25{1'bx}};
  end

  // An unknown enable, write enable or address spoils the whole array, so that an X reaching a
  // macro pin fails the test instead of passing silently.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || ^addr_in === 1'bx))) begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {25{1'bx}};
      rd_out <= {25{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {25{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {25{1'bx}};
    end
  end

endmodule
