// the |=> and $past checks sample the disable iff reset on the clock, which lint then reports
// against the asynchronous reset flops of the design
/* verilator lint_off SYNCASYNCNET */
module hrl_emit_checker
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned OUT_W = AXIS_OUT_F_W
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              walk_emit_frame_start,
    input logic [           HIT_COUNT_W-1:0]                 walk_emit_frame_hits,
    input logic [      FRAME_SEGMENTS_W-1:0]                 walk_emit_frame_segments,
    input logic                                              walk_emit_hit_valid,
    input logic                                              walk_emit_hit_entry,
    input logic                                              walk_emit_hit_second,
    input logic                                              walk_emit_hit_end_first,
    input logic                                              walk_emit_hit_second_follows,
    input logic                                              walk_emit_hit_end_cluster,
    input logic                                              walk_emit_frame_end,
    input logic [                 OUT_W-1:0]                 m_axis_tdata,
    input logic                                              m_axis_tvalid,
    input logic                                              m_axis_tready,
    input logic                                              m_axis_tlast,
    input logic                                              emit_ctl_frame_done,
    input logic [           HIT_COUNT_W-1:0]                 emit_ctl_frame_hits,
    input logic [      FRAME_SEGMENTS_W-1:0]                 emit_ctl_frame_segments,
    input logic                                              emit_ctl_cluster_sent,
    input logic                                              stack_idstack_we,
    input logic [     STACK_RING_ADDR_W-1:0]                 stack_idstack_addr,
    input logic                                              read_idstack_req,
    input logic [     STACK_RING_ADDR_W-1:0]                 read_idstack_addr,
    input logic                                              idstack_read_grant,
    input logic                                              stack_record_we,
    input logic [    RECORD_RING_ADDR_W-1:0]                 stack_record_addr,
    input logic                                              read_record_req,
    input logic [    RECORD_RING_ADDR_W-1:0]                 read_record_addr,
    input logic                                              record_read_grant,
    input logic                                              frames_push,
    input logic                                              frames_pop,
    input logic                                              frames_head_valid,
    input logic                                              frames_ram_write,
    input logic                                              item_push,
    input logic                                              item_pop,
    input logic                                              item_full,
    input logic                                              item_empty,
    input logic                                              record_push,
    input logic                                              record_pop,
    input logic                                              record_full,
    input logic                                              record_empty,
    input logic                                              side_push,
    input logic                                              side_pop,
    input logic                                              side_full,
    input logic                                              side_empty,
    input logic                                              skid_push,
    input logic                                              skid_pop,
    input logic                                              skid_full,
    input logic                                              skid_empty,
    input logic [    $clog2(AXIS_DEPTH)-1:0]                 skid_count,
    input logic [$clog2(AXIS_DEPTH + 1)-1:0]                 beats_outstanding,
    input logic                                              beat_in_flight,
    input logic                                              out_valid,
    input logic                                              div_in_valid,
    input logic [                       1:0][DIVIDEND_W-1:0] div_in_dividend,
    input logic [      CLUSTER_CHARGE_W-1:0]                 div_in_divisor,
    input logic                                              div_charge_zero,
    input logic                                              div_out_valid,
    input logic [                       1:0][QUOTIENT_W-1:0] div_out_quotient
);

  localparam int unsigned GAP_W = 3;
  localparam int unsigned STACK_RING_HITS = STACK_RING_DEPTH / 2;
  localparam int unsigned RING_HITS = ((BUILD == BUILD_F) && (STACK_RING_HITS < RECORD_RING_DEPTH))
      ? STACK_RING_HITS : RECORD_RING_DEPTH;
  localparam int NO_FRAME = -1;

  typedef struct {
    int unsigned                 hits;
    logic [FRAME_SEGMENTS_W-1:0] segments;
  } frame_t;

  // reference frame order, counted from the interface events
  int                      frames_started;
  int                      frames_ended;
  int                      frames_done;
  int                      frames_read;
  int                      frames_queued;
  int unsigned             reserved_hits;
  int unsigned             frame_entries;
  frame_t                  frames_in_emit     [                $];

  // every ring entry remembers the frame that wrote it last
  int                      stack_owner        [ STACK_RING_DEPTH];
  int                      record_owner       [RECORD_RING_DEPTH];
  int                      cluster_frames     [                $];
  int                      record_frames      [                $];
  int                      record_reader;

  logic        [GAP_W-1:0] hit_gap;
  logic                    idstack_read;
  logic                    record_read;
  logic                    cluster_open;
  logic                    first_open;
  logic                    second_expected;
  logic                    frame_open;
  logic                    idstack_read_ok;
  logic                    idstack_write_ok;
  logic                    record_read_ok;
  logic                    record_write_ok;
  logic                    done_in_order;
  logic                    entries_in_reserve;

  assign idstack_read = read_idstack_req && idstack_read_grant;
  assign record_read  = read_record_req && record_read_grant;
  assign frame_open   = (frames_started != frames_ended) || walk_emit_frame_start;

  // An entry may be written once the frame that wrote it before has left, and read only by the
  // frame that wrote it. Records are read in the order they are written.
  always_comb begin
    idstack_write_ok = stack_owner[stack_idstack_addr] < frames_done;
    idstack_read_ok = stack_owner[read_idstack_addr] == frames_read;
    record_write_ok = (record_owner[stack_record_addr] < frames_done)
        && (cluster_frames.size() != 0);
    record_reader = (record_frames.size() != 0) ? record_frames[0] : NO_FRAME;
    record_read_ok = (record_owner[read_record_addr] == record_reader) && (record_reader >= 0);
    done_in_order = (frames_in_emit.size() != 0)
        && (emit_ctl_frame_hits == HIT_COUNT_W'(frames_in_emit[0].hits))
        && ((BUILD == BUILD_S) || (emit_ctl_frame_segments == frames_in_emit[0].segments));
    entries_in_reserve = frame_entries < 2 * walk_hits_of_current();
  end

  function automatic int unsigned walk_hits_of_current();
    return (frames_in_emit.size() != 0) ? frames_in_emit[frames_in_emit.size()-1].hits : 0;
  endfunction

  // reference state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_started <= 0;
      frames_ended   <= 0;
      frames_done    <= 0;
      frames_read    <= 0;
      frames_queued  <= 0;
      reserved_hits  <= 0;
      frame_entries  <= 0;
      frames_in_emit.delete();
      cluster_frames.delete();
      record_frames.delete();
      for (int entry = 0; entry < STACK_RING_DEPTH; entry++) begin
        stack_owner[entry] <= NO_FRAME;
      end
      for (int entry = 0; entry < RECORD_RING_DEPTH; entry++) begin
        record_owner[entry] <= NO_FRAME;
      end
    end else begin
      if (walk_emit_frame_start) begin
        frame_t frame;
        frame.hits = 32'(walk_emit_frame_hits);
        frame.segments = walk_emit_frame_segments;
        frames_in_emit.push_back(frame);
        frames_started <= frames_started + 1;
        frame_entries  <= 0;
      end
      if (walk_emit_frame_end) begin
        frames_ended <= frames_ended + 1;
      end
      if (walk_emit_hit_valid && walk_emit_hit_entry) begin
        cluster_frames.push_back(frames_started - 1);
      end

      if (stack_idstack_we) begin
        stack_owner[stack_idstack_addr] <= frames_started - 1;
        if (!walk_emit_frame_start) begin
          frame_entries <= frame_entries + 1;
        end
      end
      if (stack_record_we && (cluster_frames.size() != 0)) begin
        record_owner[stack_record_addr] <= cluster_frames[0];
        record_frames.push_back(cluster_frames[0]);
        void'(cluster_frames.pop_front());
      end
      if (record_read && (record_frames.size() != 0)) begin
        void'(record_frames.pop_front());
      end

      if (frames_push) begin
        frames_queued <= frames_queued + 1;
      end
      if (frames_pop) begin
        frames_read <= frames_read + 1;
      end
      if (emit_ctl_frame_done) begin
        frames_done <= frames_done + 1;
        if (frames_in_emit.size() != 0) begin
          void'(frames_in_emit.pop_front());
        end
      end

      if (walk_emit_frame_start && !emit_ctl_frame_done) begin
        reserved_hits <= reserved_hits + 32'(walk_emit_frame_hits);
      end else if (!walk_emit_frame_start && emit_ctl_frame_done) begin
        reserved_hits <= reserved_hits - 32'(emit_ctl_frame_hits);
      end else if (walk_emit_frame_start && emit_ctl_frame_done) begin
        reserved_hits <= reserved_hits + 32'(walk_emit_frame_hits) - 32'(emit_ctl_frame_hits);
      end
    end
  end

  // walk event spacing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_gap <= '1;
    end else if (walk_emit_hit_valid) begin
      hit_gap <= '0;
    end else if (hit_gap != '1) begin
      hit_gap <= hit_gap + 1'b1;
    end
  end

  // cluster marks of the visited hits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_open    <= 1'b0;
      first_open      <= 1'b0;
      second_expected <= 1'b0;
    end else if (walk_emit_hit_valid) begin
      cluster_open <= !walk_emit_hit_end_cluster;
      if (walk_emit_hit_entry) begin
        first_open <= !walk_emit_hit_end_first;
      end else if (walk_emit_hit_end_first) begin
        first_open <= 1'b0;
      end
      if (walk_emit_hit_end_first) begin
        second_expected <= walk_emit_hit_second_follows;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_hit_valid |-> walk_emit_hit_entry == !cluster_open)
  else $error("emit: entry mark does not match the open cluster");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_hit_valid && !walk_emit_hit_entry |-> walk_emit_hit_second
                                                    == (!first_open && second_expected))
  else $error("emit: hit on the wrong side");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_hit_valid && walk_emit_hit_entry |-> !walk_emit_hit_second)
  else $error("emit: entry on the second side");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_hit_valid && walk_emit_hit_end_cluster && !walk_emit_hit_second
      |-> walk_emit_hit_end_first && !walk_emit_hit_second_follows)
  else $error("emit: cluster ends on its first side while a second side is announced");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_frame_end |-> walk_emit_hit_valid ? walk_emit_hit_end_cluster : !cluster_open)
  else $error("emit: frame ends inside a cluster");

  // walk partner
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_hit_valid |-> hit_gap >= GAP_W'(WALK_SLOT_CYCLES - 1))
  else $error("emit: hit events closer than one walk slot");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_hit_valid |-> frames_started != frames_ended && !walk_emit_frame_end)
  else $error("emit: hit outside a frame or in the cycle its frame starts or ends");

  assert property (@(posedge clk) disable iff (!rst_n) walk_emit_frame_end |-> frame_open)
  else $error("emit: frame end outside a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_emit_frame_start |-> frames_started == frames_ended)
  else $error("emit: frame started while another is walked");

  // rings and frame queue, against the reservations of the frames in emission
  assert property (@(posedge clk) disable iff (!rst_n) reserved_hits <= RING_HITS)
  else $error("emit: ring reservations of %0d hits exceed the rings", reserved_hits);

  assert property (@(posedge clk) disable iff (!rst_n) frames_started - frames_done <= EMIT_FRAMES)
  else $error("emit: more than EMIT_FRAMES frames between walk start and end of emission");

  assert property (@(posedge clk) disable iff (!rst_n) frames_push |-> frames_ended > frames_queued)
  else $error("emit: frame queued before its walk ended");

  assert property (@(posedge clk) disable iff (!rst_n) frames_pop |-> frames_read < frames_ended)
  else $error("emit: frame left the queue before its walk ended");

  assert property (@(posedge clk) disable iff (!rst_n)
    emit_ctl_frame_done |-> done_in_order && frames_read > frames_done)
  else $error("emit: frame done out of walk order or with the wrong hit or segment count");

  assert property (@(posedge clk) disable iff (!rst_n)
    stack_idstack_we && !walk_emit_frame_start |-> entries_in_reserve)
  else $error("emit: frame writes more id stack entries than it reserved");

  assert property (@(posedge clk) disable iff (!rst_n) stack_idstack_we |-> idstack_write_ok)
  else
    $error("emit: id stack entry %0d overwritten while its frame is emitted", stack_idstack_addr);

  assert property (@(posedge clk) disable iff (!rst_n) idstack_read |-> idstack_read_ok)
  else
    $error(
        "emit: id stack entry %0d read before the walk wrote it for frame %0d",
        read_idstack_addr,
        frames_read
    );

  assert property (@(posedge clk) disable iff (!rst_n) stack_record_we |-> record_write_ok)
  else $error("emit: record %0d overwritten while its frame is emitted", stack_record_addr);

  assert property (@(posedge clk) disable iff (!rst_n) record_read |-> record_read_ok)
  else $error("emit: record %0d read before it was written for its frame", read_record_addr);

  // output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("emit: beat changed or withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) emit_ctl_frame_done == $past(
      m_axis_tvalid && m_axis_tready && m_axis_tlast
  ))
  else $error("emit: frame_done does not follow the last beat");

  assert property (@(posedge clk) disable iff (!rst_n) emit_ctl_cluster_sent |-> $past(
      m_axis_tvalid && m_axis_tready && !m_axis_tlast
  ))
  else $error("emit: cluster_sent without a taken beat");

  if (BUILD == BUILD_S) begin : g_no_idstack
    assert property (@(posedge clk) disable iff (!rst_n) !idstack_read && !stack_idstack_we)
    else $error("emit: id stack access in S");
  end else begin : g_idstack_write
    // the hit write and the header write share the ring's write port
    assert property (@(posedge clk) disable iff (!rst_n)
      !(u_stack.g_idstack.hit_write_s1 && u_stack.g_idstack.header_write_s2))
    else $error("emit: hit and header write of the id stack in one cycle");
  end

  // fifos
  assert property (@(posedge clk) disable iff (!rst_n) item_push |-> !item_full)
  else $error("emit: item fifo overflow");
  assert property (@(posedge clk) disable iff (!rst_n) item_pop |-> !item_empty)
  else $error("emit: item fifo underflow");
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> !record_full)
  else $error("emit: record fifo overflow");
  assert property (@(posedge clk) disable iff (!rst_n) record_pop |-> !record_empty)
  else $error("emit: record fifo underflow");
  assert property (@(posedge clk) disable iff (!rst_n) side_push |-> !side_full)
  else $error("emit: divider side fifo overflow");
  assert property (@(posedge clk) disable iff (!rst_n) side_pop |-> !side_empty)
  else $error("emit: divider side fifo underflow");
  assert property (@(posedge clk) disable iff (!rst_n) skid_push |-> !skid_full)
  else $error("emit: output skid overflow");
  assert property (@(posedge clk) disable iff (!rst_n) skid_pop |-> !skid_empty)
  else $error("emit: output skid underflow");

  // beat credit, every issued beat not yet taken is on its way, in the skid or in the output
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(beats_outstanding) == 32'(beat_in_flight) + 32'(skid_count) + 32'(out_valid))
  else $error("emit: beat credit %0d does not match the beats held", beats_outstanding);

  // divider, against exact division of the operands it was given
  logic [DIV_LATENCY-1:0]                      div_expect_valid;
  logic [DIV_LATENCY-1:0][1:0][DIVIDEND_W-1:0] div_expect;
  logic [      GAP_W-1:0]                      div_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_expect_valid <= '0;
    end else begin
      div_expect_valid <= {div_expect_valid[DIV_LATENCY-2:0], div_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = DIV_LATENCY - 1; stage > 0; stage--) begin
      div_expect[stage] <= div_expect[stage-1];
    end
    for (int lane = 0; lane < 2; lane++) begin
      div_expect[0][lane] <= (div_in_divisor == '0) ? '0
                           : div_in_dividend[lane] / DIVIDEND_W'(div_in_divisor);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      div_in_valid |-> div_in_divisor != '0
                       && (div_in_dividend[lane] >> QUOTIENT_W) < DIVIDEND_W'(div_in_divisor))
    else $error("emit: divider operands out of range");

    assert property (@(posedge clk) disable iff (!rst_n)
      div_out_valid |-> DIVIDEND_W'(div_out_quotient[lane]) == div_expect[DIV_LATENCY-1][lane])
    else $error("emit: divider quotient wrong");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    div_out_valid == div_expect_valid[DIV_LATENCY-1])
  else $error("emit: divider latency wrong");

  // a divider stage holds one division for DIV_ISSUE_CYCLES cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_gap <= '1;
    end else if (div_in_valid) begin
      div_gap <= '0;
    end else if (div_gap != '1) begin
      div_gap <= div_gap + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    div_in_valid |-> div_gap >= GAP_W'(DIV_ISSUE_CYCLES - 1))
  else $error("emit: divider operands closer than %0d cycles", DIV_ISSUE_CYCLES);

  // coverage
  record_wait_cover :
  cover property (@(posedge clk) disable iff (!rst_n) read_record_req && !record_read_grant);

  record_wrap_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
    stack_record_we && stack_record_addr == RECORD_RING_ADDR_W'(RECORD_RING_DEPTH - 1));

  frames_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) frames_started - frames_done == EMIT_FRAMES);

  frames_ram_cover :
  cover property (@(posedge clk) disable iff (!rst_n) frames_ram_write);

  item_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) item_full);

  skid_full_cover :
  cover property (@(posedge clk) disable iff (!rst_n) skid_full);

  zero_charge_cover :
  cover property (@(posedge clk) disable iff (!rst_n) div_in_valid && div_charge_zero);

  frame_pass_cover :
  cover property (@(posedge clk) disable iff (!rst_n) walk_emit_frame_start && walk_emit_frame_end);

  summary_wait_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
    !frames_head_valid && (frames_ended != frames_read));

  if (BUILD == BUILD_F) begin : g_idstack_cover
    idstack_wait_cover :
    cover property (@(posedge clk) disable iff (!rst_n) read_idstack_req && !idstack_read_grant);

    idstack_wrap_cover :
    cover property (@(posedge clk) disable iff (!rst_n)
      stack_idstack_we && stack_idstack_addr == STACK_RING_ADDR_W'(STACK_RING_DEPTH - 1));

    header_before_summary_cover :
    cover property (@(posedge clk) disable iff (!rst_n)
      idstack_read && !frames_head_valid && (frames_ended != frames_read));

    // a header is waiting while the frame's walk has ended and its summary is still on its way
    header_guard_cover :
    cover property (@(posedge clk) disable iff (!rst_n)
      (u_read.g_walker.walker_headers != u_read.stack_read_progress.headers_written)
        && !frames_head_valid && !u_read.frame_open);
  end else begin : g_counter_cover
    record_guard_cover :
    cover property (@(posedge clk) disable iff (!rst_n)
      (u_read.g_counter.counter_records != u_read.stack_read_progress.records_written)
        && !frames_head_valid && !u_read.frame_open);
  end

endmodule

bind hrl_emit hrl_emit_checker #(
    .BUILD(BUILD),
    .OUT_W(OUT_W)
) u_emit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .walk_emit_frame_start(walk_emit_frame_start),
    .walk_emit_frame_hits(walk_emit_frame.hits),
    .walk_emit_frame_segments(walk_emit_frame.payload_segments),
    .walk_emit_hit_valid(walk_emit_hit_valid),
    .walk_emit_hit_entry(walk_emit_hit.entry),
    .walk_emit_hit_second(walk_emit_hit.side == SIDE_SECOND),
    .walk_emit_hit_end_first(walk_emit_hit.end_first),
    .walk_emit_hit_second_follows(walk_emit_hit.second_follows),
    .walk_emit_hit_end_cluster(walk_emit_hit.end_cluster),
    .walk_emit_frame_end(walk_emit_frame_end),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .emit_ctl_frame_done(emit_ctl_frame_done),
    .emit_ctl_frame_hits(emit_ctl_frame_hits),
    .emit_ctl_frame_segments(emit_ctl_frame_segments),
    .emit_ctl_cluster_sent(emit_ctl_cluster_sent),
    .stack_idstack_we(stack_idstack_we),
    .stack_idstack_addr(stack_idstack_addr),
    .read_idstack_req(read_idstack_req),
    .read_idstack_addr(read_idstack_addr),
    .idstack_read_grant(idstack_read_grant),
    .stack_record_we(stack_record_we),
    .stack_record_addr(stack_record_addr),
    .read_record_req(read_record_req),
    .read_record_addr(read_record_addr),
    .record_read_grant(record_read_grant),
    .frames_push(stack_frames_push),
    .frames_pop(read_frames_pop),
    .frames_head_valid(frames_read_valid),
    .frames_ram_write(u_frames.ram_write),
    .item_push(u_read.item_push),
    .item_pop(u_read.item_pop),
    .item_full(u_read.item_full),
    .item_empty(u_read.item_empty),
    .record_push(u_read.prefetch_pending_s1),
    .record_pop(u_read.record_pop),
    .record_full(u_read.record_full),
    .record_empty(u_read.record_empty),
    .side_push(u_stack.finish_s3),
    .side_pop(u_stack.div_valid),
    .side_full(u_stack.side_full),
    .side_empty(u_stack.side_empty),
    .skid_push(u_axis.skid_push),
    .skid_pop(u_axis.skid_pop),
    .skid_full(u_axis.skid_full),
    .skid_empty(u_axis.skid_empty),
    .skid_count(u_axis.skid_count),
    .beats_outstanding(u_read.outstanding),
    .beat_in_flight(u_read.beat_valid_s1),
    .out_valid(u_axis.out_valid),
    .div_in_valid(u_stack.finish_s3),
    .div_in_dividend(u_stack.div_dividend_s3),
    .div_in_divisor(u_stack.div_divisor_s3),
    .div_charge_zero(u_stack.charge_zero_s3),
    .div_out_valid(u_stack.div_valid),
    .div_out_quotient(u_stack.div_quotient)
);
