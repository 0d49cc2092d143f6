module hrl_emit_formal
  import hrl_pkg::*;
#(
    // 0: frame order, proven with the invariants below; 1: also the watched frame's record,
    // proven likewise; 2: also the order of the watched frame's hits and clusters, bounded
    parameter int unsigned CHECKS = 0,
    // directed run of one watched frame for reachability: 1 up to its second side, 2 up to
    // its frame record
    parameter int unsigned COVER_SCENARIO = 0
) (
    input logic                            clk,
    input logic                            env_start,
    input frame_desc_t                     env_desc,
    input logic                            env_watch,
    input logic                            env_hit,
    input logic                            env_close_first,
    input logic                            env_second,
    input logic                            env_close,
    input logic                            env_collision,
    input logic          [HIT_WORDS_W-1:0] env_words,
    input payload_addr_t                   env_payload_start,
    input logic                            env_end,
    input logic                            m_axis_tready
);

  localparam int unsigned OUT_W = AXIS_OUT_F_W;
  localparam int unsigned LIN_W = SEGMENT_W + SEGMENT_ADDR_W;
  localparam int unsigned PAYLOAD_WORDS = PAYLOAD_SEGMENTS * SEGMENT_WORDS;
  localparam int unsigned WORD_INDEX_W = 3;
  localparam int unsigned WATCH_WORDS = MAX_HITS * HIT_WORDS_MAX;
  localparam int unsigned GAP_W = 3;
  localparam int unsigned HELD_FRAMES_W = EMIT_FRAMES_W + 1;
  localparam int unsigned HELD_STACK_W = STACK_RING_ADDR_W + 1;
  localparam int unsigned HELD_RECORDS_W = RECORD_RING_ADDR_W + 1;
  localparam int unsigned TAG_W = hrl_emit_pkg::FRAME_TAG_W;
  localparam logic [3:0] PAYLOAD_TAG = 4'hA;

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

  function automatic logic [LIN_W-1:0] ring_sub(input logic [LIN_W-1:0] word,
                                                input logic [LIN_W-1:0] base);
    logic [LIN_W:0] difference;
    difference = {1'b0, word} - {1'b0, base};
    if (word < base) begin
      difference = difference + (LIN_W + 1)'(PAYLOAD_WORDS);
    end
    return difference[LIN_W-1:0];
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

  // emit under test
  logic                                 walk_emit_frame_start;
  frame_desc_t                          walk_emit_frame;
  logic                                 walk_emit_hit_valid;
  walk_hit_t                            walk_emit_hit;
  logic                                 walk_emit_frame_end;
  logic                                 emit_hitbuf_word_en;
  payload_addr_t                        emit_hitbuf_word_addr;
  logic          [       AXIS_IN_W-1:0] hitbuf_emit_word_rdata;
  logic          [           OUT_W-1:0] m_axis_tdata;
  logic                                 m_axis_tvalid;
  logic                                 m_axis_tlast;
  logic                                 emit_ctl_frame_done;
  logic          [     HIT_COUNT_W-1:0] emit_ctl_frame_hits;
  logic          [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments;
  logic                                 emit_ctl_cluster_sent;
  logic                                 emit_ctl_cluster_collision;

  hrl_emit #(
      .BUILD(BUILD_F)
  ) u_emit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .walk_emit_frame_start     (walk_emit_frame_start),
      .walk_emit_frame           (walk_emit_frame),
      .walk_emit_hit_valid       (walk_emit_hit_valid),
      .walk_emit_hit             (walk_emit_hit),
      .walk_emit_frame_end       (walk_emit_frame_end),
      .emit_hitbuf_word_en       (emit_hitbuf_word_en),
      .emit_hitbuf_word_addr     (emit_hitbuf_word_addr),
      .hitbuf_emit_word_rdata    (hitbuf_emit_word_rdata),
      .m_axis_tdata              (m_axis_tdata),
      .m_axis_tvalid             (m_axis_tvalid),
      .m_axis_tready             (m_axis_tready),
      .m_axis_tlast              (m_axis_tlast),
      .emit_ctl_frame_done       (emit_ctl_frame_done),
      .emit_ctl_frame_hits       (emit_ctl_frame_hits),
      .emit_ctl_frame_segments   (emit_ctl_frame_segments),
      .emit_ctl_cluster_sent     (emit_ctl_cluster_sent),
      .emit_ctl_cluster_collision(emit_ctl_cluster_collision)
  );

  // payload: every word holds its own address
  always_ff @(posedge clk) begin
    if (emit_hitbuf_word_en) begin
      hitbuf_emit_word_rdata <= {PAYLOAD_TAG, (AXIS_IN_W - 4 - LIN_W)'(0), emit_hitbuf_word_addr};
    end
  end

  // walk side
  logic         [         SEQ_W-1:0] frames_started;
  logic                              frame_open;
  frame_desc_t                       frame_desc;
  logic         [   HIT_COUNT_W-1:0] hits_sent;
  logic         [   HIT_COUNT_W-1:0] frame_clusters;
  logic         [         GAP_W-1:0] since_start;
  logic         [         GAP_W-1:0] since_hit;
  logic                              cluster_open;
  logic                              first_open;
  logic                              hit_ready;
  logic         [ HELD_FRAMES_W-1:0] held_frames;
  logic         [  HELD_STACK_W-1:0] held_stack;
  logic         [HELD_RECORDS_W-1:0] held_records;
  payload_ptr_t                      hit_ptr;
  logic                              watch_pick;
  logic                              watch_walking;
  logic         [         LIN_W-1:0] watch_start;

  hrl_emit_walk_env u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .env_start            (env_start),
      .env_desc             (env_desc),
      .env_hit              (env_hit),
      .env_close_first      (env_close_first),
      .env_second           (env_second),
      .env_close            (env_close),
      .env_collision        (env_collision),
      .env_ptr              (hit_ptr),
      .env_end              (env_end),
      .emit_ctl_frame_done  (emit_ctl_frame_done),
      .emit_ctl_frame_hits  (emit_ctl_frame_hits),
      .walk_emit_frame_start(walk_emit_frame_start),
      .walk_emit_frame      (walk_emit_frame),
      .walk_emit_hit_valid  (walk_emit_hit_valid),
      .walk_emit_hit        (walk_emit_hit),
      .walk_emit_frame_end  (walk_emit_frame_end),
      .frames_started       (frames_started),
      .frame_open           (frame_open),
      .frame_desc           (frame_desc),
      .hits_sent            (hits_sent),
      .frame_clusters       (frame_clusters),
      .since_start          (since_start),
      .since_hit            (since_hit),
      .cluster_open         (cluster_open),
      .first_open           (first_open),
      .hit_ready            (hit_ready),
      .held_frames          (held_frames),
      .held_stack           (held_stack),
      .held_records         (held_records)
  );

  // the watched frame's hit v starts at word 8v of the window
  assign watch_start   = ring_add(watch_base, LIN_W'({hits_sent[HIT_W-1:0], 3'b000}));
  assign hit_ptr.words = env_words;
  assign hit_ptr.start = watch_walking ? payload_addr_t'(watch_start) : env_payload_start;

  // hits of other frames stay outside the watched window
  always_comb begin
    assume (env_words >= HIT_WORDS_W'(2) && env_words <= HIT_WORDS_W'(HIT_WORDS_MAX));
    assume (env_payload_start.segment < SEGMENT_W'(PAYLOAD_SEGMENTS));
    if (!watch_walking) begin
      assume (ring_sub(env_payload_start, watch_base) >= LIN_W'(WATCH_WORDS));
      assume (ring_sub(env_payload_start, watch_base) <= LIN_W'(PAYLOAD_WORDS - 32'(env_words)));
    end
  end

  // watched frame, recorded as the walk hands it over
  logic                          watch_picked;
  logic        [      SEQ_W-1:0] watch_seq;
  frame_desc_t                   watch_desc;
  logic        [HIT_COUNT_W-1:0] watch_recorded;
  logic        [HIT_COUNT_W-1:0] watch_clusters;
  watch_hit_t  [   MAX_HITS-1:0] watch_hits;

  assign watch_pick = walk_emit_frame_start && env_watch && !watch_picked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_picked   <= 1'b0;
      watch_walking  <= 1'b0;
      watch_recorded <= '0;
      watch_clusters <= '0;
    end else begin
      if (watch_pick) begin
        watch_picked  <= 1'b1;
        watch_walking <= !walk_emit_frame_end;
      end else if (walk_emit_frame_end) begin
        watch_walking <= 1'b0;
      end
      if (watch_walking && walk_emit_hit_valid) begin
        watch_recorded <= watch_recorded + 1'b1;
        watch_clusters <= watch_clusters + HIT_COUNT_W'(walk_emit_hit.entry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_pick) begin
      watch_seq  <= frames_started;
      watch_desc <= walk_emit_frame;
    end
    if (watch_walking && walk_emit_hit_valid) begin
      watch_hits[hits_sent[HIT_W-1:0]] <= '{
          end_first: walk_emit_hit.end_first,
          end_cluster: walk_emit_hit.end_cluster,
          collision: walk_emit_hit.collision,
          words: walk_emit_hit.ptr.words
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

  assign beat = m_axis_tvalid && m_axis_tready;
  assign beat_word = ring_sub(m_axis_tdata[LIN_W-1:0], watch_base);
  assign beat_payload = m_axis_tdata[63:60] == PAYLOAD_TAG && m_axis_tdata[59:LIN_W] == '0
      && m_axis_tdata[LIN_W-1:SEGMENT_ADDR_W] < SEGMENT_W'(PAYLOAD_SEGMENTS);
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
      frames_out   <= frames_out + SEQ_W'(m_axis_tlast);
      frame_word_q <= m_axis_tdata[63:60] == WT_FRAME;
      if (window && m_axis_tlast) begin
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
      expect_kind <= (walk_emit_frame.hits == '0) ? EXPECT_FRAME_0 : EXPECT_HIT;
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
      stall_q        <= m_axis_tvalid && !m_axis_tready;
      last_beat_q    <= beat && m_axis_tlast;
      watch_last_q   <= window && beat && m_axis_tlast;
      watch_record_q <= window && beat && expect_kind == EXPECT_RECORD_1;
    end
  end

  always_ff @(posedge clk) begin
    stall_data_q      <= m_axis_tdata;
    stall_last_q      <= m_axis_tlast;
    watch_collision_q <= watch_hits[expect_entry[HIT_W-1:0]].collision;
  end

  // frame checks
  frame_record_t beat_frame;

  assign beat_frame = {m_axis_tdata, 64'd0};

  always_comb begin
    if (rst_n) begin
      if (stall_q) begin
        hold_valid : assert (m_axis_tvalid);
        hold_data : assert (m_axis_tdata == stall_data_q && m_axis_tlast == stall_last_q);
      end

      frame_done_pulse : assert (emit_ctl_frame_done == last_beat_q);

      if (beat) begin
        // frames leave in the order they started, each closed by its frame record
        frame_last : assert (m_axis_tlast == frame_word_q);
        if (m_axis_tdata[63:60] == WT_FRAME) begin
          frame_order : assert (beat_frame.frame_seq == frames_out);
        end
      end

    end
  end

  // the watched frame's record
  if (CHECKS != 0) begin : g_record_checks
    always_comb begin
      if (rst_n) begin
        if (window && beat && m_axis_tdata[63:60] == WT_FRAME) begin
          frame_record : assert (m_axis_tdata == expect_frame[127:64]);
        end
        if (window && beat && m_axis_tlast) begin
          frame_record_last : assert (m_axis_tdata == expect_frame[63:0]);
        end
        if (watch_last_q) begin
          frame_done_hits :
          assert (emit_ctl_frame_hits == watch_desc.hits
                  && emit_ctl_frame_segments == watch_desc.payload_segments);
        end
      end
    end
  end

  // cluster checks
  cluster_record_t beat_record;

  assign beat_record = {m_axis_tdata, 64'd0};

  if (CHECKS == 2) begin : g_cluster_checks
    always_comb begin
      if (rst_n) begin
        if (emit_hitbuf_word_en) begin
          payload_read_segment :
          assert (emit_hitbuf_word_addr.segment < SEGMENT_W'(PAYLOAD_SEGMENTS));
        end

        if (watch_record_q) begin
          cluster_sent :
          assert (emit_ctl_cluster_sent && emit_ctl_cluster_collision == watch_collision_q);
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
                      && HIT_WORDS_W'(beat_index) == expect_word && !m_axis_tlast);
            end
            EXPECT_RECORD_0: begin
              record_after_hits :
              assert (beat_record.word_type == WT_CLUSTER
                      && beat_record.reserved_a == '0
                      && beat_record.reserved_b == 1'b0 && !m_axis_tlast);
              record_count :
              assert (cluster_known
                      && beat_record.hit_count == 11'(cluster_size)
                      && beat_record.collision
                      == watch_hits[expect_entry[HIT_W-1:0]].collision);
            end
            EXPECT_RECORD_1: begin
              record_second : assert (m_axis_tdata[63:32] == '0 && !m_axis_tlast);
            end
            EXPECT_FRAME_0: begin
              frame_after_clusters : assert (m_axis_tdata[63:60] == WT_FRAME);
            end
            EXPECT_FRAME_1: begin
              frame_closes : assert (m_axis_tlast);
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
      assume (m_axis_tready && env_watch && env_words == HIT_WORDS_W'(2));
      assume (!env_start || frames_started == '0);
      assume (env_desc.hits == HIT_COUNT_W'(3) && !env_desc.abort && watch_base == LIN_W'(40));
      assume (!hit_ready || env_hit);
      assume (env_end && env_second);
      assume (env_close_first == (hits_sent == '0) && env_close == (hits_sent == HIT_COUNT_W'(1)));
      assume (env_collision == (hits_sent == HIT_COUNT_W'(2)));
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
    localparam int unsigned INFLIGHT = SKID_DEPTH + 2;

    localparam int unsigned HISTORY = 16;

    logic [  SEQ_W-1:0] frames_ended;
    logic               hit_seen_s1;
    logic               hit_seen_s2;
    logic [HISTORY-1:0] hit_history;

    assign frames_ended = frames_started - SEQ_W'(frame_open);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_seen_s1 <= 1'b0;
        hit_seen_s2 <= 1'b0;
        hit_history <= '0;
      end else begin
        hit_seen_s1 <= hit_seen_s1 || walk_emit_hit_valid;
        hit_seen_s2 <= hit_seen_s1;
        hit_history <= {hit_history[HISTORY-2:0], walk_emit_hit_valid};
      end
    end

    // beats between issue and the port, oldest first
    logic [INFLIGHT-1:0]                       flight_valid;
    logic [INFLIGHT-1:0][                 3:0] flight_type;
    logic [INFLIGHT-1:0]                       flight_frame_last;
    logic [INFLIGHT-1:0][           SEQ_W-1:0] flight_seq;
    logic [INFLIGHT-1:0][           SEQ_W-1:0] flight_frame;
    logic [INFLIGHT-1:0][           OUT_W-1:0] flight_data;
    logic [INFLIGHT-1:0][     HIT_COUNT_W-1:0] flight_hits;
    logic [INFLIGHT-1:0][FRAME_SEGMENTS_W-1:0] flight_segments;
    logic [         3:0]                       flight_lasts;
    logic                                      next_frame_word;
    logic                                      last_issued_frame_word;

    always_comb begin
      int unsigned position;
      logic [SEQ_W-1:0] frame;
      flight_valid      = '0;
      flight_type       = '0;
      flight_frame_last = '0;
      flight_seq        = '0;
      flight_frame      = '0;
      flight_data       = '0;
      flight_hits       = '0;
      flight_segments   = '0;
      position          = 0;
      if (u_emit.u_axis.out_valid) begin
        flight_valid[0]      = 1'b1;
        flight_type[0]       = u_emit.u_axis.out_beat.data[63:60];
        flight_frame_last[0] = u_emit.u_axis.out_beat.side.frame_last;
        flight_seq[0]        = u_emit.u_axis.out_beat.data[47:32];
        flight_data[0]       = u_emit.u_axis.out_beat.data;
        flight_hits[0]       = u_emit.u_axis.out_beat.side.hits;
        flight_segments[0]   = u_emit.u_axis.out_beat.side.payload_segments;
        position             = 1;
      end
      for (int entry = 0; entry < SKID_DEPTH; entry++) begin
        if (32'(entry) < 32'(u_emit.u_axis.u_skid_fifo.count)) begin
          flight_valid[position] = 1'b1;
          flight_type[position] = u_emit.u_axis.u_skid_fifo.entries[
            (32'(u_emit.u_axis.u_skid_fifo.read_ptr) + entry) % SKID_DEPTH].data[63:60];
          flight_frame_last[position] = u_emit.u_axis.u_skid_fifo.entries[
            (32'(u_emit.u_axis.u_skid_fifo.read_ptr) + entry) % SKID_DEPTH].side.frame_last;
          flight_seq[position] = u_emit.u_axis.u_skid_fifo.entries[
            (32'(u_emit.u_axis.u_skid_fifo.read_ptr) + entry) % SKID_DEPTH].data[47:32];
          flight_data[position] = u_emit.u_axis.u_skid_fifo.entries[
            (32'(u_emit.u_axis.u_skid_fifo.read_ptr) + entry) % SKID_DEPTH].data;
          flight_hits[position] = u_emit.u_axis.u_skid_fifo.entries[
            (32'(u_emit.u_axis.u_skid_fifo.read_ptr) + entry) % SKID_DEPTH].side.hits;
          flight_segments[position] = u_emit.u_axis.u_skid_fifo.entries[
            (32'(u_emit.u_axis.u_skid_fifo.read_ptr) + entry) % SKID_DEPTH].side.payload_segments;
          position++;
        end
      end
      if (u_emit.u_read.beat_valid_s1) begin
        flight_valid[position] = 1'b1;
        flight_type[position] = u_emit.u_read.read_axis_data[63:60];
        flight_frame_last[position] = u_emit.u_read.beat_side_s1.frame_last;
        flight_seq[position] = u_emit.u_read.read_axis_data[47:32];
        flight_data[position] = u_emit.u_read.read_axis_data;
        flight_hits[position] = u_emit.u_read.beat_side_s1.hits;
        flight_segments[position] = u_emit.u_read.beat_side_s1.payload_segments;
        position++;
      end

      frame = frames_out;
      for (int beat_slot = 0; beat_slot < INFLIGHT; beat_slot++) begin
        flight_frame[beat_slot] = frame;
        if (flight_valid[beat_slot] && flight_frame_last[beat_slot]) begin
          frame = frame + 1'b1;
        end
      end
      flight_lasts = 4'(frame - frames_out);

      next_frame_word = !u_emit.u_read.item_empty && u_emit.u_read.item_head.frame_end
        && u_emit.u_read.beat_index == HIT_WORDS_W'(1);
      last_issued_frame_word = frame_word_q;
      for (int beat_slot = 0; beat_slot < INFLIGHT; beat_slot++) begin
        if (flight_valid[beat_slot]) begin
          last_issued_frame_word = flight_type[beat_slot] == WT_FRAME;
        end
      end
    end


    // RAM words seen as the records they hold
    hrl_emit_pkg::frame_summary_t frames_rdata;
    cluster_record_t              record_rdata;

    assign frames_rdata = u_emit.u_frames.g_bank[0].u_bank.rdata;
    assign record_rdata = u_emit.u_record.rdata;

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
        queued_valid[entry] = 32'(entry) < 32'(u_emit.u_read.u_item_fifo.count);
        queued_is_frame[entry] = queued_valid[entry] && u_emit.u_read.u_item_fifo.entries[
          (32'(u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].frame_end;
        queued_seq[entry] = u_emit.u_read.u_item_fifo.entries[
          (32'(u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].frame.frame_seq;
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
    assign frames_summarized = frames_ended - SEQ_W'(u_emit.u_stack.summary_push_s1);
    assign frames_queued = frames_summarized - frames_read;
    assign body_count = u_emit.u_frames.write_index - u_emit.u_frames.read_index;


    always_comb begin
      if (rst_n) begin
        inv_started : assert (u_emit.u_stack.frames_started == TAG_W'(frames_started));
        inv_ended : assert (u_emit.u_stack.frames_ended == TAG_W'(frames_ended));
        inv_held :
        assert (held_frames == HELD_FRAMES_W'(frames_started - frames_out)
                + HELD_FRAMES_W'(emit_ctl_frame_done)
                && held_frames <= HELD_FRAMES_W'(EMIT_FRAMES));
        inv_done : assert (emit_ctl_frame_done == last_beat_q);
        if (frame_open) begin
          inv_walk_seq : assert (u_emit.u_stack.walk_desc.frame_seq == frames_started - 1'b1);
        end
        if (u_emit.u_stack.summary_push_s1) begin
          inv_summary_seq : assert (u_emit.u_stack.summary_s1.frame_seq == frames_ended - 1'b1);
        end

        // output path
        inv_outstanding :
        assert (32'(u_emit.u_read.outstanding)
                == 32'(u_emit.u_read.beat_valid_s1)
                + 32'(u_emit.u_axis.u_skid_fifo.count)
                + 32'(u_emit.u_axis.out_valid));
        inv_skid_count :
        assert (32'(u_emit.u_axis.u_skid_fifo.count) <= SKID_DEPTH
                && (u_emit.u_axis.out_valid
                || u_emit.u_axis.u_skid_fifo.count == '0));
        inv_skid_ptr :
        assert (u_emit.u_axis.u_skid_fifo.write_ptr
                == 1'(u_emit.u_axis.u_skid_fifo.read_ptr
                + u_emit.u_axis.u_skid_fifo.count));
        if (u_emit.u_axis.out_valid) begin
          inv_out_last : assert (u_emit.u_axis.out_last == u_emit.u_axis.out_beat.side.frame_last);
        end
        if (u_emit.u_read.item_empty) begin
          inv_beat_empty : assert (u_emit.u_read.beat_index == '0 && !u_emit.u_read.beat_in_record);
        end else if (u_emit.u_read.item_head.frame_end || u_emit.u_read.beat_in_record) begin
          inv_beat_index : assert (u_emit.u_read.beat_index <= HIT_WORDS_W'(1));
        end
        if (u_emit.u_read.beat_in_record) begin
          inv_beat_record :
          assert (!u_emit.u_read.item_empty && u_emit.u_read.item_head.hit
                  && u_emit.u_read.item_head.cluster_end);
        end
        inv_frame_word_next : assert (last_issued_frame_word == next_frame_word);
        // item queue
        inv_item_count :
        assert (32'(u_emit.u_read.u_item_fifo.count) <= ITEM_DEPTH
                && u_emit.u_read.u_item_fifo.write_ptr
                == 2'(u_emit.u_read.u_item_fifo.read_ptr
                + u_emit.u_read.u_item_fifo.count));
        // frame queue
        inv_walker_frames : assert (u_emit.u_read.g_walker.walker_frames == TAG_W'(frames_read));
        inv_frames_count :
        assert (frames_queued <= SEQ_W'(EMIT_FRAMES)
                && frames_queued == SEQ_W'(u_emit.u_frames.head_count)
                + SEQ_W'(u_emit.u_frames.read_s1) + SEQ_W'(body_count));
        inv_head_count :
        assert (32'(u_emit.u_frames.head_count) + 32'(u_emit.u_frames.read_s1) <= 2);
        if (u_emit.u_frames.read_s1) begin
          inv_read_seq :
          assert (frames_rdata.frame_seq == frames_read + SEQ_W'(u_emit.u_frames.head_count));
        end

        // records carry their type and a zero charge
        if (!hit_seen_s1) begin
          inv_no_hit : assert (!cluster_open && hit_history == '0 && !hit_seen_s2);
        end else if (!hit_seen_s2) begin
          inv_first_hit : assert (hit_history == HISTORY'(1) && u_emit.u_stack.entry_s1);
        end
        if (hit_seen_s2) begin
          inv_cluster_charge : assert (u_emit.u_stack.cluster_charge == '0);
        end
        if (u_emit.u_stack.acc_valid_s1) begin
          inv_charge_s1 : assert (u_emit.u_stack.charge_s1 == '0 && hit_seen_s1);
        end
        if (u_emit.u_stack.acc_valid_s2 || u_emit.u_stack.finish_s3) begin
          inv_acc_seen : assert (hit_seen_s2);
        end
        // hit events are five cycles apart, and so are the clusters in the divider
        for (int age = 0; age < HISTORY; age++) begin
          for (
              int later = age + 1; later < HISTORY && later < age + WALK_SLOT_CYCLES; later++
          ) begin
            if (hit_history[age]) begin
              assert (!hit_history[later]);
            end
          end
        end
        for (int age = 0; age < 6; age++) begin
          if (hit_history[age] && (hit_history[5:0] & 6'((1 << age) - 1)) == '0) begin
            assert (since_hit == GAP_W'(age + 1));
          end
        end
        if (hit_history[5:0] == '0) begin
          inv_since_none : assert (since_hit == '1);
        end
        inv_acc_s1 :
        assert (u_emit.u_stack.acc_valid_s1 == hit_history[0]
                && u_emit.u_stack.acc_valid_s2 == hit_history[1]
                && (!u_emit.u_stack.finish_s3 || hit_history[2]));
        for (int stage = 0; stage < 10; stage++) begin
          if (u_emit.u_stack.u_div.valid_s[stage]) begin
            assert (hit_history[3+stage]);
          end
        end
        inv_side_count :
        assert (32'(u_emit.u_stack.u_side_fifo.count) == $countones(
            u_emit.u_stack.u_div.valid_s
        ) && u_emit.u_stack.u_side_fifo.write_ptr ==
            2'(u_emit.u_stack.u_side_fifo.read_ptr + u_emit.u_stack.u_side_fifo.count));
        if (u_emit.u_stack.record_write_s4) begin
          inv_record_data :
          assert (u_emit.u_stack.record_data_s4.word_type == WT_CLUSTER
                  && u_emit.u_stack.record_data_s4.charge == '0);
        end
        if (u_emit.u_read.prefetch_pending_s1) begin
          inv_record_read :
          assert (record_rdata.word_type == WT_CLUSTER && record_rdata.charge == '0);
        end
        inv_record_count :
        assert (32'(u_emit.u_read.u_record_fifo.count)
                + 32'(u_emit.u_read.prefetch_pending_s1) <= RECORD_FIFO_DEPTH
                && u_emit.u_read.u_record_fifo.write_ptr
                == 1'(u_emit.u_read.u_record_fifo.read_ptr
                + u_emit.u_read.u_record_fifo.count));
      end
    end

    for (genvar beat_slot = 0; beat_slot < INFLIGHT; beat_slot++) begin : g_flight
      always_comb begin
        if (rst_n) begin
          if (flight_valid[beat_slot]) begin
            inv_flight_last :
            assert (flight_frame_last[beat_slot]
                    == ((beat_slot == 0) ? frame_word_q
                    : flight_type[(beat_slot+INFLIGHT-1)%INFLIGHT] == WT_FRAME));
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
            assert (u_emit.u_read.u_item_fifo.entries[
                    (32'(u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].frame_end
                    != u_emit.u_read.u_item_fifo.entries[
                    (32'(u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].hit);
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
          if (32'(entry) < 32'(u_emit.u_frames.head_count)) begin
            inv_head_seq :
            assert (u_emit.u_frames.head_entries[entry].frame_seq == frames_read + SEQ_W'(entry));

          end

        end
      end
    end

    for (genvar slot = 0; slot < EMIT_FRAMES; slot++) begin : g_body
      hrl_emit_pkg::frame_summary_t body_item;

      assign body_item = u_emit.u_frames.g_bank[0].u_bank.mem[slot];

      always_comb begin
        if (rst_n) begin
          if (TAG_W'(6'(slot - 32'(u_emit.u_frames.read_index))) < body_count) begin
            inv_body_seq :
            assert (body_item.frame_seq
                    == frames_read + SEQ_W'(u_emit.u_frames.head_count)
                    + SEQ_W'(u_emit.u_frames.read_s1)
                    + SEQ_W'(6'(slot - 32'(u_emit.u_frames.read_index))));
          end

        end
      end
    end

    for (genvar entry = 0; entry < 4; entry++) begin : g_side
      always_comb begin
        if (rst_n) begin
          if (32'(entry) < 32'(u_emit.u_stack.u_side_fifo.count)) begin
            inv_side_charge :
            assert (u_emit.u_stack.u_side_fifo.entries[
                    (32'(u_emit.u_stack.u_side_fifo.read_ptr) + entry) % 4].charge == '0);
          end

        end
      end
    end

    for (genvar slot = 0; slot < RECORD_RING_DEPTH; slot++) begin : g_record_ring
      cluster_record_t ring_record;

      assign ring_record = u_emit.u_record.mem[slot];

      always_comb begin
        if (rst_n) begin
          if (7'(u_emit.u_stack.records_written - u_emit.u_read.prefetch_count)
        >= 7'(RECORD_RING_DEPTH)
        || 7'(6'(slot - 32'(u_emit.u_read.prefetch_count)))
        < 7'(u_emit.u_stack.records_written - u_emit.u_read.prefetch_count)) begin
            inv_record_ring :
            assert (ring_record.word_type == WT_CLUSTER && ring_record.charge == '0);
          end

        end
      end
    end

    for (genvar entry = 0; entry < RECORD_FIFO_DEPTH; entry++) begin : g_record_fifo
      always_comb begin
        if (rst_n) begin
          if (32'(entry) < 32'(u_emit.u_read.u_record_fifo.count)) begin
            inv_record_fifo :
            assert (u_emit.u_read.u_record_fifo.entries[
                    (32'(u_emit.u_read.u_record_fifo.read_ptr) + entry) % RECORD_FIFO_DEPTH].word_type
                    == WT_CLUSTER
                    && u_emit.u_read.u_record_fifo.entries[
                    (32'(u_emit.u_read.u_record_fifo.read_ptr) + entry) % RECORD_FIFO_DEPTH].charge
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

      always_comb begin
        watch_summary                   = '0;
        watch_summary.payload_segments  = watch_desc.payload_segments;
        watch_summary.hits              = watch_desc.hits;
        watch_summary.clusters          = watch_clusters;
        watch_summary.frame_seq         = watch_desc.frame_seq;
        watch_summary.first_after_reset = watch_desc.first_after_reset;
        watch_summary.dropped           = watch_desc.dropped;
        watch_summary.overflow          = watch_desc.overflow;
        watch_summary.abort             = watch_desc.abort;
        watch_summary.format_error      = watch_desc.format_error;
        watch_summary.tbin_shift        = watch_desc.tbin_shift;
      end

      assign watch_queued = watch_picked && !window_done;

      // the watched frame's place in the frame queue RAM, if it is there
      logic                         [SEQ_W-1:0] watch_body_offset;
      hrl_emit_pkg::frame_summary_t             watch_body_item;

      assign watch_body_offset = watch_seq - frames_read - SEQ_W'(u_emit.u_frames.head_count)
      - SEQ_W'(u_emit.u_frames.read_s1);
      assign watch_body_item = u_emit.u_frames.g_bank[0].u_bank.mem[
      EMIT_FRAMES_W'(u_emit.u_frames.read_index) + EMIT_FRAMES_W'(watch_body_offset)];

      always_comb begin
        if (rst_n) begin
          if (frame_open) begin
            inv_walk_desc :
            assert (u_emit.u_stack.walk_desc == frame_desc
                    && u_emit.u_stack.walk_clusters == frame_clusters
                    && frame_desc.frame_seq == frames_started - 1'b1);
          end
          if (frame_open && frame_desc.abort) begin
            inv_walk_abort : assert (frame_desc.hits == '0);
          end
          inv_frame_hits :
          assert (frame_clusters <= hits_sent
                  && (!frame_open || (hits_sent <= frame_desc.hits
                  && frame_desc.hits <= HIT_COUNT_W'(MAX_HITS))));
          if (!frame_open || hits_sent == '0 || hits_sent == frame_desc.hits) begin
            inv_cluster_closed : assert (!cluster_open);
          end
          if (cluster_open) begin
            inv_cluster_open : assert (frame_clusters != '0);
          end
          if (!cluster_open) begin
            inv_first_closed : assert (!first_open);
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
              inv_watch_walking : assert (frame_open && watch_seq == frames_started - 1'b1);
            end else if (!window_done) begin
              inv_watch_walked : assert (!frame_open || watch_seq != frames_started - 1'b1);
            end
          end else begin
            inv_watch_idle :
            assert (!watch_walking && !window_done && watch_recorded == '0 && watch_clusters == '0);
          end
          if (watch_walking) begin
            inv_watch_frame :
            assert (frame_desc == watch_desc && hits_sent == watch_recorded
                    && frame_clusters == watch_clusters);
          end else if (watch_picked) begin
            inv_watch_complete : assert (watch_recorded == watch_desc.hits);
          end
          if (watch_queued) begin
            inv_watch_pending :
            assert (SEQ_W'(watch_seq - frames_out) < SEQ_W'(frames_started - frames_out));
          end
          if (u_emit.u_stack.summary_push_s1 && watch_queued
          && frames_ended - 1'b1 == watch_seq) begin
            inv_watch_summary : assert (u_emit.u_stack.summary_s1 == watch_summary);
          end
          if (watch_queued && watch_body_offset < SEQ_W'(body_count)) begin
            inv_body_watch : assert (watch_body_item == watch_summary);
          end
          if (u_emit.u_frames.read_s1 && watch_queued
          && frames_read + SEQ_W'(u_emit.u_frames.head_count) == watch_seq) begin
            inv_watch_read : assert (frames_rdata == watch_summary);
          end
        end
      end

      for (genvar beat_slot = 0; beat_slot < INFLIGHT; beat_slot++) begin : g_flight_watch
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
              assert (u_emit.u_read.u_item_fifo.entries[
                      (32'(u_emit.u_read.u_item_fifo.read_ptr) + entry) % ITEM_DEPTH].frame == watch_summary);
            end
          end
        end
      end

      for (genvar entry = 0; entry < 2; entry++) begin : g_head_watch
        always_comb begin
          if (rst_n && 32'(entry) < 32'(u_emit.u_frames.head_count)) begin
            if (watch_queued && frames_read + SEQ_W'(entry) == watch_seq) begin
              inv_head_watch : assert (u_emit.u_frames.head_entries[entry] == watch_summary);
            end
          end
        end
      end
    end
  end

endmodule
