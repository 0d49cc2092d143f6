module hrl_ram_sp
  import hrl_pkg::*;
#(
    parameter  int unsigned DEPTH        = 1024,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          GATE_BY_ADDR = 1'b1,
    localparam int unsigned ADDR_W       = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              gate_en,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam ram_shape_e SHAPE = ram_shape(DEPTH, WIDTH);

`ifndef SYNTHESIS

  localparam int unsigned RANDOM_CHUNKS = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned chunk = 0; chunk < RANDOM_CHUNKS; chunk++) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

`endif

  if (SHAPE != RAM_FLOPS) begin : g_macro

    localparam macro_size_t MACRO = macro_size(SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO.words);
    localparam int unsigned ROWS = ram_rows(DEPTH, WIDTH);
    localparam int unsigned ROW_DEPTH = (ROWS > 1) ? MACRO.words : DEPTH;
    localparam int unsigned ROW_ADDR_W = (ADDR_W > MACRO_ADDR_W) ? MACRO_ADDR_W : ADDR_W;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_ADDR_W-1:0] row_addr;
    logic [ROW_W-1:0] row_sel;
    logic [WIDTH-1:0] row_rdata[ROWS];
    logic read_s1;
    logic [ROW_W-1:0] row_sel_s1;
    logic [WIDTH-1:0] rdata_hold_s1;

    // address split
    if (ROWS > 1) begin : g_rows
      assign row_addr = addr[ROW_ADDR_W-1:0];
      assign row_sel  = ROW_W'(addr[ADDR_W-1:ROW_ADDR_W]);
    end else begin : g_one_row
      assign row_addr = addr;
      assign row_sel  = '0;
    end

    // Each row sits on its own gated clock. The gate enable must settle before the clock reaches
    // the gate, ahead of the macro clock, so it is taken from gate_en, which users drive from
    // flops, and decoded from the address only where the address comes from flops too.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      logic row_gate_en;
      logic row_gclk;

      assign row_en = en && (row_sel == ROW_W'(row));
      assign row_gate_en = GATE_BY_ADDR ? gate_en && (row_sel == ROW_W'(row)) : gate_en;

      hrl_clkgate #(
          .HIGH_DRIVE(1'b1)
      ) u_gate (
          .clk    (clk),
          .en     (row_gate_en),
          .test_en(1'b0),
          .gclk   (row_gclk)
      );

`ifdef SYNTHESIS

      localparam int unsigned COLS = ram_columns(DEPTH, WIDTH);
      localparam int unsigned LINE_W = COLS * MACRO.bits;

      logic [MACRO_ADDR_W-1:0] macro_addr;
      logic [LINE_W-1:0] macro_wdata;
      logic [LINE_W-1:0] macro_rdata;

      assign macro_addr  = MACRO_ADDR_W'(row_addr);
      assign macro_wdata = LINE_W'(wdata);

      // ce_in stays on the enable, so the contents are safe while test_en holds the gate open
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO.bits-1:0] col_wdata;
        logic [MACRO.bits-1:0] col_rdata;

        assign col_wdata = macro_wdata[col*MACRO.bits+:MACRO.bits];
        assign macro_rdata[col*MACRO.bits+:MACRO.bits] = col_rdata;

        case (SHAPE)
          RAM_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
          RAM_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (row_gclk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end
        endcase
      end

      assign row_rdata[row] = macro_rdata[WIDTH-1:0];

`else

      logic [WIDTH-1:0] mem[ROW_DEPTH];
      logic [WIDTH-1:0] macro_rdata_s1;

      // random power-up contents
      initial begin
        for (int unsigned word = 0; word < ROW_DEPTH; word++) begin
          mem[word] = random_word();
        end
      end

      // a plain always block, because always_ff may not share mem with the initial fill
      always @(posedge row_gclk) begin
        if (row_en && we) begin
          mem[row_addr] <= wdata;
        end
      end

      // like the macro, the output is undefined after a write or an edge without an access
      always_ff @(posedge row_gclk) begin
        macro_rdata_s1 <= (row_en && !we) ? mem[row_addr] : random_word();
      end

      assign row_rdata[row] = macro_rdata_s1;

`endif

    end

    // read tracking and output hold, on the free-running clock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_s1 <= 1'b0;
      end else begin
        read_s1 <= en && !we;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_sel_s1 <= '0;
      end else if (en && !we) begin
        row_sel_s1 <= row_sel;
      end
    end

`ifdef SYNTHESIS

    always_ff @(posedge clk) begin
      if (read_s1) begin
        rdata_hold_s1 <= row_rdata[row_sel_s1];
      end
    end

`else

    // a write scrambles the held word, so that users relying on rdata after a write are caught
    always_ff @(posedge clk) begin
      if (en && we) begin
        rdata_hold_s1 <= random_word();
      end else if (read_s1) begin
        rdata_hold_s1 <= row_rdata[row_sel_s1];
      end
    end

`endif

    assign rdata = read_s1 ? row_rdata[row_sel_s1] : rdata_hold_s1;

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    // verilator lint_off UNUSEDSIGNAL
    // a flop array holds no control state and has no clock gate
    logic reset_unused;
    logic gate_unused;
    // verilator lint_on UNUSEDSIGNAL

    assign reset_unused = rst_n;
    assign gate_unused  = gate_en;

`ifndef SYNTHESIS

    initial begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        mem[word] = random_word();
      end
    end

    always @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        rdata <= we ? random_word() : mem[addr];
      end
    end

`else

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

`endif

  end

endmodule
