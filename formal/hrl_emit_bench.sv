// hrl_emit in build F under the free walk side, with a payload model, for both emit harnesses
module hrl_emit_bench
  import hrl_pkg::*;
  import hrl_emit_formal_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input walk_env_t    env,
    input payload_ptr_t env_ptr,
    input logic         m_axis_tready
);

  localparam int unsigned OUT_W = AXIS_OUT_F_W;
  localparam int unsigned SKID_DEPTH = hrl_emit_pkg::AXIS_DEPTH - 1;

  // emit ports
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

  // walk side
  logic          [           SEQ_W-1:0] frames_started;
  logic                                 frame_open;
  frame_desc_t                          frame_desc;
  logic          [     HIT_COUNT_W-1:0] hits_sent;
  logic          [     HIT_COUNT_W-1:0] frame_clusters;
  logic          [           GAP_W-1:0] since_start;
  logic          [           GAP_W-1:0] since_hit;
  logic                                 cluster_open;
  logic                                 first_open;
  logic                                 hit_ready;
  logic          [   HELD_FRAMES_W-1:0] held_frames;
  logic          [    HELD_STACK_W-1:0] held_stack;
  logic          [  HELD_RECORDS_W-1:0] held_records;
  logic          [         HISTORY-1:0] hit_history;

  // beats between issue and the port, oldest first
  logic          [          FLIGHT-1:0] flight_valid;
  flight_beat_t  [          FLIGHT-1:0] flight_beat;
  logic          [                 2:0] flight_beats;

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

  always_ff @(posedge clk) begin
    if (emit_hitbuf_word_en) begin
      hitbuf_emit_word_rdata <= payload_word(emit_hitbuf_word_addr);
    end
  end

  hrl_emit_walk_env u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .env                  (env),
      .env_ptr              (env_ptr),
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

  always_comb begin
    int unsigned position;
    flight_valid = '0;
    flight_beat  = '0;
    position     = 0;
    if (u_emit.u_axis.out_valid) begin
      flight_valid[0] = 1'b1;
      flight_beat[0]  = u_emit.u_axis.out_beat;
      position        = 1;
    end
    for (int entry = 0; entry < SKID_DEPTH; entry++) begin
      if (32'(entry) < 32'(u_emit.u_axis.u_skid_fifo.count)) begin
        flight_valid[position] = 1'b1;
        flight_beat[position] = u_emit.u_axis.u_skid_fifo.entries[
            (32'(u_emit.u_axis.u_skid_fifo.read_ptr)+entry)%SKID_DEPTH];
        position++;
      end
    end
    if (u_emit.u_read.read_axis_valid) begin
      flight_valid[position] = 1'b1;
      flight_beat[position]  = {u_emit.u_read.read_axis_data, u_emit.u_read.read_axis_side};
      position++;
    end
    flight_beats = 3'(position);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_history <= '0;
    end else begin
      hit_history <= {hit_history[HISTORY-2:0], walk_emit_hit_valid};
    end
  end

  // hit events are at least a walk slot apart, and since_hit counts from the last one
  always_comb begin
    if (rst_n) begin
      for (int age = 0; age < HISTORY; age++) begin
        for (int later = age + 1; later < HISTORY && later < age + WALK_SLOT_CYCLES; later++) begin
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
    end
  end

endmodule
