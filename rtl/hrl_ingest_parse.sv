module hrl_ingest_parse
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned QUEUE_COUNT_W = $clog2(COMMIT_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic [AXIS_IN_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic                 s_axis_tlast,

    input  logic                             ctl_ingest_enable,
    input  ctrl_cfg_t                        ctl_ingest_cfg,
    input  logic                             ctl_ingest_payload_free,
    input  logic      [FRAME_SEGMENTS_W-1:0] ctl_ingest_payload_segments,
    output logic                             ingest_ctl_payload_busy,
    output logic                             ingest_ctl_frame_in,

    output logic                          ingest_hitbuf_word_en,
    output payload_addr_t                 ingest_hitbuf_word_addr,
    output logic          [AXIS_IN_W-1:0] ingest_hitbuf_word_wdata,

    input  logic          [QUEUE_COUNT_W-1:0] queue_parse_count,
    output logic                              parse_queue_push,
    output commit_entry_t                     parse_queue_entry
);

  localparam bit HasPayload = (BUILD == BUILD_F);
  localparam int unsigned PairSumW = SAMPLE_W + 1;
  localparam int unsigned WordSumW = SAMPLE_W + 2;
  localparam int unsigned ReservedW = QUEUE_COUNT_W + 2;
  localparam int unsigned WordEntriesMax = 2;
  localparam int unsigned CommitHitW = $bits(commit_hit_t);
  localparam logic [HIT_COUNT_W-1:0] HitLimit = HIT_COUNT_W'(MAX_HITS);
  localparam logic [COUNT_W-1:0] SamplesPerWord = COUNT_W'(SAMPLES_PER_WORD);
  localparam int unsigned FreeW = $clog2(PAYLOAD_SEGMENTS + 1);

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_SAMPLES,
    PARSE_DISCARD
  } parse_state_e;

  typedef logic [SAMPLE_W-1:0] sample_t;

  // input register
  logic                                 input_fire;
  logic                                 input_first;
  logic                                 word_valid_s1;
  logic                                 word_last_s1;
  logic          [       AXIS_IN_W-1:0] word_data_s1;
  ctrl_cfg_t                            frame_cfg_s1;

  // parser state
  parse_state_e                         parse_state_s1;
  parse_state_e                         parse_state_next;
  logic          [         COUNT_W-1:0] samples_left_s1;
  logic          [         COUNT_W-1:0] samples_left_next;
  logic                                 first_sample_s1;
  logic                                 first_sample_next;
  logic                                 hit_valid_s1;
  logic                                 hit_valid_next;
  logic                                 hit_keep_s1;
  logic                                 hit_keep_next;

  // current hit
  logic          [            CH_W-1:0] hit_channel_s1;
  logic          [           BIN_W-1:0] hit_bin_s1;
  payload_addr_t                        hit_start_s1;
  logic          [     HIT_WORDS_W-1:0] hit_words_s1;

  // frame state
  logic          [     HIT_COUNT_W-1:0] frame_complete_s1;
  logic          [     HIT_COUNT_W-1:0] frame_complete_next;
  logic          [   FRAME_COUNT_W-1:0] frame_parsed_s1;
  logic          [   FRAME_COUNT_W-1:0] frame_parsed_next;
  logic          [   FRAME_COUNT_W-1:0] frame_dropped_s1;
  logic          [   FRAME_COUNT_W-1:0] frame_dropped_next;
  logic                                 frame_overflow_s1;
  logic                                 frame_overflow_next;
  logic                                 frame_abort_s1;
  logic                                 frame_abort_next;
  logic                                 frame_format_s1;
  logic                                 frame_format_next;

  // payload segments (F)
  payload_addr_t                        write_addr_s1;
  logic          [FRAME_SEGMENTS_W-1:0] frame_segments_next;

  // header decode
  // verilator lint_off UNUSEDSIGNAL
  // the front-end flags only travel in the payload words
  hit_header_t                          header_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic          [      RAW_TIME_W-1:0] time_shifted_s1;
  logic                                 count_bad_s1;
  logic                                 header_bad_s1;
  logic          [     HIT_WORDS_W-1:0] header_words_s1;
  logic          [SAMPLES_PER_WORD-1:0] lane_valid_s1;
  logic                                 last_sample_word_s1;

  // parser events
  logic                                 header_load_s1;
  logic                                 payload_write_s1;
  logic                                 sample_word_s1;
  logic                                 hit_done_s1;
  logic                                 frame_end_s1;
  logic                                 push_s1;

  // sum and peak stage 2
  logic                                 sample_valid_s2;
  logic                                 first_sample_s2;
  logic          [        PairSumW-1:0] pair_sum_s2         [2];
  sample_t                              pair_max_s2         [2];

  // sum and peak stage 3
  logic                                 sample_valid_s3;
  logic                                 first_sample_s3;
  logic          [        WordSumW-1:0] word_sum_s3;
  sample_t                              word_max_s3;
  logic          [    HIT_CHARGE_W-1:0] charge_next_s3;
  sample_t                              peak_next_s3;
  logic          [    HIT_CHARGE_W-1:0] charge_sum_s4;
  sample_t                              peak_max_s4;

  // queue entry fields
  logic                                 push_s2;
  logic                                 hit_s2;
  logic                                 frame_end_s2;
  logic          [            CH_W-1:0] channel_s2;
  logic          [           BIN_W-1:0] bin_s2;
  payload_ptr_t                         ptr_s2;
  fill_summary_t                        summary_s2;
  logic                                 push_s3;
  logic                                 hit_s3;
  logic                                 frame_end_s3;
  logic          [            CH_W-1:0] channel_s3;
  logic          [           BIN_W-1:0] bin_s3;
  payload_ptr_t                         ptr_s3;
  fill_summary_t                        summary_s3;

  // queue entry output and held frame end
  logic                                 entry_load_s3;
  logic                                 end_hold_s3;
  commit_entry_t                        entry_next_s3;
  logic                                 push_s4;
  commit_entry_t                        entry_s4;
  logic                                 end_held_s4;
  fill_summary_t                        end_summary_s4;

  // input acceptance
  logic          [                 1:0] entries_s1;
  logic          [                 1:0] entries_s2;
  logic          [                 1:0] entries_s3;
  logic          [       ReservedW-1:0] queue_reserved;
  logic                                 queue_room_next;
  logic                                 payload_room_next;
  logic                                 ready_s1;

  // Entries still in the parse pipeline are counted as taken, because the pipeline never stalls.
  // Ready is a flop, so the word accepted in this cycle and the next word are both counted at two
  // entries each, a hit and the frame end of a tlast.
  assign entries_s1 = 2'(hit_done_s1) + 2'(frame_end_s1);
  assign entries_s2 = push_s2 ? 2'(hit_s2) + 2'(frame_end_s2) : '0;
  assign entries_s3 = push_s3 ? 2'(hit_s3) + 2'(frame_end_s3) : '0;
  assign queue_reserved = ReservedW'(queue_parse_count) + ReservedW'(entries_s1) +
                          ReservedW'(entries_s2) + ReservedW'(entries_s3) +
                          ReservedW'(push_s4) + ReservedW'(end_held_s4);
  assign queue_room_next = queue_reserved + ReservedW'(WordEntriesMax) * ReservedW'(input_fire) +
                           ReservedW'(WordEntriesMax) <= ReservedW'(COMMIT_QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_s1 <= 1'b0;
    end else begin
      ready_s1 <= queue_room_next && payload_room_next;
    end
  end

  assign s_axis_tready = ctl_ingest_enable && ready_s1;
  assign input_fire = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_first <= 1'b1;
      word_valid_s1 <= 1'b0;
      ingest_ctl_frame_in <= 1'b0;
      frame_cfg_s1 <= '0;
    end else begin
      word_valid_s1 <= input_fire;
      ingest_ctl_frame_in <= input_fire && s_axis_tlast;
      if (input_fire) begin
        input_first <= s_axis_tlast;
      end
      if (input_fire && input_first) begin
        frame_cfg_s1 <= ctl_ingest_cfg;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (input_fire) begin
      word_data_s1 <= s_axis_tdata;
      word_last_s1 <= s_axis_tlast;
    end
  end

  // header decode
  assign header_s1 = hit_header_t'(word_data_s1);
  assign time_shifted_s1 = header_s1.raw_time >> frame_cfg_s1.tbin_shift;
  assign count_bad_s1 = (header_s1.count == '0) || (header_s1.count > COUNT_W'(MAX_SAMPLES));
  assign header_bad_s1 = (|header_s1.reserved_hi) || (|header_s1.reserved_lo) ||
                         ({1'b0, header_s1.channel} >= 9'(NUM_CHANNELS)) ||
                         (time_shifted_s1 >= RAW_TIME_W'(NUM_BINS));
  assign header_words_s1 = HIT_WORDS_W'(((COUNT_W + 1)'(header_s1.count) + (COUNT_W + 1)'(3)) >> 2) + 1'b1;

  for (genvar lane = 0; lane < SAMPLES_PER_WORD; lane++) begin : g_lane
    assign lane_valid_s1[lane] = samples_left_s1 > COUNT_W'(lane);
  end

  assign last_sample_word_s1 = samples_left_s1 <= SamplesPerWord;

  // frame counts stick at the top of the record field
  function automatic logic [FRAME_COUNT_W-1:0] count_up(input logic [FRAME_COUNT_W-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // parser
  always_comb begin
    parse_state_next = parse_state_s1;
    samples_left_next = samples_left_s1;
    first_sample_next = first_sample_s1;
    hit_valid_next = hit_valid_s1;
    hit_keep_next = hit_keep_s1;
    frame_complete_next = frame_complete_s1;
    frame_parsed_next = frame_parsed_s1;
    frame_dropped_next = frame_dropped_s1;
    frame_overflow_next = frame_overflow_s1;
    frame_abort_next = frame_abort_s1;
    frame_format_next = frame_format_s1;
    header_load_s1 = 1'b0;
    payload_write_s1 = 1'b0;
    sample_word_s1 = 1'b0;
    hit_done_s1 = 1'b0;
    frame_end_s1 = 1'b0;

    if (word_valid_s1) begin
      unique case (parse_state_s1)
        PARSE_HEADER: begin
          if (header_s1.word_type == WT_HIT) begin
            frame_parsed_next = count_up(frame_parsed_s1);
            if (count_bad_s1) begin
              frame_abort_next  = 1'b1;
              frame_format_next = 1'b1;
              parse_state_next  = PARSE_DISCARD;
            end else if (word_last_s1) begin
              frame_dropped_next = count_up(frame_dropped_s1);
              frame_format_next  = 1'b1;
            end else begin
              parse_state_next = PARSE_SAMPLES;
              samples_left_next = header_s1.count;
              first_sample_next = 1'b1;
              hit_valid_next = !header_bad_s1 && !frame_overflow_s1;
              hit_keep_next = hit_valid_next && (frame_complete_s1 != HitLimit);
              header_load_s1 = hit_keep_next;
              payload_write_s1 = hit_keep_next;
              if (header_bad_s1) begin
                frame_format_next = 1'b1;
              end
              if (!hit_valid_next) begin
                frame_dropped_next = count_up(frame_dropped_s1);
              end
            end
          end else if (header_s1.word_type != WT_NULL) begin
            frame_abort_next  = 1'b1;
            frame_format_next = 1'b1;
            parse_state_next  = PARSE_DISCARD;
          end
        end

        PARSE_SAMPLES: begin
          payload_write_s1 = hit_keep_s1;
          sample_word_s1 = hit_keep_s1;
          first_sample_next = 1'b0;
          if (last_sample_word_s1) begin
            parse_state_next = PARSE_HEADER;
            if (hit_keep_s1) begin
              hit_done_s1 = 1'b1;
              frame_complete_next = frame_complete_s1 + 1'b1;
            end else if (hit_valid_s1) begin
              frame_overflow_next = 1'b1;
              if (frame_cfg_s1.ovf_drop) begin
                frame_abort_next = 1'b1;
                parse_state_next = PARSE_DISCARD;
              end else begin
                frame_dropped_next = count_up(frame_dropped_s1);
              end
            end
          end else if (word_last_s1) begin
            frame_format_next = 1'b1;
            if (hit_valid_s1) begin
              frame_dropped_next = count_up(frame_dropped_s1);
            end
          end else begin
            samples_left_next = samples_left_s1 - SamplesPerWord;
          end
        end

        default: begin
        end
      endcase

      if (word_last_s1) begin
        frame_end_s1 = 1'b1;
        parse_state_next = PARSE_HEADER;
      end
    end
  end

  assign push_s1 = hit_done_s1 || frame_end_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_state_s1 <= PARSE_HEADER;
      samples_left_s1 <= '0;
      first_sample_s1 <= 1'b0;
      hit_valid_s1 <= 1'b0;
      hit_keep_s1 <= 1'b0;
      frame_complete_s1 <= '0;
      frame_parsed_s1 <= '0;
      frame_dropped_s1 <= '0;
      frame_overflow_s1 <= 1'b0;
      frame_abort_s1 <= 1'b0;
      frame_format_s1 <= 1'b0;
    end else if (word_valid_s1) begin
      parse_state_s1 <= parse_state_next;
      samples_left_s1 <= samples_left_next;
      first_sample_s1 <= first_sample_next;
      hit_valid_s1 <= hit_valid_next;
      hit_keep_s1 <= hit_keep_next;
      if (frame_end_s1) begin
        frame_complete_s1 <= '0;
        frame_parsed_s1 <= '0;
        frame_dropped_s1 <= '0;
        frame_overflow_s1 <= 1'b0;
        frame_abort_s1 <= 1'b0;
        frame_format_s1 <= 1'b0;
      end else begin
        frame_complete_s1 <= frame_complete_next;
        frame_parsed_s1 <= frame_parsed_next;
        frame_dropped_s1 <= frame_dropped_next;
        frame_overflow_s1 <= frame_overflow_next;
        frame_abort_s1 <= frame_abort_next;
        frame_format_s1 <= frame_format_next;
      end
    end
  end

  // payload segments
  if (HasPayload) begin : g_segments
    localparam logic [SEGMENT_W-1:0] SegmentLast = SEGMENT_W'(PAYLOAD_SEGMENTS - 1);
    localparam logic [SEGMENT_ADDR_W-1:0] OffsetLast = '1;
    // A frame past tlast is in the commit queue (parse reserves its entry), a context or emission,
    // so fewer than COMMIT_QUEUE_DEPTH + NUM_CTX + EMIT_FRAMES wait, and a spare bit is added.
    localparam int unsigned FramesW = $clog2(COMMIT_QUEUE_DEPTH + NUM_CTX + EMIT_FRAMES) + 1;

    payload_addr_t                        write_addr_next;
    logic                                 segment_open_s1;
    logic                                 segment_open_next;
    logic                                 segment_take_s1;
    logic                                 segment_fill_s1;
    logic          [FRAME_SEGMENTS_W-1:0] frame_segments_s1;
    logic          [           FreeW-1:0] free_segments_s1;
    logic          [           FreeW-1:0] free_segments_next;
    logic                                 segments_wanted;
    logic          [       SEGMENT_W-1:0] segment_after;
    logic          [           FreeW-1:0] segments_freed;

    // frames that hold payload
    logic                                 frame_stored_s1;
    logic                                 frame_stored_next;
    logic          [         FramesW-1:0] frames_pending_s1;
    logic          [         FramesW-1:0] frames_pending_next;
    logic          [         FramesW-1:0] frames_stored_s1;
    logic          [         FramesW-1:0] frames_stored_next;

    assign segment_after = (write_addr_s1.segment == SegmentLast) ? '0 :
        write_addr_s1.segment + 1'b1;
    assign segment_take_s1 = payload_write_s1 && !segment_open_s1;
    assign segment_fill_s1 = payload_write_s1 && (write_addr_s1.offset == OffsetLast);
    assign segments_freed = ctl_ingest_payload_free ? FreeW'(ctl_ingest_payload_segments) : '0;
    assign free_segments_next = free_segments_s1 - FreeW'(segment_take_s1) + segments_freed;
    assign frame_segments_next = frame_segments_s1 + FRAME_SEGMENTS_W'(segment_fill_s1);

    // write address, shared by consecutive frames
    always_comb begin
      write_addr_next   = write_addr_s1;
      segment_open_next = segment_open_s1;
      if (payload_write_s1) begin
        write_addr_next.offset = write_addr_s1.offset + 1'b1;
        segment_open_next = !segment_fill_s1;
        if (segment_fill_s1) begin
          write_addr_next.segment = segment_after;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_addr_s1   <= '0;
        segment_open_s1 <= 1'b0;
      end else if (payload_write_s1) begin
        write_addr_s1   <= write_addr_next;
        segment_open_s1 <= segment_open_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_segments_s1 <= '0;
      end else if (frame_end_s1 || segment_fill_s1) begin
        frame_segments_s1 <= frame_end_s1 ? '0 : frame_segments_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_segments_s1 <= FreeW'(PAYLOAD_SEGMENTS);
      end else if (segment_take_s1 || ctl_ingest_payload_free) begin
        free_segments_s1 <= free_segments_next;
      end
    end

    // The open segment stays taken after its frames have left, so busy is kept by frame counts.
    // frames_pending_s1 counts the frames ended here and not yet freed, frames_stored_s1 those of
    // them up to the newest frame with a stored word. Free pulses come one per frame, in order.
    assign frame_stored_next = (frame_stored_s1 || payload_write_s1) && !frame_end_s1;
    assign frames_pending_next = frames_pending_s1 + FramesW'(frame_end_s1) -
        FramesW'(ctl_ingest_payload_free);

    always_comb begin
      frames_stored_next = frames_stored_s1;
      if (frame_end_s1 && (frame_stored_s1 || payload_write_s1)) begin
        frames_stored_next = frames_pending_next;
      end else if (ctl_ingest_payload_free && frames_stored_s1 != '0) begin
        frames_stored_next = frames_stored_s1 - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_stored_s1 <= 1'b0;
        frames_pending_s1 <= '0;
        frames_stored_s1 <= '0;
        ingest_ctl_payload_busy <= 1'b0;
      end else if (payload_write_s1 || frame_end_s1 || ctl_ingest_payload_free) begin
        frame_stored_s1 <= frame_stored_next;
        frames_pending_s1 <= frames_pending_next;
        frames_stored_s1 <= frames_stored_next;
        ingest_ctl_payload_busy <= frame_stored_next || (frames_stored_next != '0);
      end
    end

    // With no segment open, the word accepted now or else the next word takes one. The next word
    // also takes one when the word accepted now fills the open segment. At most one is taken.
    assign segments_wanted = !segment_open_next ||
        (input_fire && write_addr_next.offset == OffsetLast);
    assign payload_room_next = free_segments_next >= FreeW'(segments_wanted);

  end else begin : g_segments_s
    // verilator lint_off UNUSEDSIGNAL
    // no payload in this build
    logic unused_free;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_free = ctl_ingest_payload_free ^ (^ctl_ingest_payload_segments) ^
        payload_write_s1;
    assign ingest_ctl_payload_busy = 1'b0;
    assign write_addr_s1 = '0;
    assign frame_segments_next = '0;
    assign payload_room_next = 1'b1;
  end

  // current hit fields
  always_ff @(posedge clk) begin
    if (header_load_s1) begin
      hit_channel_s1 <= header_s1.channel[CH_W-1:0];
      hit_bin_s1 <= time_shifted_s1[BIN_W-1:0];
      hit_start_s1 <= write_addr_s1;
      hit_words_s1 <= header_words_s1;
    end
  end

  // pair sums and maxima
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s2 <= 1'b0;
      sample_valid_s3 <= 1'b0;
    end else begin
      sample_valid_s2 <= sample_word_s1;
      sample_valid_s3 <= sample_valid_s2;
    end
  end

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    sample_t sample_low;
    sample_t sample_high;

    assign sample_low = lane_valid_s1[2*pair] ? word_data_s1[2*pair*SAMPLE_W+:SAMPLE_W] : '0;
    assign sample_high = lane_valid_s1[2*pair+1] ? word_data_s1[(2*pair+1)*SAMPLE_W+:SAMPLE_W] : '0;

    always_ff @(posedge clk) begin
      if (sample_word_s1) begin
        pair_sum_s2[pair] <= PairSumW'(sample_low) + PairSumW'(sample_high);
        pair_max_s2[pair] <= (sample_high > sample_low) ? sample_high : sample_low;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_word_s1) begin
      first_sample_s2 <= first_sample_s1;
    end
  end

  // word sum and maximum
  always_ff @(posedge clk) begin
    if (sample_valid_s2) begin
      word_sum_s3 <= WordSumW'(pair_sum_s2[0]) + WordSumW'(pair_sum_s2[1]);
      word_max_s3 <= (pair_max_s2[1] > pair_max_s2[0]) ? pair_max_s2[1] : pair_max_s2[0];
      first_sample_s3 <= first_sample_s2;
    end
  end

  // hit accumulation
  assign charge_next_s3 = first_sample_s3 ? HIT_CHARGE_W'(word_sum_s3) :
      charge_sum_s4 + HIT_CHARGE_W'(word_sum_s3);
  assign peak_next_s3 = (first_sample_s3 || (word_max_s3 > peak_max_s4)) ? word_max_s3 :
      peak_max_s4;

  always_ff @(posedge clk) begin
    if (sample_valid_s3) begin
      charge_sum_s4 <= charge_next_s3;
      peak_max_s4   <= peak_next_s3;
    end
  end

  // queue entry pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s2 <= 1'b0;
      push_s3 <= 1'b0;
      hit_s2 <= 1'b0;
      hit_s3 <= 1'b0;
      frame_end_s2 <= 1'b0;
      frame_end_s3 <= 1'b0;
    end else begin
      push_s2 <= push_s1;
      push_s3 <= push_s2;
      if (push_s1) begin
        hit_s2 <= hit_done_s1;
        frame_end_s2 <= frame_end_s1;
      end
      if (push_s2) begin
        hit_s3 <= hit_s2;
        frame_end_s3 <= frame_end_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hit_done_s1) begin
      channel_s2 <= hit_channel_s1;
      bin_s2 <= hit_bin_s1;
      ptr_s2.start <= HasPayload ? hit_start_s1 : '0;
      ptr_s2.words <= HasPayload ? hit_words_s1 : '0;
    end
    if (frame_end_s1) begin
      summary_s2.committed <= '0;
      summary_s2.dropped <= frame_abort_next ? frame_parsed_next : frame_dropped_next;
      summary_s2.overflow <= frame_overflow_next;
      summary_s2.abort <= frame_abort_next;
      summary_s2.format_error <= frame_format_next;
      summary_s2.tbin_shift <= frame_cfg_s1.tbin_shift;
      summary_s2.payload_segments <= frame_segments_next;
    end
    if (push_s2 && hit_s2) begin
      channel_s3 <= channel_s2;
      bin_s3 <= bin_s2;
      ptr_s3 <= ptr_s2;
    end
    if (push_s2 && frame_end_s2) begin
      summary_s3 <= summary_s2;
    end
  end

  // A word that ends both a hit and its frame gives two entries. The hit goes first and the frame
  // end waits one cycle in end_summary_s4. The next word starts a frame and gives at most a frame
  // end, so at most one entry waits.
  assign entry_load_s3 = push_s3 || end_held_s4;
  assign end_hold_s3   = push_s3 && frame_end_s3 && (hit_s3 || end_held_s4);

  always_comb begin
    entry_next_s3 = '0;
    if (end_held_s4) begin
      entry_next_s3.frame_end = 1'b1;
      entry_next_s3.hit = commit_hit_t'(CommitHitW'(end_summary_s4));
    end else if (hit_s3) begin
      entry_next_s3.hit.channel = channel_s3;
      entry_next_s3.hit.bin = bin_s3;
      entry_next_s3.hit.charge = charge_next_s3;
      entry_next_s3.hit.peak = peak_next_s3;
      entry_next_s3.ptr = ptr_s3;
    end else begin
      entry_next_s3.frame_end = 1'b1;
      entry_next_s3.hit = commit_hit_t'(CommitHitW'(summary_s3));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s4 <= 1'b0;
      end_held_s4 <= 1'b0;
    end else begin
      if (entry_load_s3 || push_s4) begin
        push_s4 <= entry_load_s3;
      end
      if (end_hold_s3 || end_held_s4) begin
        end_held_s4 <= end_hold_s3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_load_s3) begin
      entry_s4 <= entry_next_s3;
    end
    if (end_hold_s3) begin
      end_summary_s4 <= summary_s3;
    end
  end

  assign parse_queue_push  = push_s4;
  assign parse_queue_entry = entry_s4;

  // payload writes
  if (HasPayload) begin : g_payload
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ingest_hitbuf_word_en <= 1'b0;
      end else begin
        ingest_hitbuf_word_en <= payload_write_s1;
      end
    end

    always_ff @(posedge clk) begin
      if (payload_write_s1) begin
        ingest_hitbuf_word_addr  <= write_addr_s1;
        ingest_hitbuf_word_wdata <= word_data_s1;
      end
    end
  end else begin : g_payload_s
    assign ingest_hitbuf_word_en = 1'b0;
    assign ingest_hitbuf_word_addr = '0;
    assign ingest_hitbuf_word_wdata = '0;
  end

endmodule
