module hrl_emit_tb
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned RANDOM_FRAMES = 40,
    parameter int unsigned BUFFERED_PAIRS = 40,
    parameter int unsigned WRAP_FRAMES = 12,
    parameter int unsigned QUEUE_FILLS = 2,
    parameter int unsigned RESETS = 6
);

  localparam int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W;
  localparam int unsigned RECORD_BEATS = 128 / OUT_W;
  localparam int unsigned RANDOM_HITS_MAX = (MAX_HITS < 60) ? MAX_HITS : 60;
  localparam int unsigned BUFFERED_HITS_MAX = (MAX_HITS < 80) ? MAX_HITS : 80;
  localparam int unsigned CLUSTER_HITS_MAX = 12;
  localparam int unsigned DRAIN_LIMIT = 400000;
  localparam int unsigned PAYLOAD_WORDS = PAYLOAD_SEGMENTS * SEGMENT_WORDS;
  localparam int unsigned STACK_RING_HITS = STACK_RING_DEPTH / 2;
  localparam int unsigned RING_HITS = ((BUILD == BUILD_F) && (STACK_RING_HITS < RECORD_RING_DEPTH))
      ? STACK_RING_HITS : RECORD_RING_DEPTH;
  localparam int unsigned RING_FRAMES = RING_HITS / MAX_HITS;
  // longer than the order checker's response bound at full size, so that a stuck emitter fails
  // that assertion before the run stops
  localparam int unsigned QUIET_LIMIT = 400000;

  typedef enum int {
    READY_ALWAYS,
    READY_MOSTLY,
    READY_RARELY,
    READY_NEVER
  } ready_mode_e;

  typedef enum int {
    STYLE_RANDOM,
    STYLE_ONE_CLUSTER,
    STYLE_SINGLETONS
  } frame_style_e;

  // random source
  int unsigned seed = 1;
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int range(input int low, input int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // dut
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic                                 walk_emit_frame_start = 1'b0;
  frame_desc_t                          walk_emit_frame = '0;
  logic                                 walk_emit_hit_valid = 1'b0;
  walk_hit_t                            walk_emit_hit = '0;
  logic                                 walk_emit_frame_end = 1'b0;
  logic                                 emit_hitbuf_word_en;
  payload_addr_t                        emit_hitbuf_word_addr;
  logic          [       AXIS_IN_W-1:0] hitbuf_emit_word_rdata;
  logic          [           OUT_W-1:0] m_axis_tdata;
  logic                                 m_axis_tvalid;
  logic                                 m_axis_tready = 1'b0;
  logic                                 m_axis_tlast;
  logic                                 emit_ctl_frame_done;
  logic          [     HIT_COUNT_W-1:0] emit_ctl_frame_hits;
  logic          [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments;
  logic                                 emit_ctl_cluster_sent;
  logic                                 emit_ctl_cluster_collision;

  always #1 clk = ~clk;

  hrl_emit #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .walk_emit_frame_start(walk_emit_frame_start),
      .walk_emit_frame(walk_emit_frame),
      .walk_emit_hit_valid(walk_emit_hit_valid),
      .walk_emit_hit(walk_emit_hit),
      .walk_emit_frame_end(walk_emit_frame_end),
      .emit_hitbuf_word_en(emit_hitbuf_word_en),
      .emit_hitbuf_word_addr(emit_hitbuf_word_addr),
      .hitbuf_emit_word_rdata(hitbuf_emit_word_rdata),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .emit_ctl_frame_done(emit_ctl_frame_done),
      .emit_ctl_frame_hits(emit_ctl_frame_hits),
      .emit_ctl_frame_segments(emit_ctl_frame_segments),
      .emit_ctl_cluster_sent(emit_ctl_cluster_sent),
      .emit_ctl_cluster_collision(emit_ctl_cluster_collision)
  );

  // payload, one word per ring position, so that a word read from the wrong segment shows
  function automatic logic [AXIS_IN_W-1:0] payload(input int unsigned position);
    return {32'(position * 32'h9E37_79B1 + 7919), 32'(position ^ 32'h5A5A_1234)};
  endfunction

  function automatic int unsigned ring_position(input payload_addr_t addr);
    return int'(addr.segment) * SEGMENT_WORDS + int'(addr.offset);
  endfunction

  always @(posedge clk) begin
    if (emit_hitbuf_word_en) begin
      if (emit_hitbuf_word_addr.segment >= SEGMENT_W'(PAYLOAD_SEGMENTS)) begin
        hitbuf_emit_word_rdata <= 'x;
      end else begin
        hitbuf_emit_word_rdata <= payload(ring_position(emit_hitbuf_word_addr));
      end
    end
  end

  // expected stream
  typedef struct {
    logic [OUT_W-1:0] data;
    logic             last;
  } beat_t;

  typedef struct {
    walk_hit_t hit;
    int        gap;
  } walk_event_t;

  beat_t       expected_beats          [$];
  int          expected_done           [$];
  walk_event_t walk_events             [$];
  frame_desc_t descriptors             [$];
  frame_desc_t in_emission             [$];
  int unsigned payload_next = 0;
  int unsigned reserved_hits = 0;
  int unsigned most_reserved = 0;
  int unsigned most_in_emission = 0;
  int          expected_clusters = 0;
  int          expected_collisions = 0;
  logic        short_hits = 1'b0;
  int          abort_hits_max = 50;

  function automatic void expect_record(input logic [127:0] record, input logic last);
    for (int beat = 0; beat < RECORD_BEATS; beat++) begin
      beat_t expected;
      expected.data = record[128-OUT_W*(beat+1)+:OUT_W];
      expected.last = last && (beat == RECORD_BEATS - 1);
      expected_beats.push_back(expected);
    end
  endfunction

  function automatic void expect_hit_words(input walk_hit_t hit);
    for (int word = 0; word < int'(hit.ptr.words); word++) begin
      beat_t expected;
      expected.data = OUT_W'(payload((ring_position(hit.ptr.start) + word) % PAYLOAD_WORDS));
      expected.last = 1'b0;
      expected_beats.push_back(expected);
    end
  endfunction

  function automatic walk_hit_t random_hit(input int charge_mode);
    walk_hit_t hit;
    int words;
    hit = '0;
    hit.hit = HIT_W'(rand32());
    hit.channel = CH_W'(rand32());
    hit.bin = BIN_W'(rand32());
    case (charge_mode)
      0: hit.charge = '0;
      1: hit.charge = '1;
      default: hit.charge = HIT_CHARGE_W'(chance(50) ? range(0, 2000) : int'(rand32()));
    endcase
    hit.peak = SAMPLE_W'(rand32());
    words = short_hits ? 2 : range(2, HIT_WORDS_MAX);
    hit.ptr.start.segment = SEGMENT_W'(payload_next / SEGMENT_WORDS);
    hit.ptr.start.offset = SEGMENT_ADDR_W'(payload_next % SEGMENT_WORDS);
    hit.ptr.words = HIT_WORDS_W'(words);
    payload_next = (payload_next + words) % PAYLOAD_WORDS;
    return hit;
  endfunction

  // frame k: walk events in visiting order, expected beats in end-to-end order
  task automatic make_frame(input int k, input int hits, input frame_style_e style);
    frame_desc_t descriptor;
    int left;
    int clusters;
    logic [127:0] frame_record;

    left = hits;
    clusters = 0;
    descriptor = '0;
    descriptor.ctx = 1'(k);
    descriptor.payload_segments = FRAME_SEGMENTS_W'(range(0, FRAME_SEGMENTS_MAX));
    descriptor.frame_seq = SEQ_W'(k);
    descriptor.first_after_reset = (k == 0);
    descriptor.dropped = FRAME_COUNT_W'(range(0, 3));
    descriptor.overflow = chance(10);
    descriptor.format_error = chance(15);
    descriptor.tbin_shift = SHIFT_W'(rand32());
    descriptor.abort = (hits == 0) && chance(33);
    descriptor.hits = descriptor.abort ? HIT_COUNT_W'(range(0, abort_hits_max)) :
        HIT_COUNT_W'(hits);
    descriptors.push_back(descriptor);

    while (left > 0) begin
      walk_hit_t first_side[$];
      walk_hit_t second_side[$];
      walk_hit_t cluster[$];
      int size;
      int first_length;
      int charge_mode;
      logic collision;
      logic frame_edge;
      logic [31:0] charge;
      longint unsigned moment_channel;
      longint unsigned moment_bin;
      int channel_min;
      int channel_max;
      int bin_min;
      int bin_max;
      int peak;
      logic [127:0] record;

      size = (style == STYLE_ONE_CLUSTER) ? left :
          range(1, (left < CLUSTER_HITS_MAX) ? left : CLUSTER_HITS_MAX);
      if (style == STYLE_SINGLETONS || chance(25)) size = 1;
      collision = (size == 1) && chance(25);
      first_length = range(1, size);
      if (style == STYLE_ONE_CLUSTER) charge_mode = 1;
      else charge_mode = chance(12) ? 0 : 2;

      // visiting order
      for (int index = 0; index < size; index++) begin
        walk_hit_t   hit;
        walk_event_t walk_event;
        hit = random_hit(charge_mode);
        if (style == STYLE_ONE_CLUSTER) begin
          hit.channel = '1;
          hit.bin = '1;
        end
        hit.collision = collision;
        hit.entry = (index == 0);
        hit.side = (index < first_length) ? SIDE_FIRST : SIDE_SECOND;
        hit.end_first = (index == first_length - 1);
        hit.second_follows = (index == first_length - 1) && (size > first_length);
        hit.end_cluster = (index == size - 1);
        if (index < first_length) first_side.push_back(hit);
        else second_side.push_back(hit);
        cluster.push_back(hit);
        walk_event.hit = hit;
        walk_event.gap = chance(25) ? range(WALK_SLOT_CYCLES, WALK_SLOT_CYCLES + 4) :
            WALK_SLOT_CYCLES;
        walk_events.push_back(walk_event);
      end

      // record
      charge = 0;
      moment_channel = 0;
      moment_bin = 0;
      channel_min = NUM_CHANNELS;
      channel_max = -1;
      bin_min = NUM_BINS;
      bin_max = -1;
      peak = 0;
      frame_edge = 1'b0;
      foreach (cluster[index]) begin
        charge += 32'(cluster[index].charge);
        moment_channel += longint'(cluster[index].charge) * longint'(cluster[index].channel);
        moment_bin += longint'(cluster[index].charge) * longint'(cluster[index].bin);
        if (int'(cluster[index].channel) < channel_min) channel_min = int'(cluster[index].channel);
        if (int'(cluster[index].channel) > channel_max) channel_max = int'(cluster[index].channel);
        if (int'(cluster[index].bin) < bin_min) bin_min = int'(cluster[index].bin);
        if (int'(cluster[index].bin) > bin_max) bin_max = int'(cluster[index].bin);
        if (int'(cluster[index].peak) > peak) peak = int'(cluster[index].peak);
        if (cluster[index].bin == '0 || cluster[index].bin == '1) frame_edge = 1'b1;
      end

      if (BUILD == BUILD_F) begin
        for (int index = first_length - 1; index >= 0; index--) begin
          expect_hit_words(first_side[index]);
        end
        foreach (second_side[index]) expect_hit_words(second_side[index]);
      end

      record = '0;
      record[127:124] = 4'hC;
      record[123] = collision;
      record[122] = frame_edge;
      record[119:112] = 8'(channel_min);
      record[111:104] = 8'(channel_max);
      record[103:98] = 6'(bin_min);
      record[97:92] = 6'(bin_max);
      record[90:80] = 11'(size);
      record[79:64] = 16'(peak);
      record[63:32] = charge;
      if (charge == 0) begin
        record[31:16] = 16'(32 * (channel_min + channel_max));
        record[15:0]  = 16'(32 * (bin_min + bin_max));
      end else begin
        record[31:16] = 16'((moment_channel * 64) / longint'(charge));
        record[15:0]  = 16'((moment_bin * 64) / longint'(charge));
      end
      expect_record(record, 1'b0);
      expected_clusters++;
      if (collision) expected_collisions++;
      clusters++;
      left -= size;
    end

    frame_record = '0;
    frame_record[127:124] = 4'hF;
    frame_record[123] = descriptor.overflow;
    frame_record[122] = descriptor.abort;
    frame_record[121] = descriptor.format_error;
    frame_record[120] = descriptor.first_after_reset;
    frame_record[115:112] = descriptor.tbin_shift;
    frame_record[111:96] = descriptor.frame_seq;
    frame_record[95:80] = descriptor.abort ? 16'd0 : 16'(descriptor.hits);
    frame_record[79:64] = descriptor.dropped;
    frame_record[63:48] = 16'(clusters);
    expect_record(frame_record, 1'b1);
    expected_done.push_back(k);
  endtask

  // output monitor
  int   frames_done = 0;
  int   clusters_sent = 0;
  int   collisions_sent = 0;
  int   beats_seen = 0;
  int   idle_cycles = 0;
  int   errors = 0;
  logic count_idle = 1'b0;

  task automatic error(input string message);
    errors++;
    if (errors <= 10) $display("emit tb: %s", message);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (count_idle && m_axis_tready && !m_axis_tvalid && expected_beats.size() != 0) begin
        idle_cycles++;
      end

      if (m_axis_tvalid && m_axis_tready) begin
        beat_t expected;
        if (expected_beats.size() == 0) begin
          error($sformatf("unexpected beat %h", m_axis_tdata));
        end else begin
          expected = expected_beats.pop_front();
          if (expected.data !== m_axis_tdata || expected.last !== m_axis_tlast) begin
            error($sformatf(
                  "beat %0d: expected %h last %0d, seen %h last %0d",
                  beats_seen,
                  expected.data,
                  expected.last,
                  m_axis_tdata,
                  m_axis_tlast
                  ));
          end
        end
        beats_seen++;
      end

      if (emit_ctl_frame_done) begin
        int k;
        frame_desc_t descriptor;
        k = expected_done.pop_front();
        descriptor = in_emission.pop_front();
        if (emit_ctl_frame_hits !== descriptor.hits
            || emit_ctl_frame_segments !== descriptor.payload_segments) begin
          error($sformatf(
                "frame %0d done with %0d hits and %0d segments, expected %0d and %0d",
                k,
                emit_ctl_frame_hits,
                emit_ctl_frame_segments,
                descriptor.hits,
                descriptor.payload_segments
                ));
        end
        reserved_hits -= int'(descriptor.hits);
        frames_done++;
      end

      if (emit_ctl_cluster_sent) begin
        clusters_sent++;
        if (emit_ctl_cluster_collision) collisions_sent++;
      end
    end
  end

  // ring writes, to show that both rings wrapped
  int records_written = 0;
  int entries_written = 0;

  always @(posedge clk) begin
    if (rst_n && dut.stack_record_we) records_written++;
    if (rst_n && dut.stack_idstack_we) entries_written++;
  end

  // a stuck emitter stops the run instead of hanging it
  int quiet_cycles = 0;

  always @(posedge clk) begin
    if (m_axis_tvalid && m_axis_tready || walk_emit_hit_valid || walk_emit_frame_start) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
    end
    if (quiet_cycles == QUIET_LIMIT) begin
      $display("emit tb: no output beat and no walk event for %0d cycles", QUIET_LIMIT);
      $display("FAIL emit: stuck after %0d beats and %0d frames", beats_seen, frames_done);
      $finish;
    end
  end

  // output ready
  ready_mode_e ready_mode = READY_ALWAYS;

  always @(negedge clk) begin
    case (ready_mode)
      READY_ALWAYS: m_axis_tready = 1'b1;
      READY_MOSTLY: m_axis_tready = chance(75);
      READY_RARELY: m_axis_tready = chance(5);
      default: m_axis_tready = 1'b0;
    endcase
  end

  // walk driver, with the walk's timing: start in c1 of the first slot, one hit per slot from
  // c4, end in the cycle after the last hit or later, and zero-hit frames passed in one cycle
  task automatic walk_hits(input int hits);
    repeat (WALK_SLOT_CYCLES - 1) @(negedge clk);
    for (int index = 0; index < hits; index++) begin
      walk_event_t walk_event;
      walk_event = walk_events.pop_front();
      walk_emit_hit = walk_event.hit;
      walk_emit_hit_valid = 1'b1;
      @(negedge clk);
      walk_emit_hit_valid = 1'b0;
      walk_emit_hit = walk_hit_t'({rand32(), rand32(), rand32()});
      if (index != hits - 1) repeat (walk_event.gap - 1) @(negedge clk);
    end
  endtask

  task automatic walk_frames(input int first, input int count);
    for (int k = first; k < first + count; k++) begin
      frame_desc_t descriptor;
      descriptor = descriptors.pop_front();

      // as sequencing does, a frame is walked only once the rings and the frame queue have room
      while (reserved_hits + int'(descriptor.hits) > RING_HITS
             || in_emission.size() >= EMIT_FRAMES) begin
        @(negedge clk);
      end
      reserved_hits += int'(descriptor.hits);
      if (reserved_hits > most_reserved) most_reserved = reserved_hits;
      in_emission.push_back(descriptor);
      if (in_emission.size() > most_in_emission) most_in_emission = in_emission.size();

      walk_emit_frame = descriptor;
      walk_emit_frame_start = 1'b1;
      if (descriptor.abort || descriptor.hits == 0) begin
        if (chance(50)) walk_emit_frame_end = 1'b1;
        @(negedge clk);
        walk_emit_frame_start = 1'b0;
        if (!walk_emit_frame_end) begin
          repeat (range(0, 3)) @(negedge clk);
          walk_emit_frame_end = 1'b1;
          @(negedge clk);
        end
        walk_emit_frame_end = 1'b0;
      end else begin
        @(negedge clk);
        walk_emit_frame_start = 1'b0;
        walk_hits(int'(descriptor.hits));
        repeat (range(0, 2)) @(negedge clk);
        walk_emit_frame_end = 1'b1;
        @(negedge clk);
        walk_emit_frame_end = 1'b0;
      end
    end
  endtask

  task automatic drain();
    int cycles;
    cycles = 0;
    while ((expected_beats.size() != 0 || expected_done.size() != 0) && cycles < DRAIN_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  // A reset cuts off every frame in emission. What was sent before it stays counted, and the frames
  // walked after it must leave whole.
  int frames_cut = 0;

  task automatic reset_emission(input int hold_cycles);
    rst_n = 1'b0;
    @(negedge clk);
    frames_cut += expected_done.size();
    expected_beats.delete();
    expected_done.delete();
    in_emission.delete();
    reserved_hits = 0;
    expected_clusters = clusters_sent;
    expected_collisions = collisions_sent;
    repeat (hold_cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  initial begin
    int k;
    void'($value$plusargs("seed=%d", seed));
    rng_state = (seed == 0) ? 1 : seed;
    k = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // random frames under each ready pattern
    for (int mode = READY_ALWAYS; mode <= READY_RARELY; mode++) begin
      ready_mode = ready_mode_e'(mode);
      for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
        make_frame(k + frame, chance(20) ? 0 : range(1, RANDOM_HITS_MAX), STYLE_RANDOM);
      end
      walk_frames(k, RANDOM_FRAMES);
      k += RANDOM_FRAMES;
      drain();
    end

    // the largest sums in one cluster, then an ID stack filled with singletons
    ready_mode = READY_MOSTLY;
    make_frame(k, MAX_HITS, STYLE_ONE_CLUSTER);
    make_frame(k + 1, MAX_HITS, STYLE_SINGLETONS);
    walk_frames(k, 2);
    k += 2;
    drain();

    // full frames of both kinds wrap both rings several times, and a stall makes the walk wait
    // for ring room
    for (int frame = 0; frame < WRAP_FRAMES; frame++) begin
      ready_mode = (frame % 4 == 3) ? READY_RARELY : READY_MOSTLY;
      make_frame(k, (frame % 3 == 2) ? range(1, MAX_HITS) : MAX_HITS,
                 (frame % 2 == 0) ? STYLE_SINGLETONS : STYLE_ONE_CLUSTER);
      walk_frames(k, 1);
      k++;
    end
    ready_mode = READY_ALWAYS;
    drain();

    // full frames of singletons behind a stalled output fill both rings exactly, and the next one
    // waits for the first to leave
    ready_mode = READY_NEVER;
    for (int frame = 0; frame <= RING_FRAMES; frame++) begin
      make_frame(k + frame, MAX_HITS, STYLE_SINGLETONS);
    end
    fork
      walk_frames(k, RING_FRAMES + 1);
      begin
        wait (reserved_hits == RING_HITS);
        repeat (200) @(negedge clk);
        ready_mode = READY_MOSTLY;
      end
    join
    k += RING_FRAMES + 1;
    ready_mode = READY_ALWAYS;
    drain();

    // frames of zero or one hit behind a stalled output fill the frame queue, and the next one
    // waits for the first to leave
    abort_hits_max = 0;
    for (int fill = 0; fill < QUEUE_FILLS; fill++) begin
      ready_mode = READY_NEVER;
      for (int frame = 0; frame < EMIT_FRAMES; frame++) begin
        make_frame(k + frame, chance(70) ? 0 : 1, STYLE_RANDOM);
      end
      walk_frames(k, EMIT_FRAMES);
      k += EMIT_FRAMES;
      make_frame(k, 1, STYLE_RANDOM);
      fork
        walk_frames(k, 1);
        begin
          repeat (200) @(negedge clk);
          ready_mode = READY_MOSTLY;
        end
      join
      k++;
      drain();
    end

    // a reset after a random number of the beats of four walked frames. Aborted frames reserve no
    // hits here, so that the four fit the rings while the output is stalled.
    for (int reset = 0; reset < RESETS; reset++) begin
      int beats_before;
      int beats_cut;
      ready_mode = READY_NEVER;
      for (int frame = 0; frame < 4; frame++) begin
        make_frame(k + frame, chance(20) ? 0 : range(1, RANDOM_HITS_MAX), STYLE_RANDOM);
      end
      walk_frames(k, 4);
      k += 4;
      beats_before = beats_seen;
      beats_cut = range(1, expected_beats.size() - 1);
      ready_mode = (reset % 2 == 0) ? READY_MOSTLY : READY_ALWAYS;
      while (beats_seen - beats_before < beats_cut) @(negedge clk);
      reset_emission(range(1, 4));
      ready_mode = READY_MOSTLY;
      for (int frame = 0; frame < 3; frame++) begin
        make_frame(k + frame, chance(20) ? 0 : range(1, RANDOM_HITS_MAX), STYLE_RANDOM);
      end
      walk_frames(k, 3);
      k += 3;
      drain();
    end

    abort_hits_max = 50;

    // two frames walked behind a stalled output must then leave without an idle cycle
    for (int pair = 0; pair < BUFFERED_PAIRS; pair++) begin
      short_hits = (pair % 2 == 0);
      ready_mode = READY_NEVER;
      make_frame(k, range(1, BUFFERED_HITS_MAX), STYLE_RANDOM);
      make_frame(k + 1, range(1, BUFFERED_HITS_MAX), STYLE_RANDOM);
      walk_frames(k, 2);
      k += 2;
      repeat (60) @(negedge clk);
      count_idle = 1'b1;
      ready_mode = READY_ALWAYS;
      drain();
      count_idle = 1'b0;
    end

    repeat (20) @(negedge clk);
    $display(
        "emit %s: frames %0d/%0d (%0d cut by reset), beats %0d, clusters %0d/%0d, collisions %0d/%0d, idle %0d, most frames in emission %0d, most hits reserved %0d, records written %0d, id entries written %0d",
        (BUILD == BUILD_F) ? "F" : "S", frames_done, k, frames_cut, beats_seen, clusters_sent,
        expected_clusters, collisions_sent, expected_collisions, idle_cycles, most_in_emission,
        most_reserved, records_written, entries_written);
    if (frames_done + frames_cut != k) error("frames missing");
    if (expected_beats.size() != 0) error("beats missing");
    if (clusters_sent != expected_clusters) error("cluster_sent count wrong");
    if (collisions_sent != expected_collisions) error("collision count wrong");
    if (idle_cycles != 0) error("idle output cycles with data available");
    if (most_in_emission != EMIT_FRAMES) error("frame queue never full");
    if (most_reserved != RING_HITS) error("rings never full");
    if (frames_cut == 0) error("no reset met a frame in emission");
    if (records_written < 2 * RECORD_RING_DEPTH) error("record ring wrapped less than twice");
    if (BUILD == BUILD_F && entries_written < 2 * STACK_RING_DEPTH) begin
      error("id stack ring wrapped less than twice");
    end
    if (errors == 0) $display("PASS emit");
    else $display("FAIL emit: %0d errors", errors);
    $finish;
  end

endmodule
