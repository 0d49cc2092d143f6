module hrl_power_payload_checker
  import hrl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_sync_n,
    input logic                                 ingest_hitbuf_word_en,
    input payload_addr_t                        ingest_hitbuf_word_addr,
    input logic                                 ctl_ingest_payload_free,
    input logic          [FRAME_SEGMENTS_W-1:0] ctl_ingest_payload_segments
);

  // macro tiling of the banks and pointer tables, rows and macros per row
  localparam int unsigned BANK_ROWS = ram_rows(SEGMENT_WORDS, AXIS_IN_W);
  localparam int unsigned BANK_COLS = ram_columns(SEGMENT_WORDS, AXIS_IN_W);
  localparam int unsigned POINTER_ROWS = ram_rows(MAX_HITS, $bits(payload_ptr_t));
  localparam int unsigned POINTER_COLS = ram_columns(MAX_HITS, $bits(payload_ptr_t));

  // Segment ownership model: parse takes a segment with its write at offset 0, and frames give
  // their segments back in ring order at the end of their emission.
  logic [PAYLOAD_SEGMENTS-1:0] segment_owned;
  logic [PAYLOAD_SEGMENTS-1:0] segment_take;
  int unsigned free_tail;
  longint unsigned bank_edges[PAYLOAD_BANKS][BANK_ROWS];

  always_comb begin
    for (int unsigned segment = 0; segment < PAYLOAD_SEGMENTS; segment++) begin
      segment_take[segment] = ingest_hitbuf_word_en && (ingest_hitbuf_word_addr.offset == '0)
          && (ingest_hitbuf_word_addr.segment == SEGMENT_W'(segment));
    end
  end

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      segment_owned <= '0;
      free_tail <= 0;
    end else begin
      logic [PAYLOAD_SEGMENTS-1:0] owned;
      owned = segment_owned | segment_take;
      if (ctl_ingest_payload_free) begin
        for (int unsigned step = 0; step < int'(ctl_ingest_payload_segments); step++) begin
          owned[(free_tail+step)%PAYLOAD_SEGMENTS] = 1'b0;
        end
        free_tail <= (free_tail + int'(ctl_ingest_payload_segments)) % PAYLOAD_SEGMENTS;
      end
      segment_owned <= owned;
    end
  end

  // A bank holds one lane of the four segments of its group, so it may be clocked while any of
  // them is owned or being taken.
  logic [PAYLOAD_BANKS-1:0] bank_owned;

  always_comb begin
    for (int unsigned bank = 0; bank < PAYLOAD_BANKS; bank++) begin
      int unsigned first;
      first = bank / PAYLOAD_LANES * PAYLOAD_LANES;
      bank_owned[bank] = 1'b0;
      for (int unsigned segment = first; segment < first + PAYLOAD_LANES; segment++) begin
        bank_owned[bank] |= segment_owned[segment] || segment_take[segment];
      end
    end
  end

  // payload banks
  for (genvar bank = 0; bank < PAYLOAD_BANKS; bank++) begin : g_bank
    for (genvar row = 0; row < BANK_ROWS; row++) begin : g_row
      logic bank_gclk;

      assign bank_gclk = g_hitbuf.u_hitbuf.g_bank[bank].u_bank.g_macro.g_row[row].row_gclk;

      a_free_bank_unclocked :
      assert property (@(posedge bank_gclk) disable iff (!rst_sync_n) bank_owned[bank]);

      a_reset_bank_unclocked :
      assert property (@(posedge bank_gclk) rst_sync_n || !u_power_macro_checker.reset_held);

      always @(posedge bank_gclk) begin
        if (rst_sync_n) begin
          bank_edges[bank][row]++;
        end
      end
    end
  end

  // pointer tables
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    longint unsigned pointer_edges[POINTER_ROWS];

    for (genvar row = 0; row < POINTER_ROWS; row++) begin : g_row
      logic pointer_gclk;

      assign pointer_gclk = g_hitbuf.u_hitbuf.g_ctx[ctx].u_ptr_table.g_macro.g_row[row].row_gclk;

      a_idle_ctx_pointer_unclocked :
      assert property (@(posedge pointer_gclk) disable iff (!rst_sync_n)
          !u_power_macro_checker.ctx_idle[ctx]);

      a_reset_pointer_unclocked :
      assert property (@(posedge pointer_gclk) rst_sync_n || !u_power_macro_checker.reset_held);

      always @(posedge pointer_gclk) begin
        if (rst_sync_n) begin
          pointer_edges[row]++;
        end
      end
    end

    initial begin
      for (int unsigned row = 0; row < POINTER_ROWS; row++) begin
        pointer_edges[row] = 0;
      end
    end

    always @(negedge clk) begin
      longint unsigned enables;
      enables = 0;
      for (int unsigned row = 0; row < POINTER_ROWS; row++) begin
        enables += pointer_edges[row] * longint'(POINTER_COLS);
      end
      u_power_macro_checker.pointer_enables[ctx] = enables;
    end
  end

  // Flop bits of hrl_hitbuf, added to the count of the power checker, which is also built for S
  // and so cannot name hrl_hitbuf. The RAM read flags load every cycle, the row select and the
  // held read data are counted at the read.
  logic [PAYLOAD_BANKS-1:0] bank_read;
  logic [NUM_CTX-1:0] pointer_read;

  for (genvar bank = 0; bank < PAYLOAD_BANKS; bank++) begin : g_bank_read
    assign bank_read[bank] = g_hitbuf.u_hitbuf.g_bank[bank].u_bank.en
        && !g_hitbuf.u_hitbuf.g_bank[bank].u_bank.we;
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_pointer_read
    assign pointer_read[ctx] = g_hitbuf.u_hitbuf.g_ctx[ctx].u_ptr_table.en
        && !g_hitbuf.u_hitbuf.g_ctx[ctx].u_ptr_table.we;
  end

  always @(negedge clk) begin
    int unsigned bank_flag_bits;
    int unsigned bank_read_bits;
    int unsigned pointer_flag_bits;
    int unsigned pointer_read_bits;
    int unsigned flops;
    int unsigned loaded;
    bank_flag_bits = $bits(g_hitbuf.u_hitbuf.g_bank[0].u_bank.g_macro.read_s1);
    bank_read_bits = $bits(g_hitbuf.u_hitbuf.g_bank[0].u_bank.g_macro.row_sel_s1) +
        $bits(g_hitbuf.u_hitbuf.g_bank[0].u_bank.g_macro.rdata_hold_s1);
    pointer_flag_bits = $bits(g_hitbuf.u_hitbuf.g_ctx[0].u_ptr_table.g_macro.read_s1);
    pointer_read_bits = $bits(g_hitbuf.u_hitbuf.g_ctx[0].u_ptr_table.g_macro.row_sel_s1) +
        $bits(g_hitbuf.u_hitbuf.g_ctx[0].u_ptr_table.g_macro.rdata_hold_s1);
    if (rst_sync_n) begin
      flops = $bits(g_hitbuf.u_hitbuf.emit_bank_s1) + $bits(g_hitbuf.u_hitbuf.walk_ctx_s1) +
          $bits(g_hitbuf.u_hitbuf.hold_valid_s1) + $bits(g_hitbuf.u_hitbuf.hold_word_s1) +
          PAYLOAD_BANKS * (bank_flag_bits + bank_read_bits) +
          NUM_CTX * (pointer_flag_bits + pointer_read_bits);
      loaded = PAYLOAD_BANKS * bank_flag_bits + NUM_CTX * pointer_flag_bits + $countones(
          bank_read) * bank_read_bits + $countones(pointer_read) * pointer_read_bits;
      if (g_hitbuf.u_hitbuf.emit_hitbuf_word_en) begin
        loaded += $bits(g_hitbuf.u_hitbuf.emit_bank_s1);
      end
      if (g_hitbuf.u_hitbuf.walk_store_row_en) begin
        loaded += $bits(g_hitbuf.u_hitbuf.walk_ctx_s1);
      end
      if (g_hitbuf.u_hitbuf.hold_update) begin
        loaded += $bits(g_hitbuf.u_hitbuf.hold_valid_s1);
      end
      if (g_hitbuf.u_hitbuf.hold_load) begin
        loaded += $bits(g_hitbuf.u_hitbuf.hold_word_s1);
      end
      u_power_checker.hitbuf_bits = flops;
      u_power_checker.hitbuf_loaded_sum += longint'(loaded);
    end
  end

  initial begin
    for (int unsigned bank = 0; bank < PAYLOAD_BANKS; bank++) begin
      for (int unsigned row = 0; row < BANK_ROWS; row++) begin
        bank_edges[bank][row] = 0;
      end
    end
    u_power_macro_checker.payload_macros = PAYLOAD_BANKS * BANK_ROWS * BANK_COLS
        + NUM_CTX * POINTER_ROWS * POINTER_COLS;
  end

  // the summary line is printed by the macro checker
  always @(negedge clk) begin
    longint unsigned enables;
    enables = 0;
    for (int unsigned bank = 0; bank < PAYLOAD_BANKS; bank++) begin
      for (int unsigned row = 0; row < BANK_ROWS; row++) begin
        enables += bank_edges[bank][row] * longint'(BANK_COLS);
      end
    end
    u_power_macro_checker.payload_enables = enables;
  end

endmodule

bind hrl_top hrl_power_payload_checker u_power_payload_checker (
    .clk                        (clk),
    .rst_sync_n                 (rst_sync_n),
    .ingest_hitbuf_word_en      (ingest_hitbuf_word_en),
    .ingest_hitbuf_word_addr    (ingest_hitbuf_word_addr),
    .ctl_ingest_payload_free    (ctl_ingest_payload_free),
    .ctl_ingest_payload_segments(ctl_ingest_payload_segments)
);
