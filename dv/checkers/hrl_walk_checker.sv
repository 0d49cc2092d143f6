// the checker reads a few fields of whole port structs
/* verilator lint_off UNUSEDSIGNAL */
module hrl_walk_checker
  import hrl_pkg::*;
#(
    parameter int unsigned ROW_CELLS = 3
) (
    input logic clk,
    input logic rst_n,

    input frame_desc_t ctl_walk_frame,
    input logic        ctl_walk_frame_valid,
    input logic        walk_ctl_frame_take,
    input logic        walk_ctl_release,
    input logic        walk_ctl_release_ctx,
    input logic        walk_ctl_active,

    input logic                     walk_store_cell_ctx,
    input logic     [NUM_BANKS-1:0] walk_store_cell_en,
    input logic     [NUM_BANKS-1:0] walk_store_cell_we,
    input logic                     walk_store_row_en,
    input logic                     walk_store_row_ctx,
    input logic     [    HIT_W-1:0] walk_store_row_addr,
    input hit_row_t                 store_walk_row_rdata,
    input logic     [  NUM_CTX-1:0] walk_store_row_sel,

    input bank_gate_t walk_store_bank_gate,

    input logic [MAX_HITS-1:0] pend_walk_pending [NUM_CTX],
    input logic [ NUM_CTX-1:0] walk_pend_clear_en,
    input logic [   HIT_W-1:0] walk_pend_clear_hit,

    input logic        walk_emit_frame_start,
    input frame_desc_t walk_emit_frame,
    input logic        walk_emit_hit_valid,
    input walk_hit_t   walk_emit_hit,
    input logic        walk_emit_frame_end,

    input logic [ROW_CELLS-1:0] row_read_en,
    input logic [   BANK_W-1:0] row_bank    [ROW_CELLS],
    input logic                 own_clear_en,
    input logic [   BANK_W-1:0] own_bank,

    input logic             position_load,
    input logic [ CH_W-1:0] position_channel,
    input logic [BIN_W-1:0] position_bin
);

  localparam int unsigned CELL_ACCESS_C0 = 4;
  localparam int unsigned CELL_ACCESS_C1 = 3;
  localparam int unsigned ELAPSED_W = HIT_COUNT_W + 4;

  default clocking cb @(posedge clk);
  endclocking

  // reset is sampled by the properties and used asynchronously by the design
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic visit;
  logic zero_take;

  assign visit = |walk_pend_clear_en;
  assign zero_take = walk_ctl_frame_take && ctl_walk_frame.hits == '0;

  // frame being walked
  logic                   walking_q;
  logic                   frame_ctx_q;
  logic [HIT_COUNT_W-1:0] frame_hits_q;
  logic [HIT_COUNT_W-1:0] visited_q;
  logic [  ELAPSED_W-1:0] elapsed_q;
  logic                   frame_ctx_now;

  assign frame_ctx_now = walk_ctl_frame_take ? ctl_walk_frame.ctx : frame_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q    <= 1'b0;
      frame_ctx_q  <= 1'b0;
      frame_hits_q <= '0;
      visited_q    <= '0;
      elapsed_q    <= '0;
    end else if (walk_ctl_frame_take && !zero_take) begin
      walking_q    <= 1'b1;
      frame_ctx_q  <= ctl_walk_frame.ctx;
      frame_hits_q <= ctl_walk_frame.hits;
      visited_q    <= HIT_COUNT_W'(visit);
      elapsed_q    <= ELAPSED_W'(1);
    end else begin
      if (walk_ctl_release && !zero_take) begin
        walking_q <= 1'b0;
      end
      visited_q <= visited_q + HIT_COUNT_W'(visit);
      elapsed_q <= elapsed_q + ELAPSED_W'(1);
    end
  end

  // frame handshake
  take_needs_valid :
  assert property (walk_ctl_frame_take |-> ctl_walk_frame_valid);

  take_after_release :
  assert property (walk_ctl_frame_take |-> !walking_q || walk_ctl_release);

  zero_frame_passes :
  assert property (zero_take |->
      walk_ctl_release && walk_ctl_release_ctx == ctl_walk_frame.ctx
      && walk_emit_frame_start && walk_emit_frame_end);

  nonzero_take_visits :
  assert property (walk_ctl_frame_take && !zero_take |-> visit);

  release_needs_frame :
  assert property (walk_ctl_release && !zero_take |-> walking_q);

  // release timing and state
  release_after_5n :
  assert property (walk_ctl_release && !zero_take |->
      elapsed_q == ELAPSED_W'(WALK_SLOT_CYCLES) * ELAPSED_W'(frame_hits_q));

  release_due :
  assert property (walking_q && elapsed_q == ELAPSED_W'(WALK_SLOT_CYCLES) * ELAPSED_W'(frame_hits_q)
      |-> walk_ctl_release && !zero_take);

  release_visited_all :
  assert property (walk_ctl_release && !zero_take |->
      visited_q == frame_hits_q && walk_ctl_release_ctx == frame_ctx_q);

  release_pend_empty :
  assert property (walk_ctl_release |-> pend_walk_pending[walk_ctl_release_ctx] == '0);

  release_no_write :
  assert property (walk_ctl_release |->
      walk_store_cell_we == '0 || walk_store_cell_ctx != walk_ctl_release_ctx);

  release_ends_cluster :
  assert property (walk_ctl_release && !zero_take |-> $past(
      walk_emit_hit_valid
  ) && $past(
      walk_emit_hit.end_cluster
  ));

  // five cycles per hit
  slot_spacing :
  assert property (visit |=> !visit [* WALK_SLOT_CYCLES - 1]);

  slot_follows :
  assert property (visit |-> ##WALK_SLOT_CYCLES(visit || walk_ctl_release));

  visit_in_frame :
  assert property (visit |-> walking_q || walk_ctl_frame_take);

  visit_one_context :
  assert property (visit |-> $onehot(walk_pend_clear_en) && walk_pend_clear_en[frame_ctx_now]);

  visit_pending :
  assert property (visit |-> pend_walk_pending[frame_ctx_now][walk_pend_clear_hit]);

  visit_active :
  assert property (visit |-> walk_ctl_active);

  hit_event_follows :
  assert property (visit |-> ##(WALK_SLOT_CYCLES-1) walk_emit_hit_valid);

  hit_event_spacing :
  assert property (walk_emit_hit_valid |=> !walk_emit_hit_valid [* WALK_SLOT_CYCLES - 1]);

  // cell accesses
  access_in_slot :
  assert property (|walk_store_cell_en |-> visit || $past(visit));

  access_context :
  assert property (|walk_store_cell_en |-> walk_store_cell_ctx == frame_ctx_now);

  access_c0 :
  assert property (visit |-> $countones(
      walk_store_cell_en
  ) <= CELL_ACCESS_C0 && $onehot0(
      walk_store_cell_we
  ));

  access_c1 :
  assert property (visit |=> $countones(
      walk_store_cell_en
  ) <= CELL_ACCESS_C1 && walk_store_cell_we == '0);

  write_is_access :
  assert property ((walk_store_cell_we & ~walk_store_cell_en) == '0);

  collision_no_access :
  assert property (walk_emit_hit_valid && walk_emit_hit.collision |-> $past(
      walk_store_cell_en, WALK_SLOT_CYCLES - 1
  ) == '0 && $past(
      walk_store_cell_en, WALK_SLOT_CYCLES - 2
  ) == '0);

  collision_singleton :
  assert property (walk_emit_hit_valid && walk_emit_hit.collision |->
      walk_emit_hit.entry && walk_emit_hit.end_first
      && !walk_emit_hit.second_follows && walk_emit_hit.end_cluster);

  // bank and table row gates
  for (genvar x = 0; x < NUM_CTX; x++) begin : g_gate_ctx
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_gate_bank
      a_walk_bank_gate_exact :
      assert property (walk_store_bank_gate[x][bank]
          == (walk_store_cell_en[bank] && walk_store_cell_ctx == 1'(x)));
    end
  end

  a_walk_row_sel_covers :
  assert property (walk_store_row_en |-> walk_store_row_sel[walk_store_row_ctx]);

  // one access per bank and cycle
  for (genvar first = 0; first < ROW_CELLS; first++) begin : g_bank
    for (genvar second = first + 1; second < ROW_CELLS; second++) begin : g_pair
      row_banks_differ :
      assert property (row_read_en[first] && row_read_en[second] |->
          row_bank[first] != row_bank[second]);
    end

    own_bank_differs :
    assert property (own_clear_en && row_read_en[first] |-> own_bank != row_bank[first]);
  end

  // neighbor and return positions
  position_matches_row :
  assert property (position_load |->
      store_walk_row_rdata.channel == position_channel
      && store_walk_row_rdata.bin == position_bin
      && !store_walk_row_rdata.collision);

  // A row read leaves the walked context only for the next frame's entry, once every hit is visited.
  row_read_context :
  assert property (walk_store_row_en && !(walking_q && walk_store_row_ctx == frame_ctx_q) |->
      ctl_walk_frame_valid && walk_store_row_ctx == ctl_walk_frame.ctx
      && (!walking_q || visited_q == frame_hits_q));

  // candidates
  row_read_pending :
  assert property (walk_store_row_en |-> pend_walk_pending[walk_store_row_ctx][walk_store_row_addr]);

  // emit events
  logic emit_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_open_q <= 1'b0;
    end else if (walk_emit_frame_end) begin
      emit_open_q <= 1'b0;
    end else if (walk_emit_frame_start) begin
      emit_open_q <= 1'b1;
    end
  end

  emit_start_closed :
  assert property (walk_emit_frame_start |-> !emit_open_q);

  emit_end_open :
  assert property (walk_emit_frame_end |-> emit_open_q || walk_emit_frame_start);

  emit_hit_open :
  assert property (walk_emit_hit_valid |-> emit_open_q && !walk_emit_frame_start);

  emit_first_flags :
  assert property (walk_emit_hit_valid && walk_emit_hit.side == SIDE_FIRST |->
      (!walk_emit_hit.second_follows || walk_emit_hit.end_first)
      && walk_emit_hit.end_cluster == (walk_emit_hit.end_first && !walk_emit_hit.second_follows));

  emit_second_flags :
  assert property (walk_emit_hit_valid && walk_emit_hit.side == SIDE_SECOND |->
      !walk_emit_hit.entry && !walk_emit_hit.end_first && !walk_emit_hit.second_follows);

  // every hit of a frame once, entries in falling hit number
  logic [MAX_HITS-1:0] emitted_q;
  logic [HIT_COUNT_W-1:0] emitted_count_q;
  logic [HIT_COUNT_W-1:0] emit_hits_q;
  logic [MAX_HITS-1:0] hit_mask;
  logic [MAX_HITS-1:0] above_mask;

  assign hit_mask   = MAX_HITS'(1) << walk_emit_hit.hit;
  assign above_mask = ~((hit_mask << 1) - MAX_HITS'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted_q <= '0;
      emitted_count_q <= '0;
      emit_hits_q <= '0;
    end else if (walk_emit_frame_start) begin
      emitted_q <= '0;
      emitted_count_q <= '0;
      emit_hits_q <= walk_emit_frame.hits;
    end else if (walk_emit_hit_valid) begin
      emitted_q <= emitted_q | hit_mask;
      emitted_count_q <= emitted_count_q + HIT_COUNT_W'(1);
    end
  end

  hit_once :
  assert property (walk_emit_hit_valid |->
      (emitted_q & hit_mask) == '0 && HIT_COUNT_W'(walk_emit_hit.hit) < emit_hits_q);

  frame_all_hits :
  assert property (walk_emit_frame_end |->
      walk_emit_frame_start ? walk_emit_frame.hits == '0 : emitted_count_q == emit_hits_q);

  entry_highest :
  assert property (walk_emit_hit_valid && walk_emit_hit.entry |->
      (pend_walk_pending[frame_ctx_q] & above_mask) == '0);

  // consecutive hits of a cluster are neighbors
  logic [CH_W-1:0] last_channel_q;
  logic [BIN_W-1:0] last_bin_q;
  logic [CH_W-1:0] entry_channel_q;
  logic [BIN_W-1:0] entry_bin_q;
  logic last_second_follows_q;
  logic [CH_W-1:0] link_channel;
  logic [BIN_W-1:0] link_bin;

  assign link_channel = last_second_follows_q ? entry_channel_q : last_channel_q;
  assign link_bin = last_second_follows_q ? entry_bin_q : last_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_channel_q <= '0;
      last_bin_q <= '0;
      entry_channel_q <= '0;
      entry_bin_q <= '0;
      last_second_follows_q <= 1'b0;
    end else if (walk_emit_hit_valid) begin
      last_channel_q <= walk_emit_hit.channel;
      last_bin_q <= walk_emit_hit.bin;
      last_second_follows_q <= walk_emit_hit.second_follows;
      if (walk_emit_hit.entry) begin
        entry_channel_q <= walk_emit_hit.channel;
        entry_bin_q <= walk_emit_hit.bin;
      end
    end
  end

  // one bit wider, so that the edges do not wrap
  cluster_neighbors :
  assert property (walk_emit_hit_valid && !walk_emit_hit.entry |->
      ({1'b0, walk_emit_hit.channel} == {1'b0, link_channel} + (CH_W + 1)'(1)
       || {1'b0, link_channel} == {1'b0, walk_emit_hit.channel} + (CH_W + 1)'(1))
      && (walk_emit_hit.bin == link_bin
          || {1'b0, walk_emit_hit.bin} == {1'b0, link_bin} + (BIN_W + 1)'(1)
          || {1'b0, link_bin} == {1'b0, walk_emit_hit.bin} + (BIN_W + 1)'(1)));

  // coverage
  zero_gap_take :
  cover property (walk_ctl_frame_take && !zero_take && walk_ctl_release);

  zero_frame_cover :
  cover property (zero_take);

  second_side_cover :
  cover property (walk_emit_hit_valid && walk_emit_hit.second_follows);

  collision_cover :
  cover property (walk_emit_hit_valid && walk_emit_hit.collision);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind hrl_walk hrl_walk_checker u_hrl_walk_checker (
    .*,
    .position_load(slot_load && next_from_position),
    .position_channel(next_s4.position.channel),
    .position_bin(next_s4.position.bin)
);
