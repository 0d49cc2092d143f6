module hrl_emit_read
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic            [ FRAME_TAG_W-1:0] stack_read_frames,
    input  ebuf_status_t    [    NUM_EBUF-1:0] stack_read_status,
    output logic                               read_idstack_req,
    output logic                               read_idstack_ebuf,
    output logic            [STACK_ADDR_W-1:0] read_idstack_addr,
    // id stack and the upper payload half are unused in S
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                               idstack_read_grant,
    input  stack_entry_t    [    NUM_EBUF-1:0] idstack_read_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               read_record_req,
    output logic                               read_record_ebuf,
    output logic            [       HIT_W-1:0] read_record_addr,
    input  logic                               record_read_grant,
    input  cluster_record_t [    NUM_EBUF-1:0] record_read_rdata,
    output logic                               emit_hitbuf_word_en,
    output logic            [      SLOT_W-1:0] emit_hitbuf_word_slot,
    output logic            [ SLOT_ADDR_W-1:0] emit_hitbuf_word_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [   AXIS_IN_W-1:0] hitbuf_emit_word_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               read_axis_valid,
    output logic            [       OUT_W-1:0] read_axis_data,
    output beat_side_t                         read_axis_side,
    input  logic                               axis_read_taken
);

  localparam int unsigned RECORD_BEATS = RECORD_W / OUT_W;
  localparam int unsigned ITEM_COUNT_W = $clog2(ITEM_FIFO_DEPTH + 1);
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_FIFO_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(AXIS_DEPTH + 1);
  localparam int unsigned BEAT_INDEX_W = HIT_WORDS_W;

  // an item is one hit of a cluster (F), a cluster record without hits (S) or the frame
  // record, and cluster_end asks for the next cluster record after the hit words
  typedef struct packed {
    logic         frame_end;
    logic         hit;
    logic         cluster_end;
    logic         ebuf;
    payload_ptr_t ptr;
  } item_t;

  // item queue
  logic                                            item_push;
  item_t                                           item_push_data;
  logic                                            item_pop;
  item_t                                           item_head;
  logic                                            item_empty;
  logic                                            item_full;
  // the S counter checks item_full only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [  ITEM_COUNT_W-1:0]            item_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // record prefetch
  logic            [   FRAME_TAG_W-1:0]            prefetch_frames;
  logic                                            prefetch_active;
  logic            [   HIT_COUNT_W-1:0]            prefetch_cluster;
  logic                                            prefetch_pending_s1;
  logic                                            prefetch_ebuf_s1;
  logic                                            prefetch_walk_done;
  logic            [   HIT_COUNT_W-1:0]            prefetch_clusters;
  logic            [   HIT_COUNT_W-1:0]            prefetch_records_done;
  logic                                            prefetch_finished;
  logic                                            prefetch_issue;
  logic                                            record_pop;
  cluster_record_t                                 record_head;
  logic                                            record_empty;
  // watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            record_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [RECORD_COUNT_W-1:0]            record_count;

  // beat issue
  logic            [ OUTSTANDING_W-1:0]            outstanding;
  logic            [  BEAT_INDEX_W-1:0]            beat_index;
  logic                                            beat_in_record;
  logic                                            beat_credit;
  logic                                            record_phase;
  logic                                            hit_last;
  logic                                            record_last;
  logic                                            issue_hit;
  logic                                            issue_record;
  logic                                            issue_frame;
  logic                                            issue_any;
  // the frame context of the descriptor is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t                                     head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [   HIT_COUNT_W-1:0]            head_clusters;
  frame_record_t                                   frame_record;
  logic            [  RECORD_BEATS-1:0][OUT_W-1:0] record_beats;
  logic            [  RECORD_BEATS-1:0][OUT_W-1:0] frame_beats;
  logic                                            beat_valid_s1;
  logic                                            beat_payload_s1;
  logic            [         OUT_W-1:0]            beat_word_s1;
  beat_side_t                                      beat_side_s1;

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

    walker_state_e                    walker_state;
    logic          [ FRAME_TAG_W-1:0] walker_frames;
    logic          [ HIT_COUNT_W-1:0] walker_cluster;
    logic          [STACK_ADDR_W-1:0] walker_header;
    logic          [STACK_ADDR_W-1:0] walker_addr;
    logic          [STACK_ADDR_W-1:0] walker_next;
    logic          [ HIT_COUNT_W-1:0] walker_left;
    logic                             walker_second;
    logic                             read_item_s1;
    logic                             read_second_s1;
    logic                             read_end_s1;
    logic                             read_ebuf_s1;
    logic                             walker_walk_done;
    logic          [ HIT_COUNT_W-1:0] walker_clusters;
    logic          [ HIT_COUNT_W-1:0] walker_headers_done;
    logic          [  STACK_ADDR_W:0] walker_entries_written;
    stack_entry_t                     rdata_s1;
    logic                             walker_ebuf;
    logic                             frame_pending;
    logic                             frame_finished;
    logic                             item_room;
    logic                             frame_push;
    logic                             issued;

    assign walker_ebuf = walker_frames[0];
    assign walker_walk_done = stack_read_status[walker_ebuf].walk_done;
    assign walker_clusters = stack_read_status[walker_ebuf].clusters;
    assign walker_headers_done = stack_read_status[walker_ebuf].headers_done;
    assign walker_entries_written = stack_read_status[walker_ebuf].entries_written;
    assign rdata_s1 = idstack_read_rdata[read_ebuf_s1];
    assign frame_pending = (walker_frames != stack_read_frames);
    assign frame_finished = walker_walk_done && (walker_cluster == walker_clusters);
    assign item_room = (32'(item_count) + 32'(read_item_s1)) < ITEM_FIFO_DEPTH;
    assign frame_push     = (walker_state == WALKER_NEXT) && frame_finished && !read_item_s1
                          && !item_full;

    // id stack requests
    always_comb begin
      read_idstack_req  = 1'b0;
      read_idstack_addr = walker_addr;
      unique case (walker_state)
        WALKER_NEXT: begin
          read_idstack_req  = !frame_finished && (walker_headers_done > walker_cluster);
          read_idstack_addr = walker_header;
        end
        WALKER_FIRST: begin
          read_idstack_req = item_room;
        end
        WALKER_SECOND: begin
          read_idstack_req  = item_room && ({1'b0, walker_next} < walker_entries_written);
          read_idstack_addr = walker_next;
        end
        default: begin
          read_idstack_req = 1'b0;
        end
      endcase
    end

    assign read_idstack_ebuf = walker_ebuf;
    assign issued = read_idstack_req && idstack_read_grant;

    // walker
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walker_state   <= WALKER_IDLE;
        walker_frames  <= '0;
        walker_cluster <= '0;
        walker_header  <= '0;
        walker_addr    <= '0;
        walker_next    <= '0;
        walker_left    <= '0;
        walker_second  <= 1'b0;
        read_item_s1   <= 1'b0;
        read_second_s1 <= 1'b0;
        read_end_s1    <= 1'b0;
        read_ebuf_s1   <= 1'b0;
      end else begin
        read_item_s1 <= issued && (walker_state != WALKER_NEXT);
        if (issued) begin
          read_second_s1 <= (walker_state == WALKER_SECOND);
          read_end_s1    <= (walker_left == HIT_COUNT_W'(1)) && !walker_second;
          read_ebuf_s1   <= walker_ebuf;
        end

        unique case (walker_state)
          WALKER_IDLE: begin
            if (frame_pending) begin
              walker_cluster <= '0;
              walker_header  <= '0;
              walker_state   <= WALKER_NEXT;
            end
          end
          WALKER_NEXT: begin
            if (frame_push) begin
              walker_frames <= walker_frames + 1'b1;
              walker_state  <= WALKER_IDLE;
            end else if (issued) begin
              walker_state <= WALKER_HEADER;
            end
          end
          WALKER_HEADER: begin
            walker_left   <= rdata_s1.header.first_length;
            walker_second <= rdata_s1.header.second_follows;
            walker_addr   <= walker_header + STACK_ADDR_W'(rdata_s1.header.first_length);
            walker_next   <= walker_header + STACK_ADDR_W'(rdata_s1.header.first_length) + 1'b1;
            walker_state  <= WALKER_FIRST;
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

    // item from the id stack or the frame record
    always_comb begin
      item_push_data = '0;
      if (read_item_s1) begin
        item_push_data.hit = 1'b1;
        item_push_data.cluster_end = read_second_s1 ? rdata_s1.hit.last : read_end_s1;
        item_push_data.ebuf = read_ebuf_s1;
        item_push_data.ptr = rdata_s1.hit.ptr;
      end else begin
        item_push_data.frame_end = 1'b1;
        item_push_data.ebuf = walker_ebuf;
      end
    end

    assign item_push = read_item_s1 || frame_push;
  end else begin : g_counter
    typedef enum logic {
      COUNTER_IDLE,
      COUNTER_NEXT
    } counter_state_e;

    counter_state_e                   counter_state;
    logic           [FRAME_TAG_W-1:0] counter_frames;
    logic           [HIT_COUNT_W-1:0] counter_cluster;
    logic                             counter_walk_done;
    logic           [HIT_COUNT_W-1:0] counter_clusters;
    logic           [HIT_COUNT_W-1:0] counter_records_done;
    logic                             frame_finished;
    logic                             cluster_push;
    logic                             frame_push;

    assign counter_walk_done = stack_read_status[counter_frames[0]].walk_done;
    assign counter_clusters = stack_read_status[counter_frames[0]].clusters;
    assign counter_records_done = stack_read_status[counter_frames[0]].records_done;
    assign frame_finished = counter_walk_done && (counter_cluster == counter_clusters);
    assign frame_push = (counter_state == COUNTER_NEXT) && frame_finished && !item_full;
    assign cluster_push = (counter_state == COUNTER_NEXT) && !frame_finished && !item_full
                        && (counter_records_done > counter_cluster);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_state   <= COUNTER_IDLE;
        counter_frames  <= '0;
        counter_cluster <= '0;
      end else begin
        unique case (counter_state)
          COUNTER_IDLE: begin
            if (counter_frames != stack_read_frames) begin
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
            end
          end
        endcase
      end
    end

    always_comb begin
      item_push_data             = '0;
      item_push_data.frame_end   = frame_push;
      item_push_data.cluster_end = !frame_push;
      item_push_data.ebuf        = counter_frames[0];
    end

    assign item_push         = frame_push || cluster_push;
    assign read_idstack_req  = 1'b0;
    assign read_idstack_ebuf = 1'b0;
    assign read_idstack_addr = '0;
  end

  // record prefetch
  assign prefetch_walk_done = stack_read_status[prefetch_frames[0]].walk_done;
  assign prefetch_clusters = stack_read_status[prefetch_frames[0]].clusters;
  assign prefetch_records_done = stack_read_status[prefetch_frames[0]].records_done;
  assign prefetch_finished = prefetch_walk_done && (prefetch_cluster == prefetch_clusters);
  assign read_record_req = prefetch_active && !prefetch_finished
                         && (prefetch_records_done > prefetch_cluster)
                         && ((32'(record_count) + 32'(prefetch_pending_s1)) < RECORD_FIFO_DEPTH);
  assign read_record_ebuf = prefetch_frames[0];
  assign read_record_addr = prefetch_cluster[HIT_W-1:0];
  assign prefetch_issue = read_record_req && record_read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_frames     <= '0;
      prefetch_active     <= 1'b0;
      prefetch_cluster    <= '0;
      prefetch_pending_s1 <= 1'b0;
      prefetch_ebuf_s1    <= 1'b0;
    end else begin
      prefetch_pending_s1 <= prefetch_issue;
      if (prefetch_issue) begin
        prefetch_ebuf_s1 <= prefetch_frames[0];
      end

      if (!prefetch_active) begin
        if (prefetch_frames != stack_read_frames) begin
          prefetch_active  <= 1'b1;
          prefetch_cluster <= '0;
        end
      end else if (prefetch_finished) begin
        prefetch_active <= 1'b0;
        prefetch_frames <= prefetch_frames + 1'b1;
      end else if (prefetch_issue) begin
        prefetch_cluster <= prefetch_cluster + 1'b1;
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
      .push_item(record_read_rdata[prefetch_ebuf_s1]),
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

  assign head_desc = stack_read_status[item_head.ebuf].desc;
  assign head_clusters = stack_read_status[item_head.ebuf].clusters;

  always_comb begin
    frame_record                   = '0;
    frame_record.word_type         = WT_FRAME;
    frame_record.overflow          = head_desc.overflow;
    frame_record.abort             = head_desc.abort;
    frame_record.format_error      = head_desc.format_error;
    frame_record.first_after_reset = head_desc.first_after_reset;
    frame_record.tbin_shift        = head_desc.tbin_shift;
    frame_record.frame_seq         = head_desc.frame_seq;
    frame_record.accepted          = head_desc.abort ? '0 : FRAME_COUNT_W'(head_desc.hits);
    frame_record.dropped           = head_desc.dropped;
    frame_record.clusters          = FRAME_COUNT_W'(head_clusters);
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
      beat_payload_s1           <= issue_hit;
      beat_side_s1.frame_last   <= issue_frame && record_last;
      beat_side_s1.cluster_last <= issue_record && record_last;
      beat_side_s1.collision    <= record_head.collision;
      beat_side_s1.ebuf         <= head_desc.ebuf;
      beat_side_s1.slot         <= head_desc.slot;
    end
    if (issue_record) begin
      beat_word_s1 <= record_beats[RECORD_BEATS-1-32'(beat_index)];
    end else if (issue_frame) begin
      beat_word_s1 <= frame_beats[RECORD_BEATS-1-32'(beat_index)];
    end
  end

  // payload words, read in the issue cycle and captured by the output in the next
  assign emit_hitbuf_word_en = issue_hit;
  assign emit_hitbuf_word_slot = head_desc.slot;
  assign emit_hitbuf_word_addr = item_head.ptr.start + SLOT_ADDR_W'(beat_index);

  assign read_axis_valid = beat_valid_s1;
  assign read_axis_data = beat_payload_s1 ? hitbuf_emit_word_rdata[OUT_W-1:0] : beat_word_s1;
  assign read_axis_side = beat_side_s1;

endmodule
