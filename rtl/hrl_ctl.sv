module hrl_ctl
  import hrl_pkg::*;
#(
`ifdef HRL_BUILD_S
    parameter build_e BUILD = BUILD_S
`else
    parameter build_e BUILD = BUILD_F
`endif
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,

    // ingest
    output logic                                 ctl_ingest_enable,
    output ctrl_cfg_t                            ctl_ingest_cfg,
    output logic                                 ctl_ingest_payload_free,
    output logic          [FRAME_SEGMENTS_W-1:0] ctl_ingest_payload_segments,
    input  logic                                 ingest_ctl_payload_busy,
    input  logic                                 ingest_ctl_frame_in,
    input  logic                                 ingest_ctl_fill_req,
    output logic                                 ctl_ingest_fill_grant,
    input  logic                                 ingest_ctl_fill_done,
    input  fill_summary_t                        ingest_ctl_fill_summary,

    // store and pend
    input  logic                   store_ctl_init_busy,
    output logic                   ctl_store_scrub_start,
    output logic                   ctl_store_scrub_ctx,
    output logic [HIT_COUNT_W-1:0] ctl_store_scrub_hits,
    input  logic                   store_ctl_scrub_done,
    output logic [    NUM_CTX-1:0] ctl_pend_clear_all,
    output logic [    NUM_CTX-1:0] ctl_pend_gate_en,

    // walk and emit
    output logic                               ctl_walk_frame_valid,
    output frame_desc_t                        ctl_walk_frame,
    input  logic                               walk_ctl_frame_take,
    input  logic                               walk_ctl_release,
    input  logic                               walk_ctl_release_ctx,
    input  logic                               walk_ctl_active,
    input  logic                               emit_ctl_frame_done,
    input  logic        [     HIT_COUNT_W-1:0] emit_ctl_frame_hits,
    input  logic        [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments,
    input  logic                               emit_ctl_cluster_sent,
    input  logic                               emit_ctl_cluster_collision,

    // apb
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // Ingest reports fill_done one cycle after the last commit write. The offer follows the last
  // settle cycle and the first walk slot follows the offer by two cycles, so the settle length
  // puts that slot COMMIT_WALK_CYCLES after the write.
  localparam int unsigned FILL_DONE_CYCLES = 1;
  localparam int unsigned SETTLE_CYCLES = COMMIT_WALK_CYCLES - FILL_DONE_CYCLES - 3;
  localparam int unsigned SETTLE_W = (SETTLE_CYCLES > 1) ? $clog2(SETTLE_CYCLES) : 1;
  localparam logic [SETTLE_W-1:0] SETTLE_LAST = SETTLE_W'(SETTLE_CYCLES - 1);
  localparam int unsigned DRAIN_W = 16;
  localparam logic [DRAIN_W-1:0] DRAIN_SAT = '1;
  localparam bit HAS_PAYLOAD = (BUILD == BUILD_F);
  localparam bit HAS_STACK = (BUILD == BUILD_F);

  // A frame of n hits reserves 2n id stack entries (F) and n records. Both rings have room
  // exactly when the reserved hits fit the smaller ring in hits.
  localparam int unsigned STACK_RING_HITS = STACK_RING_DEPTH / 2;
  localparam int unsigned RING_HITS = (HAS_STACK && (STACK_RING_HITS < RECORD_RING_DEPTH))
      ? STACK_RING_HITS : RECORD_RING_DEPTH;
  localparam int unsigned RESERVE_W = $clog2(RING_HITS + 1);
  localparam logic [RESERVE_W-1:0] RESERVE_LIMIT = RESERVE_W'(RING_HITS);
  localparam int unsigned EMIT_COUNT_W = EMIT_FRAMES_W + 1;
  localparam logic [EMIT_COUNT_W-1:0] EMIT_LIMIT = EMIT_COUNT_W'(EMIT_FRAMES);

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_FILL,
    CTX_SCRUB,
    CTX_SETTLE,
    CTX_READY,
    CTX_WALK
  } ctx_state_e;

  ctx_state_e ctx_state_s1[NUM_CTX];
  ctx_state_e ctx_state_s0[NUM_CTX];
  logic [SETTLE_W-1:0] settle_count_s1[NUM_CTX];
  logic [NUM_CTX-1:0] scrub_wait_s1;
  logic [HIT_COUNT_W-1:0] scrub_rows_s1[NUM_CTX];
  logic scrub_busy_s1;
  frame_desc_t frame_desc_s1[NUM_CTX];
  logic [DRAIN_W-1:0] drain_count_s1[NUM_CTX];

  logic [SEQ_W-1:0] fill_seq_s1;
  logic first_frame_s1;
  logic walk_ctx_s1;
  logic [RESERVE_W-1:0] reserved_hits_s1;
  logic [EMIT_COUNT_W-1:0] emit_frames_s1;

  logic fill_ctx_s0;
  logic [NUM_CTX-1:0] ctx_free_s0;
  logic fill_grant_s0;
  logic fill_scrub_s0;
  frame_desc_t fill_desc_s0;
  logic scrub_start_s0;
  logic scrub_pick_s0;
  logic walk_ctx_s0;
  logic [RESERVE_W-1:0] take_hits_s0;
  logic [RESERVE_W-1:0] done_hits_s0;
  logic [RESERVE_W-1:0] offer_hits_s0;
  logic [RESERVE_W:0] reserve_need_s0;
  logic [RESERVE_W:0] reserve_room_s0;
  logic ring_room_s0;
  logic emit_room_s0;
  logic walk_valid_s0;
  logic walk_load_s0;
  logic [NUM_CTX-1:0] ctx_busy_s0;
  logic [NUM_CTX-1:0] pend_clear_s0;
  logic drain_valid_s0;
  logic [DRAIN_W-1:0] drain_cycles_s0;

  logic rst_sync_ready;
  logic out_of_reset_s1;
  logic ctl_ingest_fill_grant_s1;
  logic ctl_store_scrub_start_s1;
  logic ctl_store_scrub_ctx_s1;
  logic [HIT_COUNT_W-1:0] ctl_store_scrub_hits_s1;
  logic [NUM_CTX-1:0] ctl_pend_clear_all_s1;
  logic ctl_walk_frame_valid_s1;
  frame_desc_t ctl_walk_frame_s1;

  // reset synchronizer
  // The block's synchronizer sits in ctl, which drives rst_sync_n to the other units, so that
  // hrl_top holds wiring alone and every gate is in the layout of a unit.
  hrl_reset_sync u_reset_sync (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_sync_n    (rst_sync_n),
      .rst_sync_ready(rst_sync_ready)
  );

  // parsing is held and the pend clock gates are open until the first edge after reset, so that
  // the gated flops are cleared by a clock edge even when the reset net never had a falling edge
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      out_of_reset_s1 <= 1'b0;
    end else if (!out_of_reset_s1) begin
      out_of_reset_s1 <= 1'b1;
    end
  end

  // fill grant
  assign fill_ctx_s0 = fill_seq_s1[0];

  // a context released in this cycle can be granted in the same cycle
  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx_free_s0[x] = (ctx_state_s1[x] == CTX_FREE) || ((ctx_state_s1[x] == CTX_WALK)
          && walk_ctl_release && (walk_ctl_release_ctx == 1'(x)));
    end
  end

  assign fill_grant_s0 = ingest_ctl_fill_req && ctx_free_s0[fill_ctx_s0];

  // frame descriptor at the end of fill
  assign fill_scrub_s0 = ingest_ctl_fill_summary.abort && (ingest_ctl_fill_summary.committed != '0);

  always_comb begin
    fill_desc_s0 = '0;
    fill_desc_s0.ctx = fill_ctx_s0;
    fill_desc_s0.payload_segments = HAS_PAYLOAD ? ingest_ctl_fill_summary.payload_segments : '0;
    fill_desc_s0.hits = ingest_ctl_fill_summary.abort ? '0 : ingest_ctl_fill_summary.committed;
    fill_desc_s0.frame_seq = fill_seq_s1;
    fill_desc_s0.first_after_reset = first_frame_s1;
    fill_desc_s0.dropped = ingest_ctl_fill_summary.dropped;
    fill_desc_s0.overflow = ingest_ctl_fill_summary.overflow;
    fill_desc_s0.abort = ingest_ctl_fill_summary.abort;
    fill_desc_s0.format_error = ingest_ctl_fill_summary.format_error;
    fill_desc_s0.tbin_shift = ingest_ctl_fill_summary.tbin_shift;
  end

  // the store scrubs one context at a time. At most one context waits, because the other one is
  // the context being scrubbed, so the pick needs no order
  assign scrub_start_s0 = !scrub_busy_s1 && (scrub_wait_s1 != '0);
  assign scrub_pick_s0  = scrub_wait_s1[1];

  // context states
  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx_state_s0[x] = ctx_state_s1[x];
      unique case (ctx_state_s1[x])
        CTX_FREE: begin
          if (fill_grant_s0 && (fill_ctx_s0 == 1'(x))) begin
            ctx_state_s0[x] = CTX_FILL;
          end
        end
        CTX_FILL: begin
          if (ingest_ctl_fill_done && (fill_ctx_s0 == 1'(x))) begin
            ctx_state_s0[x] = fill_scrub_s0 ? CTX_SCRUB : CTX_SETTLE;
          end
        end
        CTX_SCRUB: begin
          if (store_ctl_scrub_done && scrub_busy_s1 && (ctl_store_scrub_ctx_s1 == 1'(x))) begin
            ctx_state_s0[x] = CTX_SETTLE;
          end
        end
        CTX_SETTLE: begin
          if (settle_count_s1[x] == SETTLE_LAST) begin
            ctx_state_s0[x] = CTX_READY;
          end
        end
        CTX_READY: begin
          if (walk_ctl_frame_take && (walk_ctx_s1 == 1'(x))) begin
            if (walk_ctl_release && (walk_ctl_release_ctx == 1'(x))) begin
              ctx_state_s0[x] = CTX_FREE;
            end else begin
              ctx_state_s0[x] = CTX_WALK;
            end
          end
        end
        CTX_WALK: begin
          if (fill_grant_s0 && (fill_ctx_s0 == 1'(x))) begin
            ctx_state_s0[x] = CTX_FILL;
          end else if (walk_ctl_release && (walk_ctl_release_ctx == 1'(x))) begin
            ctx_state_s0[x] = CTX_FREE;
          end
        end
        default: ctx_state_s0[x] = CTX_FREE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        ctx_state_s1[x] <= CTX_FREE;
      end
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx_state_s0[x] != ctx_state_s1[x]) begin
          ctx_state_s1[x] <= ctx_state_s0[x];
        end
      end
    end
  end

  // settle counters
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        settle_count_s1[x] <= '0;
      end
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx_state_s1[x] == CTX_SETTLE) begin
          if (settle_count_s1[x] == SETTLE_LAST) begin
            settle_count_s1[x] <= '0;
          end else begin
            settle_count_s1[x] <= settle_count_s1[x] + 1'b1;
          end
        end
      end
    end
  end

  // frame descriptors and scrub requests
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        frame_desc_s1[x] <= '0;
        scrub_rows_s1[x] <= '0;
      end
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ingest_ctl_fill_done && (fill_ctx_s0 == 1'(x))) begin
          frame_desc_s1[x] <= fill_desc_s0;
          scrub_rows_s1[x] <= ingest_ctl_fill_summary.committed;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      scrub_wait_s1 <= '0;
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ingest_ctl_fill_done && fill_scrub_s0 && (fill_ctx_s0 == 1'(x))) begin
          scrub_wait_s1[x] <= 1'b1;
        end else if (scrub_start_s0 && (scrub_pick_s0 == 1'(x))) begin
          scrub_wait_s1[x] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      scrub_busy_s1 <= 1'b0;
    end else if (scrub_start_s0 || store_ctl_scrub_done) begin
      scrub_busy_s1 <= scrub_start_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctl_store_scrub_start_s1 <= 1'b0;
    end else if (scrub_start_s0 || ctl_store_scrub_start_s1) begin
      ctl_store_scrub_start_s1 <= scrub_start_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctl_store_scrub_ctx_s1  <= 1'b0;
      ctl_store_scrub_hits_s1 <= '0;
    end else if (scrub_start_s0) begin
      ctl_store_scrub_ctx_s1  <= scrub_pick_s0;
      ctl_store_scrub_hits_s1 <= scrub_rows_s1[scrub_pick_s0];
    end
  end

  // the pend register of an aborted frame is cleared at once, whether or not it is scrubbed
  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      pend_clear_s0[x] = ingest_ctl_fill_done && ingest_ctl_fill_summary.abort
          && (fill_ctx_s0 == 1'(x));
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctl_pend_clear_all_s1 <= '0;
    end else if (pend_clear_s0 != ctl_pend_clear_all_s1) begin
      ctl_pend_clear_all_s1 <= pend_clear_s0;
    end
  end

  // fill order
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctl_ingest_fill_grant_s1 <= 1'b0;
    end else if (fill_grant_s0 || ctl_ingest_fill_grant_s1) begin
      ctl_ingest_fill_grant_s1 <= fill_grant_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      fill_seq_s1 <= '0;
      first_frame_s1 <= 1'b1;
    end else if (ingest_ctl_fill_done) begin
      fill_seq_s1 <= fill_seq_s1 + 1'b1;
      first_frame_s1 <= 1'b0;
    end
  end

  // walk order
  assign walk_ctx_s0 = walk_ctl_frame_take ? !walk_ctx_s1 : walk_ctx_s1;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      walk_ctx_s1 <= 1'b0;
    end else if (walk_ctl_frame_take) begin
      walk_ctx_s1 <= walk_ctx_s0;
    end
  end

  // ring reservations, taken with the walk and returned when the frame record has left
  assign take_hits_s0 = walk_ctl_frame_take ? RESERVE_W'(ctl_walk_frame_s1.hits) : '0;
  assign done_hits_s0 = emit_ctl_frame_done ? RESERVE_W'(emit_ctl_frame_hits) : '0;
  assign offer_hits_s0 = RESERVE_W'(frame_desc_s1[walk_ctx_s0].hits);

  // the sums are compared without subtracting, so that each side takes one adder
  assign reserve_need_s0 = {1'b0, reserved_hits_s1} + {1'b0, take_hits_s0} + {1'b0, offer_hits_s0};
  assign reserve_room_s0 = {1'b0, RESERVE_LIMIT} + {1'b0, done_hits_s0};
  assign ring_room_s0 = (reserve_need_s0 <= reserve_room_s0);
  assign emit_room_s0 = (emit_frames_s1 + EMIT_COUNT_W'(walk_ctl_frame_take))
      < (EMIT_LIMIT + EMIT_COUNT_W'(emit_ctl_frame_done));

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      reserved_hits_s1 <= '0;
      emit_frames_s1   <= '0;
    end else if (walk_ctl_frame_take || emit_ctl_frame_done) begin
      reserved_hits_s1 <= reserved_hits_s1 + take_hits_s0 - done_hits_s0;
      emit_frames_s1   <= emit_frames_s1 + EMIT_COUNT_W'(walk_ctl_frame_take)
          - EMIT_COUNT_W'(emit_ctl_frame_done);
    end
  end

  // the offer stays up until taken, because the reservations only shrink meanwhile
  assign walk_valid_s0 = (ctx_state_s0[walk_ctx_s0] == CTX_READY) && ring_room_s0 && emit_room_s0;
  assign walk_load_s0  = walk_valid_s0 && (walk_ctl_frame_take || !ctl_walk_frame_valid_s1);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctl_walk_frame_valid_s1 <= 1'b0;
    end else if (walk_valid_s0 != ctl_walk_frame_valid_s1) begin
      ctl_walk_frame_valid_s1 <= walk_valid_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctl_walk_frame_s1 <= '0;
    end else if (walk_load_s0) begin
      ctl_walk_frame_s1 <= frame_desc_s1[walk_ctx_s0];
    end
  end

  // payload segments are returned to ingest at the end of emission
  if (HAS_PAYLOAD) begin : g_payload
    assign ctl_ingest_payload_free = emit_ctl_frame_done;
    assign ctl_ingest_payload_segments = emit_ctl_frame_segments;
  end else begin : g_no_payload
    // verilator lint_off UNUSEDSIGNAL
    // the S build has no payload, so the segment count goes nowhere
    logic payload_unused;
    // verilator lint_on UNUSEDSIGNAL

    assign payload_unused = ^emit_ctl_frame_segments;
    assign ctl_ingest_payload_free = 1'b0;
    assign ctl_ingest_payload_segments = '0;
  end

  // drain from take to release, both cycles counted
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        drain_count_s1[x] <= '0;
      end
    end else begin
      for (int x = 0; x < NUM_CTX; x++) begin
        if (walk_ctl_frame_take && (walk_ctx_s1 == 1'(x))) begin
          drain_count_s1[x] <= DRAIN_W'(2);
        end else if ((ctx_state_s1[x] == CTX_WALK) && (drain_count_s1[x] != DRAIN_SAT)) begin
          drain_count_s1[x] <= drain_count_s1[x] + 1'b1;
        end
      end
    end
  end

  assign drain_valid_s0 = walk_ctl_release;
  assign drain_cycles_s0 = (walk_ctl_frame_take && (walk_ctx_s1 == walk_ctl_release_ctx))
      ? DRAIN_W'(1) : drain_count_s1[walk_ctl_release_ctx];

  // status
  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      ctx_busy_s0[x] = (ctx_state_s1[x] != CTX_FREE);
    end
  end

  // registers and counters
  hrl_ctl_regs #(
      .BUILD  (BUILD),
      .DRAIN_W(DRAIN_W)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .rst_sync_ready             (rst_sync_ready),
      .psel                       (psel),
      .penable                    (penable),
      .pwrite                     (pwrite),
      .paddr                      (paddr),
      .pwdata                     (pwdata),
      .pstrb                      (pstrb),
      .pprot                      (pprot),
      .prdata                     (prdata),
      .pready                     (pready),
      .pslverr                    (pslverr),
      .regs_ingest_cfg            (ctl_ingest_cfg),
      .status_init_busy           (store_ctl_init_busy),
      .status_ctx_busy            (ctx_busy_s0),
      .status_emit_busy           (emit_frames_s1 != '0),
      .status_payload_busy        (ingest_ctl_payload_busy),
      .status_walk_active         (walk_ctl_active),
      .status_scrub_active        (scrub_busy_s1),
      .ingest_regs_frame_in       (ingest_ctl_frame_in),
      .ingest_regs_fill_done      (ingest_ctl_fill_done),
      .ingest_regs_fill_accepted  (fill_desc_s0.hits),
      .ingest_regs_fill_dropped   (ingest_ctl_fill_summary.dropped),
      .ingest_regs_fill_overflow  (ingest_ctl_fill_summary.overflow),
      .ingest_regs_fill_abort     (ingest_ctl_fill_summary.abort),
      .emit_regs_frame_done       (emit_ctl_frame_done),
      .emit_regs_cluster_sent     (emit_ctl_cluster_sent),
      .emit_regs_cluster_collision(emit_ctl_cluster_collision),
      .walk_regs_drain_valid      (drain_valid_s0),
      .walk_regs_drain_cycles     (drain_cycles_s0)
  );

  // outputs
  assign ctl_ingest_enable = out_of_reset_s1 && !store_ctl_init_busy;
  assign ctl_ingest_fill_grant = ctl_ingest_fill_grant_s1;
  assign ctl_store_scrub_start = ctl_store_scrub_start_s1;
  assign ctl_store_scrub_ctx = ctl_store_scrub_ctx_s1;
  assign ctl_store_scrub_hits = ctl_store_scrub_hits_s1;
  assign ctl_pend_clear_all = ctl_pend_clear_all_s1;
  assign ctl_walk_frame_valid = ctl_walk_frame_valid_s1;
  assign ctl_walk_frame = ctl_walk_frame_s1;

  assign ctl_pend_gate_en = ctx_busy_s0 | {NUM_CTX{!out_of_reset_s1}};

endmodule
