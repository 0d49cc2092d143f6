module hrl_emit_order_formal
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
  import hrl_emit_formal_pkg::*;
#(
    // The covers start from any state that meets every check, which the cover task assumes,
    // instead of from reset.
    parameter bit COVERS   = 1'b0,
    // the bounded response of A, B, K's record and F's frame record
    parameter bit RESPONSE = 1'b0
) (
    input logic      clk,
    input walk_env_t env,
    input logic      m_axis_tready
);

  localparam int unsigned OUT_W = AXIS_OUT_F_W;
  localparam int unsigned RING_W = STACK_RING_ADDR_W;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned TAG_W = FRAME_TAG_W;
  localparam int unsigned ITEM_DEPTH = ITEM_FIFO_DEPTH;
  localparam int unsigned SKID_DEPTH = AXIS_DEPTH - 1;
  localparam logic [HIT_WORDS_W-1:0] OUTSIDE = HIT_WORDS_W'(HIT_WORDS_MAX);

  // walker state encoding of hrl_emit_read
  localparam logic [2:0] WALKER_IDLE = 3'd0;
  localparam logic [2:0] WALKER_NEXT = 3'd1;
  localparam logic [2:0] WALKER_HEADER = 3'd2;
  localparam logic [2:0] WALKER_FIRST = 3'd3;
  localparam logic [2:0] WALKER_SECOND = 3'd4;
  localparam logic [2:0] WALKER_SECOND_WAIT = 3'd5;

  // item of the emitter's item queue, as hrl_emit_read declares it
  typedef struct packed {
    logic           frame_end;
    logic           hit;
    logic           cluster_end;
    payload_ptr_t   ptr;
    frame_summary_t frame;
  } read_item_t;

  // beat of the output skid buffer, as hrl_emit_axis declares it
  typedef struct packed {
    logic [OUT_W-1:0] data;
    beat_side_t       side;
  } axis_beat_t;

  // The words of ptr lie outside the window of length words at base. The emitter stops a hit at
  // word count minus one, so a count of zero reads 16 words.
  function automatic logic clear_of(input payload_ptr_t ptr, input logic [LIN_W-1:0] base,
                                    input logic [HIT_WORDS_W-1:0] length);
    logic [LIN_W-1:0] distance;
    distance = ring_sub(ptr.start, base);
    return ptr.start.segment < SEGMENT_W'(PAYLOAD_SEGMENTS) && distance >= LIN_W'(length)
        && 32'(distance) + 32'(HIT_WORDS_W'(ptr.words - 1'b1)) < PAYLOAD_WORDS;
  endfunction

  // position of word data in the window of length words at base, or OUTSIDE
  function automatic logic [HIT_WORDS_W-1:0] window_word(input logic [OUT_W-1:0] data,
                                                         input logic [LIN_W-1:0] base,
                                                         input logic [HIT_WORDS_W-1:0] length);
    logic [LIN_W-1:0] distance;
    distance = ring_sub(data[LIN_W-1:0], base);
    if (data[OUT_W-1-:4] == PAYLOAD_TAG && data[OUT_W-5:LIN_W] == '0
        && data[LIN_W-1-:SEGMENT_W] < SEGMENT_W'(PAYLOAD_SEGMENTS)
        && distance < LIN_W'(length)) begin
      return HIT_WORDS_W'(distance);
    end
    return OUTSIDE;
  endfunction

  // reset in the first cycle
  logic rst_n = COVERS;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Watched entries. The solver picks frame F by its sequence number, cluster K by its place in
  // F, and hits A and B by their place in K in walk order. A and B get the word counts a_words
  // and b_words and payload windows of exactly that length at window_a and window_b, which no
  // other hit uses. The ring slots of K's header, of K's record and of F's summary are fixed here
  // and tied to K and F when they appear.
  logic [             SEQ_W-1:0] watch_seq;
  logic [             HIT_W-1:0] watch_cluster;
  logic [             HIT_W-1:0] watch_index_a;
  logic [             HIT_W-1:0] watch_index_b;
  logic [             LIN_W-1:0] window_a;
  logic [             LIN_W-1:0] window_b;
  logic [       HIT_WORDS_W-1:0] a_words;
  logic [       HIT_WORDS_W-1:0] b_words;
  logic [            RING_W-1:0] header_slot;
  logic [RECORD_RING_ADDR_W-1:0] record_slot;
  logic [     EMIT_FRAMES_W-1:0] queue_slot;

  // the choices start free and never change
  always_ff @(posedge clk) begin
    watch_seq     <= watch_seq;
    watch_cluster <= watch_cluster;
    watch_index_a <= watch_index_a;
    watch_index_b <= watch_index_b;
    window_a      <= window_a;
    window_b      <= window_b;
    a_words       <= a_words;
    b_words       <= b_words;
    header_slot   <= header_slot;
    record_slot   <= record_slot;
    queue_slot    <= queue_slot;
  end

  logic [RING_W-1:0] slot_a;
  logic [RING_W-1:0] slot_b;
  logic [ LIN_W-1:0] window_gap;

  assign slot_a = header_slot + RING_W'(watch_index_a) + 1'b1;
  assign slot_b = header_slot + RING_W'(watch_index_b) + 1'b1;
  assign window_gap = ring_sub(window_b, window_a);

  always_comb begin
    assume (watch_index_a < watch_index_b);
    assume (window_a < LIN_W'(PAYLOAD_WORDS) && window_b < LIN_W'(PAYLOAD_WORDS));
    assume (a_words >= HIT_WORDS_W'(2) && a_words <= HIT_WORDS_W'(HIT_WORDS_MAX));
    assume (b_words >= HIT_WORDS_W'(2) && b_words <= HIT_WORDS_W'(HIT_WORDS_MAX));
    assume (window_gap >= LIN_W'(a_words) && window_gap <= LIN_W'(PAYLOAD_WORDS) - LIN_W'(b_words));
  end

  // emit under the free walk side
  payload_ptr_t hit_ptr;

  hrl_emit_bench u_bench (
      .clk          (clk),
      .rst_n        (rst_n),
      .env          (env),
      .env_ptr      (hit_ptr),
      .m_axis_tready(m_axis_tready)
  );

  // Every reference into hrl_emit is made in this block, and the rest of the harness uses these
  // names only.

  // ring and frame queue ports
  logic                                     idstack_write;
  logic            [            RING_W-1:0] idstack_write_addr;
  stack_entry_t                             idstack_write_data;
  logic                                     idstack_read;
  logic            [            RING_W-1:0] idstack_read_addr;
  stack_entry_t                             idstack_read_data;
  logic                                     record_write;
  logic            [RECORD_RING_ADDR_W-1:0] record_write_addr;
  cluster_record_t                          record_write_data;
  logic                                     record_read;
  logic            [RECORD_RING_ADDR_W-1:0] record_read_addr;
  cluster_record_t                          record_read_data;
  logic                                     queue_push;
  logic                                     queue_pop;
  logic                                     queue_head_valid;
  frame_summary_t                           queue_head;
  walk_progress_t                           walk_progress;

  // walk side
  logic            [            RING_W-1:0] stack_top;
  logic            [            RING_W-1:0] stack_header_addr;
  logic            [       HIT_COUNT_W-1:0] stack_first_length;
  logic                                     stack_hit_write;
  logic            [            RING_W-1:0] stack_hit_addr;
  stack_entry_t                             stack_hit_data;
  logic                                     stack_header_write_s1;
  logic            [            RING_W-1:0] stack_header_addr_s1;
  stack_entry_t                             stack_header_data_s1;
  logic                                     stack_header_write_s2;
  logic            [            RING_W-1:0] stack_header_addr_s2;
  stack_entry_t                             stack_header_data_s2;
  frame_desc_t                              stack_walk_desc;
  logic            [       HIT_COUNT_W-1:0] stack_walk_clusters;
  logic                                     acc_valid_s1;
  logic                                     acc_valid_s2;
  logic                                     acc_entry_s1;
  logic                                     acc_collision_s1;
  logic                                     acc_end_s1;
  logic                                     acc_end_s2;
  logic            [      HIT_CHARGE_W-1:0] acc_charge_s1;
  logic            [       HIT_COUNT_W-1:0] acc_count;
  logic                                     acc_collision;
  logic            [  CLUSTER_CHARGE_W-1:0] acc_charge;
  logic                                     acc_finish_s3;
  logic            [        QUOTIENT_W-1:0] div_valid;
  cluster_side_t                            side_entries          [                4];
  logic            [                   1:0] side_read_ptr;
  logic            [                   1:0] side_write_ptr;
  logic            [                   2:0] side_count;
  logic                                     record_write_s4;
  cluster_record_t                          record_data_s4;
  logic                                     stack_summary_push;
  frame_summary_t                           stack_summary;
  logic            [    RECORD_COUNT_W-1:0] stack_records_written;

  // frame queue
  frame_summary_t                           queue_items           [                2];
  logic            [                   1:0] queue_count;
  logic                                     queue_read_pending;
  logic            [       EMIT_FRAMES_W:0] queue_write_index;
  logic            [       EMIT_FRAMES_W:0] queue_read_index;
  logic                                     queue_ram_write;
  logic                                     queue_ram_read;
  logic            [     EMIT_FRAMES_W-1:0] queue_ram_addr;
  frame_summary_t                           queue_ram_wdata;
  frame_summary_t                           queue_ram_rdata;

  // walker and emitter
  logic            [                   2:0] walker_state;
  logic            [             TAG_W-1:0] walker_frames;
  logic            [       HIT_COUNT_W-1:0] walker_cluster;
  logic            [            RING_W-1:0] walker_headers;
  logic            [            RING_W-1:0] walker_header;
  logic            [            RING_W-1:0] walker_addr;
  logic            [            RING_W-1:0] walker_next;
  logic            [       HIT_COUNT_W-1:0] walker_left;
  logic                                     walker_second;
  logic                                     walker_item_pending;
  logic                                     walker_read_second;
  logic                                     walker_read_end;
  logic                                     item_push;
  read_item_t                               item_push_data;
  logic                                     item_pop;
  read_item_t                               item_entries          [       ITEM_DEPTH];
  logic            [                   1:0] item_read_ptr;
  logic            [                   1:0] item_write_ptr;
  logic            [                   2:0] item_count;
  logic            [    RECORD_COUNT_W-1:0] prefetch_count;
  logic                                     prefetch_pending;
  cluster_record_t                          record_entries        [RECORD_FIFO_DEPTH];
  logic                                     record_read_ptr;
  logic                                     record_write_ptr;
  logic            [                   1:0] record_count;
  logic            [                   1:0] outstanding;
  logic            [       HIT_WORDS_W-1:0] beat_index;
  logic                                     beat_in_record;
  logic                                     issue_record;
  logic                                     beat_valid_s1;
  logic            [             OUT_W-1:0] beat_data_s1;
  beat_side_t                               beat_side_s1;

  // output buffer
  logic                                     out_valid;
  logic                                     out_last;
  axis_beat_t                               out_beat;
  axis_beat_t                               skid_entries          [       SKID_DEPTH];
  logic                                     skid_read_ptr;
  logic                                     skid_write_ptr;
  logic            [                   1:0] skid_count;

  assign idstack_write = u_bench.u_emit.stack_idstack_we;
  assign idstack_write_addr = u_bench.u_emit.stack_idstack_addr;
  assign idstack_write_data = u_bench.u_emit.stack_idstack_wdata;
  assign idstack_read = u_bench.u_emit.read_idstack_req && u_bench.u_emit.idstack_read_grant;
  assign idstack_read_addr = u_bench.u_emit.read_idstack_addr;
  assign idstack_read_data = u_bench.u_emit.idstack_read_rdata;
  assign record_write = u_bench.u_emit.stack_record_we;
  assign record_write_addr = u_bench.u_emit.stack_record_addr;
  assign record_write_data = u_bench.u_emit.stack_record_wdata;
  assign record_read = u_bench.u_emit.read_record_req && u_bench.u_emit.record_read_grant;
  assign record_read_addr = u_bench.u_emit.read_record_addr;
  assign record_read_data = u_bench.u_emit.record_read_rdata;
  assign queue_push = u_bench.u_emit.stack_frames_push;
  assign queue_pop = u_bench.u_emit.read_frames_pop;
  assign queue_head_valid = u_bench.u_emit.frames_read_valid;
  assign queue_head = u_bench.u_emit.frames_read_head;
  assign walk_progress = u_bench.u_emit.stack_read_progress;

  assign stack_top = u_bench.u_emit.u_stack.g_idstack.stack_top;
  assign stack_header_addr = u_bench.u_emit.u_stack.g_idstack.header_addr;
  assign stack_first_length = u_bench.u_emit.u_stack.g_idstack.first_length;
  assign stack_hit_write = u_bench.u_emit.u_stack.g_idstack.hit_write_s1;
  assign stack_hit_addr = u_bench.u_emit.u_stack.g_idstack.hit_addr_s1;
  assign stack_hit_data = u_bench.u_emit.u_stack.g_idstack.hit_data_s1;
  assign stack_header_write_s1 = u_bench.u_emit.u_stack.g_idstack.header_write_s1;
  assign stack_header_addr_s1 = u_bench.u_emit.u_stack.g_idstack.header_addr_s1;
  assign stack_header_data_s1 = u_bench.u_emit.u_stack.g_idstack.header_data_s1;
  assign stack_header_write_s2 = u_bench.u_emit.u_stack.g_idstack.header_write_s2;
  assign stack_header_addr_s2 = u_bench.u_emit.u_stack.g_idstack.header_addr_s2;
  assign stack_header_data_s2 = u_bench.u_emit.u_stack.g_idstack.header_data_s2;
  assign stack_walk_desc = u_bench.u_emit.u_stack.walk_desc;
  assign stack_walk_clusters = u_bench.u_emit.u_stack.walk_clusters;
  assign acc_valid_s1 = u_bench.u_emit.u_stack.acc_valid_s1;
  assign acc_valid_s2 = u_bench.u_emit.u_stack.acc_valid_s2;
  assign acc_entry_s1 = u_bench.u_emit.u_stack.entry_s1;
  assign acc_collision_s1 = u_bench.u_emit.u_stack.collision_s1;
  assign acc_end_s1 = u_bench.u_emit.u_stack.end_cluster_s1;
  assign acc_end_s2 = u_bench.u_emit.u_stack.end_cluster_s2;
  assign acc_charge_s1 = u_bench.u_emit.u_stack.charge_s1;
  assign acc_count = u_bench.u_emit.u_stack.cluster_count;
  assign acc_collision = u_bench.u_emit.u_stack.cluster_collision;
  assign acc_charge = u_bench.u_emit.u_stack.cluster_charge;
  assign acc_finish_s3 = u_bench.u_emit.u_stack.finish_s3;
  assign div_valid = u_bench.u_emit.u_stack.u_div.valid_s;
  for (genvar entry = 0; entry < 4; entry++) begin : g_side_probe
    assign side_entries[entry] = u_bench.u_emit.u_stack.u_side_fifo.entries[entry];
  end
  assign side_read_ptr         = u_bench.u_emit.u_stack.u_side_fifo.read_ptr;
  assign side_write_ptr        = u_bench.u_emit.u_stack.u_side_fifo.write_ptr;
  assign side_count            = u_bench.u_emit.u_stack.u_side_fifo.count;
  assign record_write_s4       = u_bench.u_emit.u_stack.record_write_s4;
  assign record_data_s4        = u_bench.u_emit.u_stack.record_data_s4;
  assign stack_summary_push    = u_bench.u_emit.u_stack.summary_push_s1;
  assign stack_summary         = u_bench.u_emit.u_stack.summary_s1;
  assign stack_records_written = u_bench.u_emit.u_stack.records_written;

  assign queue_items[0]        = u_bench.u_emit.u_frames.head_entries[0];
  assign queue_items[1]        = u_bench.u_emit.u_frames.head_entries[1];
  assign queue_count           = u_bench.u_emit.u_frames.head_count;
  assign queue_read_pending    = u_bench.u_emit.u_frames.read_s1;
  assign queue_write_index     = u_bench.u_emit.u_frames.write_index;
  assign queue_read_index      = u_bench.u_emit.u_frames.read_index;
  assign queue_ram_write       = u_bench.u_emit.u_frames.ram_write;
  assign queue_ram_read        = u_bench.u_emit.u_frames.ram_read;
  assign queue_ram_addr        = u_bench.u_emit.u_frames.g_bank[0].u_bank.addr;
  assign queue_ram_wdata       = u_bench.u_emit.u_frames.g_bank[0].u_bank.wdata;
  assign queue_ram_rdata       = u_bench.u_emit.u_frames.g_bank[0].u_bank.rdata;

  assign walker_state          = u_bench.u_emit.u_read.g_walker.walker_state;
  assign walker_frames         = u_bench.u_emit.u_read.g_walker.walker_frames;
  assign walker_cluster        = u_bench.u_emit.u_read.g_walker.walker_cluster;
  assign walker_headers        = u_bench.u_emit.u_read.g_walker.walker_headers;
  assign walker_header         = u_bench.u_emit.u_read.g_walker.walker_header;
  assign walker_addr           = u_bench.u_emit.u_read.g_walker.walker_addr;
  assign walker_next           = u_bench.u_emit.u_read.g_walker.walker_next;
  assign walker_left           = u_bench.u_emit.u_read.g_walker.walker_left;
  assign walker_second         = u_bench.u_emit.u_read.g_walker.walker_second;
  assign walker_item_pending   = u_bench.u_emit.u_read.g_walker.read_item_s1;
  assign walker_read_second    = u_bench.u_emit.u_read.g_walker.read_second_s1;
  assign walker_read_end       = u_bench.u_emit.u_read.g_walker.read_end_s1;
  assign item_push             = u_bench.u_emit.u_read.item_push;
  assign item_push_data        = u_bench.u_emit.u_read.item_push_data;
  assign item_pop              = u_bench.u_emit.u_read.item_pop;
  for (genvar entry = 0; entry < ITEM_DEPTH; entry++) begin : g_item_probe
    assign item_entries[entry] = u_bench.u_emit.u_read.u_item_fifo.entries[entry];
  end
  assign item_read_ptr    = u_bench.u_emit.u_read.u_item_fifo.read_ptr;
  assign item_write_ptr   = u_bench.u_emit.u_read.u_item_fifo.write_ptr;
  assign item_count       = u_bench.u_emit.u_read.u_item_fifo.count;
  assign prefetch_count   = u_bench.u_emit.u_read.prefetch_count;
  assign prefetch_pending = u_bench.u_emit.u_read.prefetch_pending_s1;
  for (genvar entry = 0; entry < RECORD_FIFO_DEPTH; entry++) begin : g_record_probe
    assign record_entries[entry] = u_bench.u_emit.u_read.u_record_fifo.entries[entry];
  end
  assign record_read_ptr  = u_bench.u_emit.u_read.u_record_fifo.read_ptr;
  assign record_write_ptr = u_bench.u_emit.u_read.u_record_fifo.write_ptr;
  assign record_count     = u_bench.u_emit.u_read.u_record_fifo.count;
  assign outstanding      = u_bench.u_emit.u_read.outstanding;
  assign beat_index       = u_bench.u_emit.u_read.beat_index;
  assign beat_in_record   = u_bench.u_emit.u_read.beat_in_record;
  assign issue_record     = u_bench.u_emit.u_read.issue_record;
  assign beat_valid_s1    = u_bench.u_emit.u_read.read_axis_valid;
  assign beat_data_s1     = u_bench.u_emit.u_read.read_axis_data;
  assign beat_side_s1     = u_bench.u_emit.u_read.read_axis_side;

  assign out_valid        = u_bench.u_emit.u_axis.out_valid;
  assign out_last         = u_bench.u_emit.u_axis.out_last;
  assign out_beat         = u_bench.u_emit.u_axis.out_beat;
  for (genvar entry = 0; entry < SKID_DEPTH; entry++) begin : g_skid_probe
    assign skid_entries[entry] = u_bench.u_emit.u_axis.u_skid_fifo.entries[entry];
  end
  assign skid_read_ptr  = u_bench.u_emit.u_axis.u_skid_fifo.read_ptr;
  assign skid_write_ptr = u_bench.u_emit.u_axis.u_skid_fifo.write_ptr;
  assign skid_count     = u_bench.u_emit.u_axis.u_skid_fifo.count;

  // output counts
  logic               beat;
  logic [  SEQ_W-1:0] frames_out;
  logic [INDEX_W-1:0] records_out;
  logic               record_beat;
  logic               frame_beat;

  assign beat = u_bench.m_axis_tvalid && m_axis_tready;
  assign record_beat = u_bench.m_axis_tdata[OUT_W-1-:4] == WT_CLUSTER;
  assign frame_beat = u_bench.m_axis_tdata[OUT_W-1-:4] == WT_FRAME;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_out  <= '0;
      records_out <= '0;
    end else if (beat) begin
      frames_out  <= frames_out + SEQ_W'(u_bench.m_axis_tlast);
      records_out <= records_out + INDEX_W'(record_beat);
    end
  end

  // walk side
  logic         [     RING_W-1:0] stack_allocated;
  logic         [     RING_W-1:0] cluster_header;
  logic         [HIT_COUNT_W-1:0] cluster_hits;
  logic         [    INDEX_W-1:0] clusters_entered;
  logic                           cluster_seen;
  logic                           hit_is_a;
  logic                           hit_is_b;

  // A and B take their windows, and every other hit stays clear of both and may start right at
  // their ends
  payload_ptr_t                   env_ptr;

  assign env_ptr.start = env.payload_start;
  assign env_ptr.words = env.words;

  always_comb begin
    hit_ptr = env_ptr;
    if (hit_is_a) begin
      hit_ptr.words = a_words;
      hit_ptr.start = payload_addr_t'(window_a);
    end
    if (hit_is_b) begin
      hit_ptr.words = b_words;
      hit_ptr.start = payload_addr_t'(window_b);
    end
  end

  always_comb begin
    assume (env.words >= HIT_WORDS_W'(2) && env.words <= HIT_WORDS_W'(HIT_WORDS_MAX));
    assume (clear_of(env_ptr, window_a, a_words) && clear_of(env_ptr, window_b, b_words));
  end

  // ID stack places and clusters, as the walk hands them over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_allocated  <= '0;
      cluster_header   <= '0;
      cluster_hits     <= '0;
      clusters_entered <= '0;
      cluster_seen     <= 1'b0;
    end else if (u_bench.walk_emit_hit_valid) begin
      stack_allocated <= stack_allocated + (u_bench.walk_emit_hit.entry ? RING_W'(2) : RING_W'(1));
      if (u_bench.walk_emit_hit.entry) begin
        cluster_header   <= stack_allocated;
        cluster_hits     <= HIT_COUNT_W'(1);
        clusters_entered <= clusters_entered + 1'b1;
        cluster_seen     <= 1'b1;
      end else begin
        cluster_hits <= cluster_hits + 1'b1;
      end
    end
  end

  // watched frame F
  logic                                f_start;
  logic                                f_picked;
  logic                                f_walking;
  logic                                f_ended;
  logic                                f_pushed;
  logic                                f_popped;
  logic                                f_done;
  frame_desc_t                         f_desc;
  logic           [   HIT_COUNT_W-1:0] f_clusters;
  frame_summary_t                      f_summary;
  logic           [HELD_RECORDS_W-1:0] f_hits_held;
  logic           [         SEQ_W-1:0] frames_pushed;
  logic           [         SEQ_W-1:0] frames_popped;
  logic           [       INDEX_W-1:0] f_first_cluster;

  assign f_start = u_bench.walk_emit_frame_start && u_bench.frames_started == watch_seq
      && !f_picked;

  assign f_summary = summary_of(f_desc, f_clusters);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_picked        <= 1'b0;
      f_walking       <= 1'b0;
      f_ended         <= 1'b0;
      f_pushed        <= 1'b0;
      f_popped        <= 1'b0;
      f_done          <= 1'b0;
      f_clusters      <= '0;
      f_hits_held     <= '0;
      frames_pushed   <= '0;
      frames_popped   <= '0;
      f_first_cluster <= '0;
    end else begin
      if (f_start) begin
        f_picked  <= 1'b1;
        f_walking <= !u_bench.walk_emit_frame_end;
        f_ended   <= u_bench.walk_emit_frame_end;
      end else if (f_walking && u_bench.walk_emit_frame_end) begin
        f_walking <= 1'b0;
        f_ended   <= 1'b1;
      end
      if (f_start) begin
        f_clusters      <= '0;
        f_first_cluster <= clusters_entered;
      end else if (f_walking && u_bench.walk_emit_hit_valid && u_bench.walk_emit_hit.entry) begin
        f_clusters <= f_clusters + 1'b1;
      end
      if (queue_push) begin
        frames_pushed <= frames_pushed + 1'b1;
        if (f_ended && frames_pushed == watch_seq) begin
          f_pushed <= 1'b1;
        end
      end
      if (queue_pop) begin
        frames_popped <= frames_popped + 1'b1;
        if (f_pushed && frames_popped == watch_seq) begin
          f_popped <= 1'b1;
        end
      end

      // reservations of F and the frames after it, until F is done
      if (f_picked && !f_done && u_bench.emit_ctl_frame_done
          && frames_out == watch_seq + 1'b1) begin
        f_done <= 1'b1;
      end
      if (f_start) begin
        f_hits_held <= HELD_RECORDS_W'(u_bench.walk_emit_frame.hits);
      end else if (f_picked && !f_done && u_bench.walk_emit_frame_start) begin
        f_hits_held <= f_hits_held + HELD_RECORDS_W'(u_bench.walk_emit_frame.hits);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (f_start) begin
      f_desc <= u_bench.walk_emit_frame;
    end
  end

  // watched cluster K and its hits A and B
  logic                   k_start;
  logic                   k_picked;
  logic                   k_hit;
  logic [HIT_COUNT_W-1:0] k_hit_index;
  logic                   k_first;
  logic                   k_ended;
  logic [HIT_COUNT_W-1:0] k_hits;
  logic [HIT_COUNT_W-1:0] k_first_length;
  logic                   k_first_known;
  logic                   k_second_follows;
  logic [HIT_COUNT_W-1:0] k_size;
  logic                   k_collision;
  logic [    INDEX_W-1:0] k_index;
  logic                   a_seen;
  logic                   a_last;
  logic                   b_seen;
  logic                   b_last;
  logic                   next_seen;
  logic [      SEQ_W-1:0] next_frame;
  logic [HIT_COUNT_W-1:0] next_cluster;
  logic                   next_in_f;

  assign k_start = u_bench.walk_emit_hit_valid && f_walking && u_bench.walk_emit_hit.entry
      && u_bench.frame_clusters == HIT_COUNT_W'(watch_cluster);
  assign k_hit = u_bench.walk_emit_hit_valid && (k_start || (k_picked && !k_ended));
  assign k_hit_index = k_start ? '0 : k_hits;
  assign hit_is_a = k_hit && k_hit_index == HIT_COUNT_W'(watch_index_a);
  assign hit_is_b = k_hit && k_hit_index == HIT_COUNT_W'(watch_index_b);

  always_comb begin
    if (queue_push && queue_ram_write && f_ended && frames_pushed == watch_seq) begin
      assume (queue_ram_addr == queue_slot);
    end
    if (k_start) begin
      assume (header_slot == stack_allocated);
      assume (record_slot == clusters_entered[RECORD_RING_ADDR_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_picked         <= 1'b0;
      k_first          <= 1'b0;
      k_ended          <= 1'b0;
      k_hits           <= '0;
      k_first_length   <= '0;
      k_first_known    <= 1'b0;
      k_second_follows <= 1'b0;
      k_size           <= '0;
      k_collision      <= 1'b0;
      k_index          <= '0;
      a_seen           <= 1'b0;
      a_last           <= 1'b0;
      b_seen           <= 1'b0;
      b_last           <= 1'b0;
      next_seen        <= 1'b0;
      next_frame       <= '0;
      next_cluster     <= '0;
      next_in_f        <= 1'b0;
    end else begin
      if (k_start) begin
        k_picked         <= 1'b1;
        k_first          <= !cluster_seen;
        k_index          <= clusters_entered;
        k_collision      <= u_bench.walk_emit_hit.collision;
        k_first_known    <= 1'b0;
        k_first_length   <= '0;
        k_second_follows <= 1'b0;
        k_ended          <= 1'b0;
        k_size           <= '0;
      end
      if (k_hit) begin
        k_hits <= k_hit_index + 1'b1;
        if (u_bench.walk_emit_hit.end_first) begin
          k_first_length   <= k_hit_index + 1'b1;
          k_first_known    <= 1'b1;
          k_second_follows <= u_bench.walk_emit_hit.second_follows;
        end
        if (u_bench.walk_emit_hit.end_cluster) begin
          k_ended <= 1'b1;
          k_size  <= k_hit_index + 1'b1;
        end
      end
      if (hit_is_a) begin
        a_seen <= 1'b1;
        a_last <= u_bench.walk_emit_hit.end_cluster && u_bench.walk_emit_hit.side == SIDE_SECOND;
      end
      if (hit_is_b) begin
        b_seen <= 1'b1;
        b_last <= u_bench.walk_emit_hit.end_cluster && u_bench.walk_emit_hit.side == SIDE_SECOND;
      end

      // the cluster after K
      if (k_ended && !next_seen && u_bench.walk_emit_hit_valid && u_bench.walk_emit_hit.entry) begin
        next_seen    <= 1'b1;
        next_frame   <= u_bench.frames_started - 1'b1;
        next_cluster <= u_bench.frame_clusters;
        next_in_f    <= f_walking;
      end
    end
  end

  // places of A and B in K's emission order: the first side backward, then the second side
  logic [HIT_COUNT_W-1:0] place_a;
  logic [HIT_COUNT_W-1:0] place_b;
  logic                   a_exists;
  logic                   b_exists;

  assign place_a = (HIT_COUNT_W'(watch_index_a) < k_first_length)
      ? k_first_length - 1'b1 - HIT_COUNT_W'(watch_index_a) : HIT_COUNT_W'(watch_index_a);
  assign place_b = (HIT_COUNT_W'(watch_index_b) < k_first_length)
      ? k_first_length - 1'b1 - HIT_COUNT_W'(watch_index_b) : HIT_COUNT_W'(watch_index_b);
  assign a_exists = k_ended && HIT_COUNT_W'(watch_index_a) < k_size;
  assign b_exists = k_ended && HIT_COUNT_W'(watch_index_b) < k_size;

  // ring words watched by the harness follow their last write
  stack_entry_t    header_word;
  stack_entry_t    word_a;
  stack_entry_t    word_b;
  cluster_record_t record_word;
  frame_summary_t  queue_word;
  logic            header_written;
  logic            a_written;
  logic            b_written;
  logic            record_written;
  logic            queue_written;

  always_ff @(posedge clk) begin
    if (idstack_write && idstack_write_addr == header_slot) begin
      header_word <= idstack_write_data;
    end
    if (idstack_write && idstack_write_addr == slot_a) begin
      word_a <= idstack_write_data;
    end
    if (idstack_write && idstack_write_addr == slot_b) begin
      word_b <= idstack_write_data;
    end
    if (record_write && record_write_addr == record_slot) begin
      record_word <= record_write_data;
    end
    if (queue_ram_write && queue_ram_addr == queue_slot) begin
      queue_word <= queue_ram_wdata;
    end
  end

  // writes of the watched words since K or F appeared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_written <= 1'b0;
      a_written      <= 1'b0;
      b_written      <= 1'b0;
      record_written <= 1'b0;
      queue_written  <= 1'b0;
    end else begin
      if (k_start) begin
        header_written <= 1'b0;
        a_written      <= 1'b0;
        b_written      <= 1'b0;
        record_written <= 1'b0;
      end
      if (f_start) begin
        queue_written <= 1'b0;
      end
      if (k_picked && idstack_write && idstack_write_addr == header_slot) begin
        header_written <= 1'b1;
      end
      if (a_seen && idstack_write && idstack_write_addr == slot_a) begin
        a_written <= 1'b1;
      end
      if (b_seen && idstack_write && idstack_write_addr == slot_b) begin
        b_written <= 1'b1;
      end
      if (k_picked && record_write && record_write_addr == record_slot) begin
        record_written <= 1'b1;
      end
      if (f_ended && queue_ram_write && queue_ram_addr == queue_slot) begin
        queue_written <= 1'b1;
      end
    end
  end

  // expected contents of the watched words
  stack_entry_t header_expected;
  stack_entry_t a_expected;
  stack_entry_t b_expected;

  always_comb begin
    header_expected                       = '0;
    header_expected.header.second_follows = k_second_follows;
    header_expected.header.first_length   = k_first_length;
    a_expected                            = '0;
    a_expected.hit.last                   = a_last;
    a_expected.hit.ptr.start              = payload_addr_t'(window_a);
    a_expected.hit.ptr.words              = a_words;
    b_expected                            = '0;
    b_expected.hit.last                   = b_last;
    b_expected.hit.ptr.start              = payload_addr_t'(window_b);
    b_expected.hit.ptr.words              = b_words;
  end

  // the walker, seen through the frame and cluster it reads
  logic                   tags_k;
  logic                   in_k;
  logic                   header_read;
  logic                   hit_read;
  logic                   k_header_issue;
  logic                   k_read_issue;
  logic                   k_exit_issue;
  logic                   k_header_read;
  logic                   k_exited;
  logic [HIT_COUNT_W-1:0] k_reads;
  logic [    INDEX_W-1:0] cluster_ends;
  logic [    INDEX_W-1:0] cluster_ends_next;

  assign tags_k = frames_popped == watch_seq && walker_cluster == HIT_COUNT_W'(watch_cluster);
  assign in_k = k_picked && !k_exited && tags_k;
  assign header_read = idstack_read && walker_state == WALKER_NEXT;
  assign hit_read = idstack_read && (walker_state == WALKER_FIRST || walker_state == WALKER_SECOND);
  assign k_header_issue = header_read && in_k && !k_header_read;
  assign k_read_issue = hit_read && in_k && k_header_read;
  assign k_exit_issue = header_read && k_header_read && !k_exited;
  assign cluster_ends_next = cluster_ends
      + INDEX_W'(item_push && item_push_data.hit && item_push_data.cluster_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_header_read <= 1'b0;
      k_exited      <= 1'b0;
      k_reads       <= '0;
      cluster_ends  <= '0;
    end else begin
      if (k_header_issue) begin
        k_header_read <= 1'b1;
      end
      if (k_exit_issue) begin
        k_exited <= 1'b1;
      end
      if (k_read_issue) begin
        k_reads <= k_reads + 1'b1;
      end
      cluster_ends <= cluster_ends_next;
    end
  end

  // the read of the last cycle, for the constraints on its data
  logic                                     idstack_read_s1;
  logic                                     read_header_s1;
  logic                                     read_in_k_s1;
  logic                                     read_k_header_s1;
  logic            [            RING_W-1:0] read_addr_s1;
  logic            [       HIT_COUNT_W-1:0] read_place_s1;
  stack_entry_t                             read_watched_s1;
  logic                                     read_watched_hit_s1;
  logic                                     record_read_s1;
  logic            [RECORD_RING_ADDR_W-1:0] record_addr_s1;
  logic                                     record_read_k_s1;
  cluster_record_t                          record_watched_s1;
  logic                                     queue_read_s1;
  logic            [     EMIT_FRAMES_W-1:0] queue_addr_s1;
  frame_summary_t                           queue_watched_s1;
  logic                                     done_s1;
  logic            [       HIT_COUNT_W-1:0] done_hits_s1;
  logic                                     done_before_f_s1;
  logic            [    HELD_RECORDS_W-1:0] held_records_s1;
  logic            [    HELD_RECORDS_W-1:0] f_records_s1;
  logic            [           INDEX_W-1:0] unpopped_s1;
  logic            [           INDEX_W-1:0] unpopped;
  logic            [       HIT_COUNT_W-1:0] hits_left;
  logic            [       HIT_COUNT_W-1:0] hits_left_s1;
  logic                                     pop_into_f_s1;
  logic                                     ends_before_k_s1;
  logic            [            RING_W-1:0] pop_headers_s1;
  logic            [            RING_W-1:0] pop_expected_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idstack_read_s1  <= 1'b0;
      read_k_header_s1 <= 1'b0;
      record_read_s1   <= 1'b0;
      queue_read_s1    <= 1'b0;
      done_s1          <= 1'b0;
    end else begin
      idstack_read_s1  <= idstack_read;
      read_k_header_s1 <= k_header_issue;
      record_read_s1   <= record_read;
      queue_read_s1    <= queue_ram_read;
      done_s1          <= u_bench.emit_ctl_frame_done;
    end
  end

  always_ff @(posedge clk) begin
    read_header_s1 <= header_read;
    read_in_k_s1 <= in_k && k_header_read;
    read_addr_s1 <= idstack_read_addr;
    read_place_s1 <= HIT_COUNT_W'(idstack_read_addr - header_slot - 1'b1);
    read_watched_hit_s1 <= (idstack_read_addr == slot_a) || (idstack_read_addr == slot_b);
    if (idstack_read_addr == header_slot) begin
      read_watched_s1 <= header_word;
    end else if (idstack_read_addr == slot_a) begin
      read_watched_s1 <= word_a;
    end else begin
      read_watched_s1 <= word_b;
    end
    record_addr_s1 <= record_read_addr;
    record_read_k_s1 <= record_read && k_picked && !f_done
        && prefetch_count == k_index[RECORD_COUNT_W-1:0];
    record_watched_s1 <= record_word;
    queue_addr_s1 <= queue_ram_addr;
    queue_watched_s1 <= queue_word;
    done_hits_s1 <= u_bench.emit_ctl_frame_hits;
    done_before_f_s1 <= f_picked && !f_done && frames_out != watch_seq + 1'b1;
    held_records_s1 <= u_bench.held_records;
    f_records_s1 <= f_hits_held;
    unpopped_s1 <= unpopped;
    hits_left_s1 <= hits_left;
    pop_into_f_s1 <= queue_pop && frames_popped + 1'b1 == watch_seq && !f_popped;
    ends_before_k_s1 <= !(k_picked && !k_header_read)
        || INDEX_W'(k_index - cluster_ends) <= INDEX_W'(EMIT_FRAMES);
    pop_headers_s1 <= walker_headers;
    pop_expected_s1 <= RING_W'(f_picked ? f_first_cluster : clusters_entered);
  end

  // the hit read last cycle has no word in either window
  logic read_clear_a;
  logic read_clear_b;

  assign read_clear_a = clear_of(idstack_read_data.hit.ptr, window_a, a_words);
  assign read_clear_b = clear_of(idstack_read_data.hit.ptr, window_b, b_words);

  // RAM words that the harness watches read back as last written
  always_comb begin
    if (rst_n) begin
      if (idstack_read_s1 && (read_addr_s1 == header_slot || read_addr_s1 == slot_a
          || read_addr_s1 == slot_b)) begin
        assume (idstack_read_data == read_watched_s1);
      end
      if (record_read_s1 && record_addr_s1 == record_slot) begin
        assume (record_read_data == record_watched_s1);
      end
      if (queue_read_s1 && queue_addr_s1 == queue_slot) begin
        assume (queue_ram_rdata == queue_watched_s1);
      end
    end
  end

  // Constraints on the other words. Each is what a check below proves for the watched entry,
  // which the solver may place on any hit, cluster or frame, so together they hold for every
  // entry. All but the rule on frame summaries constrain an event of the previous cycle, after
  // the check on that event has passed.
  always_comb begin
    if (rst_n) begin
      // the walker enters F with the headers of all earlier frames read
      if (pop_into_f_s1) begin
        assume (pop_headers_s1 == pop_expected_s1);
      end

      // before K is read, no record beyond those of the clusters before K is asked for
      assume (ends_before_k_s1);

      // K is entered at its header, with the records of all earlier clusters asked for
      if (read_k_header_s1 && !k_first) begin
        assume (read_addr_s1 == header_slot && cluster_ends == k_index);
      end

      // hits of other clusters carry no watched payload word
      if (idstack_read_s1 && !read_header_s1 && !read_in_k_s1) begin
        assume (read_clear_a && read_clear_b);
      end

      // K's other hits carry their own last flag and no watched payload word
      if (idstack_read_s1 && !read_header_s1 && read_in_k_s1 && !read_watched_hit_s1) begin
        assume (read_clear_a && read_clear_b);
        assume (idstack_read_data.hit.last
                == (k_ended && read_place_s1 + 1'b1 == k_size && read_place_s1 >= k_first_length));
      end

      // every cluster record carries its type and a zero charge
      if (record_read_s1 && !record_read_k_s1) begin
        assume (record_read_data.word_type == WT_CLUSTER && record_read_data.charge == '0);
      end

      // Frames between F and the cluster after K have no clusters, the frame of that cluster has
      // some, and frames before F have none when K is the first cluster since reset. These
      // constrain the head in the cycle that f_head checks it. All three are off while F is at
      // the head, so f_head never rests on them in the same cycle.
      if (queue_head_valid && k_ended && f_popped && !k_exited
          && (!next_seen || frames_popped != next_frame)) begin
        assume (queue_head.clusters == '0);
      end
      if (queue_head_valid && next_seen && !next_in_f && f_popped && !k_exited
          && frames_popped == next_frame) begin
        assume (queue_head.clusters != '0);
      end
      if (queue_head_valid && k_picked && k_first && !f_popped && frames_popped != watch_seq) begin
        assume (queue_head.clusters == '0);
      end

      // a frame done frees no more than the frames held less the clusters whose records are
      // still queued and the hits still to come, and one before F no more than the frames
      // before F hold
      if (done_s1) begin
        assume (32'(done_hits_s1) + (done_before_f_s1 ? 32'(f_records_s1) : 0)
                <= 32'(held_records_s1)
                && 32'(done_hits_s1) + 32'(unpopped_s1) + 32'(hits_left_s1)
                <= 32'(held_records_s1));
      end
    end
  end

  // walker checks
  logic [RING_W-1:0] k_read_expected;

  assign k_read_expected = (k_reads < k_first_length)
      ? header_slot + RING_W'(k_first_length - k_reads)
      : header_slot + RING_W'(k_reads) + 1'b1;

  always_comb begin
    if (rst_n) begin
      // the first cluster since reset is entered at its header without help
      if (k_header_issue && k_first) begin
        k_first_entry : assert (idstack_read_addr == header_slot && cluster_ends_next == k_index);
      end
      if (k_header_issue) begin
        k_header_word : assert (k_first_known && header_written && header_word == header_expected);
      end

      // K's hits are read once each, the first side backward, then the second side
      if (k_read_issue) begin
        k_read_place : assert (idstack_read_addr == k_read_expected && k_reads < k_hits);
      end
      if (k_read_issue && idstack_read_addr == slot_a) begin
        k_read_a : assert (a_written && word_a == a_expected);
      end
      if (k_read_issue && idstack_read_addr == slot_b) begin
        k_read_b : assert (b_written && word_b == b_expected);
      end
      if (k_header_read && !k_exited && queue_pop) begin
        k_no_pop : assert (k_ended && k_reads == k_size);
      end

      // the next header read is the next cluster's, with K's record asked for
      if (k_exit_issue) begin
        k_exit :
        assert (k_ended && k_reads == k_size && next_seen
                && idstack_read_addr == header_slot + RING_W'(k_size) + 1'b1
                && frames_popped == next_frame && walker_cluster == next_cluster
                && cluster_ends_next == k_index + 1'b1);
      end

      // the frame of the cluster after K is not left before K is
      if (queue_pop && next_seen && !k_exited) begin
        k_pop_order : assert (frames_popped != next_frame);
      end

      // the walker leaves F with all its headers read
      if (queue_pop && f_pushed && !f_popped && frames_popped == watch_seq) begin
        f_exit : assert (walker_headers == RING_W'(f_first_cluster + INDEX_W'(f_clusters)));
      end

      // F's summary reaches the walker intact
      if (queue_head_valid && f_ended && !f_popped && frames_popped == watch_seq) begin
        f_head : assert (queue_head == f_summary);
      end

      // every cluster record is written with its type and a zero charge
      if (record_read && k_picked && !f_done && prefetch_count == k_index[RECORD_COUNT_W-1:0]) begin
        k_record_word :
        assert (record_written && record_word.word_type == WT_CLUSTER && record_word.charge == '0);
      end

      // F's frame_done carries F's hit and segment counts
      if (u_bench.emit_ctl_frame_done && f_picked && !f_done
          && frames_out == watch_seq + 1'b1) begin
        f_done_hits :
        assert (u_bench.emit_ctl_frame_hits == f_desc.hits
                && u_bench.emit_ctl_frame_segments == f_desc.payload_segments);
      end
    end
  end

  // output checks
  logic [HIT_WORDS_W-1:0] beat_word_a;
  logic [HIT_WORDS_W-1:0] beat_word_b;
  logic [HIT_WORDS_W-1:0] a_out;
  logic [HIT_WORDS_W-1:0] b_out;
  logic                   a_done;
  logic                   b_done;
  logic                   k_record_out;
  logic                   record_next;
  logic                   record_second;
  logic                   f_record_out;
  logic                   f_last_next;
  logic                   f_closed;
  logic                   k_sent_next;

  assign beat_word_a = window_word(u_bench.m_axis_tdata, window_a, a_words);
  assign beat_word_b = window_word(u_bench.m_axis_tdata, window_b, b_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_out         <= '0;
      b_out         <= '0;
      a_done        <= 1'b0;
      b_done        <= 1'b0;
      k_record_out  <= 1'b0;
      record_next   <= 1'b0;
      record_second <= 1'b0;
      f_record_out  <= 1'b0;
      f_last_next   <= 1'b0;
      f_closed      <= 1'b0;
      k_sent_next   <= 1'b0;
    end else if (!beat) begin
      k_sent_next <= 1'b0;
    end else begin
      k_sent_next   <= record_second;
      record_next   <= 1'b0;
      record_second <= 1'b0;
      f_last_next   <= 1'b0;
      if (beat_word_a != OUTSIDE) begin
        a_out <= a_out + 1'b1;
        if (a_out + 1'b1 == a_words) begin
          a_done      <= 1'b1;
          record_next <= k_ended && place_a + 1'b1 == k_size;
        end
      end
      if (beat_word_b != OUTSIDE) begin
        b_out <= b_out + 1'b1;
        if (b_out + 1'b1 == b_words) begin
          b_done      <= 1'b1;
          record_next <= k_ended && place_b + 1'b1 == k_size;
        end
      end
      if (k_picked && !k_record_out && record_beat && records_out == k_index) begin
        k_record_out  <= 1'b1;
        record_second <= 1'b1;
      end
      if (f_picked && !f_record_out && frame_beat && frames_out == watch_seq) begin
        f_record_out <= 1'b1;
        f_last_next  <= 1'b1;
      end
      if (f_last_next) begin
        f_closed <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && beat) begin
      // every word of A and of B leaves once, in order, inside K and F
      if (beat_word_a != OUTSIDE) begin
        a_once :
        assert (a_seen && !a_done && beat_word_a == a_out && frames_out == watch_seq
                && records_out == k_index && !u_bench.m_axis_tlast);
      end
      if (a_out != '0 && !a_done) begin
        a_whole : assert (beat_word_a == a_out);
      end
      if (beat_word_b != OUTSIDE) begin
        b_once :
        assert (b_seen && !b_done && beat_word_b == b_out && frames_out == watch_seq
                && records_out == k_index && !u_bench.m_axis_tlast);
      end
      if (b_out != '0 && !b_done) begin
        b_whole : assert (beat_word_b == b_out);
      end

      // A and B in K's emission order
      if (beat_word_a == '0) begin
        a_order : assert (b_done == (b_seen && place_b < place_a));
      end
      if (beat_word_b == '0) begin
        b_order : assert (a_done == (a_seen && place_a < place_b));
      end

      // K's record follows its last hit
      if (record_next) begin
        record_after_hit : assert (record_beat && records_out == k_index);
      end
      if (k_picked && !k_record_out && record_beat && records_out == k_index) begin
        k_record :
        assert (k_ended && (!a_exists || a_done) && (!b_exists || b_done) && !u_bench.m_axis_tlast
                && frames_out == watch_seq);
      end
      if (record_second) begin
        k_record_second : assert (!record_beat && !frame_beat && !u_bench.m_axis_tlast);
      end

      // F's frame record follows K's record, in frame order
      if (f_picked && !f_record_out && frame_beat && frames_out == watch_seq) begin
        f_record :
        assert (u_bench.m_axis_tdata[47:32] == watch_seq && (!k_picked || k_record_out)
                && !u_bench.m_axis_tlast);
      end
      if (f_last_next) begin
        f_record_last : assert (u_bench.m_axis_tlast);
      end
      if (f_picked && !f_closed && u_bench.m_axis_tlast && frames_out == watch_seq) begin
        f_closes : assert (f_record_out && f_last_next);
      end
    end
  end

  // ctl counts K once its record has left, with K's COLLISION
  always_comb begin
    if (rst_n && k_sent_next) begin
      k_cluster_sent :
      assert (u_bench.emit_ctl_cluster_sent && u_bench.emit_ctl_cluster_collision == k_collision);
    end
  end

  // payload reads stay inside the payload ring
  always_comb begin
    if (rst_n && u_bench.emit_hitbuf_word_en) begin
      payload_read_segment :
      assert (u_bench.emit_hitbuf_word_addr.segment < SEGMENT_W'(PAYLOAD_SEGMENTS));
    end
  end

  // proof bookkeeping

  logic [    HISTORY-1:0] end_history;
  logic [    INDEX_W-1:0] clusters_ended;
  logic [     RING_W-1:0] firsts_ended;
  logic [HIT_COUNT_W-1:0] open_first_length;
  logic                   open_collision;
  logic [    INDEX_W-1:0] items_pushed;
  logic [    INDEX_W-1:0] items_popped;
  logic [    INDEX_W-1:0] k_first_item;
  logic [HIT_COUNT_W-1:0] k_items;
  logic [    INDEX_W-1:0] records_issued;
  logic [HIT_WORDS_W-1:0] a_issued;
  logic [HIT_WORDS_W-1:0] b_issued;
  logic [            3:0] last_type;
  logic [ HELD_STACK_W:0] f_entries;
  logic [ HELD_STACK_W:0] k_offset;
  logic                   acc_entry_seen;
  logic                   k_item_push;
  logic                   k_items_done;
  logic [HIT_WORDS_W-1:0] read_word_a;
  logic [HIT_WORDS_W-1:0] read_word_b;

  assign k_item_push = item_push && walker_item_pending && idstack_read_s1 && read_in_k_s1;
  assign read_word_a = window_word(payload_word(u_bench.emit_hitbuf_word_addr), window_a, a_words);
  assign read_word_b = window_word(payload_word(u_bench.emit_hitbuf_word_addr), window_b, b_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_history       <= '0;
      clusters_ended    <= '0;
      firsts_ended      <= '0;
      open_first_length <= '0;
      open_collision    <= 1'b0;
      items_pushed      <= '0;
      items_popped      <= '0;
      k_first_item      <= '0;
      k_items           <= '0;
      records_issued    <= '0;
      a_issued          <= '0;
      b_issued          <= '0;
      last_type         <= '0;
      f_entries         <= '0;
      k_offset          <= '0;
      acc_entry_seen    <= 1'b0;
    end else begin
      end_history <= {
        end_history[HISTORY-2:0], u_bench.walk_emit_hit_valid && u_bench.walk_emit_hit.end_cluster
      };
      if (u_bench.walk_emit_hit_valid && u_bench.walk_emit_hit.end_cluster) begin
        clusters_ended <= clusters_ended + 1'b1;
      end
      if (u_bench.walk_emit_hit_valid && u_bench.walk_emit_hit.end_first) begin
        firsts_ended <= firsts_ended + 1'b1;
      end
      if (u_bench.walk_emit_hit_valid && u_bench.walk_emit_hit.entry) begin
        open_first_length <= HIT_COUNT_W'(1);
        open_collision    <= u_bench.walk_emit_hit.collision;
      end else if (u_bench.walk_emit_hit_valid && u_bench.walk_emit_hit.side == SIDE_FIRST) begin
        open_first_length <= open_first_length + 1'b1;
      end
      if (item_push) begin
        items_pushed <= items_pushed + 1'b1;
      end
      if (item_pop) begin
        items_popped <= items_popped + 1'b1;
      end
      if (k_item_push) begin
        k_items <= k_items + 1'b1;
        if (k_items == '0) begin
          k_first_item <= items_pushed;
        end
      end
      if (issue_record && beat_index == '0) begin
        records_issued <= records_issued + 1'b1;
      end
      if (u_bench.emit_hitbuf_word_en && read_word_a != OUTSIDE) begin
        a_issued <= a_issued + 1'b1;
      end
      if (u_bench.emit_hitbuf_word_en && read_word_b != OUTSIDE) begin
        b_issued <= b_issued + 1'b1;
      end
      if (beat) begin
        last_type <= u_bench.m_axis_tdata[OUT_W-1-:4];
      end
      if (f_start) begin
        f_entries <= '0;
      end else if (f_picked && !f_done && u_bench.walk_emit_hit_valid) begin
        f_entries <= f_entries + (u_bench.walk_emit_hit.entry ? 2'd2 : 2'd1);
      end
      if (k_start) begin
        k_offset <= f_entries;
      end
      if (acc_valid_s1 && acc_entry_s1) begin
        acc_entry_seen <= 1'b1;
      end
    end
  end

  // beats between issue and the port, oldest first
  logic [FLIGHT-1:0]                       flight_valid;
  logic [FLIGHT-1:0][           OUT_W-1:0] flight_data;
  logic [FLIGHT-1:0]                       flight_frame_last;
  logic [FLIGHT-1:0]                       flight_cluster_last;
  logic [FLIGHT-1:0][     HIT_COUNT_W-1:0] flight_hits;
  logic [FLIGHT-1:0]                       flight_collision;
  logic [FLIGHT-1:0][FRAME_SEGMENTS_W-1:0] flight_segments;
  logic [FLIGHT-1:0][                 2:0] flight_a_before;
  logic [FLIGHT-1:0][                 2:0] flight_b_before;
  logic [FLIGHT-1:0][                 2:0] flight_records_before;
  logic [FLIGHT-1:0][                 2:0] flight_lasts_before;
  logic [FLIGHT-1:0][     HIT_WORDS_W-1:0] flight_word_a;
  logic [FLIGHT-1:0][     HIT_WORDS_W-1:0] flight_word_b;
  logic [       2:0]                       flight_beats;
  logic [       2:0]                       flight_a;
  logic [       2:0]                       flight_b;
  logic [       2:0]                       flight_records;
  logic [       2:0]                       flight_lasts;

  always_comb begin
    for (int slot = 0; slot < FLIGHT; slot++) begin
      flight_valid[slot]        = u_bench.flight_valid[slot];
      flight_data[slot]         = u_bench.flight_beat[slot].data;
      flight_frame_last[slot]   = u_bench.flight_beat[slot].side.frame_last;
      flight_cluster_last[slot] = u_bench.flight_beat[slot].side.cluster_last;
      flight_hits[slot]         = u_bench.flight_beat[slot].side.hits;
      flight_collision[slot]    = u_bench.flight_beat[slot].side.collision;
      flight_segments[slot]     = u_bench.flight_beat[slot].side.payload_segments;
    end
    flight_beats   = u_bench.flight_beats;
    flight_a       = '0;
    flight_b       = '0;
    flight_records = '0;
    flight_lasts   = '0;
    for (int slot = 0; slot < FLIGHT; slot++) begin
      flight_word_a[slot]         = window_word(flight_data[slot], window_a, a_words);
      flight_word_b[slot]         = window_word(flight_data[slot], window_b, b_words);
      flight_a_before[slot]       = flight_a;
      flight_b_before[slot]       = flight_b;
      flight_records_before[slot] = flight_records;
      flight_lasts_before[slot]   = flight_lasts;
      if (flight_valid[slot]) begin
        flight_a       = flight_a + 3'(flight_word_a[slot] != OUTSIDE);
        flight_b       = flight_b + 3'(flight_word_b[slot] != OUTSIDE);
        flight_records = flight_records + 3'(flight_data[slot][OUT_W-1-:4] == WT_CLUSTER);
        flight_lasts   = flight_lasts + 3'(flight_frame_last[slot]);
      end
    end
  end

  // items in the emitter's queue, oldest first
  read_item_t [ITEM_DEPTH-1:0]              queued;
  logic       [ITEM_DEPTH-1:0]              queued_valid;
  logic       [ITEM_DEPTH-1:0]              queued_k;
  logic       [ITEM_DEPTH-1:0][INDEX_W-1:0] queued_place;
  logic       [ITEM_DEPTH-1:0][  SEQ_W-1:0] queued_frame;
  logic       [ITEM_DEPTH-1:0][INDEX_W-1:0] queued_record;
  logic       [           2:0]              queued_frames;
  logic       [           2:0]              queued_ends;
  logic                                     head_record_issued;

  assign head_record_issued = beat_in_record && beat_index == HIT_WORDS_W'(1);

  always_comb begin
    logic [  SEQ_W-1:0] frame;
    logic [INDEX_W-1:0] record;
    frame = frames_out + SEQ_W'(flight_lasts);
    record = records_issued - INDEX_W'(head_record_issued);
    queued_frames = '0;
    queued_ends = '0;
    for (int entry = 0; entry < ITEM_DEPTH; entry++) begin
      queued[entry] = item_entries[(32'(item_read_ptr)+entry)%ITEM_DEPTH];
      queued_valid[entry] = 32'(entry) < 32'(item_count);
      queued_place[entry] = items_popped + INDEX_W'(entry) - k_first_item;
      queued_k[entry] = queued_valid[entry] && k_items != '0 && !k_items_done
          && queued_place[entry] < INDEX_W'(k_items);
      queued_frame[entry] = frame;
      queued_record[entry] = record;
      if (queued_valid[entry] && queued[entry].frame_end) begin
        frame = frame + 1'b1;
        queued_frames = queued_frames + 1'b1;
      end
      if (queued_valid[entry] && queued[entry].hit && queued[entry].cluster_end) begin
        record = record + 1'b1;
        queued_ends = queued_ends + 1'b1;
      end
    end
  end

  // K's last item leaves the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_items_done <= 1'b0;
    end else if (item_pop && queued_k[0] && k_ended
                 && queued_place[0] + 1'b1 == INDEX_W'(k_size)) begin
      k_items_done <= 1'b1;
    end
  end

  // where A and B are among K's items
  logic [    INDEX_W-1:0] k_popped;
  logic [HIT_WORDS_W-1:0] a_issued_expected;
  logic [HIT_WORDS_W-1:0] b_issued_expected;
  logic                   head_is_a;
  logic                   head_is_b;

  // items before K's first one may still be queued, so the count starts at zero
  assign k_popped = (INDEX_W'(items_popped - k_first_item) <= INDEX_W'(MAX_HITS))
      ? items_popped - k_first_item : '0;
  assign head_is_a = queued_k[0] && queued_place[0] == INDEX_W'(place_a);
  assign head_is_b = queued_k[0] && queued_place[0] == INDEX_W'(place_b);

  always_comb begin
    a_issued_expected = '0;
    if (k_items_done && a_exists || k_items != '0 && k_popped > INDEX_W'(place_a)
        && INDEX_W'(k_items) > INDEX_W'(place_a)) begin
      a_issued_expected = a_words;
    end else if (head_is_a) begin
      a_issued_expected = beat_in_record ? a_words : beat_index;
    end
    b_issued_expected = '0;
    if (k_items_done && b_exists || k_items != '0 && k_popped > INDEX_W'(place_b)
        && INDEX_W'(k_items) > INDEX_W'(place_b)) begin
      b_issued_expected = b_words;
    end else if (head_is_b) begin
      b_issued_expected = beat_in_record ? b_words : beat_index;
    end
  end

  payload_ptr_t a_ptr;
  payload_ptr_t b_ptr;

  assign a_ptr = a_expected.hit.ptr;
  assign b_ptr = b_expected.hit.ptr;

  // expected records, in the record path
  logic [RECORD_COUNT_W-1:0] records_popped;
  logic [RECORD_COUNT_W-1:0] side_first_record;
  logic [               2:0] ends_in_pipe;

  assign unpopped = clusters_entered - (records_issued - INDEX_W'(head_record_issued));
  assign hits_left = u_bench.frame_open ? u_bench.frame_desc.hits - u_bench.hits_sent : '0;
  assign records_popped = prefetch_count - RECORD_COUNT_W'(record_count)
      - RECORD_COUNT_W'(prefetch_pending);
  assign side_first_record = stack_records_written + RECORD_COUNT_W'(record_write_s4);
  assign ends_in_pipe = 3'($countones(end_history[13:0]));

  function automatic logic record_fits(input cluster_record_t record);
    return record.word_type == WT_CLUSTER && record.charge == '0;
  endfunction

  function automatic logic record_is_k(input cluster_record_t record,
                                       input logic [HIT_COUNT_W-1:0] size, input logic collision);
    return record_fits(record) && record.hit_count == 11'(size) && record.collision == collision;
  endfunction

  // last beat issued, in flight or already out
  logic [               3:0] issued_type;
  logic                      k_open;
  logic                      k_reading;
  logic                      k_read_all;
  logic [RECORD_COUNT_W-1:0] k_record_ahead;
  logic [RECORD_COUNT_W-1:0] k_record_behind;
  logic [    HELD_STACK_W:0] k_allocated;
  logic [         SEQ_W-1:0] f_queue_place;
  logic [         SEQ_W-1:0] f_body_place;
  logic [   EMIT_FRAMES_W:0] queue_body;

  always_comb begin
    issued_type = last_type;
    for (int slot = 0; slot < FLIGHT; slot++) begin
      if (flight_valid[slot]) begin
        issued_type = flight_data[slot][OUT_W-1-:4];
      end
    end
  end

  assign k_open = k_picked && !next_seen;

  // K's record word 0 has been issued
  logic k_record_issued;

  assign k_record_issued = k_items_done || queued_k[0] && k_ended
      && queued_place[0] + 1'b1 == INDEX_W'(k_size) && head_record_issued;

  // a header read and the cluster end item that closes it
  logic walker_in_cluster;

  assign walker_in_cluster = walker_state == WALKER_HEADER || walker_state == WALKER_FIRST
      || walker_state == WALKER_SECOND || walker_state == WALKER_SECOND_WAIT
      || walker_state == WALKER_NEXT && walker_item_pending;
  assign k_reading = k_header_read && !k_exited
      && (!(k_ended && k_reads == k_size) || walker_state == WALKER_SECOND_WAIT);
  assign k_read_all = k_header_read && k_ended && k_reads == k_size && !k_exited
      && walker_state != WALKER_SECOND_WAIT;
  assign k_record_ahead = stack_records_written - k_index[RECORD_COUNT_W-1:0];
  assign k_record_behind = prefetch_count - k_index[RECORD_COUNT_W-1:0];
  assign k_allocated = f_entries - k_offset;
  assign f_queue_place = watch_seq - frames_popped;
  assign queue_body = queue_write_index - queue_read_index;
  assign f_body_place = f_queue_place - SEQ_W'(queue_count) - SEQ_W'(queue_read_pending);

  always_comb begin
    if (rst_n) begin
      // walk side and room
      if (u_bench.frame_open) begin
        inv_frame :
        assert (u_bench.frame_clusters <= u_bench.hits_sent
                && u_bench.hits_sent <= u_bench.frame_desc.hits
                && (u_bench.frame_clusters == '0) == (u_bench.hits_sent == '0)
                && u_bench.frame_desc.hits <= HIT_COUNT_W'(MAX_HITS)
                && (!u_bench.frame_desc.abort || u_bench.frame_desc.hits == '0));
      end
      if (!u_bench.frame_open || u_bench.hits_sent == '0
          || u_bench.hits_sent == u_bench.frame_desc.hits) begin
        inv_cluster_closed : assert (!u_bench.cluster_open);
      end
      if (u_bench.cluster_open) begin
        inv_cluster_open :
        assert (u_bench.frame_clusters != '0 && cluster_hits != '0 && !open_collision
                && open_first_length <= cluster_hits && cluster_hits <= u_bench.hits_sent);
      end
      if (u_bench.first_open) begin
        inv_first_open : assert (u_bench.cluster_open && open_first_length == cluster_hits);
      end
      if (cluster_seen) begin
        inv_cluster_hits :
        assert (cluster_hits != '0 && cluster_hits <= HIT_COUNT_W'(MAX_HITS)
                && open_first_length != '0 && open_first_length <= cluster_hits
                && (!open_collision || cluster_hits == 1));
      end
      inv_held :
      assert (u_bench.held_frames == HELD_FRAMES_W'(u_bench.frames_started - frames_out)
              + HELD_FRAMES_W'(u_bench.emit_ctl_frame_done)
                  && u_bench.held_frames <= HELD_FRAMES_W'(EMIT_FRAMES)
              && 32'(u_bench.held_stack) == 2 * 32'(u_bench.held_records)
              && 32'(u_bench.held_records) <= RECORD_RING_DEPTH);
      inv_clusters :
      assert (clusters_entered - clusters_ended == INDEX_W'(u_bench.cluster_open)
              && 32'(unpopped) + 32'(hits_left) <= 32'(u_bench.held_records)
              && RECORD_COUNT_W'(stack_records_written - records_popped)
              <= RECORD_COUNT_W'(unpopped)
              && RECORD_COUNT_W'(prefetch_count - records_popped) <= RECORD_COUNT_W'(2)
              && RECORD_COUNT_W'(prefetch_count - records_popped)
              <= RECORD_COUNT_W'(stack_records_written - records_popped)
              && RING_W'(clusters_entered) - firsts_ended == RING_W'(u_bench.first_open)
              && RING_W'(walker_headers - RING_W'(cluster_ends)) == RING_W'(walker_in_cluster)
              && 32'(unpopped)
              == 32'(RING_W'(RING_W'(clusters_entered) - walk_progress.headers_written))
              + 32'(RING_W'(walk_progress.headers_written - walker_headers))
              + 32'(walker_in_cluster) + 32'(queued_ends));
      if (!cluster_seen) begin
        inv_unseen :
        assert (clusters_entered == '0 && clusters_ended == '0 && stack_allocated == '0
                && firsts_ended == '0 && !u_bench.cluster_open && u_bench.hit_history == '0
                    && !k_picked
                && walker_headers == '0 && walker_header == '0 && cluster_ends == '0
                && records_issued == '0 && prefetch_count == '0 && stack_records_written == '0
                && !acc_entry_seen && items_pushed == INDEX_W'(frames_popped)
                && (walker_state == WALKER_IDLE || walker_state == WALKER_NEXT)
                && walker_cluster == '0);
      end

      // stack
      inv_stack_top : assert (stack_top == stack_allocated);
      inv_stack_frames :
      assert (walk_progress.frames_started == TAG_W'(u_bench.frames_started)
              && walk_progress.frames_ended == TAG_W'(u_bench.frames_started
                  - SEQ_W'(u_bench.frame_open)));
      if (cluster_seen) begin
        inv_stack_header : assert (stack_header_addr == cluster_header);
        inv_stack_first : assert (stack_first_length == open_first_length);
      end
      inv_stack_hit : assert (stack_hit_write == u_bench.hit_history[0]);
      if (stack_hit_write) begin
        inv_stack_hit_addr :
        assert (stack_hit_addr + 1'b1 == stack_top
                && walk_progress.stack_end
                == stack_hit_addr - RING_W'(cluster_hits == HIT_COUNT_W'(1)));
      end else begin
        inv_stack_end : assert (walk_progress.stack_end == stack_top);
      end
      if (stack_header_write_s1) begin
        inv_header_s1 :
        assert (u_bench.hit_history[0] && stack_header_addr_s1 == cluster_header
                && stack_header_data_s1.header.first_length == open_first_length
                && stack_header_data_s1.header.reserved == '0);
      end
      if (stack_header_write_s2) begin
        inv_header_s2 :
        assert (u_bench.hit_history[1] && !stack_header_write_s1
                && stack_header_addr_s2 == cluster_header
                && stack_header_data_s2.header.first_length == open_first_length
                && stack_header_data_s2.header.reserved == '0);
      end
      inv_headers :
      assert (walk_progress.headers_written == firsts_ended - RING_W'(stack_header_write_s1)
              - RING_W'(stack_header_write_s2));
      if (u_bench.frame_open) begin
        inv_walk_desc :
        assert (stack_walk_desc == u_bench.frame_desc
                && stack_walk_clusters == u_bench.frame_clusters
                && u_bench.frame_desc.frame_seq == u_bench.frames_started - 1'b1);
      end
      if (stack_summary_push) begin
        inv_summary :
        assert (stack_summary.frame_seq == frames_pushed
                && frames_pushed == u_bench.frames_started - SEQ_W'(u_bench.frame_open) - 1'b1);
      end else begin
        inv_pushed : assert (frames_pushed == u_bench.frames_started - SEQ_W'(u_bench.frame_open));
      end

      // accumulation and record writes
      for (int age = 0; age < HISTORY; age++) begin
        if (u_bench.hit_history[age]
            && (u_bench.hit_history & HISTORY'((1 << age) - 1)) == '0) begin
          assert (u_bench.cluster_open == !end_history[age]);
        end
      end
      inv_end_history :
      assert ((end_history & ~u_bench.hit_history) == '0 && (end_history[4:0] == '0
              || !u_bench.cluster_open));
      inv_acc_valid :
      assert (acc_valid_s1 == u_bench.hit_history[0] && acc_valid_s2 == u_bench.hit_history[1]
              && (!acc_valid_s1 || acc_end_s1 == end_history[0])
              && (!acc_valid_s2 || acc_end_s2 == end_history[1])
              && acc_finish_s3 == end_history[2] && div_valid == end_history[12:3]
              && record_write_s4 == end_history[13]);
      inv_side_count : assert (32'(side_count) == $countones(div_valid));
      inv_side_ptr : assert (side_write_ptr == 2'(side_read_ptr + side_count));
      inv_records_written :
      assert (stack_records_written == RECORD_COUNT_W'(clusters_ended - INDEX_W'(ends_in_pipe)));
      if (acc_valid_s1) begin
        inv_acc_s1 :
        assert (acc_charge_s1 == '0 && (acc_entry_s1 || acc_entry_seen)
                && acc_entry_s1 == (cluster_hits == HIT_COUNT_W'(1))
                && (!acc_entry_s1 || acc_collision_s1 == open_collision)
                && (acc_entry_s1 || acc_count + 1'b1 == cluster_hits
                && acc_collision == open_collision && !acc_collision_s1));
      end
      if (acc_entry_seen) begin
        inv_acc_charge : assert (acc_charge == '0 && cluster_seen);
      end else if (cluster_seen) begin
        inv_acc_first : assert (u_bench.hit_history[0] && acc_entry_s1);
      end
      if (acc_entry_seen && !u_bench.hit_history[0]) begin
        inv_acc_count : assert (acc_count == cluster_hits && acc_collision == open_collision);
      end
      if (u_bench.hit_history[1] || end_history[13:2] != '0) begin
        inv_acc_seen : assert (acc_entry_seen);
      end
      if (record_write_s4) begin
        inv_record_s4 : assert (record_fits(record_data_s4));
        if (k_picked && !f_done && stack_records_written == k_index[RECORD_COUNT_W-1:0]) begin
          inv_record_s4_k : assert (k_ended && record_is_k(record_data_s4, k_size, k_collision));
        end
      end

      // the watched frame, cluster and hits on the walk side
      if (!f_picked) begin
        inv_f_idle :
        assert (!f_walking && !f_ended && !f_pushed && !k_picked
                && SEQ_W'(watch_seq - frames_out) >= SEQ_W'(u_bench.frames_started - frames_out));
      end else begin
        inv_f_desc :
        assert (f_desc.frame_seq == watch_seq && f_desc.hits <= HIT_COUNT_W'(MAX_HITS)
                && (!f_desc.abort || f_desc.hits == '0) && f_clusters <= f_desc.hits
                && f_walking != f_ended);
      end
      if (f_walking) begin
        inv_f_walking :
        assert (u_bench.frame_open && u_bench.frame_desc == f_desc
                && u_bench.frames_started == watch_seq + 1'b1
                && f_clusters == u_bench.frame_clusters
                && INDEX_W'(clusters_entered - f_first_cluster) == INDEX_W'(f_clusters));
      end else if (f_ended && !f_done) begin
        inv_f_clusters :
        assert (INDEX_W'(clusters_entered - f_first_cluster) >= INDEX_W'(f_clusters));
      end
      if (f_ended && !f_done) begin
        inv_f_ended :
        assert ((f_clusters == '0) == (f_desc.hits == '0)
                && SEQ_W'(u_bench.frames_started - watch_seq) != '0
                && (u_bench.frames_started != watch_seq + 1'b1 || !u_bench.frame_open)
                && f_pushed == (frames_pushed != watch_seq));
      end
      if (f_pushed && !f_done) begin
        inv_f_pushed :
        assert (f_popped == (SEQ_W'(frames_popped - watch_seq - 1'b1) < SEQ_W'(EMIT_FRAMES))
                && (f_popped || SEQ_W'(watch_seq - frames_popped) <= SEQ_W'(EMIT_FRAMES)));
      end else if (!f_pushed) begin
        inv_f_unpushed : assert (!f_popped);
      end
      if (f_picked && !f_done) begin
        inv_f_room :
        assert (32'(u_bench.held_stack) >= 2 * 32'(f_hits_held)
                && u_bench.held_records >= f_hits_held
                && 32'(f_entries) + 2 * 32'(u_bench.frame_open ? u_bench.frame_desc.hits
                    - u_bench.hits_sent : '0)
                <= 2 * 32'(f_hits_held)
                && 32'(INDEX_W'(clusters_entered - f_first_cluster))
                + 32'(u_bench.frame_open ? u_bench.frame_desc.hits - u_bench.hits_sent : '0)
                    <= 32'(f_hits_held)
                && (SEQ_W'(watch_seq - frames_out) <= SEQ_W'(EMIT_FRAMES)
                || frames_out == watch_seq + 1'b1 && u_bench.emit_ctl_frame_done)
                && SEQ_W'(u_bench.frames_started - watch_seq) <= SEQ_W'(EMIT_FRAMES));
      end
      if (k_picked) begin
        inv_k :
        assert (f_picked && k_hits != '0 && k_hits <= HIT_COUNT_W'(MAX_HITS)
                && f_clusters > HIT_COUNT_W'(watch_cluster) && (k_ended || k_size == '0)
                && k_index - f_first_cluster == INDEX_W'(watch_cluster)
                && RECORD_RING_ADDR_W'(k_index) == record_slot
                && (!k_first || (k_index == '0 && header_slot == '0)));
        if (!f_done) begin
          inv_k_live :
          assert (k_offset <= f_entries && k_allocated >= HELD_STACK_W'(k_hits) + 1'b1
                  && stack_allocated - header_slot == RING_W'(k_allocated)
                  && 32'(k_allocated) <= STACK_RING_DEPTH
                  && INDEX_W'(clusters_entered - k_index) <= INDEX_W'(EMIT_FRAMES));
        end
        if (k_first_known) begin
          inv_k_first :
          assert (k_first_length != '0 && k_first_length <= k_hits
                  && (!k_collision || k_first_length == 1)
                  && (k_ended || k_second_follows));
        end
        if (k_ended) begin
          inv_k_ended :
          assert (k_first_known && k_size == k_hits && k_first_length <= k_size
                  && k_second_follows == (k_size > k_first_length)
                  && (!k_collision || k_size == 1));
        end
        inv_k_ab :
        assert (a_seen == (k_hits > HIT_COUNT_W'(watch_index_a))
                && b_seen == (k_hits > HIT_COUNT_W'(watch_index_b))
                && (!a_seen || a_words >= 2 && a_words <= HIT_WORDS_W'(HIT_WORDS_MAX)
                && a_last == (k_ended && HIT_COUNT_W'(watch_index_a) + 1'b1 == k_size
                && HIT_COUNT_W'(watch_index_a) >= k_first_length))
                && (!b_seen || b_words >= 2 && b_words <= HIT_WORDS_W'(HIT_WORDS_MAX)
                && b_last == (k_ended && HIT_COUNT_W'(watch_index_b) + 1'b1 == k_size
                && HIT_COUNT_W'(watch_index_b) >= k_first_length)));
        if (!k_ended) begin
          inv_k_open_walk : assert (f_walking && u_bench.cluster_open && k_open);
        end
        if (k_open) begin
          inv_k_last :
          assert (cluster_hits == k_hits && open_collision == k_collision
                  && cluster_header == header_slot
                  && open_first_length == (k_first_known ? k_first_length : k_hits)
                  && k_first_known == (!u_bench.first_open || !u_bench.cluster_open)
                  && clusters_entered == k_index + 1'b1
                  && u_bench.cluster_open == !k_ended && (!u_bench.frame_open || f_walking
                      || u_bench.frame_clusters == '0)
                  && (f_done || k_allocated == HELD_STACK_W'(k_hits) + 1'b1));
        end else if (!f_done) begin
          inv_k_later :
          assert (k_ended && next_seen && RING_W'(cluster_header - header_slot) > RING_W'(k_size)
                  && HELD_STACK_W'(RING_W'(cluster_header - header_slot)) < k_allocated);
        end
        if (!k_first_known) begin
          inv_k_header_unwritten :
          assert (!header_written && !(stack_header_write_s1 && stack_header_addr_s1 == header_slot)
                  && !(stack_header_write_s2 && stack_header_addr_s2 == header_slot));
        end else if (!header_written) begin
          inv_k_header_pending :
          assert (stack_header_write_s1 && stack_header_addr_s1 == header_slot
                  && stack_header_data_s1 == header_expected
                  || stack_header_write_s2 && stack_header_addr_s2 == header_slot
                  && stack_header_data_s2 == header_expected);
        end else begin
          if (!f_done) begin
            inv_k_header_once :
            assert (!(stack_header_write_s1 && stack_header_addr_s1 == header_slot)
                    && !(stack_header_write_s2 && stack_header_addr_s2 == header_slot));
          end
          if (!k_header_read) begin
            inv_k_header_word : assert (header_word == header_expected);
          end
        end
        if (a_seen && !a_written) begin
          inv_a_pending :
          assert (stack_hit_write && stack_hit_addr == slot_a && stack_hit_data == a_expected);
        end else if (a_written && !(k_header_read && k_reads > place_a)) begin
          inv_a_word : assert (word_a == a_expected);
        end
        if (!a_seen) begin
          inv_a_unseen : assert (!a_written);
        end
        if (a_written && !f_done) begin
          inv_a_once : assert (!(stack_hit_write && stack_hit_addr == slot_a));
        end
        if (b_seen && !b_written) begin
          inv_b_pending :
          assert (stack_hit_write && stack_hit_addr == slot_b && stack_hit_data == b_expected);
        end else if (b_written && !(k_header_read && k_reads > place_b)) begin
          inv_b_word : assert (word_b == b_expected);
        end
        if (!b_seen) begin
          inv_b_unseen : assert (!b_written);
        end
        if (b_written && !f_done) begin
          inv_b_once : assert (!(stack_hit_write && stack_hit_addr == slot_b));
        end
        if (next_seen) begin
          inv_next :
          assert (k_ended && (f_done || INDEX_W'(clusters_entered - k_index) >= INDEX_W'(2)
                  && INDEX_W'(clusters_entered - k_index) <= INDEX_W'(EMIT_FRAMES))
                  && (next_in_f ? next_cluster == HIT_COUNT_W'(watch_cluster) + 1'b1
                  && f_clusters > next_cluster && next_frame == watch_seq
                  : next_cluster == '0 && f_ended
                  && f_clusters == HIT_COUNT_W'(watch_cluster) + 1'b1
                  && (f_done || SEQ_W'(next_frame - watch_seq - 1'b1) < SEQ_W'(EMIT_FRAMES)))
                  && (k_exited
                  || SEQ_W'(u_bench.frames_started - next_frame - 1'b1) < SEQ_W'(EMIT_FRAMES)));
        end
      end else begin
        inv_k_idle :
        assert (!k_ended && !k_header_read && !k_exited && k_reads == '0 && k_items == '0
                && !a_seen && !b_seen && !next_seen && !header_written
                && !k_items_done && !k_record_out && a_out == '0 && b_out == '0 && !a_done
                && !b_done && a_issued == '0 && b_issued == '0 && !record_next
                && !record_second);
        if (f_walking) begin
          inv_k_ahead : assert (u_bench.frame_clusters <= HIT_COUNT_W'(watch_cluster));
        end
      end

      // the walker
      inv_walker_pipe :
      assert ((walker_state == WALKER_HEADER) == (idstack_read_s1 && read_header_s1)
              && (walker_state != WALKER_HEADER || idstack_read_s1 && read_header_s1
              && read_addr_s1 == walker_header)
              && (walker_state != WALKER_SECOND_WAIT || idstack_read_s1 && !read_header_s1)
              && (!walker_item_pending || 32'(item_count) < ITEM_DEPTH
              && walker_state != WALKER_IDLE && walker_state != WALKER_HEADER
              && walker_read_second == (walker_state == WALKER_SECOND_WAIT)
              && (walker_read_second || walker_read_end == (walker_state == WALKER_NEXT))));
      if (read_in_k_s1) begin
        inv_read_in_k :
        assert (k_picked && k_header_read
                && (!idstack_read_s1 || read_header_s1 || k_reads != '0
                && read_addr_s1 == ((k_reads <= k_first_length)
                ? header_slot + RING_W'(k_first_length - k_reads) + 1'b1
                : header_slot + RING_W'(k_reads)))
                && (!walker_item_pending || !k_exited && !k_items_done
                && k_items + 1'b1 == k_reads));
      end
      inv_watched_reads :
      assert (read_watched_hit_s1 == (read_addr_s1 == slot_a || read_addr_s1 == slot_b)
              && read_place_s1 == HIT_COUNT_W'(read_addr_s1 - header_slot - 1'b1)
              && (!idstack_read_s1 || read_addr_s1 != header_slot || read_watched_s1 == header_word)
              && (!idstack_read_s1 || read_addr_s1 != slot_a || read_addr_s1 == header_slot
              || read_watched_s1 == word_a)
              && (!idstack_read_s1 || read_addr_s1 != slot_b || read_addr_s1 == header_slot
              || read_addr_s1 == slot_a || read_watched_s1 == word_b)
              && (!record_read_s1 || record_addr_s1 != record_slot
              || record_watched_s1 == record_word)
              && (!queue_read_s1 || queue_addr_s1 != queue_slot || queue_watched_s1 == queue_word));
      if (idstack_read_s1 && read_in_k_s1 && !read_header_s1 && read_addr_s1 == slot_a) begin
        inv_read_a : assert (read_watched_s1 == a_expected);
      end
      if (idstack_read_s1 && read_in_k_s1 && !read_header_s1 && read_addr_s1 == slot_b) begin
        inv_read_b : assert (read_watched_s1 == b_expected);
      end
      if (read_k_header_s1) begin
        inv_read_header :
        assert (idstack_read_s1 && read_header_s1 && k_picked && k_header_read
                && (read_addr_s1 != header_slot || read_watched_s1 == header_expected));
      end
      inv_walker_state :
      assert (walker_state <= WALKER_SECOND_WAIT && walker_frames == TAG_W'(frames_popped)
              && walker_item_pending == (idstack_read_s1 && !read_header_s1));
      if (frames_popped == watch_seq && !f_popped) begin
        if (walker_state == WALKER_IDLE) begin
          inv_f_idle_headers :
          assert (walker_headers == RING_W'(f_picked ? f_first_cluster : clusters_entered)
                  && (f_picked || u_bench.frames_started == watch_seq));
        end else begin
          inv_f_headers :
          assert (f_picked && walker_headers == RING_W'(f_first_cluster) + RING_W'(walker_cluster)
                  + RING_W'(walker_state != WALKER_NEXT)
                  && 32'(walker_cluster) + 32'(walker_state != WALKER_NEXT) <= 32'(f_clusters));
        end
      end
      if (k_picked && !k_header_read) begin
        inv_k_before :
        assert (k_reads == '0 && k_items == '0 && !k_exited
                && SEQ_W'(watch_seq - frames_popped) <= SEQ_W'(EMIT_FRAMES)
                && (frames_popped != watch_seq || walker_state == WALKER_IDLE
                || walker_cluster < HIT_COUNT_W'(watch_cluster)
                || walker_cluster == HIT_COUNT_W'(watch_cluster) && walker_state == WALKER_NEXT));
        if (k_first) begin
          inv_k_first_before :
          assert (walker_headers == '0 && walker_header == '0 && cluster_ends == '0
                  && (walker_state == WALKER_IDLE || walker_state == WALKER_NEXT)
                  && (walker_state == WALKER_IDLE || walker_cluster == '0)
                  && records_issued == '0);
        end
      end
      if (k_reading) begin
        inv_k_reading :
        assert (walker_frames == watch_seq[TAG_W-1:0] && frames_popped == watch_seq
                && walker_cluster == HIT_COUNT_W'(watch_cluster)
                && walker_headers == RING_W'(k_index) + 1'b1 && cluster_ends == k_index
                && k_items == k_reads - HIT_COUNT_W'(walker_item_pending && read_in_k_s1)
                && !k_exited && k_reads <= k_hits && !f_popped
                && (!walker_item_pending || read_in_k_s1));
        case (walker_state)
          WALKER_HEADER: begin
            inv_k_header_state :
            assert (k_reads == '0 && read_k_header_s1 && read_addr_s1 == header_slot);
          end
          WALKER_FIRST: begin
            inv_k_first_state :
            assert (k_first_known && k_reads < k_first_length
                    && walker_left == k_first_length - k_reads
                    && walker_addr == header_slot + RING_W'(k_first_length - k_reads)
                    && walker_second == k_second_follows
                    && walker_next == header_slot + RING_W'(k_first_length) + 1'b1);
          end
          WALKER_SECOND: begin
            inv_k_second_state :
            assert (k_first_known && k_second_follows && k_reads >= k_first_length
                    && walker_next == header_slot + RING_W'(k_reads) + 1'b1
                    && (!k_ended || k_reads < k_size));
          end
          WALKER_SECOND_WAIT: begin
            inv_k_wait_state :
            assert (k_first_known && k_second_follows && k_reads > k_first_length
                    && walker_next == header_slot + RING_W'(k_reads) && idstack_read_s1
                    && read_in_k_s1 && !read_header_s1 && read_addr_s1 == walker_next);
          end
          default: begin
            inv_k_state : assert (1'b0);
          end
        endcase
      end
      if (k_read_all) begin
        inv_k_read_all :
        assert (walker_header == header_slot + RING_W'(k_size) + 1'b1
                && (walker_state == WALKER_NEXT || walker_state == WALKER_IDLE)
                && walker_headers == RING_W'(k_index) + 1'b1
                && cluster_ends + INDEX_W'(walker_item_pending && read_in_k_s1) == k_index + 1'b1
                && k_items + HIT_COUNT_W'(walker_item_pending && read_in_k_s1) == k_size
                && (!(walker_item_pending && read_in_k_s1) || !f_popped)
                && (!f_popped || !next_seen
                || SEQ_W'(next_frame - frames_popped) <= SEQ_W'(EMIT_FRAMES)));
        if (!f_popped) begin
          inv_k_after :
          assert (walker_state == WALKER_NEXT && frames_popped == watch_seq
                  && walker_cluster == HIT_COUNT_W'(watch_cluster) + 1'b1);
        end else begin
          inv_k_after_frame :
          assert (f_ended && f_clusters == HIT_COUNT_W'(watch_cluster) + 1'b1
                  && (walker_state == WALKER_IDLE || walker_cluster == '0));
        end
      end

      // frame queue
      inv_queue :
      assert (32'(queue_count) + 32'(queue_read_pending) <= 2
              && queue_body <= (EMIT_FRAMES_W + 1)'(EMIT_FRAMES)
              && frames_pushed - frames_popped == SEQ_W'(queue_count) + SEQ_W'(queue_read_pending)
              + SEQ_W'(queue_body)
              && SEQ_W'(frames_pushed - frames_popped) <= SEQ_W'(u_bench.frames_started
                  - frames_out)
              && queue_head_valid == (queue_count != '0) && queue_read_s1 == queue_read_pending);
      if (f_ended && !f_pushed) begin
        inv_f_summary : assert (stack_summary_push && stack_summary == f_summary);
      end
      if (f_pushed && !f_popped) begin
        inv_f_queued : assert (f_queue_place < SEQ_W'(frames_pushed - frames_popped));
        if (f_queue_place < SEQ_W'(queue_count)) begin
          inv_f_head : assert (queue_items[f_queue_place[0]] == f_summary);
        end else if (f_queue_place == SEQ_W'(queue_count) && queue_read_pending) begin
          inv_f_read : assert (queue_addr_s1 == queue_slot && queue_watched_s1 == f_summary);
        end else begin
          inv_f_body :
          assert (EMIT_FRAMES_W'(queue_read_index) + EMIT_FRAMES_W'(f_body_place) == queue_slot
                  && queue_written && queue_word == f_summary);
        end
      end

      // items
      inv_items :
      assert (item_count <= 3'(ITEM_DEPTH) && item_write_ptr == 2'(item_read_ptr + item_count)
              && items_pushed - items_popped == INDEX_W'(item_count)
              && frames_out + SEQ_W'(flight_lasts) + SEQ_W'(queued_frames) == frames_popped
              && cluster_ends == records_issued + INDEX_W'(queued_ends)
              - INDEX_W'(head_record_issued));
      if (item_count == '0) begin
        inv_beat_empty : assert (beat_index == '0 && !beat_in_record);
      end else if (queued[0].frame_end || beat_in_record) begin
        inv_beat_record : assert (beat_index <= HIT_WORDS_W'(1));
      end else begin
        inv_beat_hit : assert (beat_index < queued[0].ptr.words || queued[0].ptr.words == '0);
      end
      if (beat_in_record) begin
        inv_beat_in_record :
        assert (item_count != '0 && queued[0].hit && queued[0].cluster_end
                && (beat_index == '0 || record_count != '0));
      end
      if (k_items != '0 && !k_items_done) begin
        inv_k_items :
        assert (k_header_read && INDEX_W'(items_pushed - k_first_item) >= INDEX_W'(k_items)
                && k_popped <= INDEX_W'(k_items) && INDEX_W'(items_pushed - k_first_item)
                <= INDEX_W'(k_items) + 3'(ITEM_DEPTH)
                && (INDEX_W'(items_popped - k_first_item) <= INDEX_W'(k_items)
                || INDEX_W'(k_first_item - items_popped) <= INDEX_W'(ITEM_DEPTH))
                && (k_items == k_size && k_ended
                || items_pushed - k_first_item == INDEX_W'(k_items))
                && !(k_ended && k_items == k_size && k_popped == INDEX_W'(k_items)));
      end
      if (k_items_done) begin
        inv_k_items_done : assert (k_items == k_size && k_ended && k_header_read);
      end
      inv_a_issued : assert (a_issued == a_issued_expected && b_issued == b_issued_expected);

      // records
      inv_record_queue :
      assert (32'(record_count) + 32'(prefetch_pending) <= RECORD_FIFO_DEPTH
              && record_write_ptr == 1'(record_read_ptr + record_count)
              && records_popped == RECORD_COUNT_W'(records_issued - INDEX_W'(head_record_issued))
              && records_out + INDEX_W'(flight_records) == records_issued);
      if (prefetch_pending && k_picked && !f_done
          && prefetch_count - 1'b1 == k_index[RECORD_COUNT_W-1:0]) begin
        inv_record_read_k : assert (record_read_k_s1 && record_addr_s1 == record_slot);
        inv_record_read_k_word : assert (record_is_k(record_watched_s1, k_size, k_collision));
      end
      if (prefetch_pending) begin
        inv_record_read : assert (record_read_s1);
      end
      if (record_read_k_s1) begin
        inv_record_read_watched :
        assert (record_read_s1 && record_addr_s1 == record_slot && k_picked && !f_done
                && prefetch_count - 1'b1 == k_index[RECORD_COUNT_W-1:0]);
      end
      if (k_picked && !f_done) begin
        if (k_record_ahead != '0 && k_record_ahead <= RECORD_COUNT_W'(64)) begin
          if (k_record_behind == '0 || k_record_behind > RECORD_COUNT_W'(64)) begin
            inv_record_k : assert (record_written && record_is_k(record_word, k_size, k_collision));
          end
        end else begin
          inv_record_k_unwritten :
          assert (!record_written && RECORD_COUNT_W'(k_index[RECORD_COUNT_W-1:0]
                  - stack_records_written) <= RECORD_COUNT_W'(4)
                  && (k_record_behind == '0 || k_record_behind > RECORD_COUNT_W'(64)));
        end
      end

      // beats in flight
      inv_flight :
      assert (32'(outstanding) == 32'(beat_valid_s1) + 32'(skid_count) + 32'(out_valid)
              && 32'(skid_count) <= SKID_DEPTH && (out_valid || skid_count == '0)
              && skid_write_ptr == 1'(skid_read_ptr + skid_count)
              && (!out_valid || out_last == out_beat.side.frame_last));
      inv_last_type : assert (last_type inside {PAYLOAD_TAG, WT_CLUSTER, WT_FRAME, 4'h0});
      inv_issued_record :
      assert (head_record_issued == (issued_type == WT_CLUSTER)
              && (item_count != '0 && queued[0].frame_end && beat_index == HIT_WORDS_W'(1))
              == (issued_type == WT_FRAME));
      inv_out_a :
      assert (32'(flight_a) == 32'(a_issued) - 32'(a_out) && a_out <= a_issued
              && a_done == (a_seen && a_out == a_words)
              && (!a_done || a_issued == a_words)
              && (a_out == '0 || a_done || a_issued == a_words || flight_a == flight_beats));
      inv_out_b :
      assert (32'(flight_b) == 32'(b_issued) - 32'(b_out) && b_out <= b_issued
              && b_done == (b_seen && b_out == b_words)
              && (!b_done || b_issued == b_words)
              && (b_out == '0 || b_done || b_issued == b_words || flight_b == flight_beats));
      if (k_picked && (a_issued != '0 || b_issued != '0)) begin
        inv_out_order :
        assert ((place_a > place_b || b_issued == '0 || a_issued == a_words)
                && (place_b > place_a || a_issued == '0 || b_issued == b_words)
                && (place_a > place_b || b_out == '0 || a_done)
                && (place_b > place_a || a_out == '0 || b_done) && k_header_read);
      end
      if (record_next) begin
        inv_record_next :
        assert (k_picked && !k_record_out && records_out == k_index
                && (flight_beats == '0 ? beat_in_record && beat_index == '0 && item_count != '0
                && queued_k[0] : flight_data[0][OUT_W-1-:4] == WT_CLUSTER));
      end
      if (record_next || record_second || k_sent_next) begin
        inv_record_flags :
        assert (k_picked && !f_closed && !f_done && (record_next || records_out == k_index + 1'b1));
      end
      if (record_second) begin
        inv_record_second : assert (k_record_out && last_type == WT_CLUSTER);
      end
      if (k_picked && k_record_out) begin
        inv_k_record_out :
        assert (k_record_issued && (!a_exists || a_done) && (!b_exists || b_done)
                && (f_done || INDEX_W'(records_out - k_index - 1'b1) < INDEX_W'(EMIT_FRAMES)));
      end
      if (k_picked && !k_record_out && k_record_issued) begin
        inv_k_record_flight : assert (INDEX_W'(k_index - records_out) < INDEX_W'(flight_records));
      end
      if (k_picked && !k_record_issued) begin
        inv_k_record_ahead :
        assert (!k_record_out && INDEX_W'(k_index - records_issued) <= INDEX_W'(EMIT_FRAMES)
                && INDEX_W'(k_index - records_out) >= INDEX_W'(flight_records));
      end
      if (f_last_next) begin
        inv_f_last_next : assert (f_record_out && last_type == WT_FRAME);
      end
      if (f_picked && !f_closed && last_type == WT_FRAME && frames_out == watch_seq) begin
        inv_f_word_out : assert (f_record_out && f_last_next);
      end
      if (k_picked && !f_done && !k_record_out && last_type == WT_CLUSTER
          && records_out == k_index + 1'b1) begin
        inv_k_word_out : assert (1'b0);
      end
      if (k_picked && !f_done && k_record_out && last_type == WT_CLUSTER
          && records_out == k_index + 1'b1) begin
        inv_k_second_next : assert (record_second);
      end
      if (f_picked && !f_record_out) begin
        inv_f_record_ahead :
        assert (SEQ_W'(watch_seq - frames_out) <= SEQ_W'(EMIT_FRAMES) && !f_closed && !f_done
                && !f_last_next);
      end
      if (f_record_out) begin
        inv_f_record_out :
        assert (f_popped && f_ended && !f_walking
                && (!k_picked || k_record_out && k_ended && k_items_done)
                && (f_closed != f_last_next) && (f_closed || frames_out == watch_seq));
      end
      if (f_closed) begin
        inv_f_closed :
        assert (f_record_out && (f_done || frames_out == watch_seq + 1'b1
                && u_bench.emit_ctl_frame_done));
      end
      if (f_done) begin
        inv_f_done : assert (f_closed);
      end
      if (!f_picked) begin
        inv_f_out_idle : assert (!f_record_out && !f_done && !f_closed && !f_last_next);
      end
      if (k_exited) begin
        inv_k_exited :
        assert (k_picked && k_header_read && k_ended && k_reads == k_size && next_seen
                && k_items == k_size);
      end
      if (k_header_read) begin
        inv_k_header_read : assert (k_picked && k_reads <= k_hits && k_items <= k_reads);
      end
      if (k_picked && !f_done && (a_issued != '0 || a_out != '0)) begin
        inv_a_causal :
        assert (k_header_read && (k_items_done || INDEX_W'(k_items) > INDEX_W'(place_a)));
      end
      if (k_picked && !f_done && (b_issued != '0 || b_out != '0)) begin
        inv_b_causal :
        assert (k_header_read && (k_items_done || INDEX_W'(k_items) > INDEX_W'(place_b)));
      end
      if (k_picked && k_header_read && k_reads > place_a) begin
        inv_a_read : assert (a_written);
      end
      if (k_picked && k_header_read && k_reads > place_b) begin
        inv_b_read : assert (b_written);
      end
      if (k_picked && !f_done && k_record_behind != '0
          && k_record_behind <= RECORD_COUNT_W'(EMIT_FRAMES)) begin
        inv_record_k_read : assert (record_written);
      end
      if (k_items_done) begin
        inv_k_done :
        assert (k_header_read && k_ended && k_reads == k_size && !k_reading
                && (!a_exists || a_issued == a_words) && (!b_exists || b_issued == b_words));
      end
    end
  end

  for (genvar entry = 0; entry < 4; entry++) begin : g_side_entry
    always_comb begin
      if (rst_n) begin
        if (32'(entry) < 32'(side_count)) begin
          inv_side_charge : assert (side_entries[(32'(side_read_ptr)+entry)%4].charge == '0);
          if (k_picked && k_ended && !f_done
              && side_first_record + RECORD_COUNT_W'(entry) == k_index[RECORD_COUNT_W-1:0]) begin
            inv_side_k :
            assert (side_entries[(32'(side_read_ptr) + entry) % 4].count == k_size
                    && side_entries[(32'(side_read_ptr) + entry) % 4].collision == k_collision);
          end
        end
      end
    end
  end
  for (genvar entry = 0; entry < ITEM_DEPTH; entry++) begin : g_item_entry
    always_comb begin
      if (rst_n) begin
        if (queued_valid[entry]) begin
          inv_item_kind : assert (queued[entry].hit != queued[entry].frame_end);
          if (queued_k[entry]) begin
            inv_item_k :
            assert (queued[entry].hit
                    && queued[entry].cluster_end
                    == (k_ended && queued_place[entry] + 1'b1 == INDEX_W'(k_size))
                    && queued_frame[entry] == watch_seq && queued_record[entry] == k_index);
            if (queued_place[entry] == INDEX_W'(place_a)) begin
              inv_item_a : assert (a_seen && queued[entry].ptr == a_ptr);
            end else if (queued_place[entry] == INDEX_W'(place_b)) begin
              inv_item_b : assert (b_seen && queued[entry].ptr == b_ptr);
            end else begin
              inv_item_k_clear_a : assert (clear_of(queued[entry].ptr, window_a, a_words));
              inv_item_k_clear_b : assert (clear_of(queued[entry].ptr, window_b, b_words));
            end
          end else if (queued[entry].hit) begin
            inv_item_clear :
            assert (clear_of(
                queued[entry].ptr, window_a, a_words
            ) && clear_of(
                queued[entry].ptr, window_b, b_words
            ));
          end
          if (queued[entry].frame_end && f_picked && !f_closed
              && queued_frame[entry] == watch_seq) begin
            inv_item_f : assert (f_popped && queued[entry].frame == f_summary);
          end
        end
      end
    end
  end
  for (genvar entry = 0; entry < RECORD_FIFO_DEPTH; entry++) begin : g_record_entry
    cluster_record_t queued_record_word;

    assign queued_record_word = record_entries[(32'(record_read_ptr)+entry)%RECORD_FIFO_DEPTH];

    always_comb begin
      if (rst_n) begin
        if (32'(entry) < 32'(record_count)) begin
          inv_record_entry : assert (record_fits(queued_record_word));
          if (k_picked && !f_done
              && records_popped + RECORD_COUNT_W'(entry) == k_index[RECORD_COUNT_W-1:0]) begin
            inv_record_entry_k : assert (record_is_k(queued_record_word, k_size, k_collision));
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < FLIGHT; slot++) begin : g_flight_slot
    always_comb begin
      if (rst_n) begin
        if (flight_valid[slot]) begin
          inv_flight_type :
          assert (flight_data[slot][OUT_W-1-:4] inside {PAYLOAD_TAG, WT_CLUSTER, WT_FRAME, 4'h0});
          if (flight_data[slot][OUT_W-1-:4] == PAYLOAD_TAG) begin
            inv_flight_payload :
            assert (flight_data[slot] == payload_word(flight_data[slot][LIN_W-1:0]));
            inv_flight_payload_side :
            assert (flight_data[slot][LIN_W-1-:SEGMENT_W] < SEGMENT_W'(PAYLOAD_SEGMENTS)
                    && !flight_frame_last[slot] && !flight_cluster_last[slot]);
          end
          if (flight_data[slot][OUT_W-1-:4] == WT_CLUSTER
              || flight_data[slot][OUT_W-1-:4] == WT_FRAME) begin
            inv_flight_first : assert (!flight_frame_last[slot] && !flight_cluster_last[slot]);
          end
          if (flight_data[slot][OUT_W-1-:4] == 4'h0) begin
            inv_flight_second :
            assert (flight_frame_last[slot] != flight_cluster_last[slot]
                    && (slot == 0 ? last_type : flight_data[slot-1][OUT_W-1-:4])
                    == (flight_frame_last[slot] ? WT_FRAME : WT_CLUSTER));
          end
          if (slot > 0 && flight_data[slot-1][OUT_W-1-:4] inside {WT_CLUSTER, WT_FRAME}) begin
            inv_flight_pair : assert (flight_data[slot][OUT_W-1-:4] == 4'h0);
          end
          if (slot == 0 && last_type inside {WT_CLUSTER, WT_FRAME}) begin
            inv_flight_pair_out : assert (flight_data[slot][OUT_W-1-:4] == 4'h0);
          end
          if (a_out != '0 && !a_done && 3'(slot) < flight_a
              || a_issued != '0 && a_issued < a_words && 3'(slot) >= flight_beats - flight_a) begin
            inv_flight_a_block : assert (flight_word_a[slot] != OUTSIDE);
          end
          if (b_out != '0 && !b_done && 3'(slot) < flight_b
              || b_issued != '0 && b_issued < b_words && 3'(slot) >= flight_beats - flight_b) begin
            inv_flight_b_block : assert (flight_word_b[slot] != OUTSIDE);
          end
          // K's record comes next after the last word of K's last hit
          if (k_ended && (flight_word_a[slot] + 1'b1 == a_words && place_a + 1'b1 == k_size
              || flight_word_b[slot] + 1'b1 == b_words && place_b + 1'b1 == k_size)) begin
            if (slot + 1 < FLIGHT && flight_valid[(slot+1)%FLIGHT]) begin
              inv_flight_record_next :
              assert (flight_data[(slot+1)%FLIGHT][OUT_W-1-:4] == WT_CLUSTER);
            end else begin
              inv_issue_record_next :
              assert (item_count != '0 && beat_in_record && beat_index == '0 && queued_k[0]);
            end
          end
          if (slot > 0 && flight_word_a[slot] != OUTSIDE && flight_a_before[slot] != '0) begin
            inv_flight_a_next : assert (flight_word_a[(slot+FLIGHT-1)%FLIGHT] != OUTSIDE);
          end
          if (slot > 0 && flight_word_b[slot] != OUTSIDE && flight_b_before[slot] != '0) begin
            inv_flight_b_next : assert (flight_word_b[(slot+FLIGHT-1)%FLIGHT] != OUTSIDE);
          end
          if (flight_word_a[slot] != OUTSIDE) begin
            inv_flight_a :
            assert (a_seen && flight_word_a[slot] == a_out + HIT_WORDS_W'(flight_a_before[slot])
                    && frames_out + SEQ_W'(flight_lasts_before[slot]) == watch_seq
                    && records_out + INDEX_W'(flight_records_before[slot]) == k_index
                    && (place_b > place_a || flight_b_before[slot] == flight_b));
          end
          if (flight_word_b[slot] != OUTSIDE) begin
            inv_flight_b :
            assert (b_seen && flight_word_b[slot] == b_out + HIT_WORDS_W'(flight_b_before[slot])
                    && frames_out + SEQ_W'(flight_lasts_before[slot]) == watch_seq
                    && records_out + INDEX_W'(flight_records_before[slot]) == k_index
                    && (place_a > place_b || flight_a_before[slot] == flight_a));
          end
          if (flight_data[slot][OUT_W-1-:4] == WT_CLUSTER && k_picked && !k_record_out
              && records_out + INDEX_W'(flight_records_before[slot]) == k_index) begin
            inv_flight_k_word :
            assert (record_is_k({flight_data[slot], 64'd0}, k_size, k_collision));
            inv_flight_k :
            assert (frames_out + SEQ_W'(flight_lasts_before[slot]) == watch_seq
                    && (!a_exists || a_issued == a_words) && (!b_exists || b_issued == b_words));
          end
          if (flight_data[slot][OUT_W-1-:4] == WT_FRAME && f_picked && !f_record_out
              && frames_out + SEQ_W'(flight_lasts_before[slot]) == watch_seq) begin
            inv_flight_f : assert (flight_data[slot][47:32] == watch_seq);
          end
          if (flight_frame_last[slot] && f_picked && !f_closed
              && frames_out + SEQ_W'(flight_lasts_before[slot]) == watch_seq) begin
            inv_flight_f_last :
            assert (flight_hits[slot] == f_desc.hits
                    && flight_segments[slot] == f_desc.payload_segments);
          end
          if (flight_cluster_last[slot] && k_picked && !f_done
              && records_out + INDEX_W'(flight_records_before[slot]) == k_index + 1'b1) begin
            inv_flight_k_last : assert (flight_collision[slot] == k_collision);
          end
        end
      end
    end
  end


  // Bounded response. Once F's walk has ended, and with m_axis_tready high in every cycle since,
  // F's frame record leaves within RESPONSE_CYCLES cycles, and A, B and K's record before it. The
  // proof ranks the work that is left up to F's frame record. Every cycle either lowers the rank
  // or is one of at most STALL_MAX cycles in a row that do not, and the rank never rises.
  localparam int unsigned HIT_WEIGHT = HIT_WORDS_MAX + 1;
  localparam int unsigned CLUSTER_WEIGHT = 3;
  localparam int unsigned FRAME_WEIGHT = 3;
  localparam int unsigned WORK_MAX = (HIT_WEIGHT + CLUSTER_WEIGHT) * RECORD_RING_DEPTH
      + (FRAME_WEIGHT + 2) * EMIT_FRAMES + ITEM_DEPTH * (HIT_WORDS_MAX + 2) + HIT_WORDS_MAX
      + FLIGHT + 2;
  localparam int unsigned STALL_MAX = 5;
  localparam int unsigned SETTLE_CYCLES = DIV_LATENCY + 6;
  localparam int unsigned RESPONSE_CYCLES = SETTLE_CYCLES + (STALL_MAX + 1) * WORK_MAX
      + STALL_MAX + 1;
  localparam int unsigned RESPONSE_W = $clog2(RESPONSE_CYCLES + 1);
  localparam int unsigned COUNT_W = INDEX_W + 1;

  if (RESPONSE) begin : g_response
    logic                  f_walk_end;
    logic                  response_ready;
    logic [RESPONSE_W-1:0] response_cycles;
    logic                  response_due;
    logic                  settled;

    assign f_walk_end = u_bench.walk_emit_frame_end && (f_start || f_walking);
    assign response_due = response_ready && response_cycles == RESPONSE_W'(RESPONSE_CYCLES);
    assign settled = response_ready && response_cycles >= RESPONSE_W'(SETTLE_CYCLES);

    // cycles since F's walk ended, while the output has been ready in each of them
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        response_ready  <= 1'b0;
        response_cycles <= '0;
      end else if (f_walk_end) begin
        response_ready  <= m_axis_tready;
        response_cycles <= RESPONSE_W'(1);
      end else if (response_ready) begin
        response_ready <= m_axis_tready;
        if (!response_due) begin
          response_cycles <= response_cycles + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n && response_due) begin
        response_a : assert (!a_exists || a_done);
        response_b : assert (!b_exists || b_done);
        response_k : assert (!k_picked || k_record_out && !record_second);
        response_f : assert (f_closed);
      end
    end

    // hits handed over and hits read by the walker, and their counts where F's walk ended
    logic [COUNT_W-1:0] hits_alloc;
    logic [COUNT_W-1:0] hit_reads;
    logic [COUNT_W-1:0] f_first_hit;
    logic [COUNT_W-1:0] f_hits_end;
    logic [        4:0] f_age;
    logic [INDEX_W-1:0] headers_read;
    logic [INDEX_W-1:0] f_clusters_end;
    logic               open_current;
    logic               cluster_inside;
    logic               window;

    assign headers_read = cluster_ends + INDEX_W'(walker_in_cluster);
    assign f_clusters_end = f_first_cluster + INDEX_W'(f_clusters);
    assign open_current = u_bench.cluster_open && headers_read == clusters_entered;
    assign cluster_inside = walker_in_cluster && walker_state != WALKER_NEXT;
    assign window = f_ended && !f_popped;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hits_alloc <= '0;
        hit_reads <= '0;
        f_first_hit <= '0;
        f_hits_end <= '0;
        f_age <= '0;
      end else begin
        if (f_walk_end) begin
          f_age <= 5'd1;
        end else if (f_ended && f_age != '1) begin
          f_age <= f_age + 1'b1;
        end
        if (f_start) begin
          f_first_hit <= hits_alloc;
        end
        if (u_bench.walk_emit_hit_valid) begin
          hits_alloc <= hits_alloc + 1'b1;
        end
        if (hit_read) begin
          hit_reads <= hit_reads + 1'b1;
        end
        if (f_walk_end) begin
          f_hits_end <= hits_alloc;
        end
      end
    end

    // hit room of the walker's cluster, keeping one hit for each later cluster, over all hits and
    // over the hits up to the end of F
    int room;
    int room_f;
    int hits_left_f;
    int clusters_left_f;

    assign room = 32'(COUNT_W'(hits_alloc - hit_reads))
        - 32'(INDEX_W'(clusters_entered - headers_read));
    assign hits_left_f = window ? 32'(COUNT_W'(f_hits_end - hit_reads)) : 0;
    assign clusters_left_f = window ? 32'(INDEX_W'(f_clusters_end - headers_read)) : 0;
    assign room_f = hits_left_f - clusters_left_f;

    // Rules on the words the walker reads. Each follows from the order proof, which shows that
    // every cluster is read once at its own place with its own header and last flag, and that
    // every frame is entered with the headers of the frames before it read.
    always_comb begin
      if (rst_n) begin
        // every hit is 2 to 8 words long
        if (idstack_read_s1 && !read_header_s1) begin
          assume (idstack_read_data.hit.ptr.words >= HIT_WORDS_W'(2)
                  && idstack_read_data.hit.ptr.words <= HIT_WORDS_W'(HIT_WORDS_MAX));
        end

        // a first side fits the hits handed over, and a second side has at least one more
        if (walker_state == WALKER_HEADER) begin
          assume (idstack_read_data.header.first_length != '0
                  && 32'(idstack_read_data.header.first_length) <= room
                  && (!idstack_read_data.header.second_follows || open_current
                  || 32'(idstack_read_data.header.first_length) < room));
          if (window) begin
            assume (32'(idstack_read_data.header.first_length) <= room_f
                    && (!idstack_read_data.header.second_follows
                    || 32'(idstack_read_data.header.first_length) < room_f));
          end
        end

        // a second-side hit that takes the last room closes its cluster
        if (walker_state == WALKER_SECOND_WAIT && (room == 0 && !open_current
            || window && room_f == 0)) begin
          assume (idstack_read_data.hit.last);
        end

        // A frame before F has at least the clusters entered in it and none past F's first. The
        // walker counts a cluster in walker_cluster only once it has left it, and it clears the
        // count only as it leaves IDLE.
        if (queue_head_valid && f_picked && !f_popped && frames_popped != watch_seq
            && walker_state != WALKER_IDLE) begin
          assume (32'(queue_head.clusters) >= 32'(walker_cluster) + 32'(cluster_inside)
                  && 32'(queue_head.clusters) - 32'(walker_cluster) - 32'(cluster_inside)
                  <= 32'(INDEX_W'(f_first_cluster - headers_read)));
        end

        // a frame is done only after its clusters and hits have been read
        assume (32'(INDEX_W'(clusters_entered - headers_read)) <= 32'(u_bench.held_records)
                && 32'(COUNT_W'(hits_alloc - hit_reads)) <= 32'(u_bench.held_records));
      end
    end

    // cluster ends and hit events since F's walk ended
    int ends_since_f;
    int hits_since_f;

    always_comb begin
      ends_since_f = 0;
      hits_since_f = 0;
      for (int age = 0; age < HISTORY; age++) begin
        if (32'(age) + 1 < 32'(f_age) && end_history[age]) begin
          ends_since_f = ends_since_f + 1;
        end
        if (32'(age) + 1 < 32'(f_age) && u_bench.hit_history[age]) begin
          hits_since_f = hits_since_f + 1;
        end
      end
    end

    // rank of the work left up to F's frame record
    int work_hits;
    int work_items;
    int work_flight;
    int work_pending;
    int work_room;
    int work;
    logic [15:0] work_last;
    int stall;
    logic [3:0] stall_count;

    always_comb begin
      work_items = 0;
      for (int entry = 0; entry < ITEM_DEPTH; entry++) begin
        if (queued_valid[entry] && SEQ_W'(watch_seq - queued_frame[entry]) <= SEQ_W'(EMIT_FRAMES))
        begin
          if (queued[entry].frame_end) begin
            work_items = work_items + 2 - (entry == 0 ? 32'(beat_index) : 0);
          end else if (entry == 0 && beat_in_record) begin
            work_items = work_items + 2 - 32'(beat_index);
          end else begin
            work_items = work_items + 32'(queued[entry].ptr.words)
                - (entry == 0 ? 32'(beat_index) : 0) + (queued[entry].cluster_end ? 2 : 0);
          end
        end
      end
      work_flight = 0;
      for (int slot = 0; slot < FLIGHT; slot++) begin
        if (flight_valid[slot] && SEQ_W'(watch_seq - frames_out - SEQ_W'(flight_lasts_before[slot]))
            <= SEQ_W'(EMIT_FRAMES)) begin
          work_flight = work_flight + 1;
        end
      end
    end

    assign work_hits = HIT_WEIGHT * hits_left_f + CLUSTER_WEIGHT * clusters_left_f
        + (window ? FRAME_WEIGHT * 32'(SEQ_W'(watch_seq + 1'b1 - frames_popped))
        + 2 * 32'(walker_in_cluster) : 0);
    assign work_pending = (window && walker_item_pending)
        ? 32'(idstack_read_data.hit.ptr.words) : 0;
    assign work_room = f_ended ? 32'(SEQ_W'(watch_seq + SEQ_W'(EMIT_FRAMES) - frames_pushed)) : 0;
    assign work = (f_ended && !f_closed)
        ? work_hits + work_items + work_flight + work_pending + work_room : 0;
    assign stall = (work < 32'(work_last)) ? 0 : 32'(stall_count) + 1;

    always_ff @(posedge clk) begin
      work_last   <= 16'(work);
      stall_count <= settled ? 4'(stall) : '0;
    end

    for (genvar entry = 0; entry < ITEM_DEPTH; entry++) begin : g_item_words
      always_comb begin
        if (rst_n && queued_valid[entry] && queued[entry].hit) begin
          inv_r_item_words :
          assert (queued[entry].ptr.words >= HIT_WORDS_W'(2)
                  && queued[entry].ptr.words <= HIT_WORDS_W'(HIT_WORDS_MAX));
        end
        if (rst_n && queued_valid[entry] && queued[entry].frame_end && f_ended && !f_done
            && queued_frame[entry] == watch_seq) begin
          inv_r_f_item : assert (queued_record[entry] == f_clusters_end);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // counts of the walk and the walker
        inv_r_alloc : assert (stack_allocated == RING_W'(clusters_entered + INDEX_W'(hits_alloc)));
        case (walker_state)
          WALKER_IDLE, WALKER_NEXT: begin
            inv_r_place_next :
            assert (walker_header == RING_W'(headers_read + INDEX_W'(hit_reads)));
          end
          WALKER_HEADER: begin
            inv_r_place_header :
            assert (walker_header + 1'b1 == RING_W'(headers_read + INDEX_W'(hit_reads)));
          end
          WALKER_FIRST: begin
            inv_r_place_first :
            assert (walker_next - RING_W'(walker_left)
                    == RING_W'(headers_read + INDEX_W'(hit_reads))
                    && walker_left != '0);
          end
          WALKER_SECOND: begin
            inv_r_place_second :
            assert (walker_next == RING_W'(headers_read + INDEX_W'(hit_reads)));
          end
          default: begin
            inv_r_place_wait :
            assert (walker_next + 1'b1 == RING_W'(headers_read + INDEX_W'(hit_reads)));
          end
        endcase

        // the work up to F
        if (f_ended && !f_closed) begin
          inv_r_work : assert (work <= WORK_MAX && (work != 0));
        end
        inv_r_room : assert (room >= 0);
        if (f_picked && !f_done) begin
          inv_r_held :
          assert (32'(COUNT_W'(hits_alloc - f_first_hit)) + 32'(hits_left) <= 32'(f_hits_held)
                  && 32'(COUNT_W'(hits_alloc - f_first_hit))
                  >= 32'(INDEX_W'(clusters_entered - f_first_cluster))
                  && (!f_walking
                      || 32'(COUNT_W'(hits_alloc - f_first_hit)) == 32'(u_bench.hits_sent)));
        end
        if (f_ended && !f_done) begin
          inv_r_later :
          assert (32'(COUNT_W'(hits_alloc - f_hits_end))
                  >= 32'(INDEX_W'(clusters_entered - f_clusters_end))
                  && 32'(COUNT_W'(f_hits_end - f_first_hit)) >= 32'(f_clusters)
                  && 32'(COUNT_W'(hits_alloc - f_hits_end))
                      <= 32'(COUNT_W'(hits_alloc - f_first_hit)));
        end
        if (f_picked && !f_popped) begin
          inv_r_headers :
          assert (frames_popped == watch_seq
                  ? INDEX_W'(f_clusters_end - headers_read) <= INDEX_W'(RECORD_RING_DEPTH)
                  : INDEX_W'(f_first_cluster - headers_read) <= INDEX_W'(RECORD_RING_DEPTH));
        end
        if (response_ready) begin
          inv_r_ready :
          assert (f_ended && response_cycles != '0
                  && response_cycles <= RESPONSE_W'(RESPONSE_CYCLES));
        end
        if (response_ready && response_cycles <= RESPONSE_W'(SETTLE_CYCLES)) begin
          inv_r_unsettled : assert (stall_count == '0);
        end
        if (f_ended && !f_done) begin
          inv_r_age :
          assert (f_age != '0 && (!response_ready || 32'(f_age) >= 32'(response_cycles)
                  || f_age == '1));
        end
        if (f_ended && !f_done) begin
          inv_r_hits_since :
          assert (32'(COUNT_W'(hits_alloc - f_hits_end)) >= hits_since_f
                  && (hits_alloc == f_hits_end || clusters_entered != f_clusters_end));
          inv_r_ends :
          assert (32'(INDEX_W'(clusters_ended - f_clusters_end)) >= ends_since_f
                  && 32'(INDEX_W'(clusters_ended - f_clusters_end))
                  <= 32'(INDEX_W'(clusters_entered - f_clusters_end)));
        end
        if (stack_header_write_s1 || stack_header_write_s2) begin
          inv_r_pending_first : assert (!u_bench.first_open);
        end
        if (f_ended && !f_done && f_age >= 5'd3) begin
          inv_r_headers_written :
          assert (RING_W'(walk_progress.headers_written - RING_W'(f_clusters_end))
                  <= RING_W'(clusters_entered - f_clusters_end));
        end
        if (f_ended && !f_done && f_age >= 5'(SETTLE_CYCLES)) begin
          inv_r_records_written :
          assert (32'(RECORD_COUNT_W'(stack_records_written - RECORD_COUNT_W'(f_clusters_end)))
                  <= 32'(INDEX_W'(clusters_entered - f_clusters_end)));
        end
        if (window) begin
          inv_r_left :
          assert (hits_left_f <= RECORD_RING_DEPTH && clusters_left_f <= RECORD_RING_DEPTH
                  && room_f >= 0);
        end
        if (walker_state == WALKER_FIRST) begin
          inv_r_first :
          assert (32'(walker_left) <= room
                  && (!walker_second || open_current || 32'(walker_left) < room)
                  && (!window || 32'(walker_left) + 32'(walker_second) <= room_f));
        end
        if (walker_state == WALKER_SECOND) begin
          inv_r_second : assert ((room > 0 || open_current) && (!window || room_f > 0));
        end

        // the rank never rises, and it falls at least once in every STALL_MAX + 1 cycles
        if (response_ready && response_cycles > RESPONSE_W'(1)) begin
          inv_r_step : assert (work <= 32'(work_last));
        end
        if (settled && !f_closed) begin
          inv_r_stall : assert (stall <= STALL_MAX);
          inv_r_rank :
          assert (32'(response_cycles) + (STALL_MAX + 1) * work - stall
                  <= SETTLE_CYCLES + (STALL_MAX + 1) * WORK_MAX);
        end
      end
    end
  end

  // Ring wrap and full ring. Each cover needs the watched entry to be written, or walked, in
  // the trace under the wrap or full condition, and then to leave the port.
  if (COVERS) begin : g_covers
    logic a_last_word;
    logic k_record_word0;
    logic f_record_last;
    logic a_write_wrap = 1'b0;
    logic k_record_write_wrap = 1'b0;
    logic f_queue_write_wrap = 1'b0;
    logic a_walk_wrap = 1'b0;
    logic a_walk_full = 1'b0;
    logic f_start_full = 1'b0;

    assign a_last_word = beat && beat_word_a != OUTSIDE && beat_word_a + 1'b1 == a_words;
    assign k_record_word0 = beat && k_picked && !k_record_out && record_beat
        && records_out == k_index;
    assign f_record_last = beat && f_picked && !f_closed && u_bench.m_axis_tlast
        && frames_out == watch_seq;

    always_ff @(posedge clk) begin
      if (a_seen && !a_written && idstack_write && idstack_write_addr == slot_a
          && slot_a < header_slot) begin
        a_write_wrap <= 1'b1;
      end
      if (k_picked && !record_written && record_write
          && stack_records_written == k_index[RECORD_COUNT_W-1:0]
          && record_write_addr == RECORD_RING_ADDR_W'(RECORD_RING_DEPTH - 1)) begin
        k_record_write_wrap <= 1'b1;
      end
      if (f_ended && !f_pushed && queue_push && queue_ram_write
          && queue_ram_addr == EMIT_FRAMES_W'(EMIT_FRAMES - 1)) begin
        f_queue_write_wrap <= 1'b1;
      end
      if (hit_is_a && 32'(window_a) + 32'(env.words) > PAYLOAD_WORDS) begin
        a_walk_wrap <= 1'b1;
      end
      if (hit_is_a && 32'(u_bench.held_stack) == STACK_RING_DEPTH) begin
        a_walk_full <= 1'b1;
      end
      if (f_picked && env.start && !u_bench.frame_open
          && u_bench.held_frames == HELD_FRAMES_W'(EMIT_FRAMES)) begin
        f_start_full <= 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        // K's entries run over the end of the ID stack ring
        cover_stack_wrap : cover (a_last_word && a_write_wrap);
        // K's record is written to the last slot of the record ring
        cover_record_wrap : cover (k_record_word0 && k_record_write_wrap);
        // F's summary is written to the last slot of the frame queue RAM
        cover_queue_wrap : cover (f_record_last && f_queue_write_wrap);
        // A's words run over the end of the payload ring
        cover_payload_wrap : cover (a_last_word && a_walk_wrap);
        // A is walked while the ID stack and record rings are fully reserved
        cover_rings_full : cover (a_last_word && a_walk_full);
        // a frame start is held back by EMIT_FRAMES frames in emission until F leaves
        cover_frames_full : cover (f_record_last && f_start_full);
      end
    end
  end

endmodule
