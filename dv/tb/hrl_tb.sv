module hrl_tb #(
`ifdef HRL_BUILD_S
    parameter hrl_pkg::build_e BUILD = hrl_pkg::BUILD_S
`else
    parameter hrl_pkg::build_e BUILD = hrl_pkg::BUILD_F
`endif
);
  import hrl_pkg::*;

  localparam int unsigned OUT_W = (BUILD == BUILD_F) ? AXIS_OUT_F_W : AXIS_OUT_S_W;
  localparam logic [31:0] ID_EXPECTED = ID_VALUE | {24'd0, (BUILD == BUILD_F) ? ID_BUILD_F : ID_BUILD_S};
  localparam realtime CLOCK_PERIOD = 2.0ns;
  localparam int unsigned QUIESCE_CYCLES = 200;
  localparam int unsigned POLL_GAP_CYCLES = 1;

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
    ITEM_THROUGHPUT
  } item_kind_e;

  typedef enum {
    TRIGGER_FILL,
    TRIGGER_EMIT,
    TRIGGER_WALK,
    TRIGGER_SCRUB,
    TRIGGER_INIT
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
    trigger_e    trigger;
    int unsigned count;
    int unsigned limit;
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
  stim_item_t                  stim                       [$];
  logic            [OUT_W-1:0] expected_data              [$];
  logic                        expected_last              [$];
  int                          expected_epoch_start       [$];
  int                          out_fd;

  // shared state
  longint unsigned             cycle = 0;
  longint unsigned             last_activity_cycle = 0;
  longint unsigned             reset_release_cycle = 0;
  int unsigned                 in_beats = 0;
  int unsigned                 out_beats = 0;
  int unsigned                 resets_fired = 0;
  bit                          cut = 0;
  bit                          apb_lock = 0;
  bit                          finished = 0;
  bit                          polling = 0;

  // trigger armed by an X line
  bit                          trigger_armed = 0;
  trigger_e                    trigger_mode;
  int unsigned                 trigger_count;
  int unsigned                 trigger_in_base;
  int unsigned                 trigger_out_base;

  // throughput window opened by a T line
  int unsigned                 window_beats = 0;
  int unsigned                 window_left = 0;
  int unsigned                 window_bound;
  realtime                     window_start;

  // sequencer progress
  int                          in_epoch = 0;
  int                          in_frames = 0;
  int                          in_beats_epoch = 0;
  int                          stim_line = 0;

  // monitor progress
  int                          out_epoch = 0;
  int                          out_epoch_written = 0;
  int                          out_index = 0;
  int                          out_frames = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s: %s", case_name, reason);
    if (out_fd != 0) $fflush(out_fd);
    $fatal(1);
  endfunction

  function automatic bit apb_mapped(input logic [APB_ADDR_W-1:0] addr);
    return addr[APB_ADDR_W-1:2] <= REG_DRAIN_MAX[APB_ADDR_W-1:2];
  endfunction

  // file reading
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
          item.kind = ITEM_RESET;
          case (mode)
            "FILL":  item.trigger = TRIGGER_FILL;
            "EMIT":  item.trigger = TRIGGER_EMIT;
            "WALK":  item.trigger = TRIGGER_WALK;
            "SCRUB": item.trigger = TRIGGER_SCRUB;
            "INIT":  item.trigger = TRIGGER_INIT;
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

  function automatic int expected_beats(input int epoch);
    if (epoch + 1 >= expected_epoch_start.size()) return 0;
    return expected_epoch_start[epoch+1] - expected_epoch_start[epoch];
  endfunction

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // port values as the next rising edge samples them
  logic             seen_in_beat;
  logic             seen_out_beat;
  logic [OUT_W-1:0] seen_m_data;
  logic             seen_m_last;
  logic             seen_apb_done;
  logic             seen_pready;
  logic [     31:0] seen_prdata;
  logic             seen_pslverr;

  // Sample at the falling edge because Verilator may resume a process waiting on the rising edge
  // after the design flops have already updated.
  always @(negedge clk) begin
    seen_in_beat  = rst_n && s_axis_tvalid && s_axis_tready;
    seen_out_beat = rst_n && m_axis_tvalid && m_axis_tready;
    seen_m_data   = m_axis_tdata;
    seen_m_last   = m_axis_tlast;
    seen_apb_done = rst_n && psel && penable && pready;
    seen_pready   = pready;
    seen_prdata   = prdata;
    seen_pslverr  = pslverr;
  end

  // monitor: handshakes, output compare, backpressure, watchdog
  always @(posedge clk) begin
    cycle++;

    // nothing has been sampled before the first rising edge
    if (cycle == 1) begin
      seen_in_beat  = 1'b0;
      seen_out_beat = 1'b0;
      seen_apb_done = 1'b0;
    end

    if (seen_in_beat) begin
      in_beats++;
      last_activity_cycle = cycle;
    end

    if (seen_apb_done && !polling) last_activity_cycle = cycle;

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
      out_index++;
      if (seen_m_last) out_frames++;
    end

    // a long stall now and then fills the payload slots and emission buffers
    if (stall_left == 0 && stall_burst != 0 && !shaped && $urandom_range(999) == 0)
      stall_left = stall_burst;
    if (stall_left != 0) stall_left--;
    m_axis_tready <= stall_left == 0 && cycle >= stall_until && !chance(stall_percent);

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
  end

  // apb master, shared by the sequencer and the reset controller
  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [31:0] wdata, input logic [3:0] strb,
                              output logic [31:0] rdata, output bit error, output bit aborted);
    int unsigned generation = resets_fired;
    aborted = 1'b0;
    rdata   = '0;
    error   = 1'b0;
    while (apb_lock) @(posedge clk);
    if (resets_fired != generation) begin
      aborted = 1'b1;
      return;
    end
    apb_lock = 1'b1;

    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : $urandom();
    pstrb   <= write ? strb : 4'h0;
    pprot   <= 3'($urandom_range(7));
    @(posedge clk);
    if (resets_fired == generation) begin
      penable <= 1'b1;
      do @(posedge clk); while (!seen_pready && resets_fired == generation);
    end

    if (resets_fired != generation) aborted = 1'b1;
    rdata = seen_prdata;
    error = seen_pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    apb_lock = 1'b0;
  endtask

  // stream driver
  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit epoch_cut(input int unsigned generation);
    return resets_fired != generation;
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
    bit gap = !no_gap && chance(gap_percent);
    while (gap) begin
      s_axis_tvalid <= 1'b0;
      @(posedge clk);
      if (epoch_cut(generation)) return;
      gap = chance(gap_percent);
    end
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

  // reset controller
  task automatic apply_reset(input int unsigned hold_cycles, input bit new_epoch);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
    if (new_epoch) out_epoch++;
    repeat (hold_cycles) @(posedge clk);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b1;
    reset_release_cycle = cycle;

    // start the first access at once, so that it falls in the first cycle out of reset
    while (apb_lock) @(posedge clk);
    cut = 1'b0;
    apb_transfer(1'b0, REG_ID, '0, '0, rdata, error, aborted);
    if (!aborted && (error || rdata !== ID_EXPECTED))
      fail($sformatf("ID after reset: %h, pslverr %0d", rdata, error));

    apb_transfer(1'b0, REG_STATUS, '0, '0, rdata, error, aborted);
    if (!aborted && (error || !rdata[0]))
      fail($sformatf("STATUS after reset: %h, pslverr %0d, INIT_BUSY expected", rdata, error));
  endtask

  task automatic fire_reset();
    @(negedge clk);
    cut = 1'b1;
    trigger_armed = 1'b0;
    resets_fired++;
    @(posedge clk);
    apply_reset($urandom_range(4, 1), 1'b1);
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
  task automatic run_item(input stim_item_t item, input int unsigned generation);
    logic [31:0] rdata;
    bit error;
    bit aborted;
    case (item.kind)
      ITEM_BEAT:  send_beat(item.data, item.last, in_beats_epoch == 0, generation);
      ITEM_WRITE: begin
        apb_transfer(1'b1, item.addr, item.value, item.strb, rdata, error, aborted);
        if (!aborted && error != !apb_mapped(item.addr))
          fail($sformatf("stim line %0d: write %h pslverr %0d", item.line, item.addr, error));
      end
      ITEM_QUIESCE: begin
        while (!epoch_cut(generation) && out_frames < in_frames) @(posedge clk);
        repeat (QUIESCE_CYCLES) begin
          if (epoch_cut(generation)) break;
          @(posedge clk);
        end
      end
      ITEM_READ: begin
        apb_transfer(1'b0, item.addr, '0, '0, rdata, error, aborted);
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
        apb_transfer(1'b0, item.addr, '0, '0, rdata, error, aborted);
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
        trigger_out_base = out_beats;
        trigger_armed = 1'b1;
      end
      ITEM_SHAPE: begin
        gap_percent   = item.count;
        stall_percent = item.limit;
        shaped        = 1'b1;
      end
      ITEM_STALL: stall_until = cycle + longint'(item.count);
      ITEM_THROUGHPUT: begin
        if (window_left != 0) fail($sformatf("stim line %0d: T inside a T window", item.line));
        window_beats = item.count;
        window_left  = item.count;
        window_bound = item.limit;
      end
      default:    ;
    endcase
  endtask

  initial begin : sequencer
    int unsigned generation;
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
    void'($urandom(seed));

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
    read_stim({case_dir, "/stim.txt"});
    read_expected({case_dir, "/expected.txt"});

    wait (!cut);
    @(posedge clk);
    generation = resets_fired;
    foreach (stim[i]) begin
      stim_line = stim[i].line;
      // tvalid stays high between beats, so only a different item lowers it
      if (stim[i].kind != ITEM_BEAT) s_axis_tvalid <= 1'b0;
      if (stim[i].kind == ITEM_EPOCH) begin
        if (!epoch_cut(generation) && !trigger_armed)
          fail($sformatf("stim line %0d: P without a preceding X", stim[i].line));
        wait (resets_fired != generation);
        wait (!cut);
        @(posedge clk);
        generation = resets_fired;
        in_epoch++;
        in_frames = 0;
        gap_percent = default_gap_percent;
        stall_percent = default_stall_percent;
        shaped = 1'b0;
        if (window_left != 0)
          fail($sformatf("stim line %0d: T window cut by a reset", stim[i].line));
        in_beats_epoch = 0;
      end else if (!epoch_cut(generation)) begin
        run_item(stim[i], generation);
      end
    end
    if (trigger_armed) fail("X without a following P");
    if (window_left != 0) fail("T window not filled by the stimulus");
    s_axis_tvalid <= 1'b0;

    while (out_index < expected_beats(out_epoch) || out_epoch != in_epoch) @(posedge clk);
    repeat (QUIESCE_CYCLES) @(posedge clk);
    if (out_epoch + 2 != expected_epoch_start.size())
      fail($sformatf(
           "%0d epochs in expected.txt, %0d run", expected_epoch_start.size() - 1, out_epoch + 1));
    finished = 1'b1;
    $fclose(out_fd);
    $display("PASS %s", case_name);
    $finish;
  end

endmodule
