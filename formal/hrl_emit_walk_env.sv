// walk side of both emit harnesses, with the payload pointer of each hit picked by the harness
module hrl_emit_walk_env
  import hrl_pkg::*;
  import hrl_emit_formal_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  walk_env_t                         env,
    input  payload_ptr_t                      env_ptr,
    input  logic                              emit_ctl_frame_done,
    input  logic         [   HIT_COUNT_W-1:0] emit_ctl_frame_hits,
    output logic                              walk_emit_frame_start,
    output frame_desc_t                       walk_emit_frame,
    output logic                              walk_emit_hit_valid,
    output walk_hit_t                         walk_emit_hit,
    output logic                              walk_emit_frame_end,
    // walk state, for the harness checks and invariants
    output logic         [         SEQ_W-1:0] frames_started,
    output logic                              frame_open,
    output frame_desc_t                       frame_desc,
    output logic         [   HIT_COUNT_W-1:0] hits_sent,
    output logic         [   HIT_COUNT_W-1:0] frame_clusters,
    output logic         [         GAP_W-1:0] since_start,
    output logic         [         GAP_W-1:0] since_hit,
    output logic                              cluster_open,
    output logic                              first_open,
    output logic                              hit_ready,
    output logic         [ HELD_FRAMES_W-1:0] held_frames,
    output logic         [  HELD_STACK_W-1:0] held_stack,
    output logic         [HELD_RECORDS_W-1:0] held_records
);

  logic room;
  logic frame_last_hit;
  logic second_side;

  // Ring room as ctl grants it. The emitter's own frame_done frees it, which the harness checks
  // hold to the frame record before it.
  assign room = held_frames < HELD_FRAMES_W'(EMIT_FRAMES)
      && 32'(held_stack) + 2 * 32'(env.desc.hits) <= STACK_RING_DEPTH
      && 32'(held_records) + 32'(env.desc.hits) <= RECORD_RING_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_frames  <= '0;
      held_stack   <= '0;
      held_records <= '0;
    end else begin
      held_frames <= held_frames + HELD_FRAMES_W'(walk_emit_frame_start)
          - HELD_FRAMES_W'(emit_ctl_frame_done);
      held_stack <= held_stack
          + (walk_emit_frame_start ? HELD_STACK_W'(2 * walk_emit_frame.hits) : '0)
          - (emit_ctl_frame_done ? HELD_STACK_W'(2 * emit_ctl_frame_hits) : '0);
      held_records <= held_records
          + (walk_emit_frame_start ? HELD_RECORDS_W'(walk_emit_frame.hits) : '0)
          - (emit_ctl_frame_done ? HELD_RECORDS_W'(emit_ctl_frame_hits) : '0);
    end
  end

  // frames
  always_comb begin
    walk_emit_frame = env.desc;
    walk_emit_frame.frame_seq = frames_started;
    if (env.desc.abort) begin
      walk_emit_frame.hits = '0;
    end
    if (!walk_emit_frame_start) begin
      walk_emit_frame = frame_desc;
    end
  end

  assign walk_emit_frame_start = env.start && !frame_open && room;

  always_comb begin
    assume (env.desc.hits <= HIT_COUNT_W'(MAX_HITS));
    assume (env.desc.payload_segments <= FRAME_SEGMENTS_W'(FRAME_SEGMENTS_MAX));
  end

  // since_start is zero in the cycle after the start, so the first hit can come three cycles
  // after the start, in the fourth cycle of the first walk slot
  assign hit_ready = frame_open && hits_sent < frame_desc.hits && since_start >= GAP_W'(2)
      && since_hit >= GAP_W'(WALK_SLOT_CYCLES);
  assign walk_emit_hit_valid = env.hit && hit_ready;
  assign frame_last_hit = (hits_sent + 1'b1) == frame_desc.hits;
  assign second_side = cluster_open && !first_open;

  // A collision hit is a cluster of its own, and the frame's last hit closes its cluster. The
  // hit's position, charge and peak stay zero, because the harnesses check the places of hits
  // and records, not their arithmetic.
  always_comb begin
    walk_emit_hit = '0;
    walk_emit_hit.entry = !cluster_open;
    walk_emit_hit.collision = !cluster_open && env.collision;
    walk_emit_hit.side = second_side ? SIDE_SECOND : SIDE_FIRST;
    walk_emit_hit.end_first = !second_side
        && (walk_emit_hit.collision || frame_last_hit || env.close_first);
    walk_emit_hit.second_follows = walk_emit_hit.end_first && !walk_emit_hit.collision
        && !frame_last_hit && env.second;
    walk_emit_hit.end_cluster = second_side ? (frame_last_hit || env.close)
        : (walk_emit_hit.end_first && !walk_emit_hit.second_follows);
    walk_emit_hit.ptr = env_ptr;
  end

  // a frame of zero hits passes in one cycle, any other ends after its last hit
  assign walk_emit_frame_end = walk_emit_frame_start ? (walk_emit_frame.hits == '0)
      : (frame_open && hits_sent == frame_desc.hits && env.frame_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_started <= '0;
      frame_open     <= 1'b0;
      hits_sent      <= '0;
      frame_clusters <= '0;
      since_start    <= '0;
      since_hit      <= '1;
      cluster_open   <= 1'b0;
      first_open     <= 1'b0;
    end else begin
      if (walk_emit_frame_start) begin
        frames_started <= frames_started + 1'b1;
        frame_open     <= !walk_emit_frame_end;
        hits_sent      <= '0;
        frame_clusters <= '0;
        since_start    <= '0;
      end else begin
        if (walk_emit_frame_end) begin
          frame_open <= 1'b0;
        end
        if (since_start != '1) begin
          since_start <= since_start + 1'b1;
        end
      end

      if (walk_emit_hit_valid) begin
        hits_sent      <= hits_sent + 1'b1;
        frame_clusters <= frame_clusters + HIT_COUNT_W'(walk_emit_hit.entry);
        since_hit      <= GAP_W'(1);
        cluster_open   <= !walk_emit_hit.end_cluster;
        first_open     <= !walk_emit_hit.end_first && (walk_emit_hit.side == SIDE_FIRST);
      end else if (since_hit != '1) begin
        since_hit <= since_hit + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_emit_frame_start) begin
      frame_desc <= walk_emit_frame;
    end
  end

endmodule
