module hrl_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifndef SYNTHESIS

  localparam int unsigned RANDOM_CHUNKS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned chunk = 0; chunk < RANDOM_CHUNKS; chunk++) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  // random power-up contents
  initial begin
    for (int unsigned word = 0; word < DEPTH; word++) begin
      mem[word] = random_word();
    end
  end

  // a plain always block, because always_ff may not share mem with the initial fill
  always @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  // read data is undefined after a write, so it is scrambled to catch users that rely on it
  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= we ? random_word() : mem[addr];
    end
  end

`else

  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = 11;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  if (DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_macro

    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned LINE_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row_sel;
    logic [LINE_W-1:0] macro_wdata;
    logic [LINE_W-1:0] macro_rdata[ROWS];
    logic [ROW_W-1:0] row_sel_s1;
    logic read_s1;
    logic [WIDTH-1:0] rdata_hold_s1;

    // address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row_sel = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row_sel = '0;
    end

    assign macro_wdata = LINE_W'(wdata);

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // read row select and output hold
    always_ff @(posedge clk) begin
      read_s1 <= en && !we;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_s1 <= row_sel;
      end
    end

    // the macro output is not specified while ce_in is low, so the last read is kept in flops
    always_ff @(posedge clk) begin
      if (read_s1) begin
        rdata_hold_s1 <= macro_rdata[row_sel_s1][WIDTH-1:0];
      end
    end

    assign rdata = read_s1 ? macro_rdata[row_sel_s1][WIDTH-1:0] : rdata_hold_s1;

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end

`endif

endmodule
