module hrl_ctl_checker
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F
) (
    input logic clk,
    input logic rst_sync_n,

    // verilator lint_off UNUSEDSIGNAL
    // the checker binds to every port of hrl_ctl and uses only some of them
    input logic                                 ctl_ingest_enable,
    input ctrl_cfg_t                            ctl_ingest_cfg,
    input logic                                 ctl_ingest_payload_free,
    input logic          [FRAME_SEGMENTS_W-1:0] ctl_ingest_payload_segments,
    input logic                                 ingest_ctl_payload_busy,
    input logic                                 ingest_ctl_frame_in,
    input logic                                 ingest_ctl_fill_req,
    input logic                                 ctl_ingest_fill_grant,
    input logic                                 ingest_ctl_fill_done,
    input fill_summary_t                        ingest_ctl_fill_summary,

    input logic                   store_ctl_init_busy,
    input logic                   ctl_store_scrub_start,
    input logic                   ctl_store_scrub_ctx,
    input logic [HIT_COUNT_W-1:0] ctl_store_scrub_hits,
    input logic                   store_ctl_scrub_done,
    input logic [    NUM_CTX-1:0] ctl_pend_clear_all,
    input logic [    NUM_CTX-1:0] ctl_pend_gate_en,

    input logic                               ctl_walk_frame_valid,
    input frame_desc_t                        ctl_walk_frame,
    input logic                               walk_ctl_frame_take,
    input logic                               walk_ctl_release,
    input logic                               walk_ctl_release_ctx,
    input logic                               walk_ctl_active,
    input logic                               emit_ctl_frame_done,
    input logic        [     HIT_COUNT_W-1:0] emit_ctl_frame_hits,
    input logic        [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments,
    input logic                               emit_ctl_cluster_sent,
    input logic                               emit_ctl_cluster_collision,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr
    // verilator lint_on UNUSEDSIGNAL
);

  // ingest reports the end of fill in the cycle after the last commit write, and a frame offered
  // in cycle t has its first walk slot in cycle t + 2
  localparam int unsigned FILL_DONE_CYCLES = 1;
  localparam int unsigned OFFER_CYCLES = 2;
  localparam int unsigned SETTLE_CYCLES = COMMIT_WALK_CYCLES - FILL_DONE_CYCLES - OFFER_CYCLES - 1;
  localparam int unsigned CYCLE_W = 32;
  localparam bit HAS_PAYLOAD = (BUILD == BUILD_F);

  typedef struct {
    int unsigned                 hits;
    logic [FRAME_SEGMENTS_W-1:0] segments;
  } emit_frame_t;

  // reference sequencing, kept from the interface events alone
  logic [CYCLE_W-1:0] fills_done;
  logic [CYCLE_W-1:0] frames_taken;
  logic [CYCLE_W-1:0] frames_emitted;
  emit_frame_t in_emission[$];
  int unsigned reserved_hits;
  logic fill_open;
  logic scrub_open;
  logic scrub_open_ctx;
  logic [NUM_CTX-1:0] ctx_held;
  logic [NUM_CTX-1:0] ctx_filled;
  logic [NUM_CTX-1:0] ctx_walking;
  logic [NUM_CTX-1:0] ctx_scrub_due;
  fill_summary_t ctx_summary[NUM_CTX];
  logic [CYCLE_W-1:0] ctx_settled[NUM_CTX];
  logic [CYCLE_W-1:0] ctx_walk_cycles[NUM_CTX];
  logic [HIT_COUNT_W-1:0] ctx_walk_hits[NUM_CTX];

  logic checks_armed;
  // verilator lint_off PROCASSINIT
  // the initializer must hold before any process runs at time zero, which an initial block does not
  bit clocked = 1'b0;
  // verilator lint_on PROCASSINIT
  logic checks_on;
  logic prior_fill_req;
  logic [NUM_CTX-1:0] prior_clear_all;
  logic prior_frame_held;
  logic prior_release;
  logic prior_release_ctx;
  frame_desc_t prior_frame;
  logic prior_offer_due;

  logic fill_ctx;
  logic take_ctx;
  logic release_same_take;
  logic [CYCLE_W-1:0] release_cycles;
  logic [HIT_COUNT_W-1:0] expected_hits;
  logic ring_room;
  logic offer_due;
  logic done_in_order;

  assign fill_ctx = fills_done[0];
  assign take_ctx = frames_taken[0];
  assign release_same_take = walk_ctl_frame_take && (take_ctx == walk_ctl_release_ctx);
  assign release_cycles = release_same_take ? '0 : ctx_walk_cycles[walk_ctl_release_ctx];
  assign expected_hits = ctx_summary[take_ctx].abort ? '0 : ctx_summary[take_ctx].committed;

  // a frame of n hits holds 2n id stack entries (F) and n records until its frame record has left
  always_comb begin
    ring_room = (reserved_hits + 32'(expected_hits) <= RECORD_RING_DEPTH)
        && (in_emission.size() < EMIT_FRAMES);
    if (HAS_PAYLOAD) begin
      ring_room = ring_room && (2 * (reserved_hits + 32'(expected_hits)) <= STACK_RING_DEPTH);
    end
    done_in_order = (in_emission.size() != 0)
        && (emit_ctl_frame_hits == HIT_COUNT_W'(in_emission[0].hits))
        && (!HAS_PAYLOAD || (emit_ctl_frame_segments == in_emission[0].segments));
  end

  // once the next frame has settled and the rings have room, it must be offered in the next cycle
  assign offer_due = ctx_held[take_ctx] && ctx_filled[take_ctx] && !ctx_walking[take_ctx]
      && !ctx_scrub_due[take_ctx] && (ctx_settled[take_ctx] >= CYCLE_W'(SETTLE_CYCLES - 1))
      && ring_room && !walk_ctl_frame_take;

  // clocked properties start one cycle after reset so that rst_sync_n stays a pure asynchronous
  // net. The reference state can start random and, without a falling reset edge at time zero, is
  // only cleared at the first clock edge, so that edge is never checked.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      checks_armed <= 1'b0;
    end else begin
      checks_armed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  assign checks_on = checks_armed && clocked;

  // values of the previous cycle
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      prior_fill_req <= 1'b0;
      prior_clear_all <= '0;
      prior_frame_held <= 1'b0;
      prior_release <= 1'b0;
      prior_release_ctx <= 1'b0;
      prior_frame <= '0;
      prior_offer_due <= 1'b0;
    end else begin
      prior_fill_req  <= ingest_ctl_fill_req;
      prior_clear_all <= '0;
      if (ingest_ctl_fill_done && ingest_ctl_fill_summary.abort) begin
        prior_clear_all[fill_ctx] <= 1'b1;
      end
      prior_frame_held <= ctl_walk_frame_valid && !walk_ctl_frame_take;
      prior_release <= walk_ctl_release;
      prior_release_ctx <= walk_ctl_release_ctx;
      prior_frame <= ctl_walk_frame;
      prior_offer_due <= offer_due;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      fills_done <= '0;
      frames_taken <= '0;
      frames_emitted <= '0;
      in_emission.delete();
      reserved_hits <= 0;
      fill_open <= 1'b0;
      scrub_open <= 1'b0;
      scrub_open_ctx <= 1'b0;
      ctx_held <= '0;
      ctx_filled <= '0;
      ctx_walking <= '0;
      ctx_scrub_due <= '0;
      for (int x = 0; x < NUM_CTX; x++) begin
        ctx_summary[x] <= '0;
        ctx_settled[x] <= '0;
        ctx_walk_cycles[x] <= '0;
        ctx_walk_hits[x] <= '0;
      end
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx_settled[x] != '1) begin
          ctx_settled[x] <= ctx_settled[x] + 1'b1;
        end
        if (ctx_walking[x]) begin
          ctx_walk_cycles[x] <= ctx_walk_cycles[x] + 1'b1;
        end
      end

      // fill
      if (ctl_ingest_fill_grant) begin
        fill_open <= 1'b1;
        ctx_held[fill_ctx] <= 1'b1;
      end
      if (ingest_ctl_fill_done) begin
        fill_open <= 1'b0;
        fills_done <= fills_done + 1'b1;
        ctx_filled[fill_ctx] <= 1'b1;
        ctx_summary[fill_ctx] <= ingest_ctl_fill_summary;
        ctx_settled[fill_ctx] <= '0;
        ctx_scrub_due[fill_ctx] <= ingest_ctl_fill_summary.abort
            && (ingest_ctl_fill_summary.committed != '0);
      end

      // scrub
      if (ctl_store_scrub_start) begin
        scrub_open <= 1'b1;
        scrub_open_ctx <= ctl_store_scrub_ctx;
      end
      if (store_ctl_scrub_done) begin
        scrub_open <= 1'b0;
        ctx_scrub_due[scrub_open_ctx] <= 1'b0;
        ctx_settled[scrub_open_ctx] <= '0;
      end

      // walk
      if (walk_ctl_frame_take) begin
        emit_frame_t frame;
        frame.hits = 32'(expected_hits);
        frame.segments = ctx_summary[take_ctx].payload_segments;
        in_emission.push_back(frame);
        frames_taken <= frames_taken + 1'b1;
        ctx_filled[take_ctx] <= 1'b0;
        ctx_walking[take_ctx] <= 1'b1;
        ctx_walk_cycles[take_ctx] <= CYCLE_W'(1);
        ctx_walk_hits[take_ctx] <= expected_hits;
      end
      if (walk_ctl_release) begin
        ctx_walking[walk_ctl_release_ctx] <= 1'b0;
        ctx_held[walk_ctl_release_ctx] <= 1'b0;
      end

      // emission
      if (emit_ctl_frame_done) begin
        frames_emitted <= frames_emitted + 1'b1;
        if (in_emission.size() != 0) begin
          void'(in_emission.pop_front());
        end
      end
      reserved_hits <= reserved_hits + (walk_ctl_frame_take ? 32'(expected_hits) : 0)
          - (emit_ctl_frame_done ? 32'(emit_ctl_frame_hits) : 0);
    end
  end

  // fill grant
  assert_grant_on_request :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_ingest_fill_grant |-> prior_fill_req);

  assert_grant_context_free :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_ingest_fill_grant |-> !ctx_held[fill_ctx] && !fill_open);

  assert_grant_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) ctl_ingest_fill_grant |-> !fill_open);

  assert_fill_done_granted :
  assert property (@(posedge clk) disable iff (!checks_on)
      ingest_ctl_fill_done |-> fill_open && ctx_held[fill_ctx] && !ctx_filled[fill_ctx]);

  assert_gate_while_held :
  assert property (@(posedge clk) disable iff (!checks_on) ctx_held[0] |-> ctl_pend_gate_en[0]);

  assert_gate_while_held_1 :
  assert property (@(posedge clk) disable iff (!checks_on) ctx_held[1] |-> ctl_pend_gate_en[1]);

  assert_gate_at_grant :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_ingest_fill_grant |-> ctl_pend_gate_en[fill_ctx]);

  assert_gate_idle :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_pend_gate_en != '0 |-> (ctx_held != '0) || ctl_ingest_fill_grant);

  assert_ingest_disabled_in_init :
  assert property (@(posedge clk) disable iff (!checks_on)
      store_ctl_init_busy |-> !ctl_ingest_enable);

  // scrub
  assert_scrub_one_at_a_time :
  assert property (@(posedge clk) disable iff (!checks_on) ctl_store_scrub_start |-> !scrub_open);

  assert_scrub_due :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_store_scrub_start |-> ctx_scrub_due[ctl_store_scrub_ctx]
      && (ctl_store_scrub_hits == ctx_summary[ctl_store_scrub_ctx].committed));

  assert_scrub_done_open :
  assert property (@(posedge clk) disable iff (!checks_on) store_ctl_scrub_done |-> scrub_open);

  assert_clear_all_after_abort :
  assert property (@(posedge clk) disable iff (!checks_on) ctl_pend_clear_all == prior_clear_all);

  // walk presentation
  assert_frame_held_until_taken :
  assert property (@(posedge clk) disable iff (!checks_on)
      prior_frame_held |-> ctl_walk_frame_valid && (ctl_walk_frame == prior_frame));

  assert_take_when_valid :
  assert property (@(posedge clk) disable iff (!checks_on)
      walk_ctl_frame_take |-> ctl_walk_frame_valid);

  assert_take_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_walk_frame_valid |-> (ctl_walk_frame.frame_seq == frames_taken[SEQ_W-1:0])
      && (ctl_walk_frame.ctx == take_ctx)
      && (ctl_walk_frame.payload_segments
          == (HAS_PAYLOAD ? ctx_summary[take_ctx].payload_segments : '0)));

  assert_take_filled :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_walk_frame_valid |-> ctx_held[take_ctx] && ctx_filled[take_ctx]
      && !ctx_walking[take_ctx] && !ctx_scrub_due[take_ctx]
      && (ctx_settled[take_ctx] >= CYCLE_W'(SETTLE_CYCLES)));

  assert_descriptor :
  assert property (@(posedge clk) disable iff (!checks_on)
      ctl_walk_frame_valid |-> (ctl_walk_frame.hits == expected_hits)
      && (ctl_walk_frame.first_after_reset == (frames_taken == '0))
      && (ctl_walk_frame.dropped == ctx_summary[take_ctx].dropped)
      && (ctl_walk_frame.overflow == ctx_summary[take_ctx].overflow)
      && (ctl_walk_frame.abort == ctx_summary[take_ctx].abort)
      && (ctl_walk_frame.format_error == ctx_summary[take_ctx].format_error)
      && (ctl_walk_frame.tbin_shift == ctx_summary[take_ctx].tbin_shift));

  assert_release_walking :
  assert property (@(posedge clk) disable iff (!checks_on)
      walk_ctl_release |-> ctx_walking[walk_ctl_release_ctx] || release_same_take);

  // the drain is release - take + 1, so the gap must be exactly one slot per hit
  assert_drain :
  assert property (@(posedge clk) disable iff (!checks_on)
      walk_ctl_release |-> release_cycles == CYCLE_W'(WALK_SLOT_CYCLES) * CYCLE_W'(
      release_same_take ? expected_hits : ctx_walk_hits[walk_ctl_release_ctx]));

  // rings, frame queue and payload segments
  assert_ring_room_at_offer :
  assert property (@(posedge clk) disable iff (!checks_on) ctl_walk_frame_valid |-> ring_room);

  assert_offer_when_ready :
  assert property (@(posedge clk) disable iff (!checks_on)
      prior_offer_due |-> ctl_walk_frame_valid);

  assert_emit_in_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      emit_ctl_frame_done |-> done_in_order && (frames_emitted < frames_taken));

  assert_reserve_within_rings :
  assert property (@(posedge clk) disable iff (!checks_on)
      (reserved_hits <= RECORD_RING_DEPTH) && (!HAS_PAYLOAD || (2 * reserved_hits <= STACK_RING_DEPTH))
      && (in_emission.size() <= EMIT_FRAMES));

  if (HAS_PAYLOAD) begin : g_payload
    assert_payload_free :
    assert property (@(posedge clk) disable iff (!checks_on)
        (ctl_ingest_payload_free == emit_ctl_frame_done)
        && (!emit_ctl_frame_done || (ctl_ingest_payload_segments == emit_ctl_frame_segments)));
  end else begin : g_no_payload
    assert_payload_tied :
    assert property (@(posedge clk) disable iff (!checks_on)
        !ctl_ingest_payload_free && (ctl_walk_frame.payload_segments == '0));
  end

  // apb
  assert_apb_error_only_in_access :
  assert property (@(posedge clk) disable iff (!checks_on) pslverr |-> psel && penable);

  // pready is compared with the reset net without a clock, so that no clocked property samples
  // the reset. Both power up random, so the check starts at the first edge.
  always_comb begin
    if (clocked) begin
      if (!rst_sync_n) begin
        assert_apb_ready_in_reset : assert (!pready);
      end else if (psel && penable) begin
        assert_apb_ready : assert (pready);
      end
      if (pslverr) begin
        assert_apb_error_in_access : assert (psel && penable && rst_sync_n);
        if (!pwrite) begin
          assert_apb_error_reads_zero : assert (prdata == '0);
        end
      end
    end
  end

  // sequencing corners
  cover_take_at_release :
  cover property (@(posedge clk) disable iff (!checks_on)
      walk_ctl_frame_take && walk_ctl_release && !release_same_take);

  cover_zero_hit_frame :
  cover property (@(posedge clk) disable iff (!checks_on) release_same_take && walk_ctl_release);

  cover_grant_after_release :
  cover property (@(posedge clk) disable iff (!checks_on)
      ctl_ingest_fill_grant && prior_release && (prior_release_ctx == fill_ctx));

  cover_scrub_queued :
  cover property (@(posedge clk) disable iff (!checks_on) ctx_scrub_due == '1);

  cover_ring_full :
  cover property (@(posedge clk) disable iff (!checks_on)
      ctx_filled[take_ctx] && !ctx_walking[take_ctx] && (ctx_settled[take_ctx] > CYCLE_W'(SETTLE_CYCLES))
      && (reserved_hits + 32'(expected_hits) > RECORD_RING_DEPTH
          || 2 * (reserved_hits + 32'(expected_hits)) > STACK_RING_DEPTH));

  cover_frame_queue_full :
  cover property (@(posedge clk) disable iff (!checks_on) in_emission.size() == EMIT_FRAMES);

endmodule

bind hrl_ctl hrl_ctl_checker #(.BUILD(BUILD)) u_ctl_checker (.*);
