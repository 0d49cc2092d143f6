module hrl_power_macro_checker
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter build_e BUILD = BUILD_F
) (
    input logic                          clk,
    input logic                          rst_sync_n,
    input logic                          store_ctl_init_busy,
    input logic        [    NUM_CTX-1:0] ctl_pend_gate_en,
    input logic                          walk_ctl_frame_take,
    input frame_desc_t                   ctl_walk_frame,
    input logic                          emit_ctl_cluster_sent,
    input logic                          emit_ctl_frame_done,
    input logic        [HIT_COUNT_W-1:0] emit_ctl_frame_hits
);

  localparam int unsigned QUEUE_BANKS = 2;
  localparam bit HAS_PAYLOAD = (BUILD == BUILD_F);

  // commit queue entry, without the payload pointer in S, as hrl_ingest builds it
  localparam int unsigned QUEUE_ENTRY_W = HAS_PAYLOAD ? $bits(
      commit_entry_t
  ) : $bits(
      commit_entry_t
  ) - $bits(
      payload_ptr_t
  );
  localparam int unsigned QUEUE_BANK_DEPTH = COMMIT_QUEUE_DEPTH / QUEUE_BANKS;

  // macro tiling of each RAM, rows and macros per row
  localparam int unsigned CELL_ROWS = ram_rows(CELL_DEPTH, $bits(cell_t));
  localparam int unsigned CELL_COLS = ram_columns(CELL_DEPTH, $bits(cell_t));
  localparam int unsigned TABLE_ROWS = ram_rows(MAX_HITS, $bits(hit_row_t));
  localparam int unsigned TABLE_COLS = ram_columns(MAX_HITS, $bits(hit_row_t));
  localparam int unsigned ID_ROWS = ram_rows(STACK_BANK_DEPTH, STACK_ENTRY_W);
  localparam int unsigned ID_COLS = ram_columns(STACK_BANK_DEPTH, STACK_ENTRY_W);
  localparam int unsigned RECORD_ROWS = ram_rows(RECORD_RING_DEPTH, RECORD_W);
  localparam int unsigned RECORD_COLS = ram_columns(RECORD_RING_DEPTH, RECORD_W);
  localparam int unsigned RECORD_ROW_WORDS = ram_row_words(RECORD_RING_DEPTH, RECORD_W);
  localparam int unsigned FRAME_ROWS = ram_rows(EMIT_FRAMES, $bits(frame_summary_t));
  localparam int unsigned FRAME_COLS = ram_columns(EMIT_FRAMES, $bits(frame_summary_t));
  localparam int unsigned QUEUE_ROWS = ram_rows(QUEUE_BANK_DEPTH, QUEUE_ENTRY_W);
  localparam int unsigned QUEUE_COLS = ram_columns(QUEUE_BANK_DEPTH, QUEUE_ENTRY_W);

  // ring occupancy model: a frame reserves 2n ID entries and n records from its walk take to the
  // end of its emission, and leaves n + C ID entries and C records behind
  int unsigned reserved_hits;
  int unsigned emit_frames;
  int unsigned id_tail;
  int unsigned record_tail;
  int unsigned frame_clusters;

  logic [NUM_CTX-1:0] ctx_idle;
  logic [STACK_BANKS-1:0] id_owned;
  logic [RECORD_ROWS-1:0] record_owned;
  logic reset_held;
  logic init_last;

  // gated clock edges per RAM row, weighted by the macros of the row at the end
  longint unsigned cycles;
  longint unsigned bank_edges[NUM_CTX][NUM_BANKS][CELL_ROWS];
  longint unsigned table_edges[NUM_CTX][TABLE_ROWS];
  longint unsigned queue_edges[QUEUE_BANKS][QUEUE_ROWS];
  longint unsigned id_edges[STACK_BANKS][ID_ROWS];
  longint unsigned record_edges[RECORD_ROWS];
  longint unsigned frame_edges[FRAME_ROWS];

  // filled in by the payload checker in F
  longint unsigned pointer_enables[NUM_CTX];
  longint unsigned payload_enables;
  int unsigned payload_macros = 0;

  // a circular window of a ring that overlaps one part of it, a macro row or a bank
  function automatic logic window_covers(input int unsigned tail, input int unsigned length,
                                         input int unsigned depth, input int unsigned part,
                                         input int unsigned part_words);
    int unsigned low;
    int unsigned high;
    low  = part * part_words;
    high = low + part_words;
    if (length == 0) begin
      return 1'b0;
    end
    return ((tail < high) && (low < tail + length))
        || ((tail < high + depth) && (low + depth < tail + length));
  endfunction

  // A context owns no RAM while its pend clock gate is closed, which ctl keeps open from the fill
  // grant to the walk release. INIT writes every bank of both contexts, and its last write falls
  // in the first cycle after INIT_BUSY.
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      init_last <= 1'b0;
    end else begin
      init_last <= store_ctl_init_busy;
    end
  end

  assign ctx_idle = ~ctl_pend_gate_en & {NUM_CTX{!(store_ctl_init_busy || init_last)}};

  always_comb begin
    for (int unsigned bank = 0; bank < STACK_BANKS; bank++) begin
      id_owned[bank] =
          window_covers(id_tail, 2 * reserved_hits, STACK_RING_DEPTH, bank, STACK_BANK_DEPTH);
    end
    for (int unsigned row = 0; row < RECORD_ROWS; row++) begin
      record_owned[row] =
          window_covers(record_tail, reserved_hits, RECORD_RING_DEPTH, row, RECORD_ROW_WORDS);
    end
  end

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      reserved_hits  <= 0;
      emit_frames    <= 0;
      id_tail        <= 0;
      record_tail    <= 0;
      frame_clusters <= 0;
    end else begin
      reserved_hits <= reserved_hits + (walk_ctl_frame_take ? int'(ctl_walk_frame.hits) : 0)
          - (emit_ctl_frame_done ? int'(emit_ctl_frame_hits) : 0);
      emit_frames <= emit_frames + int'(walk_ctl_frame_take) - int'(emit_ctl_frame_done);
      if (emit_ctl_frame_done) begin
        frame_clusters <= 0;
        id_tail <= (id_tail + int'(emit_ctl_frame_hits) + frame_clusters
            + int'(emit_ctl_cluster_sent)) % STACK_RING_DEPTH;
        record_tail <= (record_tail + frame_clusters + int'(emit_ctl_cluster_sent))
            % RECORD_RING_DEPTH;
      end else if (emit_ctl_cluster_sent) begin
        frame_clusters <= frame_clusters + 1;
      end
    end
  end

  // The reset must have been seen at one edge before, so that every control flop holds its reset
  // value.
  initial reset_held = 1'b0;

  always @(posedge clk) begin
    reset_held <= !rst_sync_n;
  end

  always @(negedge clk) begin
    if (rst_sync_n) begin
      cycles++;
    end
  end

  // cell banks and hit tables
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      for (genvar row = 0; row < CELL_ROWS; row++) begin : g_row
        logic bank_gclk;

        assign bank_gclk =
            u_loop.u_idstore.g_ctx[ctx].g_bank[bank].u_bank.g_macro.g_row[row].row_gclk;

        a_idle_ctx_bank_unclocked :
        assert property (@(posedge bank_gclk) disable iff (!rst_sync_n) !ctx_idle[ctx]);

        a_reset_bank_unclocked :
        assert property (@(posedge bank_gclk) rst_sync_n || !reset_held);

        always @(posedge bank_gclk) begin
          if (rst_sync_n) begin
            bank_edges[ctx][bank][row]++;
          end
        end
      end
    end

    for (genvar row = 0; row < TABLE_ROWS; row++) begin : g_table_row
      logic table_gclk;

      assign table_gclk = u_loop.u_idstore.g_ctx[ctx].u_hit_table.g_macro.g_row[row].row_gclk;

      a_idle_ctx_table_unclocked :
      assert property (@(posedge table_gclk) disable iff (!rst_sync_n) !ctx_idle[ctx]);

      a_reset_table_unclocked :
      assert property (@(posedge table_gclk) rst_sync_n || !reset_held);

      always @(posedge table_gclk) begin
        if (rst_sync_n) begin
          table_edges[ctx][row]++;
        end
      end
    end
  end

  // commit queue, clocked only while it holds entries or takes one
  for (genvar bank = 0; bank < QUEUE_BANKS; bank++) begin : g_queue
    for (genvar row = 0; row < QUEUE_ROWS; row++) begin : g_row
      logic queue_gclk;

      assign queue_gclk = u_ingest.u_queue.g_bank[bank].u_bank.g_macro.g_row[row].row_gclk;

      a_empty_queue_unclocked :
      assert property (@(posedge queue_gclk) disable iff (!rst_sync_n)
          u_ingest.u_queue.count != '0 || u_ingest.u_queue.push);

      a_reset_queue_unclocked :
      assert property (@(posedge queue_gclk) rst_sync_n || !reset_held);

      always @(posedge queue_gclk) begin
        if (rst_sync_n) begin
          queue_edges[bank][row]++;
        end
      end
    end
  end

  // record ring and frame queue of emit
  for (genvar row = 0; row < RECORD_ROWS; row++) begin : g_record
    logic record_gclk;

    assign record_gclk = u_emit.u_record.g_macro.g_row[row].row_gclk;

    a_free_record_row_unclocked :
    assert property (@(posedge record_gclk) disable iff (!rst_sync_n) record_owned[row]);

    a_reset_record_unclocked :
    assert property (@(posedge record_gclk) rst_sync_n || !reset_held);

    always @(posedge record_gclk) begin
      if (rst_sync_n) begin
        record_edges[row]++;
      end
    end
  end

  for (genvar row = 0; row < FRAME_ROWS; row++) begin : g_frames
    logic frame_gclk;

    assign frame_gclk = u_emit.u_frames.g_bank[0].u_bank.g_macro.g_row[row].row_gclk;

    a_empty_frames_unclocked :
    assert property (@(posedge frame_gclk) disable iff (!rst_sync_n) emit_frames != 0);

    a_reset_frames_unclocked :
    assert property (@(posedge frame_gclk) rst_sync_n || !reset_held);

    always @(posedge frame_gclk) begin
      if (rst_sync_n) begin
        frame_edges[row]++;
      end
    end
  end

  // ID stack ring, F only
  if (HAS_PAYLOAD) begin : g_id
    for (genvar bank = 0; bank < STACK_BANKS; bank++) begin : g_bank
      for (genvar row = 0; row < ID_ROWS; row++) begin : g_row
        logic id_gclk;

        assign id_gclk = u_emit.g_idstack.g_bank[bank].u_idstack.g_macro.g_row[row].row_gclk;

        a_free_id_bank_unclocked :
        assert property (@(posedge id_gclk) disable iff (!rst_sync_n) id_owned[bank]);

        a_reset_id_unclocked :
        assert property (@(posedge id_gclk) rst_sync_n || !reset_held);

        always @(posedge id_gclk) begin
          if (rst_sync_n) begin
            id_edges[bank][row]++;
          end
        end
      end
    end
  end

  initial begin
    cycles = 0;
    payload_enables = 0;
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        for (int unsigned row = 0; row < CELL_ROWS; row++) begin
          bank_edges[ctx][bank][row] = 0;
        end
      end
      for (int unsigned row = 0; row < TABLE_ROWS; row++) begin
        table_edges[ctx][row] = 0;
      end
      pointer_enables[ctx] = 0;
    end
    for (int unsigned bank = 0; bank < QUEUE_BANKS; bank++) begin
      for (int unsigned row = 0; row < QUEUE_ROWS; row++) begin
        queue_edges[bank][row] = 0;
      end
    end
    for (int unsigned bank = 0; bank < STACK_BANKS; bank++) begin
      for (int unsigned row = 0; row < ID_ROWS; row++) begin
        id_edges[bank][row] = 0;
      end
    end
    for (int unsigned row = 0; row < RECORD_ROWS; row++) begin
      record_edges[row] = 0;
    end
    for (int unsigned row = 0; row < FRAME_ROWS; row++) begin
      frame_edges[row] = 0;
    end
  end

  final begin
    string case_path;
    string case_name;
    string groups;
    longint unsigned group;
    longint unsigned total;
    int unsigned macros;
    real per_cycle;
    if (!$value$plusargs("case=%s", case_path)) begin
      case_path = "unnamed";
    end
    case_name = case_path;
    for (int index = case_path.len() - 1; index >= 0; index--) begin
      if (case_path[index] == "/") begin
        case_name = case_path.substr(index + 1, case_path.len() - 1);
        break;
      end
    end

    total  = 0;
    groups = "";
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      group = 0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        for (int unsigned row = 0; row < CELL_ROWS; row++) begin
          group += bank_edges[ctx][bank][row] * longint'(CELL_COLS);
        end
      end
      total += group;
      groups = {groups, $sformatf(", ctx%0d banks %0d", ctx, group)};
      group  = 0;
      for (int unsigned row = 0; row < TABLE_ROWS; row++) begin
        group += table_edges[ctx][row] * longint'(TABLE_COLS);
      end
      total += group;
      groups = {groups, $sformatf(" table %0d", group)};
      if (HAS_PAYLOAD) begin
        total += pointer_enables[ctx];
        groups = {groups, $sformatf(" pointers %0d", pointer_enables[ctx])};
      end
    end

    if (HAS_PAYLOAD) begin
      total += payload_enables;
      groups = {groups, $sformatf(", payload %0d", payload_enables)};
    end

    group = 0;
    for (int unsigned bank = 0; bank < QUEUE_BANKS; bank++) begin
      for (int unsigned row = 0; row < QUEUE_ROWS; row++) begin
        group += queue_edges[bank][row] * longint'(QUEUE_COLS);
      end
    end
    total += group;
    groups = {groups, $sformatf(", queue %0d", group)};

    group  = 0;
    for (int unsigned bank = 0; bank < STACK_BANKS; bank++) begin
      for (int unsigned row = 0; row < ID_ROWS; row++) begin
        group += id_edges[bank][row] * longint'(ID_COLS);
      end
    end
    total += group;
    groups = {groups, $sformatf(", id ring %0d", group)};

    group  = 0;
    for (int unsigned row = 0; row < RECORD_ROWS; row++) begin
      group += record_edges[row] * longint'(RECORD_COLS);
    end
    total += group;
    groups = {groups, $sformatf(", record ring %0d", group)};

    group  = 0;
    for (int unsigned row = 0; row < FRAME_ROWS; row++) begin
      group += frame_edges[row] * longint'(FRAME_COLS);
    end
    total += group;
    groups = {groups, $sformatf(", frame queue %0d", group)};

    macros = NUM_CTX * (NUM_BANKS * CELL_ROWS * CELL_COLS + TABLE_ROWS * TABLE_COLS) +
        QUEUE_BANKS * QUEUE_ROWS * QUEUE_COLS + (HAS_PAYLOAD ? STACK_BANKS * ID_ROWS * ID_COLS : 0) +
        RECORD_ROWS * RECORD_COLS + FRAME_ROWS * FRAME_COLS + payload_macros;
    per_cycle = (cycles == 0) ? 0.0 : real'(total) / real'(cycles);
    $display("power %s: macro clock enables %0.2f per cycle of %0d macros over %0d cycles%s",
             case_name, per_cycle, macros, cycles, groups);
  end

endmodule

bind hrl_top hrl_power_macro_checker #(
    .BUILD(BUILD)
) u_power_macro_checker (
    .clk                  (clk),
    .rst_sync_n           (rst_sync_n),
    .store_ctl_init_busy  (store_ctl_init_busy),
    .ctl_pend_gate_en     (ctl_pend_gate_en),
    .walk_ctl_frame_take  (walk_ctl_frame_take),
    .ctl_walk_frame       (ctl_walk_frame),
    .emit_ctl_cluster_sent(emit_ctl_cluster_sent),
    .emit_ctl_frame_done  (emit_ctl_frame_done),
    .emit_ctl_frame_hits  (emit_ctl_frame_hits)
);
