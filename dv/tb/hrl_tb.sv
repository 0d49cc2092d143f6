module hrl_tb #(
`ifdef HRL_BUILD_S
    parameter hrl_pkg::build_e BUILD = hrl_pkg::BUILD_S
`else
    parameter hrl_pkg::build_e BUILD = hrl_pkg::BUILD_F
`endif
);
  import hrl_pkg::*;

  localparam int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W;
  localparam logic [31:0] ID_EXPECTED = (BUILD == BUILD_F) ? 32'h4852_4C46 : 32'h4852_4C53;
  localparam realtime CLOCK_PERIOD = 2.0ns;
  localparam int unsigned QUIESCE_CYCLES = 200;
  localparam int unsigned POLL_GAP_CYCLES = 1;

  // A gap or stall of 101 percent alternates instead of drawing: one idle cycle before every input
  // word, and m_axis_tready high in every second cycle.
  localparam int unsigned TRAFFIC_ALTERNATE = 101;

  // Consecutive accesses of the stimulus go out back to back, a few at a time, so that the read at
  // the end of INIT still finds the bus within its lead.
  localparam int unsigned APB_CHAIN_MAX = 4;

  // after every second reset the first access is a CTRL write, read back and undone before INIT
  // ends
  localparam logic [31:0] RESET_CTRL_WRITE = 32'hFFFF_FFFF;
  localparam logic [31:0] RESET_CTRL_READ = 32'h0000_010F;

  // INIT length from the specification rather than the design package
  localparam int unsigned INIT_LENGTH = 2048;
  localparam int unsigned INIT_READ_LEAD = 16;

  // busy bits of STATUS against the port events of each frame, from the specification
  localparam int unsigned STATUS_EMIT_BUSY = 3;
  localparam int unsigned STATUS_PAYLOAD_BUSY = 5;
  localparam logic [31:0] STATUS_ZERO_BITS = 32'hFFFF_FCD0;
  localparam int unsigned STATUS_INIT_BUSY = 0;
  localparam longint PAYLOAD_RISE_CYCLES = 2;
  localparam longint EMIT_RISE_CYCLES = 12;
  localparam longint BUSY_HOLD_CYCLES = 1;

  // CTX_BUSY, WALK_ACTIVE and SCRUB_ACTIVE can read 1 only from these cycles after A(k) or T(k)
  // up to L(k) or F(k) of some frame k
  localparam int unsigned STATUS_CTX_BUSY = 1;
  localparam int unsigned STATUS_WALK_ACTIVE = 8;
  localparam int unsigned STATUS_SCRUB_ACTIVE = 9;
  localparam longint CTX_START_CYCLES = 7;
  localparam longint WALK_START_CYCLES = 11;
  localparam longint SCRUB_START_CYCLES = 8;

  // counter delays and window starts after T(k)
  localparam longint COUNT_DELAY_CYCLES = 2;
  localparam longint FILL_END_CYCLES = 7;
  localparam longint DRAIN_END_CYCLES = 12;
  localparam longint WALK_SLOT_CYCLES = 5;

  // background STATUS and counter reads, in runs of back-to-back transfers
  localparam int unsigned STATUS_GAP_MIN = 20;
  localparam int unsigned STATUS_GAP_MAX = 400;
  localparam int unsigned STATUS_RUN_MAX = 8;
  localparam int unsigned STATUS_EDGE_RUN = 9;
  localparam int unsigned STATUS_FRAME_RUN_MAX = 64;
  localparam int unsigned COUNTER_REGISTERS = 10;

  // A one-sample header with tlast, offered from the fall of rst_n to the first edge after it
  // rises. It fails the run if it is ever taken.
  localparam logic [63:0] RESET_PROBE_WORD = 64'h1000_0000_0100_0000;

  typedef enum {
    ITEM_BEAT,
    ITEM_WRITE,
    ITEM_QUIESCE,
    ITEM_READ,
    ITEM_ERROR,
    ITEM_RESET,
    ITEM_EPOCH,
    ITEM_SHAPE,
    ITEM_STALL,
    ITEM_THROUGHPUT,
    ITEM_RATE
  } item_kind_e;

  // stimulus generators, one per kind of draw
  typedef enum {
    STREAM_GAP,
    STREAM_STALL,
    STREAM_APB,
    STREAM_RESET,
    STREAM_COUNT
  } stream_e;

  typedef enum {
    TRIGGER_FILL,
    TRIGGER_EMIT,
    TRIGGER_WALK,
    TRIGGER_SCRUB,
    TRIGGER_INIT,
    TRIGGER_LAST
  } trigger_e;

  typedef struct {
    item_kind_e  kind;
    int          line;
    logic [63:0] data;
    logic        last;
    logic [11:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
    logic [3:0]  strb;
    bit          beside_word;
    int unsigned word_lag;
    bit          first_read;
    trigger_e    trigger;
    int unsigned count;
    int unsigned limit;
    longint      words;
    longint      beats;
    longint      span;
    string       bound_limit;
  } stim_item_t;

  // dut ports
  logic                  clk;
  logic                  rst_n;
  logic [ AXIS_IN_W-1:0] s_axis_tdata;
  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic                  s_axis_tlast;
  logic [     OUT_W-1:0] m_axis_tdata;
  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic                  m_axis_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;

  // The widths above come from the design package, so they are held to the port table here.
  initial begin
    if (AXIS_IN_W != 64 || OUT_W != ((BUILD == BUILD_F) ? 64 : 32) || APB_ADDR_W != 12)
      fail($sformatf("port widths s_axis_tdata %0d, m_axis_tdata %0d, paddr %0d", AXIS_IN_W, OUT_W,
                     APB_ADDR_W));
  end

  hrl_top #(
      .BUILD(BUILD)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // run options
  string                       case_dir;
  string                       case_name;
  string                       out_path;
  string                       beats_path;
  int unsigned                 seed = 1;
  int unsigned                 default_gap_percent = 20;
  int unsigned                 default_stall_percent = 30;
  int unsigned                 gap_percent;
  int unsigned                 stall_percent;
  int unsigned                 stall_burst = 0;
  int unsigned                 stall_left = 0;
  longint unsigned             stall_until = 0;
  bit                          shaped = 0;
  longint unsigned             watchdog_cycles = 50000;
  longint unsigned             max_cycles = 20_000_000;

  // stimulus and expected beats, flat with one start index per epoch
  stim_item_t                  stim                                [$];
  logic            [OUT_W-1:0] expected_data                       [$];
  logic                        expected_last                       [$];
  int                          expected_epoch_start                [$];
  int                          out_fd;
  int                          beats_fd = 0;

  // shared state
  longint unsigned             cycle = 0;
  longint unsigned             last_activity_cycle = 0;
  longint unsigned             reset_release_cycle = 0;
  int unsigned                 in_beats = 0;
  int unsigned                 out_beats = 0;
  int unsigned                 resets_fired = 0;
  bit                          cut = 0;
  bit                          apb_lock = 0;
  bit                          init_read_due = 0;
  bit                          apb_chain_open = 0;
  int unsigned                 apb_chain_length = 0;
  longint unsigned             apb_accesses = 0;
  longint unsigned             apb_back_to_back = 0;
  longint unsigned             drain_clear_meets = 0;
  longint unsigned             ctrl_write_cycle = 0;
  longint unsigned             frame_start_cycle = 0;
  bit                          frame_start_due = 1;
  longint unsigned             ctrl_writes_before_start = 0;
  longint unsigned             ctrl_writes_after_start = 0;
  longint unsigned             ctrl_writes_at_start = 0;
  longint unsigned             ctrl_writes_next_to_start = 0;
  longint unsigned             writes_beside_word = 0;
  bit                          finished = 0;
  bit                          polling = 0;

  // rising edges with rst_n high since it last fell, as the two-flop synchronizer counts them, so
  // the logic is out of reset from the second on
  int unsigned                 release_edges = 0;
  event                        edge_counted;
  int unsigned                 words_in_sync_cycle = 0;
  int unsigned                 init_ends = 0;
  int unsigned                 init_end_reads = 0;

  // trigger armed by an X line
  bit                          trigger_armed = 0;
  trigger_e                    trigger_mode;
  int unsigned                 trigger_count;
  int unsigned                 trigger_in_base;
  int unsigned                 trigger_tlast_base;
  longint unsigned             trigger_tlast_cycle;
  int unsigned                 in_tlasts = 0;
  int unsigned                 trigger_out_base;

  // read of an X line, in the first cycle out of the reset that the line fires
  bit                          first_read_due = 0;
  logic [APB_ADDR_W-1:0]       first_read_addr;
  logic [31:0]                 first_read_value;
  int                          first_read_line;
  bit                          first_cycle_done = 0;
  int unsigned                 first_cycle_reads = 0;

  // throughput window opened by a T line
  int unsigned                 window_beats = 0;
  int unsigned                 window_left = 0;
  int unsigned                 window_bound;
  realtime                     window_start;

  // rate window opened by an M line, frames counted from the line on
  bit                          rate_open = 0;
  int                          rate_first;
  int                          rate_last;
  longint                      rate_words;
  longint                      rate_beats;
  longint                      rate_span;
  string                       rate_limit;
  int                          rate_out_base;
  int                          rate_in_index;
  longint                      rate_in_words;
  longint                      rate_out_beats;
  longint unsigned             rate_in_start;
  longint unsigned             rate_in_end;
  longint unsigned             rate_out_start;
  longint unsigned             rate_out_end;
  longint                      rate_input_idle;
  longint                      rate_output_stalled;

  // sequencer progress
  int                          in_epoch = 0;
  int                          in_frames = 0;
  int                          in_beats_epoch = 0;
  bit                          in_frame_open = 0;
  int                          stim_line = 0;

  // monitor progress
  int                          out_epoch = 0;
  int                          out_epoch_written = 0;
  int                          out_index = 0;
  int                          out_frames = 0;

  // per frame of every epoch from the model, sums and maxima taken within the epoch
  int                          frame_stored_word                   [$];
  int                          frame_accepted                      [$];
  bit                          frame_scrub                         [$];
  longint                      frame_sum_accepted                  [$];
  longint                      frame_sum_dropped                   [$];
  longint                      frame_sum_overflows                 [$];
  longint                      frame_sum_aborts                    [$];
  longint                      frame_max_drain                     [$];

  // last beat of each cluster record among the expected beats, 2 with COLLISION set
  byte                         expected_record                     [$];

  // frame events of this epoch for the busy bits and counters, -1 until seen
  int                          frame_epoch_start                   [$];
  longint                      busy_header                         [$];
  longint                      busy_first_word                     [$];
  longint                      busy_tlast                          [$];
  longint                      busy_first_beat                     [$];
  longint                      busy_last_beat                      [$];
  int                          busy_epoch = 0;
  int                          busy_in_frame = 0;
  int                          busy_in_word = 0;
  int                          busy_out_frame = 0;
  int                          busy_oldest = 0;
  longint                      records_taken = 0;
  longint                      collisions_taken = 0;
  longint                      record_recent                       [$];
  longint                      collision_recent                    [$];

  // Frames whose drain DRAIN_LAST may show at the last DRAIN_MAX write of this epoch. With the
  // values of a probe run, which read DRAIN_LAST at each DRAIN_MAX write, only those that match
  // are kept.
  bit                          drain_written = 0;
  int                          drain_cleared                       [$];
  int                          drain_writes = 0;
  int                          drain_writes_window = 0;
  int                          drain_writes_kept = 0;
  longint                      drain_probe_values                  [$];
  string                       drain_probe_in;
  bit                          drain_probe_loaded = 0;
  string                       drain_probe_out;
  int                          drain_probe_fd = 0;
  int                          drain_probe_reads = 0;

  // status poller
  bit                          status_polling = 0;
  int unsigned                 status_random_state = 32'h2545_F491;
  int unsigned                 status_run_due = 0;
  int                          status_frame_run = -1;
  longint unsigned             status_reads = 0;
  longint unsigned             status_reads_emit = 0;
  longint unsigned             status_reads_payload = 0;
  longint unsigned             status_edge_reads                   [7];
  longint unsigned             status_reads_ctx = 0;
  longint unsigned             status_reads_walk = 0;
  longint unsigned             status_reads_scrub = 0;
  longint unsigned             status_reads_quiet = 0;
  longint unsigned             counter_reads = 0;
  longint unsigned             counter_edge_reads = 0;
  longint unsigned             counter_window_reads = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s: %s", case_name, reason);
    if (out_fd != 0) $fflush(out_fd);
    if (beats_fd != 0) $fflush(beats_fd);
    $fatal(1);
  endfunction

  function automatic bit apb_mapped(input logic [APB_ADDR_W-1:0] addr);
    return addr[APB_ADDR_W-1:2] <= REG_DRAIN_MAX[APB_ADDR_W-1:2];
  endfunction

  // file reading
  function automatic int word_count(input string text);
    int words = 0;
    bit in_word = 1'b0;
    bit space;
    for (int i = 0; i < text.len(); i++) begin
      space = text[i] inside {" ", "\t", "\n", "\r"};
      if (!space && !in_word) words++;
      in_word = !space;
    end
    return words;
  endfunction

  function automatic void read_stim(input string path);
    int fd;
    int line_number = 0;
    string text;
    string mode;
    stim_item_t item;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    forever begin
      if ($fgets(text, fd) == 0) break;
      line_number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n" || text[0] == " ") continue;
      item = '{kind: ITEM_BEAT, line: line_number, trigger: TRIGGER_FILL, default: '0};
      case (text[0])
        "D": begin
          if ($sscanf(text, "D %h %d", item.data, item.last) != 2)
            fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_BEAT;
        end
        "W": begin
          if ($sscanf(text, "W %h %h %h", item.addr, item.value, item.strb) != 3)
            fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_WRITE;
        end
        "K": begin
          if ($sscanf(
                  text, "K %h %h %h %d", item.addr, item.value, item.strb, item.word_lag
              ) != 4 || item.word_lag > 1 || stim.size() == 0 || stim[$].kind != ITEM_BEAT)
            fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_WRITE;
          item.beside_word = 1'b1;
        end
        "Q": item.kind = ITEM_QUIESCE;
        "R": begin
          if ($sscanf(text, "R %h %h %h", item.addr, item.value, item.mask) != 3)
            fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_READ;
        end
        "E": begin
          if ($sscanf(text, "E %h", item.addr) != 1) fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_ERROR;
        end
        "X": begin
          if ($sscanf(text, "X %s %d", mode, item.count) != 2)
            fail($sformatf("stim line %0d", line_number));

          // an optional register read whose access phase is the first cycle out of this reset
          if (word_count(text) == 5) begin
            if ($sscanf(text, "X %s %d %h %h", mode, item.count, item.addr, item.value) != 4)
              fail($sformatf("stim line %0d", line_number));
            item.first_read = 1'b1;
          end
          item.kind = ITEM_RESET;
          case (mode)
            "FILL":  item.trigger = TRIGGER_FILL;
            "EMIT":  item.trigger = TRIGGER_EMIT;
            "WALK":  item.trigger = TRIGGER_WALK;
            "SCRUB": item.trigger = TRIGGER_SCRUB;
            "INIT":  item.trigger = TRIGGER_INIT;
            "LAST":  item.trigger = TRIGGER_LAST;
            default: fail($sformatf("stim line %0d: reset mode %s", line_number, mode));
          endcase
        end
        "P": item.kind = ITEM_EPOCH;
        "G": begin
          if ($sscanf(text, "G %d %d", item.count, item.limit) != 2)
            fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_SHAPE;
        end
        "S": begin
          if ($sscanf(text, "S %d", item.count) != 1) fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_STALL;
        end
        "T": begin
          if ($sscanf(text, "T %d %d", item.count, item.limit) != 2)
            fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_THROUGHPUT;
        end
        "M": begin
          if ($sscanf(
                  text,
                  "M %d %d %d %d %d %s",
                  item.count,
                  item.limit,
                  item.words,
                  item.beats,
                  item.span,
                  item.bound_limit
              ) != 6 || item.count >= item.limit || item.words <= 0 || item.span <= 0)
            fail($sformatf("stim line %0d", line_number));
          item.kind = ITEM_RATE;
        end
        default: fail($sformatf("stim line %0d: unknown item", line_number));
      endcase
      stim.push_back(item);
    end
    $fclose(fd);
  endfunction

  function automatic void read_expected(input string path);
    int fd;
    int line_number = 0;
    string text;
    logic [63:0] data;
    logic last;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    expected_epoch_start.push_back(0);
    forever begin
      if ($fgets(text, fd) == 0) break;
      line_number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n" || text[0] == " ") continue;
      case (text[0])
        "B": begin
          if ($sscanf(text, "B %h %d", data, last) != 2)
            fail($sformatf("expected line %0d", line_number));
          expected_data.push_back(data[OUT_W-1:0]);
          expected_last.push_back(last);
        end
        "P": expected_epoch_start.push_back(expected_data.size());
        default: fail($sformatf("expected line %0d: unknown item", line_number));
      endcase
    end
    expected_epoch_start.push_back(expected_data.size());
    $fclose(fd);
  endfunction

  function automatic void read_frames(input string path);
    int fd;
    int line_number = 0;
    string text;
    int stored;
    longint accepted;
    longint dropped;
    longint overflow;
    longint abort;
    int scrub;
    int beat;
    int collision;
    int epoch = 0;
    bit first;
    longint drain;
    repeat (expected_data.size()) expected_record.push_back(0);
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    frame_epoch_start.push_back(0);
    forever begin
      if ($fgets(text, fd) == 0) break;
      line_number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n" || text[0] == " ") continue;
      case (text[0])
        "F": begin
          if ($sscanf(
                  text, "F %d %d %d %d %d %d", stored, accepted, dropped, overflow, abort, scrub
              ) != 6)
            fail($sformatf("frames line %0d", line_number));
          first = frame_stored_word.size() == frame_epoch_start[epoch];
          frame_stored_word.push_back(stored);
          frame_accepted.push_back(int'(accepted));
          frame_scrub.push_back(scrub != 0);
          frame_sum_accepted.push_back((first ? 0 : frame_sum_accepted[$]) + accepted);
          frame_sum_dropped.push_back((first ? 0 : frame_sum_dropped[$]) + dropped);
          frame_sum_overflows.push_back((first ? 0 : frame_sum_overflows[$]) + overflow);
          frame_sum_aborts.push_back((first ? 0 : frame_sum_aborts[$]) + abort);
          drain = WALK_SLOT_CYCLES * accepted + 1;
          frame_max_drain.push_back(
              (first || frame_max_drain[$] < drain) ? drain : frame_max_drain[$]);
        end
        "C": begin
          if ($sscanf(text, "C %d %d", beat, collision) != 2)
            fail($sformatf("frames line %0d", line_number));
          if (beat < 0 || beat >= expected_beats(epoch))
            fail($sformatf("frames line %0d: beat %0d out of range", line_number, beat));
          expected_record[expected_epoch_start[epoch]+beat] = (collision != 0) ? 2 : 1;
        end
        "P": begin
          frame_epoch_start.push_back(frame_stored_word.size());
          epoch++;
        end
        default: fail($sformatf("frames line %0d: unknown item", line_number));
      endcase
    end
    frame_epoch_start.push_back(frame_stored_word.size());
    $fclose(fd);
  endfunction

  // DRAIN_LAST values of the probe run, one per DRAIN_MAX write of the stimulus
  function automatic void read_drain_probe(input string path);
    int fd;
    string text;
    int index;
    longint value;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    forever begin
      if ($fgets(text, fd) == 0) break;
      if ($sscanf(text, "%d %h", index, value) != 2 || index != drain_probe_values.size())
        fail($sformatf("probe line %0d", drain_probe_values.size() + 1));
      drain_probe_values.push_back(value);
    end
    $fclose(fd);
  endfunction

  function automatic int expected_beats(input int epoch);
    if (epoch + 1 >= expected_epoch_start.size()) return 0;
    return expected_epoch_start[epoch+1] - expected_epoch_start[epoch];
  endfunction

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // port values as the next rising edge samples them
  logic                  seen_in_reset;
  logic                  seen_probe_window;
  int                    seen_logic_cycle;
  logic                  seen_reset_handshake;
  logic                  seen_apb_access;
  logic                  seen_pwrite;
  logic [APB_ADDR_W-1:0] seen_paddr;
  logic                  seen_in_beat;
  logic                  seen_in_valid;
  logic                  seen_s_ready;
  logic                  seen_in_last;
  logic                  seen_out_beat;
  logic                  seen_out_valid;
  logic                  seen_m_ready;
  logic [     OUT_W-1:0] seen_m_data;
  logic                  seen_m_last;
  logic                  seen_apb_done;
  logic                  seen_pready;
  logic [          31:0] seen_prdata;
  logic                  seen_pslverr;
  logic                  seen_apb_setup;
  logic                  seen_release;
  logic                  previous_apb_done;
  logic                  stall_now;
  logic                  previous_out_held;
  logic [     OUT_W-1:0] previous_m_data;
  logic                  previous_m_last;

  // Sample at the falling edge because Verilator may resume a process waiting on the rising edge
  // after the design flops have already updated.
  always @(negedge clk) begin
    seen_in_reset = !rst_n || release_edges < 2;
    seen_probe_window = !rst_n || release_edges == 0;
    seen_logic_cycle = int'(release_edges) - 2;
    seen_reset_handshake = seen_in_reset && (s_axis_tvalid && s_axis_tready
        || m_axis_tvalid && m_axis_tready || psel && penable && pready);
    seen_apb_access = psel && penable;
    seen_pwrite = pwrite;
    seen_paddr = paddr;
    seen_in_beat = !seen_in_reset && s_axis_tvalid && s_axis_tready;
    seen_in_valid = s_axis_tvalid;
    seen_s_ready = s_axis_tready;
    seen_in_last = s_axis_tlast;
    seen_out_beat = !seen_in_reset && m_axis_tvalid && m_axis_tready;
    seen_out_valid = !seen_in_reset && m_axis_tvalid;
    seen_m_ready = m_axis_tready;
    seen_m_data = m_axis_tdata;
    seen_m_last = m_axis_tlast;
    seen_apb_done = !seen_in_reset && psel && penable && pready;
    seen_pready = pready;
    seen_prdata = prdata;
    seen_pslverr = pslverr;
    seen_apb_setup = psel && !penable;
    seen_release = dut.u_hrl_top_checker.walk_ctl_release;
  end

  // monitor: handshakes, output compare, backpressure, watchdog
  always @(posedge clk) begin
    cycle++;

    // nothing has been sampled before the first rising edge
    if (cycle == 1) begin
      previous_apb_done = 1'b0;
      previous_out_held = 1'b0;
      seen_in_beat = 1'b0;
      seen_out_beat = 1'b0;
      seen_out_valid = 1'b0;
      seen_apb_done = 1'b0;
      seen_reset_handshake = 1'b0;
    end

    // reset edges
    if (seen_reset_handshake)
      fail($sformatf(
           "handshake on a port while the logic is in reset, cycle %0d, %0d edges since release",
           cycle,
           release_edges
           ));
    if (cycle > 1 && seen_probe_window && !seen_in_valid)
      fail($sformatf("no word offered on s_axis while rst_n is low, cycle %0d", cycle));
    if (seen_in_reset && !seen_probe_window && seen_in_valid) words_in_sync_cycle++;
    if (!seen_in_reset && seen_logic_cycle == int'(INIT_LENGTH)) check_init_end_read();
    if (cycle > 1 && !seen_in_reset) check_port_rules();
    if (seen_apb_done && seen_logic_cycle == 0) first_cycle_done = 1'b1;
    release_edges = rst_n ? release_edges + 1 : 0;

    if (seen_in_beat) begin
      in_beats++;
      last_activity_cycle = cycle;
      if (seen_in_last) begin
        in_tlasts++;
        if (in_tlasts == trigger_tlast_base + 1) trigger_tlast_cycle = cycle;
      end
    end

    if (rate_open) count_rate_cycle();

    if (seen_apb_done && !polling && !status_polling) last_activity_cycle = cycle;

    // accesses with no idle cycle before the next setup phase, and DRAIN_MAX cleared in the cycle
    // in which a walk ends
    if (!seen_in_reset && previous_apb_done && seen_apb_setup) apb_back_to_back++;
    if (seen_apb_done) apb_accesses++;
    if (seen_apb_done && seen_pwrite && seen_paddr[APB_ADDR_W-1:2] == REG_DRAIN_MAX[APB_ADDR_W-1:2]
        && seen_release)
      drain_clear_meets++;
    previous_apb_done = seen_apb_done;

    // CTRL writes in the cycle before the first word of a frame and two cycles after it
    if (seen_in_reset) frame_start_due = 1'b1;
    if (seen_apb_done && seen_pwrite && seen_paddr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2]) begin
      ctrl_write_cycle = cycle;
      if (!frame_start_due && cycle == frame_start_cycle + 2) ctrl_writes_after_start++;
      if (!frame_start_due && cycle == frame_start_cycle + 1) ctrl_writes_next_to_start++;
    end
    if (seen_in_beat) begin
      if (frame_start_due) begin
        frame_start_cycle = cycle;
        if (ctrl_write_cycle + 1 == cycle) ctrl_writes_before_start++;
        if (ctrl_write_cycle == cycle) ctrl_writes_at_start++;
      end
      frame_start_due = seen_in_last;
    end

    if (out_epoch_written != out_epoch) begin
      $fdisplay(out_fd, "P");
      out_epoch_written = out_epoch;
      out_index = 0;
      out_frames = 0;
    end

    if (seen_out_beat) begin
      int position;
      out_beats++;
      last_activity_cycle = cycle;
      $fdisplay(out_fd, "B %h %0d", seen_m_data, seen_m_last);
      if (beats_fd != 0)
        $fdisplay(beats_fd, "%0d %0d %h %0d", cycle, out_epoch, seen_m_data, seen_m_last);
      if (out_index >= expected_beats(out_epoch))
        fail($sformatf(
             "epoch %0d: unexpected beat %0d %h last %0d",
             out_epoch,
             out_index,
             seen_m_data,
             seen_m_last
             ));
      position = expected_epoch_start[out_epoch] + out_index;
      if (seen_m_data !== expected_data[position] || seen_m_last !== expected_last[position])
        fail($sformatf(
             "epoch %0d beat %0d: expected %h last %0d, seen %h last %0d",
             out_epoch,
             out_index,
             expected_data[position],
             expected_last[position],
             seen_m_data,
             seen_m_last
             ));
      note_record(expected_record[position]);
      out_index++;
      if (seen_m_last) out_frames++;
    end
    previous_out_held = seen_out_valid && !seen_m_ready;
    previous_m_data   = seen_m_data;
    previous_m_last   = seen_m_last;

    if (!seen_in_reset) track_busy_events();
    if (seen_apb_done && !seen_pwrite && seen_paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2])
      check_status_read(seen_prdata);
    if (seen_apb_done && !seen_pwrite && is_counter(seen_paddr))
      check_counter_read(seen_paddr, seen_prdata);
    if (seen_apb_done && seen_pwrite && seen_paddr[APB_ADDR_W-1:2] == REG_DRAIN_MAX[APB_ADDR_W-1:2])
      note_drain_write();

    // a long stall now and then fills the payload slots and emission buffers
    if (stall_left == 0 && stall_burst != 0 && !shaped && stimulus_random(STREAM_STALL, 1000) == 0)
      stall_left = stall_burst;
    if (stall_left != 0) stall_left--;
    stall_now = (stall_percent == TRAFFIC_ALTERNATE) ? cycle[0] :
        chance(STREAM_STALL, stall_percent);
    m_axis_tready <= stall_left == 0 && cycle >= stall_until && !stall_now;

    if (!finished && cycle - last_activity_cycle > watchdog_cycles)
      fail($sformatf(
           "no transfer for %0d cycles (stim line %0d, epoch %0d, frames in %0d out %0d, beat %0d)",
           watchdog_cycles,
           stim_line,
           in_epoch,
           in_frames,
           out_frames,
           out_index
           ));
    if (!finished && cycle > max_cycles) fail($sformatf("cycle cap %0d reached", max_cycles));
    ->edge_counted;
  end

  // s_axis_tready may not depend on s_axis_tvalid in the same cycle. The probe flips tvalid in the
  // low half of the cycle, after the sample above, and restores it before the next rising edge.
  // Power runs turn it off, because its pulses would count as switching activity.
  bit tvalid_probe_off = $test$plusargs("no_tvalid_probe");

  always @(negedge clk) begin
    logic valid;
    logic ready;
    #(CLOCK_PERIOD / 8);
    if (rst_n && release_edges >= 2 && !tvalid_probe_off) begin
      valid = s_axis_tvalid;
      ready = s_axis_tready;
      s_axis_tvalid = !valid;
      #(CLOCK_PERIOD / 8);
      if (s_axis_tready !== ready)
        fail($sformatf(
             "s_axis_tready %b with s_axis_tvalid %b, %b with %b, cycle %0d",
             ready,
             valid,
             s_axis_tready,
             !valid,
             cycle
             ));
      s_axis_tvalid = valid;
    end
  end

  // APB without wait states, the error response, s_axis_tready through INIT and the output hold
  function automatic void check_port_rules();
    if (seen_apb_access && !seen_pready)
      fail($sformatf("pready low in an access phase, cycle %0d out of reset", seen_logic_cycle));
    if (seen_apb_done && seen_pslverr !== !apb_mapped(seen_paddr))
      fail($sformatf(
           "access %h (write %0d) in cycle %0d out of reset: pslverr %0d",
           seen_paddr,
           seen_pwrite,
           seen_logic_cycle,
           seen_pslverr
           ));
    if (seen_apb_done && !seen_pwrite && !apb_mapped(seen_paddr) && seen_prdata !== '0)
      fail($sformatf("read of unmapped %h returned %h", seen_paddr, seen_prdata));
    if (seen_logic_cycle < int'(INIT_LENGTH) && seen_s_ready !== 1'b0)
      fail($sformatf("s_axis_tready high in cycle %0d of INIT", seen_logic_cycle));
    if (seen_logic_cycle == int'(INIT_LENGTH) && seen_in_valid && seen_s_ready !== 1'b1)
      fail("a word offered in the first cycle after INIT is not accepted");
    if (previous_out_held && !(seen_out_valid && seen_m_data === previous_m_data
                               && seen_m_last === previous_m_last))
      fail($sformatf(
           "m_axis beat %h last %0d not held until taken, cycle %0d out of reset",
           previous_m_data,
           previous_m_last,
           seen_logic_cycle
           ));
  endfunction

  // the access phase of a STATUS read must fall on the first cycle after INIT
  function automatic void check_init_end_read();
    init_ends++;
    if (!seen_apb_access || seen_pwrite || seen_paddr != REG_STATUS)
      fail($sformatf("no STATUS read in the first cycle after INIT, reset %0d", resets_fired));
    if (!seen_pready || seen_pslverr || seen_prdata[0] !== 1'b0)
      fail($sformatf(
           "STATUS in the first cycle after INIT: %h, pready %0d, pslverr %0d, INIT_BUSY clear expected",
           seen_prdata,
           seen_pready,
           seen_pslverr
           ));
    init_end_reads++;
  endfunction

  // rate window: output side from the last beat of frame first to that of frame last, input side
  // between the last words of the same frames
  function automatic real per_cycle(input longint words, input longint cycles);
    return cycles > 0 ? real'(words) / real'(cycles) : 0.0;
  endfunction

  function automatic void close_rate_window();
    longint in_cycles = longint'(rate_in_end - rate_in_start);
    longint out_cycles = longint'(rate_out_end - rate_out_start);
    real bound = per_cycle(rate_words, rate_span);
    rate_open = 1'b0;
    $display(
        "throughput %s: frames %0d to %0d, %0d words, output %.4f words per cycle (%0d cycles), input %.4f (%0d cycles), bound %.4f (%0d cycles, %s), output at %.1f%% of bound",
        case_name, rate_first + 1, rate_last, rate_words, per_cycle(rate_words, out_cycles),
        out_cycles, per_cycle(rate_words, in_cycles), in_cycles, bound, rate_span, rate_limit,
        100.0 * per_cycle(rate_words, out_cycles) / bound);
    if (rate_in_words != rate_words || rate_out_beats != rate_beats)
      fail($sformatf(
           "rate window holds %0d words and %0d beats, model %0d and %0d",
           rate_in_words,
           rate_out_beats,
           rate_words,
           rate_beats
           ));
    if (rate_input_idle != 0 || rate_output_stalled != 0)
      fail($sformatf(
           "rate window not at full load: tvalid low %0d cycles, tready low %0d cycles",
           rate_input_idle,
           rate_output_stalled
           ));
    if (98 * out_cycles > 100 * rate_span)
      fail($sformatf(
           "rate: output %0d words in %0d cycles, below 98%% of the bound of %0d cycles",
           rate_words,
           out_cycles,
           rate_span
           ));
    if (98 * in_cycles > 100 * rate_span)
      fail($sformatf(
           "rate: input %0d words in %0d cycles, below 98%% of the bound of %0d cycles",
           rate_words,
           in_cycles,
           rate_span
           ));
    // a rate well above the bound means the ideal schedule misses a limit of the design
    if (100 * out_cycles < 99 * rate_span)
      fail($sformatf(
           "rate: output %0d words in %0d cycles, over 1%% above the bound of %0d cycles",
           rate_words,
           out_cycles,
           rate_span
           ));
  endfunction

  function automatic void count_rate_cycle();
    int frame_index = out_frames - rate_out_base;
    bit in_window = rate_in_index > rate_first && rate_in_index <= rate_last;

    if (in_window && !seen_in_valid) rate_input_idle++;
    if (!seen_m_ready && frame_index > rate_first && frame_index <= rate_last)
      rate_output_stalled++;

    if (seen_in_beat) begin
      if (in_window) rate_in_words++;
      if (seen_in_last) begin
        if (rate_in_index == rate_first) rate_in_start = cycle;
        if (rate_in_index == rate_last) rate_in_end = cycle;
        rate_in_index++;
      end
    end

    if (seen_out_beat && frame_index >= 0) begin
      if (frame_index > rate_first && frame_index <= rate_last) rate_out_beats++;
      if (seen_m_last) begin
        if (frame_index == rate_first) rate_out_start = cycle;
        if (frame_index == rate_last) begin
          rate_out_end = cycle;
          if (rate_in_index <= rate_last) fail("rate window: output ended before input");
          close_rate_window();
        end
      end
    end
  endfunction

  // The poller draws from its own generator, so that its reads leave the traffic of a case as it
  // was drawn before.
  function automatic int unsigned status_random(input int unsigned range);
    status_random_state ^= status_random_state << 13;
    status_random_state ^= status_random_state >> 17;
    status_random_state ^= status_random_state << 5;
    return status_random_state % range;
  endfunction

  // busy bits
  function automatic int frame_index(input int frame);
    int index = frame_epoch_start[busy_epoch] + frame;
    if (busy_epoch + 1 >= frame_epoch_start.size() || index >= frame_epoch_start[busy_epoch+1])
      fail($sformatf("epoch %0d: frame %0d is not in frames.txt", busy_epoch, frame));
    return index;
  endfunction

  function automatic int stored_word(input int frame);
    return frame_stored_word[frame_index(frame)];
  endfunction

  // HITS_ACCEPTED, HITS_DROPPED, OVERFLOWS and ABORTS take the values of a frame in one cycle, and
  // fills end in frame order, so no read of any of them may show fewer frames than an earlier read
  // of another has shown. This is the lowest frame that the earlier reads have shown at least.
  int fill_floor = -1;

  function automatic void start_busy_epoch();
    busy_epoch++;
    busy_header.delete();
    busy_first_word.delete();
    busy_tlast.delete();
    busy_first_beat.delete();
    busy_last_beat.delete();
    busy_in_frame = 0;
    busy_in_word = 0;
    busy_out_frame = 0;
    busy_oldest = 0;
    status_frame_run = -1;
    records_taken = 0;
    collisions_taken = 0;
    record_recent.delete();
    collision_recent.delete();
    drain_written = 1'b0;
    drain_cleared.delete();
    fill_floor = -1;
  endfunction

  function automatic void note_record(input byte record);
    if (record == 0) return;
    records_taken++;
    record_recent.push_back(longint'(cycle));
    if (record == 2) begin
      collisions_taken++;
      collision_recent.push_back(longint'(cycle));
    end
  endfunction

  function automatic void track_busy_events();
    if (seen_in_beat) begin
      if (busy_in_word == 0) begin
        busy_header.push_back(-1);
        busy_first_word.push_back(longint'(cycle));
        busy_tlast.push_back(-1);
        busy_first_beat.push_back(-1);
        busy_last_beat.push_back(-1);
      end
      if (busy_in_word == stored_word(busy_in_frame)) busy_header[busy_in_frame] = longint'(cycle);
      busy_in_word++;
      if (seen_in_last) begin
        busy_tlast[busy_in_frame] = longint'(cycle);
        busy_in_frame++;
        busy_in_word = 0;
        if (status_random(4) == 0) begin
          status_run_due = STATUS_EDGE_RUN;
          status_run_register = REG_FRAMES_IN;
        end
      end
    end

    if (busy_out_frame >= busy_tlast.size()) return;
    if (seen_out_valid && busy_first_beat[busy_out_frame] < 0) begin
      busy_first_beat[busy_out_frame] = longint'(cycle);
      if (status_frame_run < 0 && status_random(10) == 0) status_frame_run = busy_out_frame;
    end
    if (seen_out_beat && seen_m_last) begin
      busy_last_beat[busy_out_frame] = longint'(cycle);
      busy_out_frame++;
      if (status_random(4) == 0) begin
        status_run_due = STATUS_EDGE_RUN;
        status_run_register = REG_FRAMES_OUT;
      end
    end
  endfunction

  function automatic string busy_events(input int frame);
    if (frame < 0 || frame >= busy_tlast.size()) return "";
    return $sformatf(
        " [frame %0d: header %0d tlast %0d first beat %0d last beat %0d]",
        frame,
        busy_header[frame],
        busy_tlast[frame],
        busy_first_beat[frame],
        busy_last_beat[frame]
    );
  endfunction

  // Each read is checked in the cycle of its access phase. An event not seen yet lies after that
  // cycle, which is all that the rules need.
  function automatic void check_status_read(input logic [31:0] value);
    longint now = longint'(cycle);
    bit payload_busy = 1'b0;
    bit emit_high = 1'b0;
    bit emit_low = 1'b1;
    bit emit_busy;
    int payload_frame = -1;
    int emit_frame = -1;
    string newest;
    string payload_text;
    string emit_text;
    status_reads++;
    if (value[STATUS_EMIT_BUSY] === 1'b1) status_reads_emit++;
    if (value[STATUS_PAYLOAD_BUSY] === 1'b1) status_reads_payload++;

    for (int frame = busy_oldest; frame < busy_tlast.size(); frame++) begin
      if (busy_header[frame] >= 0) begin
        if (now == busy_header[frame] + PAYLOAD_RISE_CYCLES - 1) status_edge_reads[0]++;
        if (now == busy_header[frame] + PAYLOAD_RISE_CYCLES) status_edge_reads[1]++;
      end
      if (busy_tlast[frame] >= 0) begin
        if (now == busy_tlast[frame] + EMIT_RISE_CYCLES - 1) status_edge_reads[2]++;
        if (now == busy_tlast[frame] + EMIT_RISE_CYCLES) status_edge_reads[3]++;
      end
      if (busy_first_beat[frame] == now) status_edge_reads[4]++;
      if (busy_last_beat[frame] >= 0) begin
        if (now == busy_last_beat[frame] + BUSY_HOLD_CYCLES) status_edge_reads[5]++;
        if (now == busy_last_beat[frame] + BUSY_HOLD_CYCLES + 1) status_edge_reads[6]++;
      end
    end

    advance_oldest(now);

    for (int frame = busy_oldest; frame < busy_tlast.size(); frame++) begin
      if (busy_header[frame] >= 0 && now >= busy_header[frame] + PAYLOAD_RISE_CYCLES
          && payload_frame < 0)
        payload_frame = frame;
      if (busy_first_beat[frame] >= 0 && now >= busy_first_beat[frame] && !emit_high) begin
        emit_high  = 1'b1;
        emit_frame = frame;
      end
      if (busy_tlast[frame] >= 0 && now >= busy_tlast[frame] + EMIT_RISE_CYCLES && emit_low) begin
        emit_low = 1'b0;
        if (!emit_high) emit_frame = frame;
      end
    end
    payload_busy = BUILD == BUILD_F && payload_frame >= 0;
    emit_busy = value[STATUS_EMIT_BUSY] === 1'b1;
    if (emit_frame < 0) emit_frame = busy_oldest;
    if (payload_frame < 0) payload_frame = busy_oldest;
    newest = busy_events(busy_tlast.size() - 1);
    if (payload_frame == busy_tlast.size() - 1) payload_text = newest;
    else payload_text = {busy_events(payload_frame), newest};
    if (emit_frame == busy_tlast.size() - 1) emit_text = newest;
    else emit_text = {busy_events(emit_frame), newest};

    if (value[STATUS_PAYLOAD_BUSY] !== payload_busy)
      fail($sformatf(
           "STATUS %h in cycle %0d: PAYLOAD_BUSY %b, expected %b%s",
           value,
           now,
           value[STATUS_PAYLOAD_BUSY],
           payload_busy,
           payload_text
           ));
    if (emit_high && !emit_busy || emit_low && emit_busy)
      fail($sformatf(
           "STATUS %h in cycle %0d: EMIT_BUSY %b, expected %b%s",
           value,
           now,
           emit_busy,
           emit_high,
           emit_text
           ));
    if ((value & STATUS_ZERO_BITS) !== '0)
      fail($sformatf("STATUS %h in cycle %0d: a reserved bit is set", value, now));
    if (value[STATUS_INIT_BUSY] !== 1'(seen_logic_cycle < int'(INIT_LENGTH)))
      fail($sformatf(
           "STATUS %h in cycle %0d out of reset: INIT_BUSY %b, INIT lasts %0d cycles",
           value,
           seen_logic_cycle,
           value[STATUS_INIT_BUSY],
           INIT_LENGTH
           ));
    check_status_quiet(value, now);
  endfunction

  function automatic void check_status_quiet(input logic [31:0] value, input longint now);
    bit ctx_quiet[NUM_CTX] = '{default: 1'b1};
    bit walk_quiet = 1'b1;
    bit scrub_quiet = 1'b1;
    bit before_last;
    bit before_first;
    bit has_hits;
    bit scrubbed;
    string newest = busy_events(busy_tlast.size() - 1);
    if (value[STATUS_CTX_BUSY+:NUM_CTX] !== '0) status_reads_ctx++;
    if (value[STATUS_WALK_ACTIVE] === 1'b1) status_reads_walk++;
    if (value[STATUS_SCRUB_ACTIVE] === 1'b1) status_reads_scrub++;

    for (int frame = busy_oldest; frame < busy_tlast.size(); frame++) begin
      before_last  = busy_last_beat[frame] < 0 || now < busy_last_beat[frame];
      before_first = busy_first_beat[frame] < 0 || now < busy_first_beat[frame];
      has_hits     = frame_accepted[frame_index(frame)] > 0;
      scrubbed     = frame_scrub[frame_index(frame)];
      if (before_last && now >= busy_first_word[frame] + CTX_START_CYCLES)
        ctx_quiet[frame%NUM_CTX] = 1'b0;
      if (busy_tlast[frame] < 0) continue;
      if (before_last && has_hits && now >= busy_tlast[frame] + WALK_START_CYCLES)
        walk_quiet = 1'b0;
      if (before_first && scrubbed && now >= busy_tlast[frame] + SCRUB_START_CYCLES)
        scrub_quiet = 1'b0;
    end
    if (ctx_quiet[0] && ctx_quiet[1]) status_reads_quiet++;

    for (int context_index = 0; context_index < NUM_CTX; context_index++) begin
      if (ctx_quiet[context_index] && value[STATUS_CTX_BUSY+context_index] !== 1'b0)
        fail($sformatf(
             "STATUS %h in cycle %0d: CTX_BUSY of context %0d set outside its windows%s",
             value,
             now,
             context_index,
             newest
             ));
    end
    if (walk_quiet && value[STATUS_WALK_ACTIVE] !== 1'b0)
      fail($sformatf(
           "STATUS %h in cycle %0d: WALK_ACTIVE set with no frame of hits between T + %0d and L%s",
           value,
           now,
           WALK_START_CYCLES,
           newest
           ));
    if (scrub_quiet && value[STATUS_SCRUB_ACTIVE] !== 1'b0)
      fail($sformatf(
           "STATUS %h in cycle %0d: SCRUB_ACTIVE set with no scrubbed frame between T + %0d and F%s",
           value,
           now,
           SCRUB_START_CYCLES,
           newest
           ));
  endfunction

  // frames whose windows have closed stay closed
  function automatic void advance_oldest(input longint now);
    while (busy_oldest < busy_last_beat.size() && busy_last_beat[busy_oldest] >= 0
           && now > busy_last_beat[busy_oldest] + BUSY_HOLD_CYCLES) begin
      busy_oldest++;
    end
  endfunction

  // counters
  function automatic bit is_counter(input logic [APB_ADDR_W-1:0] addr);
    return addr[APB_ADDR_W-1:2] >= REG_FRAMES_IN[APB_ADDR_W-1:2]
        && addr[APB_ADDR_W-1:2] <= REG_DRAIN_MAX[APB_ADDR_W-1:2];
  endfunction

  function automatic string register_name(input logic [APB_ADDR_W-1:0] addr);
    case ({
      addr[APB_ADDR_W-1:2], 2'b00
    })
      REG_FRAMES_IN: return "FRAMES_IN";
      REG_FRAMES_OUT: return "FRAMES_OUT";
      REG_HITS_ACCEPTED: return "HITS_ACCEPTED";
      REG_HITS_DROPPED: return "HITS_DROPPED";
      REG_COLLISIONS: return "COLLISIONS";
      REG_CLUSTERS: return "CLUSTERS";
      REG_OVERFLOWS: return "OVERFLOWS";
      REG_ABORTS: return "ABORTS";
      REG_DRAIN_LAST: return "DRAIN_LAST";
      default: return "DRAIN_MAX";
    endcase
  endfunction

  // events of cycle now - COUNT_DELAY_CYCLES + 1 or later are not counted yet
  function automatic longint counted(input longint total, ref longint recent[$], input longint now);
    longint late = 0;
    while (recent.size() != 0 && recent[0] + COUNT_DELAY_CYCLES <= now) void'(recent.pop_front());
    foreach (recent[i]) late++;
    return total - late;
  endfunction

  function automatic longint fill_sum(input logic [APB_ADDR_W-1:0] word, input int frame);
    int index;
    if (frame < 0) return 0;
    index = frame_index(frame);
    case (word)
      REG_HITS_ACCEPTED: return frame_sum_accepted[index];
      REG_HITS_DROPPED: return frame_sum_dropped[index];
      REG_OVERFLOWS: return frame_sum_overflows[index];
      default: return frame_sum_aborts[index];
    endcase
  endfunction

  function automatic longint drain_of(input int frame);
    if (frame < 0) return 0;
    return WALK_SLOT_CYCLES * frame_accepted[frame_index(frame)] + 1;
  endfunction

  // The last frame whose fill end or drain a register may show in cycle now, from the first that it
  // must show to the last before any that it cannot show yet.
  function automatic void last_frame_range(input bit drain, input longint now, output int low,
                                           output int high);
    low  = busy_oldest - 1;
    high = busy_tlast.size() - 1;
    for (int frame = busy_oldest; frame < busy_tlast.size(); frame++) begin
      if (drain ? busy_last_beat[frame] >= 0 && busy_last_beat[frame] <= now :
                  busy_first_beat[frame] >= 0 && busy_first_beat[frame] <= now)
        low = frame;
    end
    for (int frame = busy_oldest; frame < busy_tlast.size(); frame++) begin
      longint start = FILL_END_CYCLES;
      if (drain) start = WALK_SLOT_CYCLES * frame_accepted[frame_index(frame)] + DRAIN_END_CYCLES;
      if (busy_tlast[frame] < 0 || now < busy_tlast[frame] + start) begin
        high = frame - 1;
        break;
      end
    end
  endfunction

  function automatic longint drain_max_of(input int first, input int last);
    longint largest = 0;
    if (first == 0 && last >= 0) return frame_max_drain[frame_index(last)];
    for (int frame = first; frame <= last; frame++) begin
      if (drain_of(frame) > largest) largest = drain_of(frame);
    end
    return largest;
  endfunction

  // A DRAIN_MAX write clears the drains that DRAIN_LAST shows in its access phase or earlier.
  function automatic void note_drain_write();
    longint now = longint'(cycle);
    int low;
    int high;
    advance_oldest(now);
    last_frame_range(1'b1, now, low, high);
    if (drain_probe_loaded && drain_writes >= drain_probe_values.size())
      fail("more DRAIN_MAX writes than reads in the probe run");
    drain_written = 1'b1;
    drain_cleared.delete();
    for (int frame = low; frame <= high; frame++) begin
      if (!drain_probe_loaded || drain_of(frame) == drain_probe_values[drain_writes])
        drain_cleared.push_back(frame);
    end
    if (drain_probe_loaded && drain_cleared.size() == 0)
      fail($sformatf(
           "DRAIN_MAX write %0d in cycle %0d: the probe run read DRAIN_LAST %0d, no frame from %0d to %0d has that drain",
           drain_writes,
           now,
           drain_probe_values[drain_writes],
           low,
           high
           ));
    if (low < high) begin
      drain_writes_window++;
      if (drain_cleared.size() != 0 && drain_cleared[$] < high) drain_writes_kept++;
    end
    drain_writes++;
  endfunction

  function automatic void check_counter_read(input logic [APB_ADDR_W-1:0] addr,
                                             input logic [31:0] value);
    longint now = longint'(cycle);
    string name = register_name(addr);
    logic [APB_ADDR_W-1:0] word = {addr[APB_ADDR_W-1:2], 2'b00};
    longint expected;
    int low;
    int high;
    bit match = 1'b0;
    int lowest_match = -2;
    int highest_match = -2;
    longint low_value;
    longint high_value;
    string seen;
    string next_events;
    string cleared_text;
    counter_reads++;
    advance_oldest(now);
    seen = $sformatf("%s %0d in cycle %0d", name, value, now);
    next_events = busy_events(busy_tlast.size() - 1);

    case (word)
      REG_FRAMES_IN, REG_FRAMES_OUT: begin
        expected = longint'(busy_oldest);
        for (int frame = busy_oldest; frame < busy_tlast.size(); frame++) begin
          longint event_cycle = word == REG_FRAMES_IN ? busy_tlast[frame] : busy_last_beat[frame];
          if (event_cycle >= 0 && event_cycle + COUNT_DELAY_CYCLES <= now) expected++;
          if (event_cycle >= 0 && now - event_cycle inside {COUNT_DELAY_CYCLES - 1, COUNT_DELAY_CYCLES})
            counter_edge_reads++;
        end
        if (value !== 32'(expected))
          fail($sformatf("%s, expected %0d%s", seen, expected, busy_events(busy_tlast.size() - 1)));
      end
      REG_CLUSTERS, REG_COLLISIONS: begin
        if (word == REG_CLUSTERS) expected = counted(records_taken, record_recent, now);
        else expected = counted(collisions_taken, collision_recent, now);
        if (value !== 32'(expected)) fail($sformatf("%s, expected %0d", seen, expected));
      end
      REG_HITS_ACCEPTED, REG_HITS_DROPPED, REG_OVERFLOWS, REG_ABORTS: begin
        last_frame_range(1'b0, now, low, high);
        if (low < high) counter_window_reads++;
        for (int frame = low; frame <= high; frame++) begin
          if (value === 32'(fill_sum(word, frame))) begin
            match = 1'b1;
            if (lowest_match == -2) lowest_match = frame;
            highest_match = frame;
          end
        end
        if (match && highest_match < fill_floor)
          fail($sformatf(
               "%s shows the fill of frame %0d at the latest, an earlier read of another fill counter showed frame %0d",
               seen,
               highest_match,
               fill_floor
               ));
        if (match && lowest_match > fill_floor) fill_floor = lowest_match;
        next_events = busy_events(high + 1);
        low_value   = fill_sum(word, low);
        high_value  = fill_sum(word, high);
        if (!match)
          fail($sformatf(
               "%s, expected the sum over frames 0 to j, j from %0d (%0d) to %0d (%0d)%s",
               seen,
               low,
               low_value,
               high,
               high_value,
               next_events
               ));
      end
      REG_DRAIN_LAST: begin
        last_frame_range(1'b1, now, low, high);
        if (low < high) counter_window_reads++;
        for (int frame = low; frame <= high; frame++) begin
          if (value === 32'(drain_of(frame))) match = 1'b1;
        end
        next_events = busy_events(high + 1);
        low_value   = drain_of(low);
        high_value  = drain_of(high);
        if (!match)
          fail($sformatf(
               "%s, expected the drain of a frame from %0d (%0d) to %0d (%0d)%s",
               seen,
               low,
               low_value,
               high,
               high_value,
               next_events
               ));
      end
      default: begin
        last_frame_range(1'b1, now, low, high);
        if (low < high || drain_cleared.size() > 1) counter_window_reads++;
        for (int frame = low; frame <= high; frame++) begin
          if (!drain_written) begin
            if (value === 32'(drain_max_of(0, frame))) match = 1'b1;
          end else begin
            foreach (drain_cleared[i]) begin
              if (value === 32'(drain_max_of(drain_cleared[i] + 1, frame))) match = 1'b1;
            end
          end
        end
        next_events = busy_events(high + 1);
        if (drain_written && drain_cleared.size() != 0)
          cleared_text = $sformatf(
              " after a write that cleared up to a frame from %0d to %0d",
              drain_cleared[0],
              drain_cleared[$]
          );
        if (!match)
          fail($sformatf(
               "%s, expected the largest drain up to a frame from %0d to %0d%s%s",
               seen,
               low,
               high,
               cleared_text,
               next_events
               ));
      end
    endcase
  endfunction

  // apb master, shared by the sequencer and the reset controller
  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [31:0] wdata, input logic [3:0] strb,
                              output logic [31:0] rdata, output bit error, output bit aborted);
    int unsigned generation = resets_fired;
    aborted = 1'b0;
    rdata   = '0;
    error   = 1'b0;
    while (apb_lock || init_read_due) @(posedge clk);
    if (resets_fired != generation) begin
      aborted = 1'b1;
      return;
    end
    apb_lock = 1'b1;
    apb_phases(write, addr, wdata, strb, generation, 1'b0, rdata, error, aborted);
    apb_lock = 1'b0;
  endtask

  // A sequencer access that another one follows keeps psel and the lock, and the next setup phase
  // comes in the cycle after this access phase. A stream word that follows is offered in that
  // cycle too, so a CTRL write can land in the cycle before the first word of a frame.
  task automatic apb_item_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                   input logic [31:0] wdata, input logic [3:0] strb,
                                   input bit chain_next, input bit beat_next,
                                   output logic [31:0] rdata, output bit error, output bit aborted);
    int unsigned generation = resets_fired;
    bit chain;
    aborted = 1'b0;
    rdata   = '0;
    error   = 1'b0;
    if (!apb_chain_open) begin
      while (apb_lock || init_read_due) @(posedge clk);
      if (resets_fired != generation) begin
        aborted = 1'b1;
        return;
      end
      apb_lock = 1'b1;
      apb_chain_length = 0;
    end
    apb_chain_length++;
    chain = chain_next && apb_chain_length < APB_CHAIN_MAX;
    apb_phases(write, addr, wdata, strb, generation, chain || beat_next, rdata, error, aborted);
    if (!chain && beat_next && !aborted) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end
    apb_chain_open = chain && !aborted;
    if (!apb_chain_open) apb_lock = 1'b0;
  endtask

  task automatic apb_close_chain();
    if (!apb_chain_open) return;
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    apb_chain_open = 1'b0;
    apb_lock = 1'b0;
  endtask

  // setup, access and one idle cycle unless chained, with the lock held by the caller
  task automatic apb_phases(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, input logic [3:0] strb,
                            input int unsigned generation, input bit chain,
                            output logic [31:0] rdata, output bit error, output bit aborted);
    logic [31:0] idle_data;
    aborted = 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    idle_data = stimulus_word(STREAM_APB);
    pwdata <= write ? wdata : idle_data;
    pstrb  <= write ? strb : 4'h0;
    pprot  <= 3'(stimulus_random(STREAM_APB, 8));
    @(posedge clk);
    if (resets_fired == generation) begin
      penable <= 1'b1;
      do @(posedge clk); while (!seen_pready && resets_fired == generation);
    end

    if (resets_fired != generation) aborted = 1'b1;
    rdata = seen_prdata;
    error = seen_pslverr;
    if (chain && !aborted) return;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // Stimulus draws come from xorshift generators seeded by +seed, not from $urandom, whose state
  // the simulator shares with the random initial values of the design.
  int unsigned stimulus_state[STREAM_COUNT];

  function automatic int unsigned stimulus_word(input stream_e stream);
    int unsigned state = stimulus_state[stream];
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    stimulus_state[stream] = state;
    return state;
  endfunction

  function automatic int unsigned stimulus_random(input stream_e stream, input int unsigned range);
    return stimulus_word(stream) % range;
  endfunction

  function automatic bit chance(input stream_e stream, input int unsigned percent);
    return stimulus_random(stream, 100) < percent;
  endfunction

  // stream driver
  function automatic bit epoch_cut(input int unsigned generation);
    return resets_fired != generation;
  endfunction

  function automatic bit is_access(input int index);
    if (index >= stim.size()) return 1'b0;
    return stim[index].kind inside {ITEM_WRITE, ITEM_READ, ITEM_ERROR};
  endfunction

  function automatic bit is_beat(input int index);
    if (index >= stim.size()) return 1'b0;
    return stim[index].kind == ITEM_BEAT;
  endfunction

  // cycles from the first to the last accept of the window, both included
  function automatic void count_window_beat();
    int unsigned cycles;
    if (window_left == window_beats) window_start = $realtime;
    window_left--;
    if (window_left == 0) begin
      cycles = int'(($realtime - window_start) / CLOCK_PERIOD) + 1;
      $display("throughput %s: %0d beats in %0d cycles, bound %0d", case_name, window_beats,
               cycles, window_bound);
      if (cycles > window_bound)
        fail($sformatf(
             "throughput: %0d beats in %0d cycles, bound %0d", window_beats, cycles, window_bound));
    end
  endfunction

  task automatic send_beat(input logic [63:0] data, input logic last, input bit no_gap,
                           input int unsigned generation);
    bit alternate = gap_percent == TRAFFIC_ALTERNATE;
    bit gap = !no_gap && (alternate || chance(STREAM_GAP, gap_percent));
    while (gap) begin
      s_axis_tvalid <= 1'b0;
      @(posedge clk);
      if (epoch_cut(generation)) return;
      gap = !alternate && chance(STREAM_GAP, gap_percent);
    end
    // a run now and then from the first word of a frame, to catch the rise of PAYLOAD_BUSY
    if (!in_frame_open && status_random(4) == 0) begin
      status_run_due = STATUS_EDGE_RUN;
      status_run_register = REG_STATUS;
    end
    in_frame_open = !last;
    s_axis_tvalid <= 1'b1;
    s_axis_tdata  <= data;
    s_axis_tlast  <= last;
    do begin
      @(posedge clk);
      if (epoch_cut(generation)) begin
        s_axis_tvalid <= 1'b0;
        return;
      end
    end while (!seen_in_beat);
    in_beats_epoch++;
    if (window_left != 0) count_window_beat();
    if (last) in_frames++;
  endtask

  // A write placed against a word: its access phase falls in the cycle in which the word is
  // offered (lag 0) or in the cycle after (lag 1). The model takes the write as coming after the
  // word, which holds only when the word is taken in the cycle it is offered, so the case fails
  // otherwise.
  task automatic send_beat_with_write(input stim_item_t beat, input stim_item_t write,
                                      input int unsigned generation);
    int unsigned edges = 0;
    int unsigned accept_edge = 0;
    int unsigned write_edge = 0;

    // One idle cycle first, because an access that came before may have lowered psel in this
    // same time step, and the simulator does not keep the order of the two assignments.
    s_axis_tvalid <= 1'b0;
    while ((apb_lock || init_read_due) && !epoch_cut(generation)) @(posedge clk);
    if (epoch_cut(generation)) return;
    apb_lock = 1'b1;
    @(posedge clk);
    if (epoch_cut(generation)) begin
      apb_lock = 1'b0;
      return;
    end
    in_frame_open = !beat.last;

    // setup phase, with the word when it leads by a cycle
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= write.addr;
    pwdata  <= write.value;
    pstrb   <= write.strb;
    pprot   <= 3'(stimulus_random(STREAM_APB, 8));
    s_axis_tvalid <= write.word_lag == 1;
    s_axis_tdata  <= beat.data;
    s_axis_tlast  <= beat.last;
    @(posedge clk);
    edges++;
    if (!epoch_cut(generation) && write.word_lag == 1 && seen_in_beat) begin
      accept_edge = edges;
      s_axis_tvalid <= 1'b0;
    end

    // access phase
    penable <= 1'b1;
    if (write.word_lag == 0) s_axis_tvalid <= 1'b1;
    if (!epoch_cut(generation)) @(posedge clk);
    edges++;
    if (!epoch_cut(generation)) begin
      write_edge = edges;
      if (accept_edge == 0 && seen_in_beat) begin
        accept_edge = edges;
        s_axis_tvalid <= 1'b0;
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    while (accept_edge == 0 && !epoch_cut(
        generation
    )) begin
      @(posedge clk);
      edges++;
      if (seen_in_beat) accept_edge = edges;
    end
    apb_lock = 1'b0;
    if (epoch_cut(generation)) begin
      s_axis_tvalid <= 1'b0;
      return;
    end

    if (write_edge != accept_edge + write.word_lag)
      fail($sformatf(
           "stim line %0d: write access phase %0d cycles after its word was taken, %0d intended",
           write.line,
           int'(write_edge) - int'(accept_edge),
           write.word_lag
           ));
    writes_beside_word++;
    in_beats_epoch++;
    if (window_left != 0) count_window_beat();
    if (beat.last) in_frames++;
  endtask

  // reset controller
  task automatic apply_reset(input int unsigned hold_cycles, input bit new_epoch);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = RESET_PROBE_WORD;
    s_axis_tlast = 1'b1;
    if (new_epoch) begin
      out_epoch++;
      start_busy_epoch();
    end
    repeat (hold_cycles) @(posedge clk);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    fork
      read_at_init_end(resets_fired);
    join_none

    // start the first access at once, so that it falls in the first cycle out of reset
    while (apb_lock) @(posedge clk);
    cut = 1'b0;
    if (new_epoch && first_read_due) begin
      first_read_due = 1'b0;
      read_first_cycle();
    end else if (resets_fired % 2 == 1) begin
      write_ctrl_after_reset();
    end
    apb_transfer(1'b0, REG_ID, '0, '0, rdata, error, aborted);
    if (!aborted && (error || rdata !== ID_EXPECTED))
      fail($sformatf("ID after reset: %h, pslverr %0d", rdata, error));

    apb_transfer(1'b0, REG_STATUS, '0, '0, rdata, error, aborted);
    if (!aborted && (error || !rdata[0]))
      fail($sformatf("STATUS after reset: %h, pslverr %0d, INIT_BUSY expected", rdata, error));
  endtask

  // The read of an X line takes the place of the CTRL write or the ID read in the first cycle out of
  // reset. Its expected value is the reset value from the model, or an error for an unmapped word.
  task automatic read_first_cycle();
    logic [31:0] rdata;
    bit error;
    bit aborted;
    bit wrong;
    first_cycle_done = 1'b0;
    apb_transfer(1'b0, first_read_addr, '0, '0, rdata, error, aborted);
    if (aborted) return;
    if (!first_cycle_done)
      fail($sformatf("stim line %0d: the read of %h did not complete in the first cycle out of reset",
                     first_read_line, first_read_addr));
    if (apb_mapped(first_read_addr)) wrong = error || rdata !== first_read_value;
    else wrong = !error || rdata !== '0;
    if (wrong)
      fail($sformatf(
           "stim line %0d: read of %h in the first cycle out of reset: %h pslverr %0d, expected %h%s",
           first_read_line,
           first_read_addr,
           rdata,
           error,
           apb_mapped(first_read_addr) ? first_read_value : 32'h0,
           apb_mapped(first_read_addr) ? "" : " with pslverr"
           ));
    first_cycle_reads++;
  endtask

  // The lock is held from the write to the write back of the reset value, so no access of the
  // stimulus sees the written value.
  task automatic write_ctrl_after_reset();
    int unsigned generation = resets_fired;
    logic [31:0] rdata;
    bit error;
    bit aborted;
    apb_lock = 1'b1;
    apb_phases(1'b1, REG_CTRL, RESET_CTRL_WRITE, 4'hF, generation, 1'b1, rdata, error, aborted);
    if (!aborted && error) fail("CTRL write in the first cycle out of reset: pslverr");
    if (!aborted) begin
      apb_phases(1'b0, REG_CTRL, '0, '0, generation, 1'b1, rdata, error, aborted);
      if (!aborted && (error || rdata !== RESET_CTRL_READ))
        fail($sformatf(
             "CTRL after a write in the first cycle out of reset: %h, pslverr %0d, expected %h",
             rdata,
             error,
             RESET_CTRL_READ
             ));
    end
    if (!aborted) begin
      apb_phases(1'b1, REG_CTRL, '0, 4'hF, generation, 1'b1, rdata, error, aborted);
      if (!aborted && error) fail("CTRL write back after reset: pslverr");
    end
    if (!aborted) begin
      apb_phases(1'b0, REG_CTRL, '0, '0, generation, 1'b0, rdata, error, aborted);
      if (!aborted && (error || rdata !== '0))
        fail($sformatf("CTRL after the write back of its reset value: %h, pslverr %0d", rdata, error
             ));
    end
    apb_lock = 1'b0;
  endtask

  // The bus is reserved a few cycles ahead, so that no other access can delay the setup phase. A
  // read in the second last INIT cycle is chained to the one whose setup phase goes out on the
  // edge that ends the last INIT cycle.
  task automatic read_at_init_end(input int unsigned generation);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    wait (resets_fired != generation || release_edges + INIT_READ_LEAD >= INIT_LENGTH);
    init_read_due = resets_fired == generation;
    while (apb_lock && resets_fired == generation) @(posedge clk);
    if (resets_fired != generation) begin
      init_read_due = 1'b0;
      return;
    end
    if (release_edges > INIT_LENGTH - 2)
      fail("APB busy at the end of INIT, the access cannot be placed");
    apb_lock = 1'b1;
    wait (resets_fired != generation || release_edges == INIT_LENGTH - 1);
    if (resets_fired == generation)
      apb_phases(1'b0, REG_STATUS, '0, '0, generation, 1'b1, rdata, error, aborted);
    if (resets_fired == generation && !aborted)
      apb_phases(1'b0, REG_STATUS, '0, '0, generation, 1'b0, rdata, error, aborted);
    apb_lock = 1'b0;
    init_read_due = 1'b0;
  endtask

  task automatic fire_reset();
    @(negedge clk);
    cut = 1'b1;
    trigger_armed = 1'b0;
    resets_fired++;
    @(posedge clk);
    apply_reset(1 + stimulus_random(STREAM_RESET, 4), 1'b1);
  endtask

  task automatic poll_status(input int bit_index);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    polling = 1'b1;
    forever begin
      apb_transfer(1'b0, REG_STATUS, '0, '0, rdata, error, aborted);
      if (aborted || !trigger_armed || rdata[bit_index]) break;
      repeat (POLL_GAP_CYCLES) @(posedge clk);
    end
    polling = 1'b0;
  endtask

  logic [APB_ADDR_W-1:0] status_run_register = REG_STATUS;

  // Half of the background reads go to STATUS, the others to one of the counters. A run after an
  // input or output frame end reads the counter of that event every second time.
  function automatic logic [APB_ADDR_W-1:0] poll_address(
      input logic [APB_ADDR_W-1:0] edge_register);
    int unsigned choice;
    if (edge_register != REG_STATUS && status_random(2) == 0) return edge_register;
    choice = status_random(2 * COUNTER_REGISTERS);
    if (choice < COUNTER_REGISTERS) return REG_STATUS;
    return REG_FRAMES_IN + APB_ADDR_W'(4 * (choice - COUNTER_REGISTERS));
  endfunction

  // back-to-back reads, one every two cycles, given up at a reset
  task automatic status_run(input int unsigned reads, input int follow_frame,
                            input logic [APB_ADDR_W-1:0] edge_register);
    int unsigned generation = resets_fired;
    int unsigned after_last = 0;
    apb_lock = 1'b1;
    status_polling = 1'b1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= poll_address(edge_register);
    pwdata <= status_random_state;
    pstrb <= 4'h0;
    pprot <= 3'(status_random(8));
    for (int unsigned read = 0; read < reads; read++) begin
      @(posedge clk);
      if (resets_fired != generation) break;
      penable <= 1'b1;
      do @(posedge clk); while (!seen_pready && resets_fired == generation);
      if (resets_fired != generation) break;
      penable <= 1'b0;
      paddr   <= poll_address(edge_register);

      // follow an output frame to two reads past its last beat
      if (follow_frame >= 0 && reads < STATUS_FRAME_RUN_MAX) begin
        if (busy_out_frame <= follow_frame) reads++;
        else if (after_last < 2) begin
          after_last++;
          reads++;
        end
      end
    end
    psel <= 1'b0;
    penable <= 1'b0;
    if (resets_fired == generation) @(posedge clk);
    status_polling = 1'b0;
    apb_lock = 1'b0;
  endtask

  // Runs start at random times, at the first word of some input frames, after some frame ends and
  // at the first beat of some output frames, which they follow to the end, so that reads land on
  // both edges of every busy window.
  initial begin : status_poller
    int unsigned countdown;
    int follow_frame;
    forever begin
      countdown = STATUS_GAP_MIN + status_random(STATUS_GAP_MAX - STATUS_GAP_MIN + 1);
      status_run_due = 0;
      do begin
        @(edge_counted);
        countdown--;
      end while (countdown != 0 && status_run_due == 0 && status_frame_run < 0);
      if (finished || cut || apb_lock || init_read_due || release_edges <= INIT_LENGTH + 1)
        continue;
      follow_frame = status_frame_run;
      status_frame_run = -1;
      if (follow_frame >= 0) begin
        status_run(2, follow_frame, REG_STATUS);
      end else if (status_run_due != 0) begin
        // a run after an event starts on either cycle parity, so that its reads meet odd offsets
        if (status_random(2) == 0) begin
          @(edge_counted);
          if (finished || cut || apb_lock) continue;
        end
        status_run(status_run_due, -1, status_run_register);
      end else begin
        status_run(1 + status_random(STATUS_RUN_MAX), -1, REG_STATUS);
      end
    end
  end

  initial begin : reset_controller
    rst_n = 1'b1;
    cut   = 1'b1;
    apply_reset(4, 1'b0);

    forever begin
      wait (trigger_armed);
      case (trigger_mode)
        TRIGGER_FILL: wait (in_beats - trigger_in_base >= trigger_count);
        TRIGGER_EMIT: wait (out_beats - trigger_out_base >= trigger_count);
        TRIGGER_INIT: wait (cycle - reset_release_cycle >= longint'(trigger_count));
        TRIGGER_LAST: begin
          wait (in_tlasts > trigger_tlast_base);
          wait (cycle >= trigger_tlast_cycle + longint'(trigger_count));
        end
        TRIGGER_WALK: begin
          wait (in_beats - trigger_in_base >= trigger_count);
          poll_status(8);
        end
        TRIGGER_SCRUB: begin
          wait (in_beats - trigger_in_base >= trigger_count);
          poll_status(9);
        end
        default: ;
      endcase
      if (trigger_armed) fire_reset();
    end
  end

  // sequencer
  task automatic run_item(input stim_item_t item, input int unsigned generation,
                          input bit chain_next, input bit beat_next);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    bit drain_max_access = item.addr[APB_ADDR_W-1:2] == REG_DRAIN_MAX[APB_ADDR_W-1:2];
    case (item.kind)
      ITEM_BEAT:  send_beat(item.data, item.last, in_beats_epoch == 0, generation);
      ITEM_WRITE: begin
        if (drain_probe_fd != 0 && drain_max_access) begin
          apb_item_transfer(1'b0, REG_DRAIN_LAST, '0, '0, chain_next, beat_next, rdata, error,
                            aborted);
          if (!aborted) begin
            $fdisplay(drain_probe_fd, "%0d %h", drain_probe_reads, rdata);
            drain_probe_reads++;
          end
        end else begin
          apb_item_transfer(1'b1, item.addr, item.value, item.strb, chain_next, beat_next, rdata,
                            error, aborted);
          if (!aborted && error != !apb_mapped(item.addr))
            fail($sformatf("stim line %0d: write %h pslverr %0d", item.line, item.addr, error));
        end
      end
      ITEM_QUIESCE: begin
        while (!epoch_cut(generation) && out_frames < in_frames) @(posedge clk);
        repeat (QUIESCE_CYCLES) begin
          if (epoch_cut(generation)) break;
          @(posedge clk);
        end
      end
      ITEM_READ: begin
        apb_item_transfer(1'b0, item.addr, '0, '0, chain_next, beat_next, rdata, error, aborted);

        // the model's DRAIN_MAX follows the writes, which the probe run leaves out
        if (drain_probe_fd != 0 && drain_max_access) aborted = 1'b1;
        if (!aborted && (error || (rdata & item.mask) !== item.value))
          fail($sformatf(
               "stim line %0d: read %h expected %h mask %h, seen %h pslverr %0d",
               item.line,
               item.addr,
               item.value,
               item.mask,
               rdata,
               error
               ));
      end
      ITEM_ERROR: begin
        apb_item_transfer(1'b0, item.addr, '0, '0, chain_next, beat_next, rdata, error, aborted);
        if (!aborted && (!error || rdata !== '0))
          fail($sformatf(
               "stim line %0d: read %h expected an error, seen %h pslverr %0d",
               item.line,
               item.addr,
               rdata,
               error
               ));
      end
      ITEM_RESET: begin
        if (trigger_armed) fail($sformatf("stim line %0d: second X in one epoch", item.line));
        trigger_mode = item.trigger;
        trigger_count = item.count;
        trigger_in_base = in_beats;
        trigger_tlast_base = in_tlasts;
        trigger_out_base = out_beats;
        first_read_due = item.first_read;
        first_read_addr = item.addr;
        first_read_value = item.value;
        first_read_line = item.line;
        trigger_armed = 1'b1;
      end
      ITEM_SHAPE: begin
        gap_percent   = item.count;
        stall_percent = item.limit;
        shaped        = 1'b1;
        // a burst drawn during INIT would otherwise run into the shaped traffic
        stall_left    = 0;
      end
      ITEM_STALL: stall_until = cycle + longint'(item.count);
      ITEM_THROUGHPUT: begin
        if (window_left != 0) fail($sformatf("stim line %0d: T inside a T window", item.line));
        window_beats = item.count;
        window_left  = item.count;
        window_bound = item.limit;
      end
      ITEM_RATE: begin
        if (rate_open) fail($sformatf("stim line %0d: M inside an M window", item.line));
        rate_first          = int'(item.count);
        rate_last           = int'(item.limit);
        rate_words          = item.words;
        rate_beats          = item.beats;
        rate_span           = item.span;
        rate_limit          = item.bound_limit;
        rate_out_base       = in_frames;
        rate_in_index       = 0;
        rate_in_words       = 0;
        rate_out_beats      = 0;
        rate_input_idle     = 0;
        rate_output_stalled = 0;
        rate_open           = 1'b1;
      end
      default:    ;
    endcase
  endtask

  // The probe word is withdrawn on the first edge after rst_n rises, the first edge on which a
  // stream master may raise tvalid, and the first item drives the port from there. A word offered
  // later must be held until it is taken.
  task automatic wait_out_of_reset();
    wait (!cut);
    do @(edge_counted); while (release_edges == 0);
    s_axis_tvalid <= 1'b0;
  endtask

  initial begin : sequencer
    int unsigned generation;
    string probe_text;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL unknown: +case=<dir> is required");
      $fatal(1);
    end
    case_name = case_dir;
    for (int i = case_dir.len() - 1; i >= 0; i--) begin
      if (case_dir[i] == "/") begin
        case_name = case_dir.substr(i + 1, case_dir.len() - 1);
        break;
      end
    end
    if (!$value$plusargs("out=%s", out_path)) out_path = {case_dir, "/out.txt"};
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", default_gap_percent));
    void'($value$plusargs("stall=%d", default_stall_percent));
    gap_percent   = default_gap_percent;
    stall_percent = default_stall_percent;
    void'($value$plusargs("stall_burst=%d", stall_burst));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    status_random_state = seed * 32'h9E37_79B9 | 32'h1;
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      stimulus_state[stream] = (seed ^ (stream + 1) * 32'h85EB_CA6B) * 32'h9E37_79B9 | 32'h1;
    end

    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tlast  = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;

    out_fd        = $fopen(out_path, "w");
    if (out_fd == 0) fail($sformatf("cannot write %s", out_path));
    if ($value$plusargs("beats=%s", beats_path)) begin
      beats_fd = $fopen(beats_path, "w");
      if (beats_fd == 0) fail($sformatf("cannot write %s", beats_path));
    end
    read_stim({case_dir, "/stim.txt"});
    read_expected({case_dir, "/expected.txt"});
    read_frames({case_dir, "/frames.txt"});

    // A probe run reads DRAIN_LAST in place of each DRAIN_MAX write. The writes of a run with the
    // same seed then meet the drains as those reads saw them.
    if ($value$plusargs("drain_probe_out=%s", drain_probe_out)) begin
      drain_probe_fd = $fopen(drain_probe_out, "w");
      if (drain_probe_fd == 0) fail($sformatf("cannot write %s", drain_probe_out));
    end
    if ($value$plusargs("drain_probe_in=%s", drain_probe_in)) begin
      read_drain_probe(drain_probe_in);
      drain_probe_loaded = 1'b1;
    end

    wait_out_of_reset();
    generation = resets_fired;
    foreach (stim[i]) begin
      if (i > 0 && stim[i].beside_word) continue;
      stim_line = stim[i].line;
      if (!is_access(i) || epoch_cut(generation)) apb_close_chain();
      // tvalid stays high between beats, so only a different item lowers it, and the probe word of
      // a reset is left alone
      if (stim[i].kind != ITEM_BEAT && !epoch_cut(generation)) s_axis_tvalid <= 1'b0;
      if (stim[i].kind == ITEM_EPOCH) begin
        if (!epoch_cut(generation) && !trigger_armed)
          fail($sformatf("stim line %0d: P without a preceding X", stim[i].line));
        wait (resets_fired != generation);
        wait_out_of_reset();
        generation = resets_fired;
        in_epoch++;
        in_frames = 0;
        gap_percent = default_gap_percent;
        stall_percent = default_stall_percent;
        shaped = 1'b0;
        if (window_left != 0)
          fail($sformatf("stim line %0d: T window cut by a reset", stim[i].line));
        if (rate_open) fail($sformatf("stim line %0d: M window cut by a reset", stim[i].line));
        in_beats_epoch = 0;
        in_frame_open  = 0;
      end else if (!epoch_cut(generation)) begin
        if (i + 1 < stim.size() && stim[i+1].beside_word)
          send_beat_with_write(stim[i], stim[i+1], generation);
        else run_item(stim[i], generation, is_access(i + 1), is_beat(i + 1));
      end
    end
    apb_close_chain();
    if (trigger_armed) fail("X without a following P");
    if (window_left != 0) fail("T window not filled by the stimulus");
    s_axis_tvalid <= 1'b0;

    while (out_index < expected_beats(out_epoch) || out_epoch != in_epoch) @(posedge clk);
    repeat (QUIESCE_CYCLES) @(posedge clk);
    if (rate_open) fail("M window not filled by the stimulus");
    if (out_epoch + 2 != expected_epoch_start.size())
      fail($sformatf(
           "%0d epochs in expected.txt, %0d run", expected_epoch_start.size() - 1, out_epoch + 1));
    $display(
        "reset access %s: %0d resets, word offered in the second synchronizer cycle after %0d, %0d ran past INIT, %0d STATUS reads on the first cycle after it, %0d stimulus reads in the first cycle out of reset",
        case_name, resets_fired + 1, words_in_sync_cycle, init_ends, init_end_reads,
        first_cycle_reads);
    if (init_ends == 0 || init_end_reads != init_ends)
      fail("no STATUS read placed on the first cycle after INIT");
    $display(
        "apb %s: %0d accesses, %0d back to back, %0d DRAIN_MAX writes in a walk release cycle, %0d CTRL writes in the cycle before the first word of a frame, %0d in its cycle, %0d one cycle after it, %0d two cycles after it, %0d writes beside a word",
        case_name, apb_accesses, apb_back_to_back, drain_clear_meets, ctrl_writes_before_start,
        ctrl_writes_at_start, ctrl_writes_next_to_start, ctrl_writes_after_start,
        writes_beside_word);
    $display(
        "status bits %s: %0d reads with CTX_BUSY, %0d with WALK_ACTIVE, %0d with SCRUB_ACTIVE, %0d with both contexts empty",
        case_name, status_reads_ctx, status_reads_walk, status_reads_scrub, status_reads_quiet);
    if (drain_probe_loaded) probe_text = " matched to the probe run";
    if (drain_probe_loaded && drain_writes != drain_probe_values.size())
      fail($sformatf(
           "%0d DRAIN_MAX writes, %0d reads in the probe run",
           drain_writes,
           drain_probe_values.size()
           ));
    $display(
        "counters %s: %0d reads, %0d in the cycle before or of a FRAMES_IN or FRAMES_OUT change, %0d inside a fill or drain window, %0d DRAIN_MAX writes, %0d inside a drain window, %0d of them before the newest drain%s",
        case_name, counter_reads, counter_edge_reads, counter_window_reads, drain_writes,
        drain_writes_window, drain_writes_kept, probe_text);
    $display(
        "status %s: %0d reads, %0d with EMIT_BUSY, %0d with PAYLOAD_BUSY, on the edges: header+%0d %0d, header+%0d %0d, tlast+%0d %0d, tlast+%0d %0d, first beat %0d, last beat+%0d %0d, last beat+%0d %0d",
        case_name, status_reads, status_reads_emit, status_reads_payload, PAYLOAD_RISE_CYCLES - 1,
        status_edge_reads[0], PAYLOAD_RISE_CYCLES, status_edge_reads[1], EMIT_RISE_CYCLES - 1,
        status_edge_reads[2], EMIT_RISE_CYCLES, status_edge_reads[3], status_edge_reads[4],
        BUSY_HOLD_CYCLES, status_edge_reads[5], BUSY_HOLD_CYCLES + 1, status_edge_reads[6]);
    finished = 1'b1;
    $fclose(out_fd);
    if (beats_fd != 0) $fclose(beats_fd);
    if (drain_probe_fd != 0) $fclose(drain_probe_fd);
    $display("PASS %s", case_name);
    $finish;
  end

endmodule

// The RAM models fill themselves from $urandom at time 0 in every reset mode. Runs from all-zero
// or all-one state overwrite them here before the first clock edge, so that the RAMs start from
// the same kind of contents as the flops.
module hrl_ram_sp_fill
  import hrl_pkg::*;
#(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32
);

  function automatic bit fill_value(output logic [WIDTH-1:0] value);
    int mode;
    if (!$value$plusargs("verilator+rand+reset+%d", mode) || mode == 2) return 1'b0;
    value = (mode == 1) ? '1 : '0;
    return 1'b1;
  endfunction

  if (ram_shape(DEPTH, WIDTH) != RAM_FLOPS) begin : g_macro_fill
    for (genvar row = 0; row < ram_rows(DEPTH, WIDTH); row++) begin : g_row
      initial begin
        logic [WIDTH-1:0] value;
        if (fill_value(value)) begin
          #1ps;
          for (int word = 0; word < $size(g_macro.g_row[row].mem); word++) begin
            g_macro.g_row[row].mem[word] = value;
          end
        end
      end
    end
  end else begin : g_flop_fill
    initial begin
      logic [WIDTH-1:0] value;
      if (fill_value(value)) begin
        #1ps;
        for (int word = 0; word < DEPTH; word++) g_flop.mem[word] = value;
      end
    end
  end

endmodule

bind hrl_ram_sp hrl_ram_sp_fill #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_sp_fill ();
