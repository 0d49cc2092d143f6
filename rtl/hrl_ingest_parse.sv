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

    input  logic      ctl_ingest_enable,
    input  ctrl_cfg_t ctl_ingest_cfg,
    input  logic      ctl_ingest_slot_free,
    output logic      ingest_ctl_frame_start,
    output logic      ingest_ctl_frame_in,

    output logic                   ingest_hitbuf_word_en,
    output logic [     SLOT_W-1:0] ingest_hitbuf_word_slot,
    output logic [SLOT_ADDR_W-1:0] ingest_hitbuf_word_addr,
    output logic [  AXIS_IN_W-1:0] ingest_hitbuf_word_wdata,

    input  logic          [QUEUE_COUNT_W-1:0] queue_parse_count,
    output logic                              parse_queue_push,
    output logic                              parse_queue_hit,
    output logic          [        HIT_W-1:0] parse_queue_number,
    output hit_row_t                          parse_queue_row,
    output payload_ptr_t                      parse_queue_ptr,
    output logic                              parse_queue_frame_end,
    output fill_summary_t                     parse_queue_summary
);

  localparam bit HasPayload = (BUILD == BUILD_F);
  localparam int unsigned PairSumW = SAMPLE_W + 1;
  localparam int unsigned WordSumW = SAMPLE_W + 2;
  localparam int unsigned ReservedW = QUEUE_COUNT_W + 2;
  localparam logic [HIT_COUNT_W-1:0] HitLimit = HIT_COUNT_W'(MAX_HITS);
  localparam logic [COUNT_W-1:0] SamplesPerWord = COUNT_W'(SAMPLES_PER_WORD);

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
  logic          [     SLOT_ADDR_W-1:0] hit_start_s1;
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
  logic          [     SLOT_ADDR_W-1:0] write_ptr_s1;
  logic          [     SLOT_ADDR_W-1:0] write_ptr_next;
  logic          [          SLOT_W-1:0] frame_slot_s1;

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
  logic          [           HIT_W-1:0] number_s2;
  logic          [            CH_W-1:0] channel_s2;
  logic          [           BIN_W-1:0] bin_s2;
  payload_ptr_t                         ptr_s2;
  fill_summary_t                        summary_s2;
  logic                                 push_s3;
  logic                                 hit_s3;
  logic                                 frame_end_s3;
  logic          [           HIT_W-1:0] number_s3;
  logic          [            CH_W-1:0] channel_s3;
  logic          [           BIN_W-1:0] bin_s3;
  payload_ptr_t                         ptr_s3;
  fill_summary_t                        summary_s3;

  // input acceptance
  logic          [       ReservedW-1:0] queue_reserved;
  logic                                 queue_room;
  logic                                 slot_ready;

  // Entries still in the parse pipeline are counted as taken, because the pipeline never stalls.
  assign queue_reserved = ReservedW'(queue_parse_count) + ReservedW'(push_s1) +
                          ReservedW'(push_s2) + ReservedW'(push_s3);
  assign queue_room = queue_reserved < ReservedW'(COMMIT_QUEUE_DEPTH);

  // The slot_free flop of ctl follows frame_start one cycle late. The first word of the next
  // frame is held off while that pulse is still out, so a one-word frame costs one cycle.
  if (HasPayload) begin : g_slot_ready
    assign slot_ready = !input_first || (ctl_ingest_slot_free && !ingest_ctl_frame_start);
  end else begin : g_slot_ready_s
    // verilator lint_off UNUSEDSIGNAL
    // tied high by ctl in this build
    logic unused_slot_free;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_slot_free = ctl_ingest_slot_free;
    assign slot_ready = 1'b1;
  end

  assign s_axis_tready = ctl_ingest_enable && queue_room && slot_ready;
  assign input_fire = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_first <= 1'b1;
      word_valid_s1 <= 1'b0;
      ingest_ctl_frame_start <= 1'b0;
      ingest_ctl_frame_in <= 1'b0;
      frame_cfg_s1 <= '0;
    end else begin
      word_valid_s1 <= input_fire;
      ingest_ctl_frame_start <= input_fire && input_first;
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
    write_ptr_next = write_ptr_s1;
    header_load_s1 = 1'b0;
    payload_write_s1 = 1'b0;
    sample_word_s1 = 1'b0;
    hit_done_s1 = 1'b0;
    frame_end_s1 = 1'b0;

    if (word_valid_s1) begin
      unique case (parse_state_s1)
        PARSE_HEADER: begin
          if (header_s1.word_type == WT_HIT) begin
            frame_parsed_next = frame_parsed_s1 + 1'b1;
            if (count_bad_s1) begin
              frame_abort_next  = 1'b1;
              frame_format_next = 1'b1;
              parse_state_next  = PARSE_DISCARD;
            end else if (word_last_s1) begin
              frame_dropped_next = frame_dropped_s1 + 1'b1;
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
                frame_dropped_next = frame_dropped_s1 + 1'b1;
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
                frame_dropped_next = frame_dropped_s1 + 1'b1;
              end
            end
          end else if (word_last_s1) begin
            frame_format_next = 1'b1;
            if (hit_valid_s1) begin
              frame_dropped_next = frame_dropped_s1 + 1'b1;
            end
          end else begin
            samples_left_next = samples_left_s1 - SamplesPerWord;
          end
        end

        default: begin
        end
      endcase

      if (HasPayload && payload_write_s1) begin
        write_ptr_next = write_ptr_s1 + 1'b1;
      end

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
      write_ptr_s1 <= '0;
      frame_slot_s1 <= '0;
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
        write_ptr_s1 <= '0;
        if (HasPayload) begin
          frame_slot_s1 <= (frame_slot_s1 == SLOT_W'(NUM_SLOTS - 1)) ? '0 : frame_slot_s1 + 1'b1;
        end
      end else begin
        frame_complete_s1 <= frame_complete_next;
        frame_parsed_s1 <= frame_parsed_next;
        frame_dropped_s1 <= frame_dropped_next;
        frame_overflow_s1 <= frame_overflow_next;
        frame_abort_s1 <= frame_abort_next;
        frame_format_s1 <= frame_format_next;
        write_ptr_s1 <= write_ptr_next;
      end
    end
  end

  // current hit fields
  always_ff @(posedge clk) begin
    if (header_load_s1) begin
      hit_channel_s1 <= header_s1.channel[CH_W-1:0];
      hit_bin_s1 <= time_shifted_s1[BIN_W-1:0];
      hit_start_s1 <= write_ptr_s1;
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
      number_s2 <= frame_complete_s1[HIT_W-1:0];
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
    end
    if (push_s2 && hit_s2) begin
      number_s3 <= number_s2;
      channel_s3 <= channel_s2;
      bin_s3 <= bin_s2;
      ptr_s3 <= ptr_s2;
    end
    if (push_s2 && frame_end_s2) begin
      summary_s3 <= summary_s2;
    end
  end

  assign parse_queue_push = push_s3;
  assign parse_queue_hit = hit_s3;
  assign parse_queue_number = number_s3;
  assign parse_queue_row.channel = channel_s3;
  assign parse_queue_row.bin = bin_s3;
  assign parse_queue_row.collision = 1'b0;
  assign parse_queue_row.charge = charge_next_s3;
  assign parse_queue_row.peak = peak_next_s3;
  assign parse_queue_ptr = ptr_s3;
  assign parse_queue_frame_end = frame_end_s3;
  assign parse_queue_summary = summary_s3;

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
        ingest_hitbuf_word_slot  <= frame_slot_s1;
        ingest_hitbuf_word_addr  <= write_ptr_s1;
        ingest_hitbuf_word_wdata <= word_data_s1;
      end
    end
  end else begin : g_payload_s
    assign ingest_hitbuf_word_en = 1'b0;
    assign ingest_hitbuf_word_slot = '0;
    assign ingest_hitbuf_word_addr = '0;
    assign ingest_hitbuf_word_wdata = '0;
  end

endmodule
