module hrl_emit_formal
  import hrl_pkg::*;
  import hrl_emit_formal_pkg::*;
#(
    // 0: frame order, proven with the invariants below; 1: also the watched frame's record,
    // proven likewise; 2: also the order of the watched frame's hits and clusters, bounded
    parameter int unsigned CHECKS = 0,
    // directed run of one watched frame for reachability: 1 up to its second side, 2 up to
    // its frame record
    parameter int unsigned COVER_SCENARIO = 0
) (
    input logic      clk,
    input walk_env_t env,
    input logic      env_watch,
    input logic      m_axis_tready
);

  localparam int unsigned OUT_W = AXIS_OUT_F_W;
  localparam int unsigned WORD_INDEX_W = 3;
  localparam int unsigned WATCH_WORDS = MAX_HITS * HIT_WORDS_MAX;
  localparam int unsigned TAG_W = hrl_emit_pkg::FRAME_TAG_W;

  typedef enum logic [2:0] {
    EXPECT_HIT,
    EXPECT_RECORD_0,
    EXPECT_RECORD_1,
    EXPECT_FRAME_0,
    EXPECT_FRAME_1,
    EXPECT_DONE
  } expect_e;

  typedef struct packed {
    logic                   end_first;
    logic                   end_cluster;
    logic                   collision;
    logic [HIT_WORDS_W-1:0] words;
  } watch_hit_t;

  // payload ring arithmetic on linear word numbers
  function automatic logic [LIN_W-1:0] ring_add(input logic [LIN_W-1:0] base,
                                                input logic [LIN_W-1:0] step);
    logic [LIN_W:0] sum;
    sum = {1'b0, base} + {1'b0, step};
    if (sum >= (LIN_W + 1)'(PAYLOAD_WORDS)) begin
      sum = sum - (LIN_W + 1)'(PAYLOAD_WORDS);
    end
    return sum[LIN_W-1:0];
  endfunction

  // reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // The watched frame alone places its words in a window of the payload ring that starts at
  // watch_base, hit v at word 8v, so every beat of it names its hit and word. The base is chosen
  // by the solver and never changes.
  logic [LIN_W-1:0] watch_base;

  always_ff @(posedge clk) begin
    watch_base <= watch_base;
  end

  always_comb begin
    assume (watch_base < LIN_W'(PAYLOAD_WORDS));
  end

  // emit under the free walk side
  payload_ptr_t             hit_ptr;
  logic                     watch_pick;
  logic                     watch_walking;
  logic         [LIN_W-1:0] watch_start;

  hrl_emit_bench u_bench (
      .clk          (clk),
      .rst_n        (rst_n),
      .env          (env),
      .env_ptr      (hit_ptr),
      .m_axis_tready(m_axis_tready)
  );

  // the watched frame's hit v starts at word 8v of the window
  assign watch_start   = ring_add(watch_base, LIN_W'({u_bench.hits_sent[HIT_W-1:0], 3'b000}));
  assign hit_ptr.words = env.words;
  assign hit_ptr.start = watch_walking ? payload_addr_t'(watch_start) : env.payload_start;

  // hits of other frames stay outside the watched window
  always_comb begin
    assume (env.words >= HIT_WORDS_W'(2) && env.words <= HIT_WORDS_W'(HIT_WORDS_MAX));
    assume (env.payload_start.segment < SEGMENT_W'(PAYLOAD_SEGMENTS));
    if (!watch_walking) begin
      assume (ring_sub(env.payload_start, watch_base) >= LIN_W'(WATCH_WORDS));
      assume (ring_sub(env.payload_start, watch_base) <= LIN_W'(PAYLOAD_WORDS - 32'(env.words)));
    end
  end

  // watched frame, recorded as the walk hands it over
  logic                          watch_picked;
  logic        [      SEQ_W-1:0] watch_seq;
  frame_desc_t                   watch_desc;
  logic        [HIT_COUNT_W-1:0] watch_recorded;
  logic        [HIT_COUNT_W-1:0] watch_clusters;
  watch_hit_t  [   MAX_HITS-1:0] watch_hits;

  assign watch_pick = u_bench.walk_emit_frame_start && env_watch && !watch_picked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_picked   <= 1'b0;
      watch_walking  <= 1'b0;
      watch_recorded <= '0;
      watch_clusters <= '0;
    end else begin
      if (watch_pick) begin
        watch_picked  <= 1'b1;
        watch_walking <= !u_bench.walk_emit_frame_end;
      end else if (u_bench.walk_emit_frame_end) begin
        watch_walking <= 1'b0;
      end
      if (watch_walking && u_bench.walk_emit_hit_valid) begin
        watch_recorded <= watch_recorded + 1'b1;
        watch_clusters <= watch_clusters + HIT_COUNT_W'(u_bench.walk_emit_hit.entry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_pick) begin
      watch_seq  <= u_bench.frames_started;
      watch_desc <= u_bench.walk_emit_frame;
    end
    if (watch_walking && u_bench.walk_emit_hit_valid) begin
      watch_hits[u_bench.hits_sent[HIT_W-1:0]] <= '{
          end_first: u_bench.walk_emit_hit.end_first,
          end_cluster: u_bench.walk_emit_hit.end_cluster,
          collision: u_bench.walk_emit_hit.collision,
          words: u_bench.walk_emit_hit.ptr.words
      };
    end
  end

  // output beats; the watched window runs from the frame's first beat to its last
  logic                             beat;
  logic          [       LIN_W-1:0] beat_word;
  logic                             beat_payload;
  logic                             beat_watched;
  logic          [       HIT_W-1:0] beat_hit;
  logic          [WORD_INDEX_W-1:0] beat_index;
  logic          [       SEQ_W-1:0] frames_out;
  logic                             frame_word_q;
  logic                             window;
  logic                             window_done;
  frame_record_t                    expect_frame;

  assign beat = u_bench.m_axis_tvalid && m_axis_tready;
  assign beat_word = ring_sub(u_bench.m_axis_tdata[LIN_W-1:0], watch_base);
  assign beat_payload = u_bench.m_axis_tdata[63:60] == PAYLOAD_TAG
      && u_bench.m_axis_tdata[59:LIN_W] == '0
      && u_bench.m_axis_tdata[LIN_W-1:SEGMENT_ADDR_W] < SEGMENT_W'(PAYLOAD_SEGMENTS);
  assign beat_watched = beat_payload && beat_word < LIN_W'(WATCH_WORDS);
  assign beat_hit = beat_word[WORD_INDEX_W+:HIT_W];
  assign beat_index = beat_word[WORD_INDEX_W-1:0];
  assign window = watch_picked && !window_done && frames_out == watch_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_out   <= '0;
      frame_word_q <= 1'b0;
      window_done  <= 1'b0;
    end else if (beat) begin
      frames_out   <= frames_out + SEQ_W'(u_bench.m_axis_tlast);
      frame_word_q <= u_bench.m_axis_tdata[63:60] == WT_FRAME;
      if (window && u_bench.m_axis_tlast) begin
        window_done <= 1'b1;
      end
    end
  end

  always_comb begin
    expect_frame                   = '0;
    expect_frame.word_type         = WT_FRAME;
    expect_frame.overflow          = watch_desc.overflow;
    expect_frame.abort             = watch_desc.abort;
    expect_frame.format_error      = watch_desc.format_error;
    expect_frame.first_after_reset = watch_desc.first_after_reset;
    expect_frame.tbin_shift        = watch_desc.tbin_shift;
    expect_frame.frame_seq         = watch_desc.frame_seq;
    expect_frame.accepted          = FRAME_COUNT_W'(watch_desc.hits);
    expect_frame.dropped           = watch_desc.dropped;
    expect_frame.clusters          = FRAME_COUNT_W'(watch_clusters);
  end

  // expected order inside the watched window
  expect_e                   expect_kind;
  logic    [HIT_COUNT_W-1:0] expect_entry;
  logic    [HIT_COUNT_W-1:0] expect_rank;
  logic    [HIT_WORDS_W-1:0] expect_word;
  logic                      first_known;
  logic                      cluster_known;
  logic    [HIT_COUNT_W-1:0] first_length;
  logic    [HIT_COUNT_W-1:0] cluster_size;
  logic    [HIT_COUNT_W-1:0] expect_hit;
  logic                      expect_hit_known;
  logic                      hit_words_done;
  logic                      cluster_done;

  always_comb begin
    first_known   = 1'b0;
    cluster_known = 1'b0;
    first_length  = '0;
    cluster_size  = '0;
    for (int hit = MAX_HITS - 1; hit >= 0; hit--) begin
      if (HIT_COUNT_W'(hit) >= expect_entry && HIT_COUNT_W'(hit) < watch_recorded) begin
        if (watch_hits[hit].end_first) begin
          first_known  = 1'b1;
          first_length = HIT_COUNT_W'(hit) - expect_entry + 1'b1;
        end
        if (watch_hits[hit].end_cluster) begin
          cluster_known = 1'b1;
          cluster_size  = HIT_COUNT_W'(hit) - expect_entry + 1'b1;
        end
      end
    end

    // the first side leaves backward from its end, the second side forward
    if (expect_rank < first_length) begin
      expect_hit = expect_entry + first_length - 1'b1 - expect_rank;
    end else begin
      expect_hit = expect_entry + expect_rank;
    end
    expect_hit_known = first_known && expect_hit < watch_recorded;
    hit_words_done = (expect_word + 1'b1) == watch_hits[expect_hit[HIT_W-1:0]].words;
    cluster_done = cluster_known && (expect_rank + 1'b1) == cluster_size;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_kind  <= EXPECT_HIT;
      expect_entry <= '0;
      expect_rank  <= '0;
      expect_word  <= '0;
    end else if (watch_pick) begin
      expect_kind <= (u_bench.walk_emit_frame.hits == '0) ? EXPECT_FRAME_0 : EXPECT_HIT;
    end else if (window && beat) begin
      unique case (expect_kind)
        EXPECT_HIT: begin
          if (!hit_words_done) begin
            expect_word <= expect_word + 1'b1;
          end else begin
            expect_word <= '0;
            expect_rank <= expect_rank + 1'b1;
            if (cluster_done) begin
              expect_kind <= EXPECT_RECORD_0;
            end
          end
        end
        EXPECT_RECORD_0: begin
          expect_kind <= EXPECT_RECORD_1;
        end
        EXPECT_RECORD_1: begin
          expect_entry <= expect_entry + cluster_size;
          expect_rank <= '0;
          expect_kind  <= (expect_entry + cluster_size == watch_desc.hits) ? EXPECT_FRAME_0
                                                                            : EXPECT_HIT;
        end
        EXPECT_FRAME_0: begin
          expect_kind <= EXPECT_FRAME_1;
        end
        default: begin
          expect_kind <= EXPECT_DONE;
        end
      endcase
    end
  end

  // helper flops for the checks one cycle later
  logic             stall_q;
  logic [OUT_W-1:0] stall_data_q;
  logic             stall_last_q;
  logic             last_beat_q;
  logic             watch_last_q;
  logic             watch_record_q;
  logic             watch_collision_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q        <= 1'b0;
      last_beat_q    <= 1'b0;
      watch_last_q   <= 1'b0;
      watch_record_q <= 1'b0;
    end else begin
      stall_q        <= u_bench.m_axis_tvalid && !m_axis_tready;
      last_beat_q    <= beat && u_bench.m_axis_tlast;
      watch_last_q   <= window && beat && u_bench.m_axis_tlast;
      watch_record_q <= window && beat && expect_kind == EXPECT_RECORD_1;
    end
  end

  always_ff @(posedge clk) begin
    stall_data_q      <= u_bench.m_axis_tdata;
    stall_last_q      <= u_bench.m_axis_tlast;
    watch_collision_q <= watch_hits[expect_entry[HIT_W-1:0]].collision;
  end

  // frame checks
  frame_record_t beat_frame;

  assign beat_frame = {u_bench.m_axis_tdata, 64'd0};

  always_comb begin
    if (rst_n) begin
      if (stall_q) begin
        hold_valid : assert (u_bench.m_axis_tvalid);
        hold_data :
        assert (u_bench.m_axis_tdata == stall_data_q && u_bench.m_axis_tlast == stall_last_q);
      end

      frame_done_pulse : assert (u_bench.emit_ctl_frame_done == last_beat_q);

      if (beat) begin
        // frames leave in the order they started, each closed by its frame record
        frame_last : assert (u_bench.m_axis_tlast == frame_word_q);
        if (u_bench.m_axis_tdata[63:60] == WT_FRAME) begin
          frame_order : assert (beat_frame.frame_seq == frames_out);
        end
      end

    end
  end

  // the watched frame's record
  if (CHECKS != 0) begin : g_record_checks
    always_comb begin
      if (rst_n) begin
        if (window && beat && u_bench.m_axis_tdata[63:60] == WT_FRAME) begin
          frame_record : assert (u_bench.m_axis_tdata == expect_frame[127:64]);
        end
        if (window && beat && u_bench.m_axis_tlast) begin
          frame_record_last : assert (u_bench.m_axis_tdata == expect_frame[63:0]);
        end
        if (watch_last_q) begin
          frame_done_hits :
          assert (u_bench.emit_ctl_frame_hits == watch_desc.hits
                  && u_bench.emit_ctl_frame_segments == watch_desc.payload_segments);
        end
      end
    end
  end

  // cluster checks
  cluster_record_t beat_record;

  assign beat_record = {u_bench.m_axis_tdata, 64'd0};

  if (CHECKS == 2) begin : g_cluster_checks
    always_comb begin
      if (rst_n) begin
        if (u_bench.emit_hitbuf_word_en) begin
          payload_read_segment :
          assert (u_bench.emit_hitbuf_word_addr.segment < SEGMENT_W'(PAYLOAD_SEGMENTS));
        end

        if (watch_record_q) begin
          cluster_sent :
          assert (u_bench.emit_ctl_cluster_sent
                  && u_bench.emit_ctl_cluster_collision == watch_collision_q);
        end

        // a word of the watched frame leaves only inside its own frame
        if (beat && !window) begin
          once_outside : assert (!beat_watched);
        end

        if (window && beat) begin
          unique case (expect_kind)
            EXPECT_HIT: begin
              order_known : assert (expect_hit_known);
              order_hit :
              assert (beat_watched && HIT_COUNT_W'(beat_hit) == expect_hit
                      && HIT_WORDS_W'(beat_index) == expect_word && !u_bench.m_axis_tlast);
            end
            EXPECT_RECORD_0: begin
              record_after_hits :
              assert (beat_record.word_type == WT_CLUSTER
                      && beat_record.reserved_a == '0
                      && beat_record.reserved_b == 1'b0 && !u_bench.m_axis_tlast);
              record_count :
              assert (cluster_known
                      && beat_record.hit_count == 11'(cluster_size)
                      && beat_record.collision
                      == watch_hits[expect_entry[HIT_W-1:0]].collision);
            end
            EXPECT_RECORD_1: begin
              record_second : assert (u_bench.m_axis_tdata[63:32] == '0 && !u_bench.m_axis_tlast);
            end
            EXPECT_FRAME_0: begin
              frame_after_clusters : assert (u_bench.m_axis_tdata[63:60] == WT_FRAME);
            end
            EXPECT_FRAME_1: begin
              frame_closes : assert (u_bench.m_axis_tlast);
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // reachability
  if (COVER_SCENARIO != 0) begin : g_scenario
    always_comb begin
      assume (m_axis_tready && env_watch && env.words == HIT_WORDS_W'(2));
      assume (!env.start || u_bench.frames_started == '0);
      assume (env.desc.hits == HIT_COUNT_W'(3) && !env.desc.abort && watch_base == LIN_W'(40));
      assume (!u_bench.hit_ready || env.hit);
      assume (env.frame_end && env.second);
      assume (env.close_first == (u_bench.hits_sent == '0)
              && env.close == (u_bench.hits_sent == HIT_COUNT_W'(1)));
      assume (env.collision == (u_bench.hits_sent == HIT_COUNT_W'(2)));
      if (rst_n) begin
        cover_two_sides :
        cover (window && beat && expect_kind == EXPECT_HIT && expect_rank >= first_length);
      end
    end
  end

  if (COVER_SCENARIO == 2) begin : g_scenario_frame
    always_comb begin
      if (rst_n) begin
        cover_next_cluster :
        cover (window && beat && expect_kind == EXPECT_HIT && expect_entry != '0);
        cover_frame : cover (watch_last_q && watch_desc.hits >= HIT_COUNT_W'(3));
      end
    end
  end

  if (CHECKS < 2) begin : g_invariants
    // Proof invariants. They tie the emitter's queues and counters to the frames handed over, so
    // that induction starts only from states the emitter can reach.
    localparam int unsigned ITEM_DEPTH = hrl_emit_pkg::ITEM_FIFO_DEPTH;
    localparam int unsigned SKID_DEPTH = hrl_emit_pkg::AXIS_DEPTH - 1;
    localparam int unsigned RECORD_FIFO_DEPTH = hrl_emit_pkg::RECORD_FIFO_DEPTH;

    logic [SEQ_W-1:0] frames_ended;
    logic             hit_seen_s1;
    logic             hit_seen_s2;

    assign frames_ended = u_bench.frames_started - SEQ_W'(u_bench.frame_open);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_seen_s1 <= 1'b0;
        hit_seen_s2 <= 1'b0;
      end else begin
        hit_seen_s1 <= hit_seen_s1 || u_bench.walk_emit_hit_valid;
        hit_seen_s2 <= hit_seen_s1;
      end
    end

    // beats between issue and the port, oldest first
    logic [FLIGHT-1:0]                       flight_valid;
    logic [FLIGHT-1:0][                 3:0] flight_type;
    logic [FLIGHT-1:0]                       flight_frame_last;
    logic [FLIGHT-1:0][           SEQ_W-1:0] flight_seq;
    logic [FLIGHT-1:0][           SEQ_W-1:0] flight_frame;
    logic [FLIGHT-1:0][           OUT_W-1:0] flight_data;
    logic [FLIGHT-1:0][     HIT_COUNT_W-1:0] flight_hits;
    logic [FLIGHT-1:0][FRAME_SEGMENTS_W-1:0] flight_segments;
    logic [       3:0]                       flight_lasts;
    logic                                    next_frame_word;
    logic                                    last_issued_frame_word;

    always_comb begin
      logic [SEQ_W-1:0] frame;
      for (int beat_slot = 0; beat_slot < FLIGHT; beat_slot++) begin
        flight_valid[beat_slot]      = u_bench.flight_valid[beat_slot];
        flight_type[beat_slot]       = u_bench.flight_beat[beat_slot].data[63:60];
        flight_frame_last[beat_slot] = u_bench.flight_beat[beat_slot].side.frame_last;
        flight_seq[beat_slot]        = u_bench.flight_beat[beat_slot].data[47:32];
        flight_data[beat_slot]       = u_bench.flight_beat[beat_slot].data;
        flight_hits[beat_slot]       = u_bench.flight_beat[beat_slot].side.hits;
        flight_segments[beat_slot]   = u_bench.flight_beat[beat_slot].side.payload_segments;
      end

      frame = frames_out;
      for (int beat_slot = 0; beat_slot < FLIGHT; beat_slot++) begin
        flight_frame[beat_slot] = frame;
        if (flight_valid[beat_slot] && flight_frame_last[beat_slot]) begin
          frame = frame + 1'b1;
        end
      end
      flight_lasts = 4'(frame - frames_out);

      next_frame_word = !u_bench.u_emit.u_read.item_empty
          && u_bench.u_emit.u_read.item_head.frame_end
        && u_bench.u_emit.u_read.beat_index == HIT_WORDS_W'(1);
      last_issued_frame_word = frame_word_q;
      for (int beat_slot = 0; beat_slot < FLIGHT; beat_slot++) begin
        if (flight_valid[beat_slot]) begin
          last_issued_frame_word = flight_type[beat_slot] == WT_FRAME;
        end
      end
    end


    // RAM words seen as the records they hold
    hrl_emit_pkg::frame_summary_t frames_rdata;
    cluster_record_t              record_rdata;

    assign frames_rdata = u_bench.u_emit.u_frames.g_bank[0].u_bank.rdata;
    assign record_rdata = u_bench.u_emit.u_record.rdata;

    // frame items queued for issue, oldest first
    logic [           3:0]            queued_frames;
    logic [ITEM_DEPTH-1:0]            queued_is_frame;
    logic [ITEM_DEPTH-1:0][SEQ_W-1:0] queued_frame;
    logic [ITEM_DEPTH-1:0][SEQ_W-1:0] queued_seq;
    logic [ITEM_DEPTH-1:0]            queued_valid;

    always_comb begin
      logic [SEQ_W-1:0] frame;
      frame = frames_out + SEQ_W'(flight_lasts);
      queued_frames = '0;
      for (int entry = 0; entry < ITEM_DEPTH; entry++) begin
        queued_valid[entry] = 32'(entry) < 32'(u_bench.u_emit.u_read.u_item_fifo.count);
        queued_is_frame[entry] = queued_valid[entry] && u_bench.u_emit.u_read.u_item_fifo.entries[
          (32'(u_bench.u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].frame_end;
        queued_seq[entry] = u_bench.u_emit.u_read.u_item_fifo.entries[
          (32'(u_bench.u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].frame.frame_seq;
        queued_frame[entry] = frame;
        if (queued_is_frame[entry]) begin
          frame = frame + 1'b1;
          queued_frames = queued_frames + 1'b1;
        end
      end
    end

    // frames read by the walker, and the frame queue behind it
    logic [SEQ_W-1:0] frames_read;
    logic [SEQ_W-1:0] frames_summarized;
    logic [SEQ_W-1:0] frames_queued;
    logic [TAG_W-1:0] body_count;

    assign frames_read = frames_out + SEQ_W'(flight_lasts) + SEQ_W'(queued_frames);
    assign frames_summarized = frames_ended - SEQ_W'(u_bench.u_emit.u_stack.summary_push_s1);
    assign frames_queued = frames_summarized - frames_read;
    assign body_count = u_bench.u_emit.u_frames.write_index - u_bench.u_emit.u_frames.read_index;


    always_comb begin
      if (rst_n) begin
        inv_started :
        assert (u_bench.u_emit.u_stack.frames_started == TAG_W'(u_bench.frames_started));
        inv_ended : assert (u_bench.u_emit.u_stack.frames_ended == TAG_W'(frames_ended));
        inv_held :
        assert (u_bench.held_frames == HELD_FRAMES_W'(u_bench.frames_started - frames_out)
                + HELD_FRAMES_W'(u_bench.emit_ctl_frame_done)
                && u_bench.held_frames <= HELD_FRAMES_W'(EMIT_FRAMES));
        inv_done : assert (u_bench.emit_ctl_frame_done == last_beat_q);
        if (u_bench.frame_open) begin
          inv_walk_seq :
          assert (u_bench.u_emit.u_stack.walk_desc.frame_seq == u_bench.frames_started - 1'b1);
        end
        if (u_bench.u_emit.u_stack.summary_push_s1) begin
          inv_summary_seq :
          assert (u_bench.u_emit.u_stack.summary_s1.frame_seq == frames_ended - 1'b1);
        end

        // output path
        inv_outstanding :
        assert (32'(u_bench.u_emit.u_read.outstanding)
                == 32'(u_bench.u_emit.u_read.beat_valid_s1)
                + 32'(u_bench.u_emit.u_axis.u_skid_fifo.count)
                + 32'(u_bench.u_emit.u_axis.out_valid));
        inv_skid_count :
        assert (32'(u_bench.u_emit.u_axis.u_skid_fifo.count) <= SKID_DEPTH
                && (u_bench.u_emit.u_axis.out_valid
                || u_bench.u_emit.u_axis.u_skid_fifo.count == '0));
        inv_skid_ptr :
        assert (u_bench.u_emit.u_axis.u_skid_fifo.write_ptr
                == 1'(u_bench.u_emit.u_axis.u_skid_fifo.read_ptr
                + u_bench.u_emit.u_axis.u_skid_fifo.count));
        if (u_bench.u_emit.u_axis.out_valid) begin
          inv_out_last :
          assert (u_bench.u_emit.u_axis.out_last == u_bench.u_emit.u_axis.out_beat.side.frame_last);
        end
        if (u_bench.u_emit.u_read.item_empty) begin
          inv_beat_empty :
          assert (u_bench.u_emit.u_read.beat_index == '0 && !u_bench.u_emit.u_read.beat_in_record);
        end else if (u_bench.u_emit.u_read.item_head.frame_end
            || u_bench.u_emit.u_read.beat_in_record) begin
          inv_beat_index : assert (u_bench.u_emit.u_read.beat_index <= HIT_WORDS_W'(1));
        end
        if (u_bench.u_emit.u_read.beat_in_record) begin
          inv_beat_record :
          assert (!u_bench.u_emit.u_read.item_empty && u_bench.u_emit.u_read.item_head.hit
                  && u_bench.u_emit.u_read.item_head.cluster_end);
        end
        inv_frame_word_next : assert (last_issued_frame_word == next_frame_word);
        // item queue
        inv_item_count :
        assert (32'(u_bench.u_emit.u_read.u_item_fifo.count) <= ITEM_DEPTH
                && u_bench.u_emit.u_read.u_item_fifo.write_ptr
                == 2'(u_bench.u_emit.u_read.u_item_fifo.read_ptr
                + u_bench.u_emit.u_read.u_item_fifo.count));
        // frame queue
        inv_walker_frames :
        assert (u_bench.u_emit.u_read.g_walker.walker_frames == TAG_W'(frames_read));
        inv_frames_count :
        assert (frames_queued <= SEQ_W'(EMIT_FRAMES)
                && frames_queued == SEQ_W'(u_bench.u_emit.u_frames.head_count)
                + SEQ_W'(u_bench.u_emit.u_frames.read_s1) + SEQ_W'(body_count));
        inv_head_count :
        assert (32'(u_bench.u_emit.u_frames.head_count) + 32'(u_bench.u_emit.u_frames.read_s1)
                <= 2);
        if (u_bench.u_emit.u_frames.read_s1) begin
          inv_read_seq :
          assert (frames_rdata.frame_seq == frames_read
                  + SEQ_W'(u_bench.u_emit.u_frames.head_count));
        end

        // records carry their type and a zero charge
        if (!hit_seen_s1) begin
          inv_no_hit : assert (!u_bench.cluster_open && u_bench.hit_history == '0 && !hit_seen_s2);
        end else if (!hit_seen_s2) begin
          inv_first_hit :
          assert (u_bench.hit_history == HISTORY'(1) && u_bench.u_emit.u_stack.entry_s1);
        end
        if (hit_seen_s2) begin
          inv_cluster_charge : assert (u_bench.u_emit.u_stack.cluster_charge == '0);
        end
        if (u_bench.u_emit.u_stack.acc_valid_s1) begin
          inv_charge_s1 : assert (u_bench.u_emit.u_stack.charge_s1 == '0 && hit_seen_s1);
        end
        if (u_bench.u_emit.u_stack.acc_valid_s2 || u_bench.u_emit.u_stack.finish_s3) begin
          inv_acc_seen : assert (hit_seen_s2);
        end
        // the clusters in the divider are five cycles apart as their hit events
        inv_acc_s1 :
        assert (u_bench.u_emit.u_stack.acc_valid_s1 == u_bench.hit_history[0]
                && u_bench.u_emit.u_stack.acc_valid_s2 == u_bench.hit_history[1]
                && (!u_bench.u_emit.u_stack.finish_s3 || u_bench.hit_history[2]));
        for (int stage = 0; stage < 10; stage++) begin
          if (u_bench.u_emit.u_stack.u_div.valid_s[stage]) begin
            assert (u_bench.hit_history[3+stage]);
          end
        end
        inv_side_count :
        assert (32'(u_bench.u_emit.u_stack.u_side_fifo.count) == $countones(
            u_bench.u_emit.u_stack.u_div.valid_s
        ) && u_bench.u_emit.u_stack.u_side_fifo.write_ptr ==
            2'(u_bench.u_emit.u_stack.u_side_fifo.read_ptr +
               u_bench.u_emit.u_stack.u_side_fifo.count));
        if (u_bench.u_emit.u_stack.record_write_s4) begin
          inv_record_data :
          assert (u_bench.u_emit.u_stack.record_data_s4.word_type == WT_CLUSTER
                  && u_bench.u_emit.u_stack.record_data_s4.charge == '0);
        end
        if (u_bench.u_emit.u_read.prefetch_pending_s1) begin
          inv_record_read :
          assert (record_rdata.word_type == WT_CLUSTER && record_rdata.charge == '0);
        end
        inv_record_count :
        assert (32'(u_bench.u_emit.u_read.u_record_fifo.count)
                + 32'(u_bench.u_emit.u_read.prefetch_pending_s1) <= RECORD_FIFO_DEPTH
                && u_bench.u_emit.u_read.u_record_fifo.write_ptr
                == 1'(u_bench.u_emit.u_read.u_record_fifo.read_ptr
                + u_bench.u_emit.u_read.u_record_fifo.count));
      end
    end

    for (genvar beat_slot = 0; beat_slot < FLIGHT; beat_slot++) begin : g_flight
      always_comb begin
        if (rst_n) begin
          if (flight_valid[beat_slot]) begin
            inv_flight_last :
            assert (flight_frame_last[beat_slot]
                    == ((beat_slot == 0) ? frame_word_q
                    : flight_type[(beat_slot+FLIGHT-1)%FLIGHT] == WT_FRAME));
            inv_flight_type :
            assert (flight_type[beat_slot] inside {PAYLOAD_TAG, WT_CLUSTER, WT_FRAME, 4'h0});
            if (flight_type[beat_slot] == WT_FRAME) begin
              inv_flight_seq : assert (flight_seq[beat_slot] == flight_frame[beat_slot]);
            end

          end

        end
      end
    end

    for (genvar entry = 0; entry < ITEM_DEPTH; entry++) begin : g_item
      always_comb begin
        if (rst_n) begin
          if (queued_valid[entry]) begin
            inv_item_kind :
            assert (u_bench.u_emit.u_read.u_item_fifo.entries[
                    (32'(u_bench.u_emit.u_read.u_item_fifo.read_ptr)
                        + entry) % ITEM_DEPTH].frame_end
                    != u_bench.u_emit.u_read.u_item_fifo.entries[
                    (32'(u_bench.u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].hit);
          end
          if (queued_is_frame[entry]) begin
            inv_item_seq : assert (queued_seq[entry] == queued_frame[entry]);

          end

        end
      end
    end

    for (genvar entry = 0; entry < 2; entry++) begin : g_head
      always_comb begin
        if (rst_n) begin
          if (32'(entry) < 32'(u_bench.u_emit.u_frames.head_count)) begin
            inv_head_seq :
            assert (u_bench.u_emit.u_frames.head_entries[entry].frame_seq == frames_read
                    + SEQ_W'(entry));

          end

        end
      end
    end

    for (genvar slot = 0; slot < EMIT_FRAMES; slot++) begin : g_body
      hrl_emit_pkg::frame_summary_t body_item;

      assign body_item = u_bench.u_emit.u_frames.g_bank[0].u_bank.mem[slot];

      always_comb begin
        if (rst_n) begin
          if (TAG_W'(6'(slot - 32'(u_bench.u_emit.u_frames.read_index))) < body_count) begin
            inv_body_seq :
            assert (body_item.frame_seq
                    == frames_read + SEQ_W'(u_bench.u_emit.u_frames.head_count)
                    + SEQ_W'(u_bench.u_emit.u_frames.read_s1)
                    + SEQ_W'(6'(slot - 32'(u_bench.u_emit.u_frames.read_index))));
          end

        end
      end
    end

    for (genvar entry = 0; entry < 4; entry++) begin : g_side
      always_comb begin
        if (rst_n) begin
          if (32'(entry) < 32'(u_bench.u_emit.u_stack.u_side_fifo.count)) begin
            inv_side_charge :
            assert (u_bench.u_emit.u_stack.u_side_fifo.entries[
                    (32'(u_bench.u_emit.u_stack.u_side_fifo.read_ptr) + entry) % 4].charge == '0);
          end

        end
      end
    end

    for (genvar slot = 0; slot < RECORD_RING_DEPTH; slot++) begin : g_record_ring
      cluster_record_t ring_record;

      assign ring_record = u_bench.u_emit.u_record.mem[slot];

      always_comb begin
        if (rst_n) begin
          if (7'(u_bench.u_emit.u_stack.records_written - u_bench.u_emit.u_read.prefetch_count)
        >= 7'(RECORD_RING_DEPTH)
        || 7'(6'(slot - 32'(u_bench.u_emit.u_read.prefetch_count)))
        < 7'(u_bench.u_emit.u_stack.records_written - u_bench.u_emit.u_read.prefetch_count)) begin
            inv_record_ring :
            assert (ring_record.word_type == WT_CLUSTER && ring_record.charge == '0);
          end

        end
      end
    end

    for (genvar entry = 0; entry < RECORD_FIFO_DEPTH; entry++) begin : g_record_fifo
      always_comb begin
        if (rst_n) begin
          if (32'(entry) < 32'(u_bench.u_emit.u_read.u_record_fifo.count)) begin
            inv_record_fifo :
            assert (u_bench.u_emit.u_read.u_record_fifo.entries[
                    (32'(u_bench.u_emit.u_read.u_record_fifo.read_ptr)
                        + entry) % RECORD_FIFO_DEPTH].word_type
                    == WT_CLUSTER
                    && u_bench.u_emit.u_read.u_record_fifo.entries[
                    (32'(u_bench.u_emit.u_read.u_record_fifo.read_ptr)
                        + entry) % RECORD_FIFO_DEPTH].charge
                    == '0);
          end

        end
      end
    end


    // the watched frame's record, through every queue on its way out
    if (CHECKS == 1) begin : g_record_invariants
      // the watched frame's summary, as every queue must hold it
      hrl_emit_pkg::frame_summary_t watch_summary;
      logic                         watch_queued;

      assign watch_summary = summary_of(watch_desc, watch_clusters);

      assign watch_queued  = watch_picked && !window_done;

      // the watched frame's place in the frame queue RAM, if it is there
      logic                         [SEQ_W-1:0] watch_body_offset;
      hrl_emit_pkg::frame_summary_t             watch_body_item;

      assign watch_body_offset = watch_seq - frames_read
          - SEQ_W'(u_bench.u_emit.u_frames.head_count)
      - SEQ_W'(u_bench.u_emit.u_frames.read_s1);
      assign watch_body_item = u_bench.u_emit.u_frames.g_bank[0].u_bank.mem[
      EMIT_FRAMES_W'(u_bench.u_emit.u_frames.read_index) + EMIT_FRAMES_W'(watch_body_offset)];

      always_comb begin
        if (rst_n) begin
          if (u_bench.frame_open) begin
            inv_walk_desc :
            assert (u_bench.u_emit.u_stack.walk_desc == u_bench.frame_desc
                    && u_bench.u_emit.u_stack.walk_clusters == u_bench.frame_clusters
                    && u_bench.frame_desc.frame_seq == u_bench.frames_started - 1'b1);
          end
          if (u_bench.frame_open && u_bench.frame_desc.abort) begin
            inv_walk_abort : assert (u_bench.frame_desc.hits == '0);
          end
          inv_frame_hits :
          assert (u_bench.frame_clusters <= u_bench.hits_sent
                  && (!u_bench.frame_open || (u_bench.hits_sent <= u_bench.frame_desc.hits
                  && u_bench.frame_desc.hits <= HIT_COUNT_W'(MAX_HITS))));
          if (!u_bench.frame_open || u_bench.hits_sent == '0
              || u_bench.hits_sent == u_bench.frame_desc.hits) begin
            inv_cluster_closed : assert (!u_bench.cluster_open);
          end
          if (u_bench.cluster_open) begin
            inv_cluster_open : assert (u_bench.frame_clusters != '0);
          end
          if (!u_bench.cluster_open) begin
            inv_first_closed : assert (!u_bench.first_open);
          end

          // the watched frame
          if (watch_picked) begin
            inv_watch_desc :
            assert (watch_desc.frame_seq == watch_seq
                    && watch_desc.hits <= HIT_COUNT_W'(MAX_HITS)
                    && (!watch_desc.abort || watch_desc.hits == '0)
                    && watch_clusters <= watch_recorded
                    && watch_recorded <= watch_desc.hits);
            if (watch_walking) begin
              inv_watch_walking :
              assert (u_bench.frame_open && watch_seq == u_bench.frames_started - 1'b1);
            end else if (!window_done) begin
              inv_watch_walked :
              assert (!u_bench.frame_open || watch_seq != u_bench.frames_started - 1'b1);
            end
          end else begin
            inv_watch_idle :
            assert (!watch_walking && !window_done && watch_recorded == '0 && watch_clusters == '0);
          end
          if (watch_walking) begin
            inv_watch_frame :
            assert (u_bench.frame_desc == watch_desc && u_bench.hits_sent == watch_recorded
                    && u_bench.frame_clusters == watch_clusters);
          end else if (watch_picked) begin
            inv_watch_complete : assert (watch_recorded == watch_desc.hits);
          end
          if (watch_queued) begin
            inv_watch_pending :
            assert (SEQ_W'(watch_seq - frames_out) < SEQ_W'(u_bench.frames_started - frames_out));
          end
          if (u_bench.u_emit.u_stack.summary_push_s1 && watch_queued
          && frames_ended - 1'b1 == watch_seq) begin
            inv_watch_summary : assert (u_bench.u_emit.u_stack.summary_s1 == watch_summary);
          end
          if (watch_queued && watch_body_offset < SEQ_W'(body_count)) begin
            inv_body_watch : assert (watch_body_item == watch_summary);
          end
          if (u_bench.u_emit.u_frames.read_s1 && watch_queued
          && frames_read + SEQ_W'(u_bench.u_emit.u_frames.head_count) == watch_seq) begin
            inv_watch_read : assert (frames_rdata == watch_summary);
          end
        end
      end

      for (genvar beat_slot = 0; beat_slot < FLIGHT; beat_slot++) begin : g_flight_watch
        always_comb begin
          if (rst_n && flight_valid[beat_slot]) begin
            if (watch_queued && flight_frame[beat_slot] == watch_seq) begin
              if (flight_type[beat_slot] == WT_FRAME) begin
                inv_flight_watch : assert (flight_data[beat_slot] == expect_frame[127:64]);
              end
              if (flight_frame_last[beat_slot]) begin
                inv_flight_watch_last :
                assert (flight_data[beat_slot] == expect_frame[63:0]
                        && flight_hits[beat_slot] == watch_desc.hits
                        && flight_segments[beat_slot]
                        == watch_desc.payload_segments);
              end
            end
          end
        end
      end

      for (genvar entry = 0; entry < ITEM_DEPTH; entry++) begin : g_item_watch
        always_comb begin
          if (rst_n) begin
            if (queued_is_frame[entry] && watch_queued && queued_frame[entry] == watch_seq) begin
              inv_item_watch :
              assert (u_bench.u_emit.u_read.u_item_fifo.entries[
                      (32'(u_bench.u_emit.u_read.u_item_fifo.read_ptr)
                          + entry) % ITEM_DEPTH].frame == watch_summary);
            end
          end
        end
      end

      for (genvar entry = 0; entry < 2; entry++) begin : g_head_watch
        always_comb begin
          if (rst_n && 32'(entry) < 32'(u_bench.u_emit.u_frames.head_count)) begin
            if (watch_queued && frames_read + SEQ_W'(entry) == watch_seq) begin
              inv_head_watch :
              assert (u_bench.u_emit.u_frames.head_entries[entry] == watch_summary);
            end
          end
        end
      end
    end
  end

endmodule
