module hrl_top_checker
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    localparam int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W
) (
    input logic clk,
    input logic rst_n,

    input logic [AXIS_IN_W-1:0] s_axis_tdata,
    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic                 s_axis_tlast,

    input logic [OUT_W-1:0] m_axis_tdata,
    input logic             m_axis_tvalid,
    input logic             m_axis_tready,
    input logic             m_axis_tlast,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic        ctl_walk_frame_valid,
    // only ctx and hits of the descriptor are checked here
    // verilator lint_off UNUSEDSIGNAL
    input frame_desc_t ctl_walk_frame,
    // verilator lint_on UNUSEDSIGNAL
    input logic        walk_ctl_frame_take,
    input logic        walk_ctl_release,
    input logic        walk_ctl_release_ctx,

    input logic          [NUM_CTX-1:0] ingest_pend_set_en,
    input logic                        ingest_ctl_fill_done,
    // only the hit count and abort of the summary are used here
    // verilator lint_off UNUSEDSIGNAL
    input fill_summary_t               ingest_ctl_fill_summary
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned CYCLE_COUNT_W = 32;
  localparam logic [31:0] ID_EXPECTED = ID_VALUE | {24'd0, (BUILD == BUILD_F) ? ID_BUILD_F : ID_BUILD_S};

  // reference reset synchronizer
  logic reset_sync_q1;
  logic reset_sync_q2;
  logic logic_in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync_q1 <= 1'b0;
      reset_sync_q2 <= 1'b0;
    end else begin
      reset_sync_q1 <= 1'b1;
      reset_sync_q2 <= reset_sync_q1;
    end
  end

  assign logic_in_reset = !reset_sync_q2;

  // transfers
  logic in_beat;
  logic out_beat;
  logic apb_access;
  logic apb_done;
  logic apb_mapped;

  logic [5:0] handshake_controls;
  logic [OUT_W:0] out_payload;
  logic [AXIS_IN_W:0] in_payload;
  logic [APB_ADDR_W+36:0] apb_request;

  assign handshake_controls = {
    s_axis_tready, m_axis_tvalid, pready, s_axis_tvalid, m_axis_tready, psel
  };
  assign out_payload = {m_axis_tdata, m_axis_tlast};
  assign in_payload = {s_axis_tdata, s_axis_tlast};
  assign apb_request = {paddr, pwrite, pwdata, pstrb};

  logic controls_known;
  logic out_payload_known;

  assign controls_known = !$isunknown(handshake_controls);
  assign out_payload_known = !$isunknown(out_payload);

  // transfers offered in the previous cycle and not yet taken
  logic                   out_waiting_q;
  logic                   in_waiting_q;
  logic                   apb_setup_q;
  logic                   apb_waiting_q;
  logic [        OUT_W:0] out_payload_q;
  logic [    AXIS_IN_W:0] in_payload_q;
  logic [APB_ADDR_W+36:0] apb_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_waiting_q <= 1'b0;
      in_waiting_q  <= 1'b0;
      apb_setup_q   <= 1'b0;
      apb_waiting_q <= 1'b0;
      out_payload_q <= '0;
      in_payload_q  <= '0;
      apb_request_q <= '0;
    end else begin
      out_waiting_q <= m_axis_tvalid && !m_axis_tready;
      in_waiting_q  <= s_axis_tvalid && !s_axis_tready;
      apb_setup_q   <= psel && !penable;
      apb_waiting_q <= psel && penable && !pready;
      out_payload_q <= out_payload;
      in_payload_q  <= in_payload;
      apb_request_q <= apb_request;
    end
  end

  assign in_beat = s_axis_tvalid && s_axis_tready;
  assign out_beat = m_axis_tvalid && m_axis_tready;
  assign apb_access = psel && penable;
  assign apb_done = psel && penable && pready;
  assign apb_mapped = paddr[APB_ADDR_W-1:2] <= REG_DRAIN_MAX[APB_ADDR_W-1:2];

  // cycles since the logic left reset, saturating
  logic [CYCLE_COUNT_W-1:0] cycles_out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= '0;
    end else if (!logic_in_reset && cycles_out_of_reset != '1) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1'b1;
    end
  end

  // Flops that power up at zero see no falling reset edge and clear only at the first rising edge,
  // so the port check skips that edge.
  bit powered_up = 1'b0;

  always @(posedge clk) powered_up <= 1'b1;

  // ports in reset
  a_no_transfer_in_reset :
  assert property (@(posedge clk)
    powered_up && logic_in_reset |-> !s_axis_tready && !m_axis_tvalid && !pready)
  else $error("a port offers or accepts a transfer while the logic is in reset");

  a_no_unknown_control :
  assert property (@(posedge clk) disable iff (logic_in_reset) controls_known)
  else $error("unknown value on a valid, ready or select");

  a_no_unknown_out_beat :
  assert property (@(posedge clk) disable iff (logic_in_reset) m_axis_tvalid |-> out_payload_known)
  else $error("unknown output beat");

  // init after reset
  a_init_holds_input :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    cycles_out_of_reset < INIT_CYCLES |-> !s_axis_tready)
  else $error("s_axis_tready high during INIT");

  a_first_word_after_init :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    cycles_out_of_reset == INIT_CYCLES && s_axis_tvalid |-> s_axis_tready)
  else $error("word offered in the first cycle after INIT not accepted");

  // handshakes hold their payload until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    out_waiting_q |-> m_axis_tvalid && out_payload == out_payload_q)
  else $error("m_axis beat changed or withdrawn before it was taken");

  a_in_hold :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    in_waiting_q |-> s_axis_tvalid && in_payload == in_payload_q)
  else $error("s_axis beat changed or withdrawn before it was taken");

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    apb_setup_q |-> psel && penable && apb_request == apb_request_q)
  else $error("apb setup phase not followed by its access phase");

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    apb_waiting_q |-> psel && penable && apb_request == apb_request_q)
  else $error("apb access phase dropped before pready");

  // apb, slave side
  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (logic_in_reset) apb_access |-> pready)
  else $error("pready low in an access phase");

  a_apb_error_unmapped :
  assert property (@(posedge clk) disable iff (logic_in_reset) apb_done |-> pslverr == !apb_mapped)
  else $error("pslverr does not match the register map at %h", paddr);

  a_apb_unmapped_reads_zero :
  assert property (@(posedge clk) disable iff (logic_in_reset) apb_done && !pwrite && !apb_mapped |-> prdata == '0)
  else $error("read of unmapped address %h returned %h", paddr, prdata);

  a_apb_id :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    apb_done && !pwrite && paddr[APB_ADDR_W-1:2] == REG_ID[APB_ADDR_W-1:2] |-> prdata == ID_EXPECTED)
  else $error("ID read %h", prdata);

  a_apb_version :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    apb_done && !pwrite && paddr[APB_ADDR_W-1:2] == REG_VERSION[APB_ADDR_W-1:2] |-> prdata == VERSION_VALUE)
  else $error("VERSION read %h", prdata);

  a_apb_ctrl_reserved :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    apb_done && !pwrite && paddr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2] |-> prdata[31:9] == '0
      && prdata[7:4] == '0)
  else $error("CTRL read %h sets a reserved bit", prdata);

  // STATUS.INIT_BUSY is set exactly during the INIT cycles
  a_status_init_busy :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    apb_done && !pwrite && paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2]
      |-> prdata[0] == (cycles_out_of_reset < INIT_CYCLES))
  else $error("STATUS.INIT_BUSY %0d in cycle %0d after reset", prdata[0], cycles_out_of_reset);

  a_status_reserved :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    apb_done && !pwrite && paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2]
      |-> prdata[31:10] == '0 && prdata[7:6] == '0 && prdata[4] == 1'b0)
  else $error("STATUS read %h sets a reserved bit", prdata);

  if (BUILD == BUILD_S) begin : g_status_s
    a_status_no_payload :
    assert property (@(posedge clk) disable iff (logic_in_reset)
      apb_done && !pwrite && paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2] |-> prdata[5] == '0)
    else $error("STATUS.PAYLOAD_BUSY set in build S");
  end

  // output framing
  logic                    out_first_q;
  logic [       OUT_W-1:0] out_previous_q;
  logic [             1:0] out_position_q;
  logic [            31:0] out_group_head_q;
  logic [       SEQ_W-1:0] out_frames_q;
  logic                    out_after_reset_q;
  logic                    frame_head_type;
  logic [AXIS_OUT_F_W-1:0] frame_word0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_first_q       <= 1'b1;
      out_previous_q    <= '0;
      out_position_q    <= '0;
      out_group_head_q  <= '0;
      out_frames_q      <= '0;
      out_after_reset_q <= 1'b1;
    end else if (!logic_in_reset && out_beat) begin
      out_first_q    <= m_axis_tlast;
      out_previous_q <= m_axis_tdata;
      out_position_q <= m_axis_tlast ? 2'd0 : out_position_q + 2'd1;
      if (out_position_q == 2'd0) out_group_head_q <= m_axis_tdata[31:0];
      if (m_axis_tlast) begin
        out_frames_q      <= out_frames_q + 1'b1;
        out_after_reset_q <= 1'b0;
      end
    end
  end

  generate
    if (BUILD == BUILD_F) begin : g_framing_f
      assign frame_word0 = AXIS_OUT_F_W'(out_previous_q);
      assign frame_head_type = !out_first_q && frame_word0[63:60] == WT_FRAME;

      a_first_beat_type :
      assert property (@(posedge clk) disable iff (logic_in_reset)
        out_beat && out_first_q |-> m_axis_tdata[63:60] inside {WT_HIT, WT_FRAME})
      else $error("first beat of an output frame has type %h", m_axis_tdata[63:60]);

      a_frame_record_word1 :
      assert property (@(posedge clk) disable iff (logic_in_reset)
        out_beat && m_axis_tlast |-> frame_head_type && m_axis_tdata[47:0] == '0)
      else $error("tlast beat is not word 1 of a frame record");

    end else begin : g_framing_s
      assign frame_word0 = {out_group_head_q, 32'd0};
      assign frame_head_type = out_group_head_q[31:28] == WT_FRAME;

      a_record_type :
      assert property (@(posedge clk) disable iff (logic_in_reset)
        out_beat && out_position_q == 2'd0 |-> m_axis_tdata[31:28] inside {WT_CLUSTER, WT_FRAME})
      else $error("record beat 0 has type %h", m_axis_tdata[31:28]);

      a_tlast_position :
      assert property (@(posedge clk) disable iff (logic_in_reset)
        out_beat && out_position_q == 2'd3 |-> m_axis_tlast == frame_head_type)
      else $error("tlast does not close a frame record");

      a_tlast_only_last_beat :
      assert property (@(posedge clk) disable iff (logic_in_reset)
        out_beat && out_position_q != 2'd3 |-> !m_axis_tlast)
      else $error("tlast inside a record");

      a_frame_record_word1 :
      assert property (@(posedge clk) disable iff (logic_in_reset)
        out_beat && m_axis_tlast |-> m_axis_tdata == '0)
      else $error("reserved bits of a frame record set");

    end
  endgenerate

  a_frame_sequence :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    out_beat && m_axis_tlast |-> frame_word0[47:32] == out_frames_q)
  else $error("frame record SEQUENCE %0d, expected %0d", frame_word0[47:32], out_frames_q);

  a_first_after_reset :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    out_beat && m_axis_tlast |-> frame_word0[56] == out_after_reset_q)
  else $error("FIRST_AFTER_RESET wrong in frame record %0d", out_frames_q);

  // walk slot timing
  logic                     walk_busy_q;
  logic                     walk_ctx_q;
  logic [CYCLE_COUNT_W-1:0] walk_cycles_q;
  logic [CYCLE_COUNT_W-1:0] walk_length_q;
  logic [CYCLE_COUNT_W-1:0] take_length;
  logic [              1:0] frame_valid_history_q;
  logic                     release_due;
  logic                     release_due_ctx;

  assign take_length = WALK_SLOT_CYCLES * CYCLE_COUNT_W'(ctl_walk_frame.hits);

  always_comb begin
    release_due = 1'b0;
    release_due_ctx = walk_ctx_q;
    if (walk_busy_q && walk_cycles_q == walk_length_q) begin
      release_due = 1'b1;
    end else if (walk_ctl_frame_take && take_length == '0) begin
      release_due = 1'b1;
      release_due_ctx = ctl_walk_frame.ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q           <= 1'b0;
      walk_ctx_q            <= 1'b0;
      walk_cycles_q         <= '0;
      walk_length_q         <= '0;
      frame_valid_history_q <= '0;
    end else if (logic_in_reset) begin
      walk_busy_q           <= 1'b0;
      frame_valid_history_q <= '0;
    end else begin
      frame_valid_history_q <= walk_ctl_frame_take ? 2'd0 : {frame_valid_history_q[0], ctl_walk_frame_valid};
      if (walk_ctl_frame_take && take_length != '0) begin
        walk_busy_q   <= 1'b1;
        walk_ctx_q    <= ctl_walk_frame.ctx;
        walk_cycles_q <= 32'd1;
        walk_length_q <= take_length;
      end else if (release_due) begin
        walk_busy_q <= 1'b0;
      end else if (walk_busy_q) begin
        walk_cycles_q <= walk_cycles_q + 1'b1;
      end
    end
  end

  a_take_needs_frame :
  assert property (@(posedge clk) disable iff (logic_in_reset) walk_ctl_frame_take |-> ctl_walk_frame_valid)
  else $error("walk took a frame that was not offered");

  a_take_after_release :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    walk_ctl_frame_take && walk_busy_q |-> release_due)
  else $error("walk took a frame before the previous release");

  a_release_on_time :
  assert property (@(posedge clk) disable iff (logic_in_reset) walk_ctl_release |-> release_due)
  else $error("release not 5n cycles after take");

  a_release_due :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    release_due |-> walk_ctl_release && walk_ctl_release_ctx == release_due_ctx)
  else $error("no release of context %0d 5n cycles after take", release_due_ctx);

  // back-to-back walks have no gap once the next frame has settled (DR-8)
  a_zero_gap_take :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    walk_ctl_release && ctl_walk_frame_valid && ctl_walk_frame.hits != '0 && frame_valid_history_q == 2'b11
      |-> walk_ctl_frame_take)
  else $error("next frame ready at release but not taken in the release cycle");

  // The first walk slot of a frame follows its last commit write by COMMIT_WALK_CYCLES at the
  // earliest. It follows exactly when the walk is free, the earlier frames are taken and the rings
  // have room, unless the end of fill, which comes in the cycle after the last commit write at the
  // earliest, is later. Ring room is judged from the state three cycles earlier, when the offer
  // was decided, with frames counted out at their last beat.
  localparam int unsigned ROOM_DELAY = 3;
  localparam int unsigned FILL_DONE_CYCLES = 1;
  localparam int unsigned STACK_RING_HITS = STACK_RING_DEPTH / 2;
  localparam int unsigned RING_HITS = ((BUILD == BUILD_F) && (STACK_RING_HITS < RECORD_RING_DEPTH))
      ? STACK_RING_HITS : RECORD_RING_DEPTH;

  typedef struct {
    longint      last_write;
    longint      walk_due;
    int unsigned hits;
  } filled_t;

  longint            cycle_q;
  longint            last_set_q        [   NUM_CTX];
  filled_t           filled_q          [         $];
  int unsigned       fills_q;
  int unsigned       emitted_hits_q    [         $];
  int unsigned       reserved_q;
  int unsigned       reserved_history_q[ROOM_DELAY];
  int unsigned       emitting_history_q[ROOM_DELAY];
  logic              walk_busy_prior_q;
  logic        [1:0] take_history_q;
  logic              next_known;
  filled_t           next_frame;
  logic              commit_walk_due;
  logic              commit_walk_early;

  always_comb begin
    next_known = (filled_q.size() != 0);
    next_frame = next_known ? filled_q[0] : '{last_write: 0, walk_due: 0, hits: 0};
    commit_walk_early = walk_ctl_frame_take && next_known && (next_frame.hits != 0)
        && (cycle_q < next_frame.last_write + longint'(COMMIT_WALK_CYCLES));
    commit_walk_due = next_known && (next_frame.hits != 0)
        && (cycle_q == next_frame.walk_due)
        && (reserved_history_q[ROOM_DELAY-1] + next_frame.hits <= RING_HITS)
        && (emitting_history_q[ROOM_DELAY-1] < EMIT_FRAMES)
        && (release_due || (!walk_busy_prior_q && (take_history_q == '0)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      fills_q <= 0;
      reserved_q <= 0;
      walk_busy_prior_q <= 1'b0;
      take_history_q <= '0;
      filled_q.delete();
      emitted_hits_q.delete();
      for (int x = 0; x < NUM_CTX; x++) begin
        last_set_q[x] <= 0;
      end
      for (int stage = 0; stage < ROOM_DELAY; stage++) begin
        reserved_history_q[stage] <= 0;
        emitting_history_q[stage] <= 0;
      end
    end else if (logic_in_reset) begin
      filled_q.delete();
      emitted_hits_q.delete();
      fills_q <= 0;
      reserved_q <= 0;
      walk_busy_prior_q <= 1'b0;
      take_history_q <= '0;
    end else begin
      int unsigned take_hits;
      take_hits = walk_ctl_frame_take ? 32'(ctl_walk_frame.hits) : 0;
      cycle_q <= cycle_q + 1;
      walk_busy_prior_q <= walk_busy_q;
      take_history_q <= {take_history_q[0], walk_ctl_frame_take};

      for (int x = 0; x < NUM_CTX; x++) begin
        if (ingest_pend_set_en[x]) begin
          last_set_q[x] <= cycle_q;
        end
      end
      if (ingest_ctl_fill_done) begin
        filled_t frame;
        frame.last_write = last_set_q[fills_q%NUM_CTX];
        frame.walk_due   = cycle_q + longint'(COMMIT_WALK_CYCLES) - longint'(FILL_DONE_CYCLES);
        if (frame.last_write + longint'(COMMIT_WALK_CYCLES) > frame.walk_due) begin
          frame.walk_due = frame.last_write + longint'(COMMIT_WALK_CYCLES);
        end
        frame.hits = ingest_ctl_fill_summary.abort ? 0 : 32'(ingest_ctl_fill_summary.committed);
        filled_q.push_back(frame);
        fills_q <= fills_q + 1;
      end
      if (walk_ctl_frame_take && next_known) begin
        void'(filled_q.pop_front());
        emitted_hits_q.push_back(take_hits);
      end

      reserved_history_q[0] <= reserved_q + take_hits;
      emitting_history_q[0] <= 32'(emitted_hits_q.size()) + 32'(walk_ctl_frame_take);
      for (int stage = 1; stage < ROOM_DELAY; stage++) begin
        reserved_history_q[stage] <= reserved_history_q[stage-1];
        emitting_history_q[stage] <= emitting_history_q[stage-1];
      end
      if (out_beat && m_axis_tlast && (emitted_hits_q.size() != 0)) begin
        reserved_q <= reserved_q + take_hits - emitted_hits_q[0];
        void'(emitted_hits_q.pop_front());
      end else begin
        reserved_q <= reserved_q + take_hits;
      end
    end
  end

  a_commit_walk_earliest :
  assert property (@(posedge clk) disable iff (logic_in_reset) !commit_walk_early)
  else $error("first walk slot less than COMMIT_WALK_CYCLES after the last commit write");

  a_fill_done_after_write :
  assert property (@(posedge clk) disable iff (logic_in_reset)
    ingest_ctl_fill_done |-> (cycle_q >= last_set_q[fills_q % NUM_CTX] + longint'(FILL_DONE_CYCLES))
                             && (ingest_pend_set_en[fills_q % NUM_CTX] == 1'b0))
  else $error("end of fill less than FILL_DONE_CYCLES after the last commit write");

  a_commit_walk_exact :
  assert property (@(posedge clk) disable iff (logic_in_reset) commit_walk_due |-> walk_ctl_frame_take)
  else $error("first walk slot not COMMIT_WALK_CYCLES after the last commit write while free");

  // coverage
  c_commit_walk_exact :
  cover property (@(posedge clk) disable iff (logic_in_reset) commit_walk_due && walk_ctl_frame_take);
  c_in_beat :
  cover property (@(posedge clk) disable iff (logic_in_reset) in_beat);
  c_in_stalled :
  cover property (@(posedge clk) disable iff (logic_in_reset) s_axis_tvalid && !s_axis_tready);
  c_out_beat :
  cover property (@(posedge clk) disable iff (logic_in_reset) out_beat);
  c_out_stalled :
  cover property (@(posedge clk) disable iff (logic_in_reset) m_axis_tvalid && !m_axis_tready);
  c_out_frame :
  cover property (@(posedge clk) disable iff (logic_in_reset) out_beat && m_axis_tlast);
  c_apb_write :
  cover property (@(posedge clk) disable iff (logic_in_reset) apb_done && pwrite && apb_mapped);
  c_apb_read :
  cover property (@(posedge clk) disable iff (logic_in_reset) apb_done && !pwrite && apb_mapped);
  c_apb_error :
  cover property (@(posedge clk) disable iff (logic_in_reset) apb_done && pslverr);
  c_status_during_init :
  cover property (@(posedge clk) disable iff (logic_in_reset)
    apb_done && !pwrite && paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2]
      && cycles_out_of_reset < INIT_CYCLES);
  c_apb_during_init :
  cover property (@(posedge clk) disable iff (logic_in_reset) apb_done && cycles_out_of_reset < INIT_CYCLES);
  c_first_word_after_init :
  cover property (@(posedge clk) disable iff (logic_in_reset) in_beat && cycles_out_of_reset == INIT_CYCLES);
  c_walk_take :
  cover property (@(posedge clk) disable iff (logic_in_reset) walk_ctl_frame_take && take_length != '0);
  c_walk_take_empty :
  cover property (@(posedge clk) disable iff (logic_in_reset) walk_ctl_frame_take && take_length == '0);
  c_walk_release :
  cover property (@(posedge clk) disable iff (logic_in_reset) walk_ctl_release);
  c_zero_gap_take :
  cover property (@(posedge clk) disable iff (logic_in_reset) walk_ctl_release && walk_ctl_frame_take);
  c_reset_in_walk :
  cover property (@(posedge clk) !logic_in_reset && walk_busy_q ##1 !rst_n);
  c_reset_with_output :
  cover property (@(posedge clk) !logic_in_reset && m_axis_tvalid ##1 !rst_n);
  c_reset_in_init :
  cover property (@(posedge clk) !logic_in_reset && cycles_out_of_reset < INIT_CYCLES ##1 !rst_n);

endmodule

bind hrl_top hrl_top_checker #(
    .BUILD(BUILD)
) u_hrl_top_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axis_tdata           (s_axis_tdata),
    .s_axis_tvalid          (s_axis_tvalid),
    .s_axis_tready          (s_axis_tready),
    .s_axis_tlast           (s_axis_tlast),
    .m_axis_tdata           (m_axis_tdata),
    .m_axis_tvalid          (m_axis_tvalid),
    .m_axis_tready          (m_axis_tready),
    .m_axis_tlast           (m_axis_tlast),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .paddr                  (paddr),
    .pwdata                 (pwdata),
    .pstrb                  (pstrb),
    .prdata                 (prdata),
    .pready                 (pready),
    .pslverr                (pslverr),
    .ctl_walk_frame_valid   (ctl_walk_frame_valid),
    .ctl_walk_frame         (ctl_walk_frame),
    .walk_ctl_frame_take    (walk_ctl_frame_take),
    .walk_ctl_release       (walk_ctl_release),
    .walk_ctl_release_ctx   (walk_ctl_release_ctx),
    .ingest_pend_set_en     (ingest_pend_set_en),
    .ingest_ctl_fill_done   (ingest_ctl_fill_done),
    .ingest_ctl_fill_summary(ingest_ctl_fill_summary)
);
