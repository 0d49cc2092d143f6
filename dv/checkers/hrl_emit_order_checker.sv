// the checker binds to every port of hrl_emit and uses only some of them
/* verilator lint_off UNUSEDSIGNAL */
module hrl_emit_order_checker
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned OUT_W = AXIS_OUT_F_W
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 walk_emit_frame_start,
    input frame_desc_t                          walk_emit_frame,
    input logic                                 walk_emit_hit_valid,
    input walk_hit_t                            walk_emit_hit,
    input logic                                 walk_emit_frame_end,
    input logic                                 emit_hitbuf_word_en,
    input payload_addr_t                        emit_hitbuf_word_addr,
    input logic          [       AXIS_IN_W-1:0] hitbuf_emit_word_rdata,
    input logic          [           OUT_W-1:0] m_axis_tdata,
    input logic                                 m_axis_tvalid,
    input logic                                 m_axis_tready,
    input logic                                 m_axis_tlast,
    input logic                                 emit_ctl_frame_done,
    input logic          [     HIT_COUNT_W-1:0] emit_ctl_frame_hits,
    input logic          [FRAME_SEGMENTS_W-1:0] emit_ctl_frame_segments,
    input logic                                 emit_ctl_cluster_sent,
    input logic                                 emit_ctl_cluster_collision
);

  localparam int unsigned RECORD_W = 128;
  localparam int unsigned RECORD_BEATS = RECORD_W / OUT_W;
  localparam int unsigned LIN_W = SEGMENT_W + SEGMENT_ADDR_W;
  localparam logic [SEGMENT_W-1:0] SEGMENT_LAST = SEGMENT_W'(PAYLOAD_SEGMENTS - 1);

  // response bound of the order proof, in cycles with m_axis_tready high
  localparam int unsigned HIT_CYCLES = HIT_WORDS_MAX + 12;
  localparam int unsigned FRAME_CYCLES = 6;
  localparam int unsigned RESPONSE_CYCLES = HIT_CYCLES * RECORD_RING_DEPTH
      + FRAME_CYCLES * EMIT_FRAMES + hrl_emit_pkg::DIV_LATENCY + 16;

  default clocking cb @(posedge clk);
  endclocking

  // reset is sampled by the properties and used asynchronously by the design
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  typedef enum logic [1:0] {
    ITEM_HIT,
    ITEM_CLUSTER,
    ITEM_FRAME
  } item_kind_e;

  // one output item in the order the specification gives
  typedef struct packed {
    item_kind_e                  kind;
    logic                        second;
    logic                        stack_wrap;
    logic                        record_last;
    payload_ptr_t                ptr;
    logic [HIT_COUNT_W-1:0]      size;
    logic                        collision;
    logic [SEQ_W-1:0]            frame_seq;
    logic [HIT_COUNT_W-1:0]      hits;
    logic [FRAME_SEGMENTS_W-1:0] segments;
    logic [RECORD_W-1:0]         record;
    logic [RECORD_W-1:0]         mask;
  } item_t;

  function automatic payload_addr_t payload_step(input payload_addr_t start,
                                                 input logic [HIT_WORDS_W-1:0] word);
    payload_addr_t                    addr;
    logic          [SEGMENT_ADDR_W:0] offset;
    offset = {1'b0, start.offset} + (SEGMENT_ADDR_W + 1)'(word);
    addr.offset = offset[SEGMENT_ADDR_W-1:0];
    addr.segment = start.segment;
    if (offset[SEGMENT_ADDR_W]) begin
      addr.segment = (start.segment == SEGMENT_LAST) ? '0 : start.segment + 1'b1;
    end
    return addr;
  endfunction

  // expected output, built from the walk events
  item_t                                              expected           [$];
  payload_ptr_t                                       first_side         [$];
  frame_desc_t                                        frame_desc;
  logic            [                 HIT_COUNT_W-1:0] cluster_size;
  logic                                               cluster_collision;
  logic            [                 HIT_COUNT_W-1:0] frame_clusters;
  logic            [HIT_COUNT_W+FRAME_SEGMENTS_W-1:0] done_hits          [$];

  // ring places and reservations, counted from the walk events and frame_done
  logic            [           STACK_RING_ADDR_W-1:0] stack_allocated;
  logic            [           STACK_RING_ADDR_W-1:0] cluster_header;
  logic            [          RECORD_RING_ADDR_W-1:0] record_slot;
  int unsigned                                        reserved_hits;
  int unsigned                                        frames_in_emission;

  // ready cycles so far, and their count when each frame still in emission ended its walk
  longint unsigned                                    ready_cycles;
  longint unsigned                                    ended_ready        [$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      first_side.delete();
      done_hits.delete();
      ended_ready.delete();
      ready_cycles       <= 0;
      cluster_size       <= '0;
      cluster_collision  <= 1'b0;
      frame_clusters     <= '0;
      stack_allocated    <= '0;
      cluster_header     <= '0;
      record_slot        <= '0;
      reserved_hits      <= 0;
      frames_in_emission <= 0;
    end else begin
      frame_desc_t                         desc;
      logic        [      HIT_COUNT_W-1:0] size;
      logic                                collision;
      logic        [      HIT_COUNT_W-1:0] clusters;
      logic        [STACK_RING_ADDR_W-1:0] header;
      item_t                               item;

      desc      = walk_emit_frame_start ? walk_emit_frame : frame_desc;
      size      = cluster_size;
      collision = cluster_collision;
      clusters  = walk_emit_frame_start ? '0 : frame_clusters;
      header    = cluster_header;

      if (walk_emit_hit_valid) begin
        if (walk_emit_hit.entry) begin
          first_side.delete();
          size      = '0;
          collision = walk_emit_hit.collision;
          header    = stack_allocated;
        end
        size = size + 1'b1;
        stack_allocated <= stack_allocated
            + (walk_emit_hit.entry ? STACK_RING_ADDR_W'(2) : STACK_RING_ADDR_W'(1));

        // first side backward once it ends, second side as it comes
        if (BUILD == BUILD_F) begin
          item = '0;
          item.kind = ITEM_HIT;
          if (walk_emit_hit.side == SIDE_FIRST) begin
            first_side.push_back(walk_emit_hit.ptr);
          end else begin
            item.ptr = walk_emit_hit.ptr;
            item.second = 1'b1;
            expected.push_back(item);
            item.second = 1'b0;
          end
          if (walk_emit_hit.end_first) begin
            while (first_side.size() != 0) begin
              item.ptr = first_side.pop_back();
              expected.push_back(item);
            end
          end
        end

        if (walk_emit_hit.end_cluster) begin
          cluster_record_t record;
          cluster_record_t mask;
          record           = '0;
          mask             = '0;
          record.word_type = WT_CLUSTER;
          mask.word_type   = word_type_e'(4'hF);
          record.collision = collision;
          mask.collision   = 1'b1;
          mask.reserved_a  = '1;
          mask.reserved_b  = 1'b1;
          record.hit_count = 11'(size);
          mask.hit_count   = '1;
          item             = '0;
          item.kind        = ITEM_CLUSTER;
          item.stack_wrap  = 32'(header) + 32'(size) >= STACK_RING_DEPTH;
          item.record_last = record_slot == RECORD_RING_ADDR_W'(RECORD_RING_DEPTH - 1);
          item.size        = size;
          item.collision   = collision;
          item.record      = record;
          item.mask        = mask;
          expected.push_back(item);
          clusters = clusters + 1'b1;
          record_slot <= record_slot + 1'b1;
        end
      end

      if (walk_emit_frame_end) begin
        frame_record_t record;
        record                   = '0;
        record.word_type         = WT_FRAME;
        record.overflow          = desc.overflow;
        record.abort             = desc.abort;
        record.format_error      = desc.format_error;
        record.first_after_reset = desc.first_after_reset;
        record.tbin_shift        = desc.tbin_shift;
        record.frame_seq         = desc.frame_seq;
        record.accepted          = desc.abort ? '0 : FRAME_COUNT_W'(desc.hits);
        record.dropped           = desc.dropped;
        record.clusters          = FRAME_COUNT_W'(clusters);
        item                     = '0;
        item.kind                = ITEM_FRAME;
        item.frame_seq           = desc.frame_seq;
        item.hits                = desc.hits;
        item.segments            = desc.payload_segments;
        item.record              = record;
        item.mask                = '1;
        expected.push_back(item);
        ended_ready.push_back(ready_cycles);
      end
      if (m_axis_tready) begin
        ready_cycles <= ready_cycles + 1;
      end

      if (walk_emit_frame_start) begin
        frame_desc <= walk_emit_frame;
      end
      cluster_size <= size;
      cluster_collision <= collision;
      frame_clusters <= clusters;
      cluster_header <= header;
      reserved_hits     <= reserved_hits
          + (walk_emit_frame_start ? 32'(walk_emit_frame.hits) : 0)
          - (emit_ctl_frame_done ? 32'(emit_ctl_frame_hits) : 0);
      frames_in_emission <= frames_in_emission + 32'(walk_emit_frame_start)
          - 32'(emit_ctl_frame_done);

      // output side
      if (beat && expected.size() != 0) begin
        if (item_last) begin
          if (expected[0].kind == ITEM_FRAME) begin
            done_hits.push_back({expected[0].hits, expected[0].segments});
            if (ended_ready.size() != 0) begin
              void'(ended_ready.pop_front());
            end
          end
          void'(expected.pop_front());
        end
      end
      if (emit_ctl_frame_done && done_hits.size() != 0) begin
        void'(done_hits.pop_front());
      end
    end
  end

  // payload words as the emitter read them
  logic          [AXIS_IN_W-1:0] payload_seen    [2**LIN_W];
  logic                          payload_known   [2**LIN_W];
  logic                          payload_read_s1;
  payload_addr_t                 payload_addr_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_read_s1 <= 1'b0;
      for (int word = 0; word < 2 ** LIN_W; word++) begin
        payload_known[word] <= 1'b0;
      end
    end else begin
      payload_read_s1 <= emit_hitbuf_word_en;
      if (payload_read_s1) begin
        payload_known[payload_addr_s1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_hitbuf_word_en) begin
      payload_addr_s1 <= emit_hitbuf_word_addr;
    end
    if (payload_read_s1) begin
      payload_seen[payload_addr_s1] <= hitbuf_emit_word_rdata;
    end
  end

  // beat position inside the head item
  logic                            beat;
  logic                            head_valid;
  item_t                           head;
  logic          [HIT_WORDS_W-1:0] beat_index;
  logic                            item_last;
  payload_addr_t                   hit_addr;
  logic                            hit_word_known;
  logic          [  AXIS_IN_W-1:0] hit_word;
  logic          [      OUT_W-1:0] record_beat;
  logic          [      OUT_W-1:0] record_mask;

  assign beat = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (beat) begin
      beat_index <= item_last ? '0 : beat_index + 1'b1;
    end
  end

  always_comb begin
    head_valid = expected.size() != 0;
    head = head_valid ? expected[0] : '0;
    item_last = (head.kind == ITEM_HIT) ? (beat_index + 1'b1 == head.ptr.words)
                                        : (32'(beat_index) == RECORD_BEATS - 1);
    hit_addr = payload_step(head.ptr.start, beat_index);
    hit_word_known = 1'b0;
    hit_word = '0;
    if (payload_read_s1 && payload_addr_s1 == hit_addr) begin
      hit_word_known = 1'b1;
      hit_word = hitbuf_emit_word_rdata;
    end else if (payload_known[hit_addr]) begin
      hit_word_known = 1'b1;
      hit_word = payload_seen[hit_addr];
    end
    record_beat = head.record[RECORD_W-OUT_W*(32'(beat_index)+1)+:OUT_W];
    record_mask = head.mask[RECORD_W-OUT_W*(32'(beat_index)+1)+:OUT_W];
  end

  // output handshake
  hold_beat :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("emit order: beat changed or withdrawn before it was taken");

  // every beat belongs to an item the walk has handed over
  beat_handed_over :
  assert property (beat |-> head_valid)
  else $error("emit order: beat %h without a handed-over hit or record", m_axis_tdata);

  // each hit leaves once, word by word, in end-to-end order
  hit_once_in_order :
  assert property (beat && head_valid && head.kind == ITEM_HIT
                   |-> hit_word_known && m_axis_tdata == OUT_W'(hit_word) && !m_axis_tlast)
  else
    $error(
        "emit order: beat %h is not word %0d of hit at %h", m_axis_tdata, beat_index, head.ptr.start
    );

  // the cluster record follows its cluster's last hit
  record_after_cluster :
  assert property (beat && head_valid && head.kind == ITEM_CLUSTER
                   |-> (m_axis_tdata & record_mask) == (record_beat & record_mask)
                       && !m_axis_tlast)
  else
    $error(
        "emit order: beat %h is not beat %0d of a record of %0d hits",
        m_axis_tdata,
        beat_index,
        head.size
    );

  // frames leave in the order they started, each closed by its frame record
  frame_in_order :
  assert property (beat && head_valid && head.kind == ITEM_FRAME
                   |-> m_axis_tdata == record_beat && m_axis_tlast == item_last)
  else
    $error(
        "emit order: beat %h is not beat %0d of frame record %0d",
        m_axis_tdata,
        beat_index,
        head.frame_seq
    );

  // Frames end their walk and leave in order, so the oldest frame whose walk has ended owns the
  // head item. Its hits, cluster records and frame record leave within RESPONSE_CYCLES cycles
  // with tready high, counted from the cycle in which its walk ended.
  response_in_time :
  assert property (ended_ready.size() != 0 |-> ready_cycles - ended_ready[0] < 64'(RESPONSE_CYCLES))
  else
    $error(
        "emit order: %0d ready cycles after its frame's walk ended, the %s at the head has not left",
        ready_cycles - ended_ready[0],
        head.kind.name()
    );

  frame_done_hits :
  assert property (emit_ctl_frame_done |-> done_hits.size() != 0
                   && {emit_ctl_frame_hits, emit_ctl_frame_segments} == done_hits[0])
  else $error("emit order: frame done without its hit and segment counts");

  frame_done_after_last :
  assert property (emit_ctl_frame_done == $past(beat && m_axis_tlast))
  else $error("emit order: frame done not in the cycle after the last beat");

  if (BUILD == BUILD_F) begin : g_payload
    payload_read_segment :
    assert property (emit_hitbuf_word_en |-> emit_hitbuf_word_addr.segment
                     < SEGMENT_W'(PAYLOAD_SEGMENTS))
    else $error("emit order: payload read of segment %0d", emit_hitbuf_word_addr.segment);
  end

  cluster_sent_after_record :
  assert property (beat && head_valid && head.kind == ITEM_CLUSTER && item_last
                   |=> emit_ctl_cluster_sent && emit_ctl_cluster_collision == $past(
      head.collision
  ))
  else $error("emit order: cluster_sent missing after a record");

  // a cluster record or frame record leaving after a ring wrap or with the rings full
  record_wrap_cover :
  cover property (beat && head_valid && head.kind == ITEM_CLUSTER && item_last && head.record_last);

  rings_full_cover :
  cover property (beat && head_valid && head.kind == ITEM_CLUSTER && item_last
                  && reserved_hits == RECORD_RING_DEPTH);

  frames_full_cover :
  cover property (beat && head_valid && head.kind == ITEM_FRAME && item_last
                  && frames_in_emission == EMIT_FRAMES);

  // coverage, hit beats exist in F only
  if (BUILD == BUILD_F) begin : g_hit_covers
    second_side_cover :
    cover property (beat && head_valid && head.kind == ITEM_HIT && head.second);

    stall_cover :
    cover property (m_axis_tvalid && !m_axis_tready && head_valid && head.kind == ITEM_HIT);

    stack_wrap_cover :
    cover property (beat && head_valid && head.kind == ITEM_CLUSTER && item_last
                    && head.stack_wrap);
  end

endmodule

bind hrl_emit hrl_emit_order_checker #(
    .BUILD(BUILD),
    .OUT_W(OUT_W)
) u_emit_order_checker (.*);
