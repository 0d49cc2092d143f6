module hrl_ram_sp_checker
  import hrl_pkg::*;
#(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              gate_en,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] written[logic [ADDR_W-1:0]];
  logic expect_valid;
  logic [WIDTH-1:0] expected;

  // words written since power-up, reset or not
  always @(posedge clk) begin
    if (en && we) begin
      written[addr] = wdata;
    end
  end

  // Read data is checked only for words written before, from the cycle after the read to the
  // next access. A read and a write never share a cycle, so the two blocks do not race.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
    end else if (en && we) begin
      expect_valid <= 1'b0;
    end else if (en) begin
      expect_valid <= written.exists(addr);
      expected <= written.exists(addr) ? written[addr] : '0;
    end
  end

  // an access in a cycle without its row clock would be lost
  a_gate_open_on_access :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> gate_en);

  a_read_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) expect_valid |-> rdata == expected);

  if (ram_shape(DEPTH, WIDTH) != RAM_FLOPS) begin : g_macro_check
    // every macro row is accessed only with its own row gate open
    for (genvar row = 0; row < ram_rows(DEPTH, WIDTH); row++) begin : g_row
      a_row_gate_open_on_access :
      assert property (@(posedge clk) disable iff (!rst_n)
          g_macro.g_row[row].row_en |-> g_macro.g_row[row].row_gate_en);
    end

    a_read_tracking :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> g_macro.read_s1 == $past(
        en && !we
    ));
  end

endmodule

bind hrl_ram_sp hrl_ram_sp_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_sp_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .gate_en(gate_en),
    .en     (en),
    .we     (we),
    .addr   (addr),
    .wdata  (wdata),
    .rdata  (rdata)
);
