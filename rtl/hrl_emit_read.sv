module hrl_emit_read
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // the id stack progress is unused in S
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_progress_t                           stack_read_progress,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     frames_read_valid,
    input  frame_summary_t                           frames_read_head,
    output logic                                     read_frames_pop,
    output logic                                     read_idstack_req,
    output logic            [ STACK_RING_ADDR_W-1:0] read_idstack_addr,
    // id stack and the upper payload half are unused in S
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                     idstack_read_grant,
    input  stack_entry_t                             idstack_read_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     read_record_req,
    output logic            [RECORD_RING_ADDR_W-1:0] read_record_addr,
    input  logic                                     record_read_grant,
    input  cluster_record_t                          record_read_rdata,
    output logic                                     emit_hitbuf_word_en,
    output payload_addr_t                            emit_hitbuf_word_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [         AXIS_IN_W-1:0] hitbuf_emit_word_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     read_axis_valid,
    output logic            [             OUT_W-1:0] read_axis_data,
    output beat_side_t                               read_axis_side,
    input  logic                                     axis_read_taken
);

  localparam int unsigned RECORD_BEATS = RECORD_W / OUT_W;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_FIFO_DEPTH + 1);
  localparam int unsigned RECORD_FIFO_COUNT_W = $clog2(RECORD_FIFO_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(AXIS_DEPTH + 1);
  localparam int unsigned BEAT_INDEX_W = HIT_WORDS_W;
  localparam logic [SEGMENT_W-1:0] SEGMENT_LAST = SEGMENT_W'(PAYLOAD_SEGMENTS - 1);

  // An item is one hit of a cluster (F), a cluster record without hits (S) or the frame record,
  // and cluster_end asks for the next cluster record after the hit words. A frame item carries
  // the frame's summary for its frame record.
  typedef struct packed {
    logic           frame_end;
    logic           hit;
    logic           cluster_end;
    payload_ptr_t   ptr;
    frame_summary_t frame;
  } item_t;

  // item queue
  logic                                                 item_push;
  item_t                                                item_push_data;
  logic                                                 item_pop;
  item_t                                                item_head;
  logic                                                 item_empty;
  logic                                                 item_full;
  // the S counter checks item_full only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [       ITEM_COUNT_W-1:0]            item_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // frame being read, known from its summary once its walk has ended
  logic                                                 frame_open;

  // record prefetch
  logic            [     RECORD_COUNT_W-1:0]            prefetch_count;
  logic                                                 prefetch_pending_s1;
  logic                                                 prefetch_issue;
  logic                                                 record_pop;
  cluster_record_t                                      record_head;
  logic                                                 record_empty;
  // watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                 record_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [RECORD_FIFO_COUNT_W-1:0]            record_count;

  // beat issue
  logic            [      OUTSTANDING_W-1:0]            outstanding;
  logic            [       BEAT_INDEX_W-1:0]            beat_index;
  logic                                                 beat_in_record;
  logic                                                 beat_credit;
  logic                                                 record_phase;
  logic                                                 hit_last;
  logic                                                 record_last;
  logic                                                 issue_hit;
  logic                                                 issue_record;
  logic                                                 issue_frame;
  logic                                                 issue_any;
  frame_record_t                                        frame_record;
  logic            [       RECORD_BEATS-1:0][OUT_W-1:0] record_beats;
  logic            [       RECORD_BEATS-1:0][OUT_W-1:0] frame_beats;
  logic                                                 beat_valid_s1;
  logic                                                 beat_payload_s1;
  logic            [              OUT_W-1:0]            beat_word_s1;
  beat_side_t                                           beat_side_s1;
  logic            [       SEGMENT_ADDR_W:0]            word_offset;

  hrl_emit_fifo #(
      .item_t(item_t),
      .DEPTH (ITEM_FIFO_DEPTH)
  ) u_item_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(item_push),
      .push_item(item_push_data),
      .pop(item_pop),
      .head(item_head),
      .empty(item_empty),
      .full(item_full),
      .count(item_count)
  );

  if (BUILD == BUILD_F) begin : g_walker
    typedef enum logic [2:0] {
      WALKER_IDLE,
      WALKER_NEXT,
      WALKER_HEADER,
      WALKER_FIRST,
      WALKER_SECOND,
      WALKER_SECOND_WAIT
    } walker_state_e;

    walker_state_e                         walker_state;
    logic          [      FRAME_TAG_W-1:0] walker_frames;
    logic          [      HIT_COUNT_W-1:0] walker_cluster;
    logic          [STACK_RING_ADDR_W-1:0] walker_headers;
    logic          [STACK_RING_ADDR_W-1:0] walker_header;
    logic          [STACK_RING_ADDR_W-1:0] walker_addr;
    logic          [STACK_RING_ADDR_W-1:0] walker_next;
    logic          [      HIT_COUNT_W-1:0] walker_left;
    logic                                  walker_second;
    logic                                  read_item_s1;
    logic                                  read_second_s1;
    logic                                  read_end_s1;
    stack_entry_t                          rdata_s1;
    logic                                  frame_pending;
    logic                                  frame_finished;
    logic                                  header_ready;
    logic                                  item_room;
    logic                                  frame_push;
    logic                                  issued;

    // A header written while the frame is still being walked belongs to it. Once the walk has
    // ended, the summary tells how many clusters the frame has.
    assign rdata_s1 = idstack_read_rdata;
    assign frame_pending = (walker_frames != stack_read_progress.frames_started);
    assign frame_open = (walker_frames == stack_read_progress.frames_ended);
    assign frame_finished = frames_read_valid && (walker_cluster == frames_read_head.clusters);
    assign header_ready = (stack_read_progress.headers_written != walker_headers)
        && (frames_read_valid ? !frame_finished : frame_open);
    assign item_room = (32'(item_count) + 32'(read_item_s1)) < ITEM_FIFO_DEPTH;
    assign frame_push     = (walker_state == WALKER_NEXT) && frame_finished && !read_item_s1
                          && !item_full;

    // id stack requests
    always_comb begin
      read_idstack_req  = 1'b0;
      read_idstack_addr = walker_addr;
      unique case (walker_state)
        WALKER_NEXT: begin
          read_idstack_req  = header_ready;
          read_idstack_addr = walker_header;
        end
        WALKER_FIRST: begin
          read_idstack_req = item_room;
        end
        WALKER_SECOND: begin
          read_idstack_req  = item_room && (walker_next != stack_read_progress.stack_end);
          read_idstack_addr = walker_next;
        end
        default: begin
          read_idstack_req = 1'b0;
        end
      endcase
    end

    assign issued = read_idstack_req && idstack_read_grant;

    // walker
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walker_state   <= WALKER_IDLE;
        walker_frames  <= '0;
        walker_cluster <= '0;
        walker_headers <= '0;
        walker_header  <= '0;
        walker_addr    <= '0;
        walker_next    <= '0;
        walker_left    <= '0;
        walker_second  <= 1'b0;
        read_item_s1   <= 1'b0;
        read_second_s1 <= 1'b0;
        read_end_s1    <= 1'b0;
      end else begin
        read_item_s1 <= issued && (walker_state != WALKER_NEXT);
        if (issued) begin
          read_second_s1 <= (walker_state == WALKER_SECOND);
          read_end_s1    <= (walker_left == HIT_COUNT_W'(1)) && !walker_second;
        end

        unique case (walker_state)
          WALKER_IDLE: begin
            if (frame_pending) begin
              walker_cluster <= '0;
              walker_state   <= WALKER_NEXT;
            end
          end
          WALKER_NEXT: begin
            if (frame_push) begin
              walker_frames <= walker_frames + 1'b1;
              walker_state  <= WALKER_IDLE;
            end else if (issued) begin
              walker_headers <= walker_headers + 1'b1;
              walker_state   <= WALKER_HEADER;
            end
          end
          WALKER_HEADER: begin
            walker_left <= rdata_s1.header.first_length;
            walker_second <= rdata_s1.header.second_follows;
            walker_addr <= walker_header + STACK_RING_ADDR_W'(rdata_s1.header.first_length);
            walker_next <= walker_header + STACK_RING_ADDR_W'(rdata_s1.header.first_length) + 1'b1;
            walker_state <= WALKER_FIRST;
          end
          WALKER_FIRST: begin
            if (issued) begin
              walker_addr <= walker_addr - 1'b1;
              walker_left <= walker_left - 1'b1;
              if (walker_left == HIT_COUNT_W'(1)) begin
                if (walker_second) begin
                  walker_state <= WALKER_SECOND;
                end else begin
                  walker_header  <= walker_next;
                  walker_cluster <= walker_cluster + 1'b1;
                  walker_state   <= WALKER_NEXT;
                end
              end
            end
          end
          WALKER_SECOND: begin
            if (issued) begin
              walker_state <= WALKER_SECOND_WAIT;
            end
          end
          WALKER_SECOND_WAIT: begin
            walker_next <= walker_next + 1'b1;
            if (rdata_s1.hit.last) begin
              walker_header  <= walker_next + 1'b1;
              walker_cluster <= walker_cluster + 1'b1;
              walker_state   <= WALKER_NEXT;
            end else begin
              walker_state <= WALKER_SECOND;
            end
          end
          // two encodings are unused and lead back to idle
          /* verilator coverage_off */
          default: begin
            walker_state <= WALKER_IDLE;
          end
          /* verilator coverage_on */
        endcase
      end
    end

    // item from the id stack or the frame summary
    always_comb begin
      item_push_data = '0;
      if (read_item_s1) begin
        item_push_data.hit = 1'b1;
        item_push_data.cluster_end = read_second_s1 ? rdata_s1.hit.last : read_end_s1;
        item_push_data.ptr = rdata_s1.hit.ptr;
      end else begin
        item_push_data.frame_end = 1'b1;
        item_push_data.frame = frames_read_head;
      end
    end

    assign item_push = read_item_s1 || frame_push;
    assign read_frames_pop = frame_push;
  end else begin : g_counter
    typedef enum logic {
      COUNTER_IDLE,
      COUNTER_NEXT
    } counter_state_e;

    counter_state_e                      counter_state;
    logic           [   FRAME_TAG_W-1:0] counter_frames;
    logic           [   HIT_COUNT_W-1:0] counter_cluster;
    logic           [RECORD_COUNT_W-1:0] counter_records;
    logic                                frame_pending;
    logic                                frame_finished;
    logic                                cluster_ready;
    logic                                cluster_push;
    logic                                frame_push;

    // a record written while the frame is still being walked belongs to it
    assign frame_pending = (counter_frames != stack_read_progress.frames_started);
    assign frame_open = (counter_frames == stack_read_progress.frames_ended);
    assign frame_finished = frames_read_valid && (counter_cluster == frames_read_head.clusters);
    assign cluster_ready = (stack_read_progress.records_written != counter_records)
        && (frames_read_valid ? !frame_finished : frame_open);
    assign frame_push = (counter_state == COUNTER_NEXT) && frame_finished && !item_full;
    assign cluster_push = (counter_state == COUNTER_NEXT) && cluster_ready && !item_full;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_state   <= COUNTER_IDLE;
        counter_frames  <= '0;
        counter_cluster <= '0;
        counter_records <= '0;
      end else begin
        unique case (counter_state)
          COUNTER_IDLE: begin
            if (frame_pending) begin
              counter_cluster <= '0;
              counter_state   <= COUNTER_NEXT;
            end
          end
          COUNTER_NEXT: begin
            if (frame_push) begin
              counter_frames <= counter_frames + 1'b1;
              counter_state  <= COUNTER_IDLE;
            end else if (cluster_push) begin
              counter_cluster <= counter_cluster + 1'b1;
              counter_records <= counter_records + 1'b1;
            end
          end
        endcase
      end
    end

    always_comb begin
      item_push_data             = '0;
      item_push_data.frame_end   = frame_push;
      item_push_data.cluster_end = !frame_push;
      item_push_data.frame       = frames_read_head;
    end

    assign item_push         = frame_push || cluster_push;
    assign read_frames_pop   = frame_push;
    assign read_idstack_req  = 1'b0;
    assign read_idstack_addr = '0;
  end

  // record prefetch, in ring order over all frames
  assign read_record_req = (stack_read_progress.records_written != prefetch_count)
                         && ((32'(record_count) + 32'(prefetch_pending_s1)) < RECORD_FIFO_DEPTH);
  assign read_record_addr = prefetch_count[RECORD_RING_ADDR_W-1:0];
  assign prefetch_issue = read_record_req && record_read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count      <= '0;
      prefetch_pending_s1 <= 1'b0;
    end else begin
      prefetch_pending_s1 <= prefetch_issue;
      if (prefetch_issue) begin
        prefetch_count <= prefetch_count + 1'b1;
      end
    end
  end

  hrl_emit_fifo #(
      .item_t(cluster_record_t),
      .DEPTH (RECORD_FIFO_DEPTH)
  ) u_record_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(prefetch_pending_s1),
      .push_item(record_read_rdata),
      .pop(record_pop),
      .head(record_head),
      .empty(record_empty),
      .full(record_full),
      .count(record_count)
  );

  // beat issue
  assign beat_credit = outstanding < OUTSTANDING_W'(AXIS_DEPTH);
  assign record_phase = beat_in_record || !item_head.hit;
  assign hit_last = (beat_index == item_head.ptr.words - 1'b1);
  assign record_last = (beat_index == BEAT_INDEX_W'(RECORD_BEATS - 1));
  assign issue_frame = beat_credit && !item_empty && item_head.frame_end;
  assign issue_hit = beat_credit && !item_empty && !item_head.frame_end && !record_phase;
  assign issue_record = beat_credit && !item_empty && !item_head.frame_end && record_phase
                      && !record_empty;
  assign issue_any = issue_hit || issue_record || issue_frame;
  assign item_pop     = (issue_hit && hit_last && !item_head.cluster_end)
                      || ((issue_record || issue_frame) && record_last);
  assign record_pop = issue_record && record_last;

  always_comb begin
    frame_record = '0;
    frame_record.word_type = WT_FRAME;
    frame_record.overflow = item_head.frame.overflow;
    frame_record.abort = item_head.frame.abort;
    frame_record.format_error = item_head.frame.format_error;
    frame_record.first_after_reset = item_head.frame.first_after_reset;
    frame_record.tbin_shift = item_head.frame.tbin_shift;
    frame_record.frame_seq = item_head.frame.frame_seq;
    frame_record.accepted = item_head.frame.abort ? '0 : FRAME_COUNT_W'(item_head.frame.hits);
    frame_record.dropped = item_head.frame.dropped;
    frame_record.clusters = FRAME_COUNT_W'(item_head.frame.clusters);
  end

  assign record_beats = record_head;
  assign frame_beats  = frame_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding    <= '0;
      beat_index     <= '0;
      beat_in_record <= 1'b0;
      beat_valid_s1  <= 1'b0;
    end else begin
      beat_valid_s1 <= issue_any;
      if (issue_any != axis_read_taken) begin
        outstanding <= issue_any ? outstanding + 1'b1 : outstanding - 1'b1;
      end

      if (issue_hit) begin
        if (hit_last) begin
          beat_index     <= '0;
          beat_in_record <= item_head.cluster_end;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end else if (issue_record || issue_frame) begin
        if (record_last) begin
          beat_index     <= '0;
          beat_in_record <= 1'b0;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_any) begin
      beat_payload_s1               <= issue_hit;
      beat_side_s1.frame_last       <= issue_frame && record_last;
      beat_side_s1.cluster_last     <= issue_record && record_last;
      beat_side_s1.collision        <= record_head.collision;
      beat_side_s1.hits             <= item_head.frame.hits;
      beat_side_s1.payload_segments <= item_head.frame.payload_segments;
    end
    if (issue_record) begin
      beat_word_s1 <= record_beats[RECORD_BEATS-1-32'(beat_index)];
    end else if (issue_frame) begin
      beat_word_s1 <= frame_beats[RECORD_BEATS-1-32'(beat_index)];
    end
  end

  // payload words, read in the issue cycle and captured by the output in the next; a hit's words
  // run on into the next segment in ring order
  assign word_offset = {1'b0, item_head.ptr.start.offset} + (SEGMENT_ADDR_W + 1)'(beat_index);

  always_comb begin
    emit_hitbuf_word_addr.offset  = word_offset[SEGMENT_ADDR_W-1:0];
    emit_hitbuf_word_addr.segment = item_head.ptr.start.segment;
    if (word_offset[SEGMENT_ADDR_W]) begin
      emit_hitbuf_word_addr.segment = (item_head.ptr.start.segment == SEGMENT_LAST) ? '0
          : item_head.ptr.start.segment + 1'b1;
    end
  end

  assign emit_hitbuf_word_en = issue_hit;

  assign read_axis_valid = beat_valid_s1;
  assign read_axis_data = beat_payload_s1 ? hitbuf_emit_word_rdata[OUT_W-1:0] : beat_word_s1;
  assign read_axis_side = beat_side_s1;

endmodule
